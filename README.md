# Rabat-TDC

Rabat-TDC is the digital core of a 128-channel time-to-digital converter for a
ring-imaging Cherenkov photon detector. It decodes the thermometer snapshots of one
tap-latch macro per channel into hits with 50 ps bins and time-over-threshold, corrects
them with per-channel code-density calibration, holds them in eight level-1 rings of 2,048
hits, and sends the hits of every trigger window, or in streaming mode of every time frame,
as an event on a 64-bit AXI4-Stream. Control is APB4. The target is ASAP7 at 622.08 MHz
(capture and time base) and 311.04 MHz (everything else).

```
 tap-latch macros (128)                                      timing receiver
        |                                                          |
  +-----v-------------------------- x8 groups ---+         +------v--------+
  | capture, 16 slices (622 MHz)                 |         | trigger unit  |
  |   -> edge pairing -> derandomizer (merge)    |         |  FIFO, runs,  |
  |   -> calibration (histograms, tables)        |<- req --|  expiry sweep |
  |   -> level-1 ring + time index               |         |  framer       |
  |   -> matching engine -> fragment, status     |         +------+--------+
  +----------------------+-----------------------+                |
                         |                                        |
                  +------v----------------------------------------v-+
                  | event builder (group order, limit, CRC-32)       |
                  +------------------------+-------------------------+
                                           |
                     readout FIFO (SECDED) -> AXI4-Stream master, busy_o
 time base (coarse count, spill time,    registers and monitors (APB4, irq_o)
 frame markers)
```

doc/interface.rst specifies everything seen at the ports and registers, and
doc/design_review.rst holds the design review. The C register header is sw/rbt_regs.h.

## Features

- Bubble-tolerant decode of one- and two-transition snapshots with a stated short-pulse
  limit and a counted repair of the tracked level, coarse stamps rebuilt for macro delays
  of one to eight cycles, glitch filter (0 to 64 bins), dead time (2 to 63 ticks),
  per-channel enable.
- Leading, trailing and paired edge modes per channel, time-over-threshold, orphan timeout
  up to 1,023 ticks.
- Sixteen-way time-ordered merge per group with an in-band watermark and backpressure from
  calibration, loss marks with their span.
- Per-group calibration: code-density histograms of 32 bins per channel stopped at 2^12 to
  2^20 edges, a pipelined bin-center engine with no divider, double-buffered correction
  tables in 1/16 bin with SECDED and a write-back of every corrected entry within eight core
  cycles, swapped at begin-of-spill and split exactly by key time, folded configuration
  copies counted and flagged, a lookup of both edges of every hit, and an APB window onto
  tables and histograms with triplicated transfer state.
- Level-1 ring of 2,048 hits per group with SECDED, a time index of 64-tick buckets,
  age-out that never frees what a pending request can reach, across any sequence of latency
  changes and without a search of the trigger FIFO, and overflow marking.
- Trigger FIFO of 32 requests read by nine consumers, window arithmetic modulo the
  counter (latency 16 to 15,926 ticks, window 1 to 1,991 ticks), lost-trigger runs that
  keep every event numbered and leave without a later trigger even when their entry is
  unreadable, an expiry sweep that keeps stalls safe, and requests ended at a fast-domain
  reset.
- Triggerless streaming mode chosen at begin-of-spill: frames of 128 to 1,991 ticks that
  tile time from each begin-of-spill, short frames at spill boundaries that keep their flag
  when lost, the same request path, flags (`resync_error` included) and CRC as triggered
  events.
- Matching engines with overlap duplication, per-event hit limit and incomplete, expired
  and loss flags.
- Event builder with header, trailer, word count, data flags, loss mask and CRC-32, and
  request tags that keep fragments in step across event-number jumps.
- Readout FIFO with SECDED, AXI4-Stream master, busy with hysteresis.
- APB4 registers with shadow and active configuration, sticky errors, 26 counters,
  per-channel hit-rate and loss monitors, level interrupt.
- Triplicated configuration, state machines, pointers and time counters, SECDED on every
  RAM and on the fragment FIFOs, separate resets per clock domain with blocked crossings.

## Build and test

The flow needs Verilator, slang, SymbiYosys with Yosys, GNU make, Python 3 and the
simulator, synthesis, layout and equivalence tools listed in tools/README.rst, which also
says which tool runs each step. `.ci/run` installs make, Python 3, Perl, g++ and the core
utilities from Debian if they are missing, and fails at once if another tool is missing.
It then runs lint, elab, test, the mutants, the proofs and coverage side by side. Coverage
starts first at normal priority on every core, because the top-level testbench takes the
longest to build and run in Verilator. The proofs run beside it at the same priority on
half the cores, because their time limits count wall time. Lint, elab, the tests and the
mutants run at a lower priority and use the cores that coverage leaves idle while its
top-level model builds. Each stage writes its output to `build/ci/STAGE.log`, its lines
also reach the console prefixed with the stage's name, and the run ends with one line per
stage and fails when any stage failed. Under coverage the testbench's own files carry no
line or branch points (`dv/coverage/testbench.vlt`), and each test runs as soon as its
model is built, longest first, in the order of `dv/coverage/durations.txt`.

A clean-clone run of `.ci/run` with its stages side by side was made while layout runs also
loaded the machine (load average about 50). Lint, elab, the mutants (51 killed, 2 waived)
and 19 of the 20 proof tasks passed in it. It was stopped after 45 minutes, when its
simulator stage had finished 45 tests with no unlisted failure and two coverage runs
(`top_calib_rated`, `top_calib_dr1`) had reached the wall-clock limit of 1,200 s that a test
had then. The limits are now 3,600 s for a test in the simulator and 7,200 s for a coverage
run, and the testbench's cycle watchdog still stops a hang. No run has been timed on an
otherwise idle machine since the stages went side by side, so the aim of half an hour is not
shown met. The processor time measured for the stages (about 4,500 s of tests, 6,400 s of
coverage, 3,100 s of proofs, 1,000 s of mutants and 500 s of lint and elab) adds up to about
32 minutes of 8 cores' work, so the run cannot finish within half an hour as it stands, and
32 minutes is the best figure. Before the stages ran side by side, a run took 40 minutes, 32
of them in coverage.

| command | what it does |
|---|---|
| `make test` | every unit and top-level test in the simulator, from a random initial state, assertions on; ends with `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/rbt_top.f`), waivers in `rtl/lint.vlt` |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` against their tests (`MUTANT_JOBS` rows at once) |
| `make coverage` | RTL line and branch coverage of every listed test in Verilator, against 90% per file, with the RTL cover points |
| `make formal` | SymbiYosys proofs of age-out, matching, the trigger FIFO, the streaming framer and the calibration bank swap at small sizes, tasks in parallel |
| `make synth` | synthesis of the whole design at both clocks on the ASAP7 slow corner, with a check that no triplicated copy was merged |
| `make pnr` | synthesis and layout of every unit under the stock OpenROAD flow at both corners, with the sign-off table (see Layout) |
| `make equiv UNIT=module NETLIST=file` | proves a unit's routed or synthesized netlist equal to its RTL, with the RAM macros compared at their pins |
| `make netlist-test` | runs `top_target_rated` at 100 events with group 0 and every shared unit as synthesized netlists from X, and asserts that the control outputs are known from reset on |
| `make gate-check` | counts the triplicated copies in the routed unit netlists of `build/pnr`, and forces an upset into each copy of every triplicated register of those netlists and of the FIFO |

`make test TESTS=regex` runs a subset. Tests are listed in `dv/lists/`, known issues in
`dv/known_issues.list`, and doc/testplan.rst maps every feature, corner case and
design-review finding to its tests, proofs and cover points. One group synthesizes alone
with `SDC=syn/rbt_group.sdc make synth TOP=rbt_group`. `make synth`, `make pnr`,
`make equiv`, `make netlist-test` and `make gate-check` run outside CI.

## Results

| figure | target | measured | make target |
|---|---|---|---|
| hits lost or duplicated at 2 MHz per channel, 1 MHz triggers, 100 ns window, 12.8 µs latency, over 2,000 events | none | 0 lost, 0 duplicated | `make test` (`top_target_rated`) |
| window close to first event word at that load, worst and mean | 1 µs | 376 ns worst, 78 ns mean | `make test` (`top_target_rated`) |
| streaming, all 128 channels at 2 MHz, 128-tick frames, over 2,051 frames | no loss | 0 lost, 0 duplicated, 0.847 words per core cycle, no busy | `make test` (`top_stream_rated`) |
| frame end to first frame word at that load, worst and mean | | 238 ns worst, 146 ns mean | `make test` (`top_stream_rated`) |
| residual INL after calibration with 2^16 edges per channel, bin widths off by up to 32%, 16 channels | under 0.1 bin | 0.186 bin worst, 0.110 bin median, 9 of 16 over; rounding to 1/16 bin at most 0.031 bin | `make test` (`top_calib_target`) |
| code-density DNL and INL, uncalibrated, N = 14, 8 channels | | largest DNL 0.31 to 0.40 LSB, largest INL 0.51 to 1.10 LSB per channel | `make test` (`top_calib_code_density`) |
| RMS of ToT over the interval fraction, ideal bins, no jitter | pi/8 = 0.393 LSB | 0.395 LSB | `make test` (`top_calib_resolution`) |
| RMS of a single hit, ideal bins | 1/sqrt(12) = 0.289 LSB | 0.289 LSB | `make test` (`top_calib_resolution`) |
| RMS of ToT and of a single hit, 32% bin errors, uncalibrated and calibrated | | 0.543 and 0.408 LSB uncalibrated, 0.440 and 0.316 LSB calibrated | `make test` (`top_calib_resolution`) |
| hits lost or duplicated while calibrating at rated load, swap in mid-run | none | 0 lost, 0 duplicated, every hit keyed before the swap uncalibrated | `make test` (`top_calib_rated`) |
| worst setup slack of one group with calibration, clk_core and clk_fast | >= 0 | +87 ps, +183 ps, measured before the second write-back slot of the calibration table | `SDC=syn/rbt_group.sdc make synth TOP=rbt_group` |
| worst setup slack of the whole design, clk_fast at 1,607.5 ps and clk_core at 3,215 ps | >= 0 | +54 ps, +83 ps; not rerun since the fixes listed under Release | `make synth` |
| size of the whole design | | 1,885,277 cells, 335,958 µm² (same run) | `make synth` |
| layout of every unit at WC and BC: unrouted nets, router DRC violations, negative setup or hold slack | none | none in 12 of 12 units; worst setup +95.1 ps (`rbt_trigger_unit`), worst hold +5.2 ps (`rbt_capture_group`) | `make pnr` |
| routed unit netlists proved equal to their RTL | every unit | 12 of 12 of the earlier layout run, and `rbt_l1_buffer` of the final one (see Layout) | `make equiv` |
| triplicated copies kept in the routed unit netlists | all | 22,905 of 22,905 | `make gate-check` |
| upsets forced into single copies of routed unit netlists, corrected and flagged | all | 1,350 of 1,350 in 11 units, every kind of triplicated register; 33 of 33 in the FIFO and a lone register | `make gate-check` |
| netlist test, `top_target_rated` at 100 events, group 0 and the shared units as netlists from X | pass, control outputs known from reset | passed, 2,426 hits, 0 lost, 0 duplicated; control outputs known at 35,021 of 35,021 core edges | `make netlist-test` |
| deliberate test bugs killed by their tests | every row, at most two waived | 51 of 53 killed, 2 waived (M45, M47, reasons in `dv/mutants/waived.tsv`) | `make mutants` |
| RTL line and branch coverage of every listed test in Verilator | 90% of each file, every cover point | not measured on the final design, because the last full run was stopped (see Build and test). In unit runs `rbt_calib.sv` and `rbt_fine_time.sv` reach 100% of lines and branches, and the five cover points no earlier run had hit (EccCarried, QueueDropsStale, NegativeTotClamped, ChangesFolded, ApplyDropped) are hit by the unit tests aimed at them | `make coverage` |
| proof tasks decided at their depths | every task | 19 of 20 passed in the last CI run, which was stopped while `rbt_trigger_fifo_fv` task `bmc_data` still ran; that task passed when run alone in 611 s. 5 tasks are induction, 10 bounded and 5 covers (see Known issues) | `make formal` |

Synthesis slack figures are the synthesis tool's own timing with ideal clocks on the
slow-corner (SS, RVT) libraries. Hold is timed only in layout.

## Layout

`make pnr` synthesizes and lays out each unit of the design on ASAP7 under the stock
OpenROAD flow, from one configuration (`syn/pnr/config.mk`) and one constraint file
(`syn/pnr/rbt_pnr.sdc`). The whole design is about 1.9 million cells, far past 40,000, so
it is laid out unit by unit. Every unit that `rbt_group` and `rbt_top` instantiate is laid
out at full size, and none is reduced. RAMs are the platform's fakeram macros, placed with a
2 µm halo. Each unit is timed at the slow (WC) and fast (BC) corners, with clk_fast at
1,607.5 ps and clk_core at 3,215 ps. The clock uncertainty is 40 ps for setup and 10 ps for
hold. Every port except the clocks has a maximum delay of 30% and a minimum of 2% of its
clock's period. Reset ports are false paths, because they are asserted asynchronously and
released by the synchronizers of `rbt_reset_ctrl`.

A unit passes when every net is routed, the router reports no DRC violation, setup and hold
slack are zero or more at both corners, and the routed netlist keeps every flip-flop of the
three copies of each triplicated register. `make pnr` prints one row per unit and fails if
a unit fails or a report is missing or unreadable. `PNR_UNITS` chooses a subset, `PNR_JOBS`
(2) the layouts run at once and `NUM_CORES` (3) the cores of each. The results of each unit
are in `build/pnr/<unit>/results/asap7/<unit>/base/`.

The table comes from one `make pnr` run. Its RTL is the final one except in the five units
marked, whose trigger FIFO, builder, register block, calibration table and matching engine
changed afterwards; their layout on the final RTL was started and stopped unfinished. An
earlier run, on the RTL before this round of review fixes, also passed every unit and the
whole group as one block (`make pnr PNR_UNITS=rbt_group`: 243,637 cells, setup +55.8 ps at
WC, hold +8.9 ps at BC, no DRC). The equivalence proofs and the gate check took the routed
netlists of that earlier run, and `rbt_l1_buffer` of this one was proved again (`make equiv`,
83 s).

| unit | size | cells | area µm² | setup WC ps | hold WC ps | setup BC ps | hold BC ps | DRC | unrouted | copies kept | RTL |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `rbt_reset_ctrl` | full | 78 | 13.5 | 1357.8 | 52.8 | 1469.8 | 14.5 | 0 | 0 | 0/0 | final |
| `rbt_time_base` | full | 5,560 | 760.1 | 404.4 | 21.9 | 1003.7 | 24.2 | 0 | 0 | 573/573 | final |
| `rbt_capture_group` | full | 72,931 | 10374.0 | 551.5 | 31.1 | 845.8 | 5.2 | 0 | 0 | 1107/1107 | final |
| `rbt_derandomizer` | full | 75,404 | 9502.9 | 1277.9 | 65.6 | 1823.3 | 24.4 | 0 | 0 | 654/654 | final |
| `rbt_calib` | full | 49,011 | 7732.8 | 803.9 | 39.3 | 1534.0 | 10.1 | 0 | 0 | 4770/4770 | before the last fixes |
| `rbt_l1_buffer` | full | 15,802 | 9322.4 | 557.1 | 52.1 | 905.1 | 16.4 | 0 | 0 | 402/402 | final |
| `rbt_match_engine` | full | 26,039 | 3661.7 | 383.6 | 32.0 | 824.1 | 9.1 | 0 | 0 | 780/780 | before the last fixes |
| `rbt_trigger_unit` | full | 37,976 | 5387.4 | 95.1 | 43.3 | 698.6 | 12.1 | 0 | 0 | 1791/1791 | before the last fixes |
| `rbt_event_builder` | full | 6,487 | 839.5 | 437.1 | 15.3 | 857.1 | 6.6 | 0 | 0 | 294/294 | before the last fixes |
| `rbt_readout` | full | 4,133 | 2007.1 | 1371.6 | 77.7 | 1794.5 | 26.4 | 0 | 0 | 84/84 | final |
| `rbt_throttle` | full | 468 | 49.4 | 1713.0 | 105.3 | 1974.2 | 36.0 | 0 | 0 | 9/9 | final |
| `rbt_regs` | full | 170,844 | 23882.9 | 515.6 | 68.6 | 882.7 | 21.4 | 0 | 0 | 13752/13752 | before the last fixes |

## Release

This is the 1.0 candidate: README and the `VERSION` register (0x00010000, `RBT_VERSION_VALUE`
in sw/rbt_regs.h) name version 1.0. It is not released yet. Every feature of the
specification is built and runs in a top-level test, and no hang is known, but the known
issues below still hold data corruption under an upset (a single upset of a channel's
dead-time reference, a double upset of an engine's read position), and layout, equivalence
and the gate check of routed netlists last ran before the final fixes of the trigger FIFO,
builder, register block, calibration table and matching engine (see Layout), as did
`make synth` of the whole design. The release needs those rerun on the final RTL and the two
upset cases fixed.

What the candidate contains: every unit of the specification, in triggered and streaming
mode, with calibration, triplication and SECDED, tested at the top level against one
reference model; the proofs of `make formal`; layout of every unit at both corners; the
equivalence proofs, netlist test and gate check of the earlier layout run. What it does not
contain: the planned later work (time-walk correction, time-stamp compression,
a redundant output lane, a coincidence trigger primitive, buffer scrubbing), a layout of the
whole design as one block, and a netlist test of the whole design.

## Known issues

`dv/known_issues.list` holds the tests that fail and the coverage and proof gaps, a line and
a reason each. `coverage:` entries fail in Verilator alone, `formal:` entries are gaps a
proof leaves. Under coverage `top_calib_target` runs with 2^12 edges per channel and
`top_target_rated` with 200 events (`dv/coverage/shortened.txt`), because Verilator takes
far longer than the simulator for them; `make test` runs both at full length.

Failing tests and missed targets:

- The residual-INL target of 0.1 bin is missed with 2^16 edges per channel
  (`top_calib_target`): counting statistics alone put about half the channels over it
  (design-review finding DR-10), and the design's histograms and centers equal the
  reference model's.
- `top_review_ageout`: after latency raises behind slow requests, the design flags four
  events `incomplete` whose windows the reference model shows were held when their triggers
  arrived. Every hit of those windows is present, so the flag is spurious; whether the design
  or the model is wrong is not yet found.
- `top_review_calib_ecc`: with a one-bit error in every table word of group 0 under
  back-to-back paired hits, the write-backs hold the lookup stream so often that 114 hits are
  lost in the capture queues. Each loss is counted in `QUEUE_LOSSES` and flagged; the
  scenario expects none.
- `match_queued_2`: the matching engine's unit testbench flags one window `incomplete` at
  seeds 26 and 27 where it expects none; `match_hold_gap` does the same in Verilator alone.
  The cause (design, or the testbench's expectation) is not yet found.

Limits and weaknesses, each stated in doc/interface.rst where it shows at the ports:

- An upset of two copies of a matching engine's triplicated read position at once makes it
  skip a request unflagged, because both sides count requests alike.
- Each channel's dead-time reference is not triplicated; an upset can misjudge pulses for
  up to 128 ticks.
- The count that fills the events of unreadable lost runs wraps at 2^17: three consecutive
  full runs of 65,535 triggers, each read with a double-bit error, leave 131,072 events fewer
  (doc/interface.rst, Lost triggers). No test reaches the wrap.
- A pulse or gap shorter than one period that ends in the last bin is decoded without its
  ending edge, and the tracked level is repaired at the channel's next snapshot (counted in
  `DECODE_REPAIRS`); that hit's time can be several ticks off.
- Ring ECC errors are counted per read, so an entry read by two overlapping windows counts
  twice. There is no scrubbing of the rings.
- A request ended by a fast-domain reset can also carry `expired`, because its window start
  is aged against the restarted count.
- A calibration configuration copy folds into the one before it when four wait in a group,
  and the wait grows behind an open leading edge, so copies far apart can fold; every fold is
  counted in `CALIB_FOLDS` and sets `calib_fold`.
- The two flops that refuse an APPLY in the two core cycles after a begin-of-spill are not
  triplicated; an upset can refuse one APPLY in that window.
- The top-level reference model assumes that no hit is lost in the derandomizer during a
  histogram run, so calibration scenarios keep their rates below the histogram's edge rate.
  It takes a request as held while its window is open or while too few words have left the
  port for the engine to have finished it.
- The edges at which a fast-domain reset starts to count for messages and triggers
  (doc/interface.rst, Resets) follow from the reset control's tested timing and have no test
  of their own.

Proofs, layout and netlists:

- The proofs run at an 11-bit counter, an 8-entry ring and a 4-entry trigger FIFO. Tail
  order, status accounting and FIFO fill, the matching engine's status, tag and fragment
  accounting, frame tiling with the begin-of-spill cut and the framer's age-out hold, and the
  calibration bank swap by key time with no unwritten table used are proved by induction.
  Age-out safety (depth 20, and depth 20 with the trigger FIFO in front and the latency free
  every cycle), "every queued start at or after the export" (depth 11), "at most once and
  never outside the window" (depth 14), "every hit in the window exactly once" (depth 17,
  with the latency held still and hit kind and ToT fixed) and the trigger FIFO's ordering
  (depths 11 and 18) are bounded. The calibration proof ties flush to 0 and allows at most
  four waiting copies, so a fold is not proved. The framer proof leaves out the cycles after
  a fast-domain reset and long runs of frame marks (`formal:framer_hold_start`). No proof
  covers the end of requests at a fast-domain reset.
- Layout times reset release only inside `rbt_reset_ctrl`; recovery and removal at the other
  units' flip-flops are not timed. The minimum port delays are 2% of the period.
- The equivalence proof of the matching engine takes the x of a read past the end of its
  33-entry status FIFO as don't care, because the pointers wrap at 33 and that read never
  happens. The proofs of the time base and reset control leave glitches and clock crossings
  unchecked.
- The netlist test runs group 0 and the shared units as netlists and the other seven groups
  as RTL. The whole design was not simulated as a netlist, because its synthesis needs about
  15 GB. In a trial with only the throttle and reset control as netlists, run before the
  builder's fill check was rewritten, assertions on that fill check and on a register counter
  fired from X, because the trigger FIFO's head register has no reset. The trial was not
  repeated on the final RTL.
- The upset check compares each routed unit with an undisturbed copy of itself under random
  inputs. It shows that an upset changes no output and is flagged; the units' function rests
  on the equivalence proofs and the RTL tests.
