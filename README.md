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
  tables in 1/16 bin with SECDED and write-back, swapped at begin-of-spill and split
  exactly by key time, a lookup of both edges of every hit, and an APB window onto tables
  and histograms.
- Level-1 ring of 2,048 hits per group with SECDED, a time index of 64-tick buckets,
  age-out that never frees what a pending request can reach, and overflow marking.
- Trigger FIFO of 32 requests read by nine consumers, window arithmetic modulo the
  counter (latency 16 to 15,926 ticks, window 1 to 1,991 ticks), lost-trigger runs that
  keep every event numbered, an expiry sweep that keeps stalls safe.
- Triggerless streaming mode chosen at begin-of-spill: frames of 128 to 1,991 ticks that
  tile time from each begin-of-spill, short frames at spill boundaries, the same request
  path, flags and CRC as triggered events.
- Matching engines with overlap duplication, per-event hit limit and incomplete, expired
  and loss flags.
- Event builder with header, trailer, word count, data flags, loss mask and CRC-32, and
  request tags that keep fragments in step across event-number jumps.
- Readout FIFO with SECDED, AXI4-Stream master, busy with hysteresis.
- APB4 registers with shadow and active configuration, sticky errors, 25 counters,
  per-channel hit-rate and loss monitors, level interrupt.
- Triplicated configuration, state machines, pointers and time counters, SECDED on every
  RAM and on the fragment FIFOs, separate resets per clock domain with blocked crossings.

## Build and test

The flow needs Verilator, slang, SymbiYosys with Yosys, GNU make, Python 3 and the
simulator and synthesis tools listed in tools/README.rst. `.ci/run` installs make, Python 3,
Perl, g++ and the core utilities from Debian if they are missing, fails at once if another
tool is missing, and runs lint, test, elab, the mutants and coverage. `make formal`,
`make synth` and `make gate-check` run outside CI. On 8 cores the CI run took 40 minutes, 32
of them in coverage, so it misses its aim of half an hour. The proofs are kept out of CI
because the induction task of the matching proof (`rbt_l1_match_fv`, task `prove`) ran out
of its time limit on the final design, which counts as a failure.

| command | what it does |
|---|---|
| `make test` | every unit and top-level test in the simulator, from a random initial state, assertions on; ends with `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/rbt_top.f`), waivers in `rtl/lint.vlt` |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make synth` | synthesis of the whole design at both clocks on the ASAP7 slow corner, with a check that no triplicated copy was merged |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` against their unit tests |
| `make gate-check` | synthesizes the FIFO and a triplicated register and forces an upset into every copy in the netlists |
| `make coverage` | RTL line and branch coverage of every listed test in Verilator, against 90% per file, with the testbench cover points |
| `make formal` | SymbiYosys proofs of age-out, matching and the trigger FIFO at small sizes |

`make test TESTS=regex` runs a subset. Tests are listed in `dv/lists/`, known issues in
`dv/known_issues.list`. One group synthesizes alone with
`SDC=syn/rbt_group.sdc make synth TOP=rbt_group`.

## Results

| figure | target | measured | make target |
|---|---|---|---|
| hits lost or duplicated at 2 MHz per channel, 1 MHz triggers, 100 ns window, 12.8 µs latency, over 2,000 events | none | 0 lost, 0 duplicated | `make test` (`top_target_rated`) |
| window close to first event word at that load, worst and mean | 1 µs | 376 ns worst, 78 ns mean | `make test` (`top_target_rated`) |
| streaming, all 128 channels at 2 MHz, 128-tick frames, over 2,051 frames | no loss | 0 lost, 0 duplicated, 0.847 words per core cycle, no busy | `make test` (`top_stream_rated`) |
| frame end to first frame word at that load, worst and mean | | 238 ns worst, 146 ns mean | `make test` (`top_stream_rated`) |
| residual INL after calibration with 2^16 edges per channel, bin widths off by up to 32%, 16 channels | under 0.1 bin | 0.186 bin worst, 0.110 bin median, 9 of 16 over; rounding to 1/16 bin at most 0.031 bin; counting alone 0.179 worst, 0.090 median | `make test` (`top_calib_target`) |
| code-density DNL and INL, uncalibrated, N = 14, 8 channels | | largest DNL 0.31 to 0.40 LSB, largest INL 0.51 to 1.10 LSB per channel | `make test` (`top_calib_code_density`) |
| RMS of ToT over the interval fraction, ideal bins, no jitter | pi/8 = 0.393 LSB | 0.395 LSB | `make test` (`top_calib_resolution`) |
| RMS of a single hit, ideal bins | 1/sqrt(12) = 0.289 LSB | 0.289 LSB | `make test` (`top_calib_resolution`) |
| RMS of ToT and of a single hit, 32% bin errors, uncalibrated and calibrated | | 0.543 and 0.408 LSB uncalibrated, 0.440 and 0.316 LSB calibrated | `make test` (`top_calib_resolution`) |
| hits lost or duplicated while calibrating at rated load, swap in mid-run | none | 0 lost, 0 duplicated, every hit keyed before the swap uncalibrated | `make test` (`top_calib_rated`) |
| worst setup slack of one group with calibration, clk_core and clk_fast | >= 0 | +67 ps, +142 ps | `SDC=syn/rbt_group.sdc make synth TOP=rbt_group` |
| worst setup slack of the whole design, clk_fast at 1,607.5 ps | >= 0 | +54 ps | `make synth` |
| worst setup slack of the whole design, clk_core at 3,215 ps | >= 0 | +83 ps | `make synth` |
| layout estimate of synthesis (wires, clock tree, port buffers) | >= 0 | met with 109 ps to spare | `make synth` |
| size of the whole design | | 1,885,277 cells, 335,958 µm² | `make synth` |
| triplicated register bits kept as three flip-flops | all | 74,808 of 74,808 | `make synth` |
| upsets forced into single copies in synthesized netlists, corrected and flagged | all | 33 of 33 (not rerun since calibration and streaming joined) | `make gate-check` |
| deliberate test bugs killed by their unit tests | every row | 43 of 43 | `make mutants` |
| RTL line and branch coverage of every listed test in Verilator (`top_target_rated` at 200 events) | 90% of each file, every cover point | 99.8% of lines, 99.1% of branches; `rbt_calib.sv` 87.5% and `rbt_fine_time.sv` 87.5% of branches; 53 of 58 cover points | `make coverage` |
| build of the top-level testbench in Verilator, 8 jobs | | 431 s verilation, 171 s C++ | `make coverage` |

The slack figures are synthesis's own timing with ideal clocks on the slow-corner (SS,
RVT) libraries. Hold is not timed before layout. Layout (`make pnr`), equivalence checking
and the netlist test are not written yet.

## Known issues

- `dv/known_issues.list` lists the tests that fail and the coverage misses, with their
  reasons. `coverage:` entries are coverage misses or tests that fail in Verilator alone:
  the branch target is missed in `rbt_calib.sv` and `rbt_fine_time.sv`, five cover points
  are never hit, and `top_calib_code_density` fails in Verilator only. Under coverage
  `top_calib_target` runs with 2^12 edges per channel and `top_target_rated` with 200
  events, because Verilator takes far longer than the simulator for them.
- The residual-INL target of 0.1 bin is missed with 2^16 edges per channel: counting
  statistics alone put about half the channels over it (design-review finding DR-10), and
  the design's histograms and centers equal the reference model's.
- Layout, equivalence checking of routed netlists and the netlist test of a release are not
  written, so the routed-netlist upset check of design-review finding SR-3 is not done.
- `make formal` fails: the induction task `prove` of `rbt_l1_match_fv` ran out of its
  20-minute limit on the final design, so the matching properties it proves by induction are
  undecided there. It passed in about 14 minutes on the version with request tags before the
  last timing fixes. Its bounded tasks and the age-out proofs pass; the trigger FIFO proof
  was not run to its end on the final design. The proofs are therefore not in CI.
- The proofs run at an 11-bit counter, 8-entry ring and 4-entry trigger FIFO. Tail
  order, status accounting and FIFO fill are proved by induction; age-out safety (depth 20),
  "at most once and never outside the window" (depth 14) and the trigger FIFO's ordering
  (depths 11 and 18) are bounded. "Every hit in the window exactly once" needs 17 steps and
  is checked to depth 16 only, so it rests on the simulation checker. Calibration and the
  streaming framer have no proof.
- A pulse or gap shorter than one period that ends in the last bin is decoded without its
  ending edge, and the tracked level is repaired with an edge at position 0 of the
  channel's next snapshot (counted in `DECODE_REPAIRS`); that hit's time can be several
  ticks off (doc/interface.rst, Tap-latch macro protocol).
- The events of a lost run read with a double-bit error wait for the next readable request
  before they leave.
- An upset of two copies of a matching engine's triplicated read position at once makes it
  skip a request unflagged, because both sides count requests alike.
- Each channel's dead-time reference is not triplicated; an upset can misjudge pulses for
  up to 128 ticks.
- Ring ECC errors are counted per read, so an entry read by two overlapping windows counts
  twice. There is no scrubbing of the rings.
- After a latency increase, only the oldest request an engine has not taken holds age-out,
  so a request queued behind it can lose hits for a short time; it is flagged incomplete.
- A fifth calibration configuration change within about 1,100 ticks replaces the newest
  waiting one. A table write-back can wait indefinitely under continuous calibrated paired
  lookups. The calibration window's transfer state is not triplicated.
- A lost short frame that joins a run loses its `short_frame` flag, and frames are not
  checked for `resync_error` in the top-level tests.
- The top-level reference model assumes that no hit is lost in the derandomizer during a
  histogram run, so calibration scenarios keep their rates below the histogram's edge rate.
