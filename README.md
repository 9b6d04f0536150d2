# Rabat-TDC

Rabat-TDC is the digital core of a 128-channel time-to-digital converter for a
ring-imaging Cherenkov photon detector. It decodes the thermometer snapshots of one
tap-latch macro per channel into hits with 50 ps bins and time-over-threshold, corrects
them with per-channel code-density calibration and for time walk from their
time-over-threshold, holds them in eight level-1 rings of 2,048
hits, and sends the hits of every trigger window, or in streaming mode of every time frame,
as an event on a 64-bit AXI4-Stream, as one word per hit or packed into records without loss.
Control is APB4. The target is ASAP7 at 622.08 MHz
(capture and time base) and 311.04 MHz (everything else).

```
 tap-latch macros (128)                                      timing receiver
        |                                                          |
  +-----v-------------------------- x8 groups ---+         +------v--------+
  | capture, 16 slices (622 MHz)                 |         | trigger unit  |
  |   -> edge pairing -> derandomizer (merge)    |         |  FIFO, runs,  |
  |   -> calibration (histograms, tables)        |<- req --|  expiry sweep |
  |   -> walk correction (ToT tables)            |         |               |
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
- Per-group time-walk correction: 32 piecewise-linear segments of ToT per channel
  (`WALK_SHIFT` 4 to 14), a correction of 0 to 4,095 fine units subtracted from every PAIRED
  hit of an enabled channel and marked in bit 50 of its hit word, never back past a
  begin-of-spill, two table banks with SECDED loaded over an APB window and swapped at
  begin-of-spill exactly by key, writes refused while a swap waits for the group's stream,
  write-back of corrected entries, and a hit with a double-bit table error dropped, counted
  and replaced by a loss mark. Matching and frames select on the corrected time.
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
- Packed hit format, chosen per request by `PACK` and `PACK_TOT_BITS` (8 to 18): each hit
  becomes a record of 19 to 51 bits (channel, kind, time in 9 + b bits for a window of up to
  2^b ticks, walk mark and a short or full ToT for PAIRED hits), packed without gaps into words
  of 60 payload bits after the group merge and before the CRC, one hit per cycle. Header word
  1 names the packing of every event, so an event pending across a begin-of-spill keeps its
  own settings, and every field of the hit word is rebuilt exactly from the record. The
  packer's fill and settings are triplicated.
- Readout FIFO with SECDED, AXI4-Stream master, busy with hysteresis.
- APB4 registers with shadow and active configuration, sticky errors, 27 counters,
  per-channel hit-rate and loss monitors, level interrupt.
- Triplicated configuration, state machines, pointers, time counters, channel state and
  dead-time references and the age-out export, SECDED on every RAM and on the fragment
  FIFOs, separate resets per clock domain with blocked crossings, reset recovery and removal
  timed in layout.

## Build and test

The flow needs Verilator, slang, SymbiYosys with Yosys, GNU make, Python 3 and the
simulator, synthesis, layout and equivalence tools listed in tools/README.rst, which also
says which tool runs each step. `.ci/run` installs make, Python 3, Perl, g++ and the core
utilities from Debian if they are missing, and fails at once if another tool is missing. It
then runs lint, elab, test, the mutants, the proofs and coverage side by side. The stages
share one job slot per core (`dv/slot.sh`), so together they never run more simulations,
model builds or proofs than the machine has cores, and coverage starts first because its
top-level model takes the longest to build. Each process of a proof is limited to 2,400 s of
processor time (`FORMAL_CPU_LIMIT`) rather than wall time, so a loaded machine slows a proof
without failing it. A test has a wall-clock limit of 3,600 s in the simulator and 7,200 s
under coverage, and the testbench's cycle watchdog still stops a hang. A simulator log keeps
its first 4 MB and its last 400 lines, because a failing mutant can print an error on every
cycle until the watchdog, and the verdict is the simulator's exit status. A mutant's
compiled models and a coverage model's objects and precompiled headers are removed once
used. Each stage writes its output to `build/ci/STAGE.log`, its lines also reach the console
prefixed with the stage's name, and the run ends with one line per stage and fails when any
stage failed. Each simulation runs on one thread (`SIM_THREADS` sets more), because the
stages keep every core busy and extra threads cost more processor time than they save.

CI runs a form of the suite that fits its time. `make test` leaves out the tests that
`dv/lists/regress.txt` marks with `-` and runs the eleven others listed there with a shorter
stimulus, and `make regress` runs every test at full length (see Regression). Every feature,
corner case and design-review finding of doc/testplan.rst keeps at least one test in
`make test`, and so does every target, `top_target_rated` (2,000 events) and
`top_calib_target` (2^16 edges per channel) at full length. Coverage runs its own list,
`dv/coverage/tests.txt`, one test and its reason per line, chosen so that every RTL file
reaches 90% of lines and branches and every cover point is hit. Under coverage the
testbench's own files carry no line or branch points (`dv/coverage/testbench.vlt`), the
models are built without optimization, and the tests run longest first in the order of
`dv/coverage/durations.txt`. Each row of the mutant table names the one test that kills it,
and a mutant run builds and runs that test alone.

CI must finish within 120 minutes on a machine of as few as two cores, with 20% to spare,
and aims at half an hour on eight. Both figures are measured on a clean clone with an empty
HOME (`env -i PATH="$PATH" HOME= /usr/bin/time -f '%e %U %S' .ci/run`, with
`taskset -c 0,1` in front for two cores). On 8 cores, on the current RTL and testbench, the
run took 1,606 s (27 minutes) with 7,798 s of processor time, the stages running side by
side, and each stage passed: lint 36 s, elab 9 s, test 849 s, mutants 759 s, proofs 513 s
and coverage 1,605 s. Coverage is the longest path, with 118 s to verilate and 1,089 s to
compile its top-level model and 391 s for its longest run (`top_reset_core_ring_start`). The coverage build leaves out the packed-format
scenarios, which its list does not run. On two cores, on the same RTL and testbench, the run
took 3,905 s (65 minutes) with 7,637 s of processor time, inside the 96 minutes that the
limit leaves with its 20% to spare, and each stage passed: lint 1,516 s, elab 271 s, test
3,637 s, mutants 3,794 s, proofs 1,091 s and coverage 3,904 s.

| command | what it does |
|---|---|
| `make test` | the CI form of the suite in the simulator, from a random initial state, assertions on; ends with `N passed, N failed` |
| `make regress` | every unit and top-level test at full length, outside CI; run before every release and at the end of each feature |
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/rbt_top.f`), waivers in `rtl/lint.vlt`, and a check that the RTL keeps Verible's default format |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each against its one test (`MUTANT_JOBS` rows at once) |
| `make coverage` | RTL line and branch coverage in Verilator of the tests in `dv/coverage/tests.txt`, against 90% per file, with the RTL cover points |
| `make formal` | SymbiYosys proofs of age-out, matching, the trigger FIFO, the streaming framer, the calibration bank swap and the packer at small sizes, tasks in parallel |
| `make synth` | synthesis of the whole design at both clocks on the ASAP7 slow corner, in its floorplan and with each group built as one block, with checks that both clocks are met in the tool's own timing and in its estimate of a layout, and that no triplicated copy was merged |
| `make pnr` | synthesis and layout of every unit, and of the whole group as one block, under the stock OpenROAD flow at both corners, with the sign-off table (see Layout) |
| `make equiv UNIT=module NETLIST=file` | proves a unit's routed or synthesized netlist equal to its RTL, with the RAM macros compared at their pins |
| `make netlist-test` | runs `top_target_rated` at 100 events with group 0 and every shared unit as synthesized netlists from X, and asserts that the control outputs are known from reset on |
| `make gate-check` | counts the triplicated copies in the routed netlists of `build/pnr`, and forces an upset into each copy of every triplicated register of the unit netlists and of the FIFO (the group's netlist is counted only, see Layout) |

`make test TESTS=regex` and `make regress TESTS=regex` run a subset. Tests are listed in `dv/lists/`, known issues in
`dv/known_issues.list`, and doc/testplan.rst maps every feature, corner case and
design-review finding to its tests, proofs and cover points. One group synthesizes alone
with `SDC=syn/rbt_group.sdc make synth TOP=rbt_group`. `make synth`, `make pnr`,
`make equiv`, `make netlist-test` and `make gate-check` run outside CI.

## Regression

`make regress` runs all 343 tests of `dv/lists/` at full length, outside CI, and
`make test` runs 263 of them. It is run and must pass, apart from the listed known issues,
before every release and at the end of each feature. Four of its tests are listed known
issues: `top_calib_target`, `regs_clear_strict`, `top_review_calib_ecc` and
`top_stream_spill_run_dense`. Its last full run, on the current RTL and testbench, passed
339 of the 343 tests and failed the four listed known issues, in 2,058 s (34 minutes) on 3
jobs with 8,040 s of processor time, beside layouts and a CI run. The tests that left CI, or run
shorter there, are below with their seconds on 4 jobs from earlier `make regress` runs, as a
guide to their length, and `dv/lists/regress.txt` gives the reason for each one.

| tests (seconds) | why they left CI |
|---|---|
| `top_rollover` (66), `top_target_rated_longest` (241), `top_stream_rated` (113), `top_stream_tiling_short` (74) | run shorter in `make test`: one rollover instead of three and two, 100 events instead of 2,000 at the longest latency, 300 frames instead of 2,041, with every check of the long form; the long forms give the longest-latency and streaming figures under Results |
| `top_corner_l16_w1_leading` (45), `top_corner_l16_w1_paired` (42), `top_corner_l16_w1_mix` (53), `top_corner_l16_w1991_leading` (64), `top_corner_l16_w1991_trailing` (71), `top_corner_l16_w1991_paired` (71), `top_corner_l15926_w1_leading` (83), `top_corner_l15926_w1_trailing` (82), `top_corner_l15926_w1_mix` (72), `top_corner_l15926_w1991_trailing` (88), `top_corner_l15926_w1991_paired` (91), `top_corner_l15926_w1991_mix` (88), `top_corner_short` (42), `top_corner_short_wide` (49), `top_corner_long` (43), `top_corner_long_wide` (42) | further edge modes and dead times at corners that `make test` runs in four runs, which take each latency and window corner, each edge mode, dead time 2 and 63 and the hit limit |
| `top_calib_resets` (130), `top_calib_code_density` (229), `top_calib_rated` (278), `top_calib_dr1` (174), `top_calib_swap_twice` (80), `top_calib_swap_twice_3` (107) | top-level forms of calibration behaviour that `make test` checks in the `calib_*` unit tests, `top_calib_window`, `top_calib_fold_long`, `top_calib_resolution` and `top_calib_target`; the code-density and rated-calibration figures come from them |
| `top_capture_last_bin` (59), `top_frag_error` (113), `top_lost_run_error` (78), `top_number_jumps` (69), `top_ecc_single` (33), `top_status_error` (44), `top_upset_coarse` (43), `top_upset_tmr_window` (47), `top_upset_tmr_window_regs` (41), `top_upset_tmr_reference` (38), `top_upset_tmr_apply` (43), `top_upset_tmr_trigger` (37), `top_upset_tmr_gate` (41), `top_upset_tmr_status_regs` (39), `top_upset_tmr_export` (42) | top-level error and upset runs whose rows keep unit tests and `top_upset_tmr` (upsets drawn from every triplicated register) and `top_ecc_double_ring` in `make test` |
| `top_random_short_2` (56), `top_random_long_1` (63), `top_random_long_2` (65) | further seeds and the long constrained-random runs; `make test` keeps `top_random_short_1` and `top_random_quiet_channel` |
| `top_regs_rw` (21), `top_regs_rw_s2` (27), `top_regs_spill_apply` (33), `top_regs_irq` (79), `top_regs_chan_hits` (30), `top_regs_chan_losses` (46) | register behaviour that `make test` checks in `regs`, `regs_s2`, `regs_x`, `top_regs_counters`, `top_regs_meet_*` and `top_bos_config` |
| `top_reset_fast_edges_stream` (31), `top_reset_fast_first_hits` (29), `top_reset_fast_cr4_expiry` (29), `top_reset_capture_loss_2` (46) | further reset cases; `make test` keeps `top_reset_core`, `top_reset_fast`, `top_regs_reset_core`, `top_regs_reset_fast`, `top_reset_fast_edges`, `top_reset_fast_cr4`, `top_reset_capture_loss` and the reset unit tests |
| `top_review_ageout` (43), `top_review_lost_run_tail` (22), `top_review_stream_flags` (48), `top_review_calib_folds` (38), `top_review_calib_negative_tot` (35), `top_review_calib_stale` (27), `top_review_calib_ecc` (54), `top_review_calib_ecc_rated` (86), `top_review_trigger_apb_wait` (30) | top-level forms of review findings whose unit tests or proofs stay in `make test` and `make formal` (doc/design_review.rst) |
| `top_stream_tiling_short_long_frames` (66), `top_stream_tiling_long` (77), `top_stream_tiling_long_long_frames` (75), `top_stream_rated_backpressure` (118), `top_stream_mode_change` (50), `top_stream_mode_change_idle` (61), `top_stream_reset_core` (35), `top_stream_reset_fast` (39), `top_stream_overflow` (61), `top_stream_overflow_short` (61), `top_stream_spill_run` (43), `top_stream_spill_run_dense` (46) | further frame lengths, latencies, backpressure, mode changes, resets and overflows in streaming mode; `make test` keeps `top_stream_rated`, `top_stream_tiling_short`, the trigger unit and time base unit tests and `framer_props` |
| `top_walk_rated` (721), `top_walk_spread` (160), `top_walk_dr11` (78), `top_walk_dr14` (90) | run shorter in `make test`: 100 events instead of 2,000, 4,000 pulses a spill instead of 10,000, one broken table entry instead of three, 6 µs of frames after each begin-of-spill instead of 15 µs, with every check of the long form; the long forms give the walk figures under Results |
| `top_walk_edges_l16_w1991` (120), `top_walk_edges_l15926_w1` (129) | further corners of the walk edge cases; `make test` runs latency 16 with window 1 and latency 15,926 with window 1,991, which take each corner value |
| `top_pack_rated` (341), `top_pack_backpressure` (127), `top_pack_stream` (84) | run shorter in `make test`: 100 events instead of 2,000, 300 events instead of 2,000 and 300 frames instead of 2,000, with every check of the long form; the long forms give the packed figures under Results |
| `top_pack_windows_w62` (39), `top_pack_dr13_stream` (35) | the 62-tick window with every hit kind and the packing changes across mode changes; `make test` packs 62-tick windows in `top_pack_rated`, runs windows of 1 and 1,991 ticks and keeps `top_pack_dr13` |
| `top_smoke_s2` (46), `top_lost_run_close` (40), `top_long_stall` (50), `top_dr3_short_pulses` (32), `top_timing_errors` (34) | a second seed and triggered cases whose rows keep `top_smoke`, `top_trigger_overflow`, `top_busy_hysteresis`, `capture_group` and `time_base` in `make test` |

## Results

| figure | target | measured | make target |
|---|---|---|---|
| hits lost or duplicated at 2 MHz per channel, 1 MHz triggers, 100 ns window, 12.8 µs latency, over 2,000 events | none | 0 lost, 0 duplicated | `make test` (`top_target_rated`) |
| window close to first event word at that load, worst and mean | 1 µs | 443.7 ns worst, 85.0 ns mean | `make test` (`top_target_rated`) |
| the same load at the longest latency, 25.6 µs (15,926 ticks), over 2,000 events: hits lost or duplicated, window close to first event word worst and mean | none, 1 µs | 0 lost, 0 duplicated, 327.9 ns worst, 83.6 ns mean | `make regress` (`top_target_rated_longest`) |
| peak level-1 ring fill at that load | 2,048 hits per ring | 893 hits (lowest group peak 868) | `make regress` (`top_target_rated_longest`) |
| all eight rings filled together, 4.8 MHz per channel, longest latency, 60 events: hits lost or duplicated, peak fill per ring | none lost | 0 lost, 0 duplicated, `QUEUE_LOSSES` and `RING_LOSSES` 0, peaks 1,861 to 1,971 of 2,048 | `make test` (`top_rings_full`) |
| all eight rings overrun together (9 MHz per channel for 7 µs at the longest latency) | every loss counted and flagged | 762 hits lost, 762 in `RING_LOSSES` and in `CHAN_LOSSES`, each under its group's loss bit, windows after the overrun exact | `make test` (`top_rings_overfill`) |
| every corner of latency (16 and 15,926 ticks) and window (1 and 1,991 ticks) in each edge mode, dead time 2 and 63 ticks: hangs and unflagged losses | none | none in 16 of 16 runs | `make regress` (`top_corner_l*`; `make test` runs 4 of them, which take each corner value and each edge mode) |
| streaming, all 128 channels at 2 MHz, 128-tick frames, over 2,041 frames | no loss | 0 lost, 0 duplicated, 0.847 words per core cycle, no busy | `make regress` (`top_stream_rated`; `make test` runs 300 frames) |
| frame end to first frame word at that load, worst | | 305.4 ns | `make regress` (`top_stream_rated`) |
| hits lost or duplicated at that load with walk correction on in every channel and tables loaded from the pulse model's curve, over 2,000 events; window close to first event word, worst and mean | none, 1 µs | 0 lost, 0 duplicated, 49,935 hits corrected and marked; 331.1 ns worst, 85.0 ns mean | `make regress` (`top_walk_rated`; `make test` runs 100 events) |
| spread of leading-edge time minus true pulse time over the pulse model's amplitude spectrum, `WALK_SHIFT` 9, about 10,800 pulses a spill: RMS and width of the central 99%, walk correction off and on | none, reported | off: 344.7 ps RMS, 1,841.3 ps; on: 22.8 ps RMS, 113.9 ps (the model's curve alone, without the TDC's bins: 337.9 and 1,761.5 ps off, 2.5 and 11.6 ps on) | `make regress` (`top_walk_spread`; `make test` measures 4,000 pulses a spill, 337.8 and 22.8 ps RMS) |
| hits lost or duplicated at that load with every event packed, `PACK_TOT_BITS` 12, over 2,000 events; words per event as sent and as the same events take unpacked; window close to first event word, worst and mean | none, reported, 1 µs | 0 lost, 0 duplicated; 20.76 words per event packed and 27.72 unpacked (0.749), 42% of the PAIRED records with the full ToT; 369.7 ns worst, 83.5 ns mean | `make regress` (`top_pack_rated`; `make test` runs 100 events) |
| streaming packed at 2 MHz per channel on all 128 channels, 128-tick frames, a begin-of-spill every 3 to 7 µs, over 2,016 frames (68 short): hits lost or duplicated, words per frame as sent and unpacked | no loss, reported | 0 lost, 0 duplicated; 39.62 words per frame packed and 53.47 unpacked (0.741), 0.628 words per core cycle; frame end to first word 434.0 ns worst | `make regress` (`top_pack_stream`; `make test` runs 300 frames) |
| residual INL after calibration with 2^16 edges per channel, bin widths off by up to 32%, 16 channels | under 0.1 bin | 0.1613 bin worst, 0.106 bin median, 9 of 16 over; rounding to 1/16 bin at most 0.031 bin | `make test` (`top_calib_target`) |
| code-density DNL and INL, uncalibrated, N = 14, 8 channels | | largest DNL 0.30 to 0.41 LSB, largest INL 0.47 to 1.22 LSB per channel | `make regress` (`top_calib_code_density`) |
| RMS of ToT over the interval fraction, ideal bins | pi/8 = 0.393 LSB | 0.396 LSB (0.396 LSB exact for the simulated bins) | `make test` (`top_calib_resolution`) |
| RMS of ToT at each interval fraction f from 0.05 to 0.95, ideal bins | LSB·sqrt(f(1-f)), 0.218 to 0.497 LSB | 0.212 to 0.497 LSB, each within its tolerance (10% to 22%) of the exact figure for the simulated bins | `make test` (`top_calib_resolution`) |
| RMS of a single hit, ideal bins | 1/sqrt(12) = 0.289 LSB | 0.288 LSB | `make test` (`top_calib_resolution`) |
| RMS of ToT and of a single hit, 32% bin errors, uncalibrated and calibrated, against the figure that the bin widths give | | 0.548 and 0.411 LSB uncalibrated (0.545 and 0.405 expected), 0.440 and 0.319 LSB calibrated (0.433 and 0.311 expected) | `make regress` (`top_calib_code_density`) |
| hits lost or duplicated while calibrating at rated load, swap in mid-run | none | 0 lost, 0 duplicated, every hit keyed before the swap uncalibrated | `make regress` (`top_calib_rated`) |
| two begin-of-spill messages 1 and 3 core cycles apart with every channel of group 0 done | one swap, hits from the first message on calibrated with the new tables | `CALIB_SWAPS` up by 1, every hit with the table the reference model expects | `make regress` (`top_calib_swap_twice`, `top_calib_swap_twice_3`) |
| five configuration copies behind a 1,500-tick open leading edge | one fold, counted and flagged | `CALIB_FOLDS` up by 1, `calib_fold` set, every hit with its copy's setting | `make test` (`top_calib_fold_long`) |
| worst setup slack of one group with calibration, clk_core and clk_fast | >= 0 | clk_fast +88.4 ps, clk_core +326.9 ps; the tool's estimate of a layout meets the clock with 102 ps to spare | `SDC=syn/rbt_group.sdc make synth TOP=rbt_group` |
| worst setup slack of the whole design, clk_fast at 1,607.5 ps and clk_core at 3,215 ps | >= 0 | clk_fast +256.6 ps, clk_core +150.7 ps; the tool's estimate of a layout, which times every path of both clocks again with its wires, meets them with 7 ps to spare | `make synth` |
| size of the whole design | | 2,239,606 cells, 395,901 of them registers, 397,942 µm²; 110,301 triplicated register bits, none merged | `make synth` |
| layout of every unit at WC and BC: unrouted nets, router DRC violations, negative setup, hold, recovery or removal slack | none | none in 14 of 14 units; worst setup +65.0 ps (`rbt_trigger_unit`, WC), hold +6.1 ps (`rbt_capture_group`, BC), recovery +616.5 ps (`rbt_capture_group`, WC), removal +21.0 ps (`rbt_throttle`, WC) | `make pnr` |
| routed unit netlists proved equal to their RTL | every unit | 14 of 14 routed netlists of the layout table | `make equiv` |
| triplicated copies kept in the routed unit netlists | all | 30,669 of 30,669 in 14 units | `make gate-check` |
| layout of the whole group as one block at WC and BC: unrouted nets, router DRC violations, negative setup, hold, recovery or removal slack | none | none; 286,158 cells, setup +69.9 ps (WC), hold +6.8 ps (BC), recovery +443.9 ps (WC), removal +94.2 ps (BC) | `make pnr` |
| routed group netlist proved equal to its RTL | yes | equal, in 189 s; x of array reads past the end taken as don't care (tools/README.rst) | `make equiv UNIT=rbt_group NETLIST=...` |
| triplicated copies kept in the routed group netlist | all | 11,376 of 11,376 | `make gate-check` |
| upsets forced into single copies of routed unit netlists, corrected and flagged | all | 1,701 upsets over the 13 routed units that hold triplicated registers, every one corrected; 1,698 flagged, 3 configuration upsets of `rbt_regs` not seen by the harness's counter probe (see Known issues); 33 of 33 in the FIFO and a lone register | `make gate-check` |
| netlist test, `top_target_rated` at 100 events, group 0 and the shared units as netlists from X | pass, control outputs known from reset | passed, 0 lost, 0 duplicated, worst latency 218.6 ns, mean 90.1 ns; control outputs known at 46,983 of 46,983 core edges | `make netlist-test` |
| deliberate test bugs killed by their tests | every row, at most two waived | 72 of 77 killed, 3 proved equivalent by a SymbiYosys miter (M67, M69, M75, `dv/mutants/equivalent.tsv`), 2 waived (M45, M47, reasons in `dv/mutants/waived.tsv`) | `make mutants` |
| RTL line and branch coverage of the coverage list (`dv/coverage/tests.txt`) in Verilator | 90% of each file, every cover point | 99.3% of line points (706 of 711, Verilator's line points folded per source location) and 99.0% of branches (1,095 of 1,106) in the last CI run, every file at 90% or more (lowest `rbt_walk_table.sv` with 91.7% of lines, `rbt_capture_group.sv` and `rbt_monitor.sv` with 92.9% of branches), 105 of 106 cover points, `CountCarried` missed (Known issues) | `make coverage` |
| proof tasks decided at their depths | every task | 26 of 26 passed: 7 by induction (the packer's and the ring's start among them), 13 bounded at the depths under Known issues, 6 covers; 513 s of wall time in the last CI run, beside the other stages | `make formal` |

The first-word worst cases are single samples at one seed (Known issues).

`top_walk_spread` (`make regress`) measures walk correction through the design against the
pulse model's true times. The model draws pulse amplitudes from a Landau-like spectrum (most
probable 4, cut to 1.5 to 40 times the threshold) with a 4 ns linear rise and a 6 ns
exponential fall, so the leading edge walks from 2.67 ns to 0.10 ns and ToT grows from 3.8 ns
to 26 ns, and the test builds the tables from that curve. What is left after correction is
mostly the TDC's own bins, uncalibrated in that test.

Synthesis slack figures are the synthesis tool's own timing with ideal clocks on the
slow-corner (SS, RVT) libraries. Hold is timed only in layout.

`make synth` places its estimate of the layout in the floorplan that
`syn/rbt_top_floorplan.py` writes: a die of three by three tiles of 400 µm, the size of a
group's own layout, with the shared units in the middle tile of the bottom row and the eight
groups in the others. The register block, readout and throttle take the half of that tile
next to the chip's digital ports, which lie along the bottom edge, and the time base, trigger
unit, event builder and reset control take the half next to the groups. Each group is built
once as one block with its own ports, as it is laid out, and synthesis builds such a block
without the floorplan. The estimate then times every path of the whole design, through the
group blocks' ports, with its own wires, but the wires between a group and the shared units
do not follow the distance between their tiles (Known issues). The constraints of
`syn/rbt_top.sdc` also hold every net to a transition of 200 ps, below the cells' limit of
320 ps, so that synthesis buffers the wide nets itself instead of leaving them to layout.
`make synth` fails when a constraint is refused, when a clock captures no endpoint, when
either clock is missed in the tool's own timing or in its estimate, when a figure is missing
from its log or is not a number, or when a triplicated copy was merged. tools/README.rst
names the commands.

## Layout

`make pnr` synthesizes and lays out each unit of the design on ASAP7 under the stock
OpenROAD flow, from one configuration (`syn/pnr/config.mk`) and one constraint file
(`syn/pnr/rbt_pnr.sdc`). The whole design is about 2.2 million cells (`make synth`), far past 40,000, so
it is laid out unit by unit. Every unit that `rbt_group` and `rbt_top` instantiate is laid
out at full size, and none is reduced. `rbt_group_inputs` holds every register of a group
outside its other units (the boundary copies of the shared units' signals, the capture mask,
the flush and the core-taking flag), so `rbt_group` keeps only instances, wiring and
combinational glue (the capture masks, the group's status and the error flags), and
`rbt_top` holds only instances and wiring. `make pnr` also lays out `rbt_group` whole, as
one block, so the group's glue is placed, routed and timed there: the capture-mask gating of
the lanes between capture and derandomizer, `calib_state_o`, the OR of the triplication
error flags and `walk_swap_requested_o`, together with every path that runs from one unit
through the glue into the next. The wires between the laid-out blocks at the top are not
laid out, because the design is laid out block by block. `make synth` times them only with
its estimate of the layout of the whole design, whose wires between a group and the shared
units do not follow the distance between their tiles (see Results and Known issues). RAMs are the platform's fakeram macros, placed
with a 2 µm halo. Each unit is timed at the slow (WC) and fast (BC) corners, with clk_fast at
1,607.5 ps and clk_core at 3,215 ps. The clock uncertainty is 40 ps for setup and 10 ps for
hold. Every port except the clocks has a maximum delay of 30% and a minimum of 2% of its
clock's period. Reset ports are included, because each unit's resets come from the
synchronizer flip-flops of `rbt_reset_ctrl` on the clock of the domain they reset, and the
timer checks recovery and removal at every asynchronous set and reset pin. The two chip
reset pins of `rbt_reset_ctrl` are the one exception and are false paths: they are
asynchronous to both clocks, each pin's release is caught by its own synchronizer, and a
flip-flop that both pins clear together has its reset value at D when it is released.

After the final stage the router writes the unit's figures to `6_unit.rpt`, the constraints
that the timer holds to `6_unit.sdc` (read back by `write_sdc`) and the timer's own findings
of `check_setup` to `6_unit_checks.rpt`, in `build/pnr/<unit>/reports/asap7/<unit>/base/`.
`syn/pnr/report_units.py` compares them with its own copy of the figures above, so a change
to the constraint file cannot loosen the check. A check of the routed metal writes its count of
opens and dead ends, with the route faults that the router left out of its violation count,
to `6_wiring.rpt` in the same folder. A unit passes when all of these hold:

- Setup, hold, recovery and removal slack are zero or more at both corners, and each corner
  has a setup and a hold path.
- Every set and reset pin that is not tied off has a recovery check, except those behind the
  chip reset pins of `rbt_reset_ctrl`, and recovery and removal checks are on.
- A clock reaches every register clock pin, and `check_setup` finds no clock pin without a
  clock and no unconstrained endpoint.
- The only clocks are clk_fast and clk_core, each with its period, the default waveform and
  the setup and hold uncertainty given above. The clock on `clk_fast_i` is clk_fast and the
  clock on `clk_core_i` is clk_core.
- Each clock on a port is propagated through its clock tree.
- Every port except the clock pins has a minimum and a maximum delay, for both edges, against
  its own clock, which the check takes from its own list of the clk_fast ports of each unit
  (the others belong to the unit's one clock, or to clk_core where it has both). The maximum
  is 30% of that clock's period and the minimum 2% (on an output it is written as -2%, the
  neighbour's hold time).
- The only timing exception is a false path from the chip reset pins of `rbt_reset_ctrl`, and
  the constraints hold no command that the check does not know.
- Every net is routed, the router reports no DRC violation and left none out of its count,
  and the metal has no open or dead end.
- The routed netlist keeps every flip-flop of the three copies of each triplicated register,
  the three copies are equal in number and match the synthesized netlist, and the count read
  from the routed netlist matches the timer's count of the same flip-flops.

A unit also fails when one of these reports or netlists is missing, ends early (the report
ends with an `end` line and each netlist with `endmodule`), belongs to another unit, or holds
a figure that cannot be parsed, is not a finite number, or that the router could not read. `make pnr` prints one row
per unit, followed by a line that names each cause where the unit fails, and fails if any
unit fails. The setup and hold columns are the worst over every path group, recovery and
removal included, and the recovery and removal columns show the asynchronous paths alone.
The clocked registers column counts the register clock pins that a clock reaches, and the
ports with delays column the data ports with all four delays. `PNR_UNITS` chooses a subset,
`PNR_JOBS` (2) the layouts run at once and `NUM_CORES` (3) the cores of each. The results of each unit are in
`build/pnr/<unit>/results/asap7/<unit>/base/`.

The table comes from one plain `make pnr` over all 15 blocks (the 14 units and the whole
group) on a clean clone of the current RTL, constraints and checks, with slack in ps. It took
12 minutes on 8 cores, and the whole group 254 s of that in its layout stages. Every routed
netlist of the table was proved equal to the current RTL with
`make equiv UNIT=... NETLIST=...`. `core_taking_o` of `rbt_group_inputs` is
timed against clk_fast (`syn/pnr/rbt_pnr.sdc`), because capture takes it at the fast edge in
the middle of the core cycle, and `core_in_reset_i` of `rbt_time_base` is timed against
clk_fast, because the reset control sends it and the time base takes it on that clock. The trigger FIFO's 190-bit word takes five 32 × 46 macros
(design-review finding PR-2). The group's routed netlist holds the copies of its seven units again, so
`make gate-check` counts them there but forces no upset into it. The group adds no
triplicated register of its own, and each of its triplicated registers is upset in the
routed netlist of its unit, where a run on the 286,158-cell group would repeat the same
upsets. Counting the group adds its synthesis for the expected copy list to the gate check.
`COUNT_ONLY_UNITS` names the netlists that are counted only (`rbt_group` unless given). The
gate check figures under Results come from one `make gate-check` over these 15 layouts.

| unit | cells | area µm² | setup WC | hold WC | recovery WC | removal WC | setup BC | hold BC | recovery BC | removal BC | clocked registers | ports with delays | reset pins timed | DRC | unrouted | copies kept | equivalent |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `rbt_reset_ctrl` | 80 | 13.7 | 315.0 | 53.7 | - | - | 468.5 | 12.0 | - | - | 26/26 | 7/7 | 0/26 | 0 | 0 | 0/0 | yes |
| `rbt_time_base` | 8,797 | 1,237.0 | 312.1 | 41.9 | 857.3 | 44.6 | 454.9 | 18.9 | 981.2 | 28.9 | 1392/1392 | 530/530 | 1392/1392 | 0 | 0 | 1008/1008 | yes |
| `rbt_group_inputs` | 9,377 | 1,320.7 | 794.0 | 33.1 | 1933.1 | 41.7 | 928.6 | 23.3 | 2086.6 | 29.9 | 1716/1716 | 1383/1383 | 1716/1716 | 0 | 0 | 1518/1518 | yes |
| `rbt_capture_group` | 80,354 | 11,312.2 | 285.4 | 30.6 | 616.5 | 139.9 | 734.8 | 6.1 | 871.4 | 62.3 | 16517/16517 | 1685/1685 | 3973/3973 | 0 | 0 | 1890/1890 | yes |
| `rbt_derandomizer` | 85,939 | 10,684.5 | 1012.3 | 57.0 | 1644.6 | 72.3 | 1664.7 | 23.6 | 1955.4 | 47.7 | 9885/9885 | 1163/1163 | 3587/3587 | 0 | 0 | 705/705 | yes |
| `rbt_calib` | 58,705 | 8,975.1 | 626.4 | 38.2 | 1623.3 | 129.6 | 1051.6 | 9.5 | 1946.0 | 76.0 | 6332/6332 | 453/453 | 5932/5932 | 0 | 0 | 5472/5472 | yes |
| `rbt_walk` | 12,383 | 3,185.0 | 935.0 | 29.6 | 1813.5 | 97.7 | 1106.2 | 18.5 | 2023.5 | 67.6 | 2129/2129 | 352/352 | 1225/1225 | 0 | 0 | 549/549 | yes |
| `rbt_l1_buffer` | 16,715 | 9,416.7 | 556.9 | 51.9 | 1823.6 | 181.3 | 905.8 | 16.5 | 2045.6 | 98.4 | 2065/2065 | 377/377 | 985/985 | 0 | 0 | 420/420 | yes |
| `rbt_match_engine` | 26,994 | 3,769.8 | 363.0 | 37.4 | 1396.5 | 75.6 | 813.3 | 9.8 | 1825.8 | 48.6 | 5852/5852 | 491/491 | 841/841 | 0 | 0 | 822/822 | yes |
| `rbt_trigger_unit` | 50,342 | 7,015.5 | 65.0 | 59.0 | 1299.3 | 109.8 | 687.4 | 15.0 | 1794.2 | 65.0 | 7287/7287 | 2246/2246 | 4963/4963 | 0 | 0 | 2829/2829 | yes |
| `rbt_event_builder` | 8,687 | 1,134.4 | 423.0 | 19.9 | 2017.7 | 31.7 | 856.4 | 9.3 | 2128.4 | 34.2 | 975/975 | 969/969 | 583/583 | 0 | 0 | 348/348 | yes |
| `rbt_readout` | 4,097 | 2,006.2 | 1363.4 | 75.6 | 2001.6 | 90.9 | 1787.4 | 27.8 | 2120.8 | 62.6 | 829/829 | 148/148 | 101/101 | 0 | 0 | 84/84 | yes |
| `rbt_throttle` | 467 | 49.3 | 1717.9 | 21.0 | 2188.7 | 21.0 | 1975.8 | 34.9 | 2201.1 | 38.8 | 11/11 | 199/199 | 11/11 | 0 | 0 | 9/9 | yes |
| `rbt_regs` | 224,841 | 30,747.9 | 227.0 | 66.8 | 661.2 | 282.0 | 729.4 | 22.9 | 1483.7 | 145.2 | 34222/34222 | 8293/8293 | 34222/34222 | 0 | 0 | 15015/15015 | yes |
| `rbt_group` (whole) | 286,158 | 48,617.8 | 69.9 | 28.1 | 443.9 | 208.9 | 295.7 | 6.8 | 794.9 | 94.2 | 44365/44365 | 1664/1664 | 18117/18117 | 0 | 0 | 11376/11376 | yes |

## Release

This is release 1.0. README and the `VERSION` register (0x00010000, `RBT_VERSION_VALUE` in
sw/rbt_regs.h) name it. Every feature of the specification is built and runs in a top-level
test against one reference model, and constrained-random runs (`top_random_*`) draw every
configuration register and channel field within the register map's ranges. On the current
RTL and testbench, `.ci/run` passed every stage in 1,606 s on 8 cores (Build and test), and
the last full `make regress` passed 339 of its 343 tests and failed only the four listed
known issues (Regression). `make synth` meets both clocks in the synthesis tool's own timing
and in its estimate of a layout of the whole design, and no triplicated copy is merged. `make pnr` passes
all 14 units, and the whole group as one block, at both corners with reset recovery and
removal timed, every routed netlist is proved equal to the current RTL, and the routed
netlists keep every triplicated copy and correct every upset forced into one. In the register
block the gate check's probe does not see 3 of them flagged. The netlist test passes from X
on the current RTL. No hang is known, and no hit is lost or
changed unflagged within the protection that doc/interface.rst (Errors, Upsets) states.

Release 1.0 contains every unit of the specification, in triggered and streaming mode, with
calibration, triplication and SECDED, the C register header, the testbench with its
reference model, the proofs of `make formal`, and the layout, equivalence proof, copy count
and upset check of every unit.

Time-walk correction, the packed hit format (Features, doc/interface.rst) and an APB
response from flops, with one wait state on a direct access (doc/interface.rst, APB access
timing), have been added since release 1.0, and the `VERSION` register still reads 1.0.

It does not contain the rest of the planned later work (a redundant output lane, a coincidence trigger primitive, buffer scrubbing), a layout of the
whole design, or a netlist test of the whole
design. The residual-INL target of 0.1 bin at 2^16 edges per channel is missed, for the
statistical reason under Known issues, and it was measured on 16 of the 128 channels. Some
ranges and review findings are tested below the top level only: histogram stops of 2^18 to
2^20 edges and the largest glitch width (unit tests), the calibration engine's write path,
and the lost-run count's wrap at 2^17 (CR-1, unit test `event_builder_wrap`). The age-out
rule is checked in full by the proofs and unit tests, and at the top level only as far as
Known issues says.

## Known issues

`dv/known_issues.list` holds the tests that fail and the coverage and proof gaps, a line and
a reason each. `coverage:` entries fail in Verilator alone, `formal:` entries are gaps a
proof leaves, `gate:` entries are units that `make gate-check` fails, and `model:` entries
are counters that the reference model checks from one side only. `top_calib_target` and
`regs_clear_strict` fail in `make test` and `make regress`, and `top_review_calib_ecc` and
`top_stream_spill_run_dense` run in `make regress` alone.

Failing tests and missed targets:

- The residual-INL target of 0.1 bin is missed with 2^16 edges per channel
  (`top_calib_target`): counting statistics alone put about half the channels over it
  (design-review finding DR-10), and the design's histograms and centers equal the
  reference model's.
- `top_review_calib_ecc` drives group 0 at 7.7 MHz per channel, 3.9 times the rated 2 MHz,
  while every active table word holds a one-bit error and 320 window reads go to those
  entries. For several microseconds the lookups and their write-backs then need more core
  cycles than there are, and 66 hits are lost at full derandomizer queues. Each loss is
  counted in `QUEUE_LOSSES` and flagged. The specification's derandomizer queue of 8 entries
  per channel (doc/interface.rst, Loss mask) does not absorb an overrun of this size. The
  same errors and window reads at the rated 2 MHz per channel
  (`top_review_calib_ecc_rated`) lose no hit, and every entry's error is counted and written
  back within 200 µs. Both tests run in `make regress`.
- `top_stream_spill_run_dense` runs group 0 at 8 MHz per channel, four times the rated
  2 MHz, in streaming mode with a begin-of-spill every second core cycle, and loses 1,058
  hits at the full ring, each counted in `RING_LOSSES`, where the specification keeps the
  ring under a quarter full. The trigger FIFO fills with lost frames, and each lost entry
  keeps the start of the last entry that reads hits, so the FIFO's age-out export stays at a
  frame that every engine has read until that start falls 15,942 ticks (`LATENCY_MAX` and
  the margin) behind now. At 4 MHz per channel (`top_stream_spill_run`) the same hold keeps
  about 1,640 hits and none is lost. Both tests run in `make regress`.
- `regs_clear_strict` fails because it holds `CHAN_LOSSES` to the rule that doc/interface.rst (Requests that
  meet) gives for the counters: a `CTRL.CLEAR_COUNTERS` taken at core edge n drops every
  increment that would have shown at edge n + 1 or n + 2. The register block does not drop
  them for `CHAN_LOSSES`, so a channel loss that it samples at edge n or n + 1 still counts
  after the clear. The specification states the drop for the counters and says only that
  the clear also clears `CHAN_LOSSES`, so it allows either behaviour. `regs`, `regs_s2` and
  `regs_x` accept either, provided the design keeps to one for the whole run. The test
  stays listed until the specification settles which rule `CHAN_LOSSES` follows.
- `make gate-check` fails on the register block: 3 of 792 configuration upsets are corrected
  but the harness's probe of `TMR_DISAGREE` does not see them flagged. The probe and the
  harness's random APB traffic were written for an APB response without wait states, and
  the register block answers with one.
- The capture unit tests do not reach the cover point `CountCarried` (more than one glitch
  count carried into a core cycle), so `make coverage` lists it as a known miss.

Limits and weaknesses, each stated in doc/interface.rst where it shows at the ports:

- Upsets are corrected where the state is triplicated or the storage carries SECDED
  (doc/interface.rst, Errors, Upsets). Two upsets of one triplicated register between two
  clock edges are not corrected; for a matching engine's read position this skips a request
  unflagged. Registers held in one copy can change data unflagged under an upset: pipeline
  and data registers, the trigger FIFO's head registers and the request fields it keeps
  outside its RAM, the timing decode's message registers, and the counter values of the
  register block and the rate monitor.
- After a fast-domain reset, capture queues each edge in its channel's 16-edge hand-off
  queue 9 fast cycles after the cycle whose `tap_valid_i` brought its snapshot, and the core
  first takes from the queue at the core edge that begins C = 25, or C = 26 when that one is
  no core edge (doc/interface.rst, Resets). A channel with many edges in that wait, such as
  pulses every 2 ticks from the first advanced cycle, loses the edges that its full queue
  refuses. Each run of such losses is flagged with a loss mark that reaches 32 ticks past the
  last edge delivered and is counted once in `QUEUE_LOSSES` and `CHAN_LOSSES`, so a run of
  several lost edges is undercounted. `capture_reset_wait` and `derand_capture_loss` test
  it, and `top_reset_capture_loss` and `top_reset_capture_loss_2` reach it at the ports,
  where it shows when snapshots arrive one cycle after their period. Their model calls a
  loss certain only where this rule makes it so. A loss span can be counted more than once,
  because hits lost at the derandomizer queue inside the span are counted there too.
- A channel pulsed every 2 ticks, the highest rate the shortest dead time allows and far
  above the rated 2 MHz, loses hits at its derandomizer queue with or without a fast reset,
  each flagged and counted. In `top_reset_capture_loss` (`make test`) 10 of 20, 6 of 14 and 24 of 32 such
  pulses are lost in mid-run, and after a reset 10 hits of the 32-pulse channel past its
  loss span.
- The count that fills the events of unreadable lost runs wraps at 2^17: three consecutive
  full runs of 65,535 triggers, each read with a double-bit error, leave 131,072 events fewer
  (doc/interface.rst, Lost triggers). The unit test `event_builder_wrap` reaches the wrap,
  and no top-level test does.
- A channel's derandomizer queue takes one write per core cycle, a hit or a loss mark. A hit
  that arrives while a loss mark waits for that write is lost even when the queue has room,
  and is counted as a queue loss (doc/interface.rst, Loss mask).
- A pulse or gap shorter than one period that ends in the last bin is decoded without its
  ending edge, and the tracked level is repaired at the channel's next snapshot (counted in
  `DECODE_REPAIRS`); that hit's time can be several ticks off.
- A lost run takes triggers of any event type, and every event of the run carries the type
  and packing settings of its first trigger. A stall keeps every event while at most four
  runs open behind the first one that waits for the FIFO. Each begin-of-spill, number jump,
  change of spill number and change of request flags opens one, and a trigger that must open
  a fifth is dropped and counted in `DROPPED_EVENTS`, with every later trigger that cannot
  join the open run until a waiting run has entered the FIFO (doc/interface.rst, Lost
  triggers). `trigger_unit_stall` and the `top_trigger_stall_*` tests reach the bound and
  pass it.
- A falling edge whose rising edge was lost in capture is taken in the mode in force at the
  loss, because the pair slice never saw the rising edge (doc/interface.rst, Resets).
- Ring ECC errors are counted per read, so an entry read by two overlapping windows counts
  twice. There is no scrubbing of the rings.
- A calibration configuration copy folds into the one before it when four wait in a group,
  and the wait grows behind an open leading edge, so copies far apart can fold; every fold is
  counted in `CALIB_FOLDS` and sets `calib_fold`.
- Packing is chosen per request and the packed stream has no word of its own per hit, so a
  reader must decode the whole event from its headers (doc/interface.rst, Packed hit format).
  At the rated load with `PACK_TOT_BITS` 12, 42% of the PAIRED records take the full 19-bit
  ToT (`make regress`, `top_pack_rated`), because the pulse model's ToT often exceeds the
  short field's 8 ticks; the words per event under Results are measured with that spectrum.
- The trigger FIFO holds its 190-bit entries in five 32 × 46 macros, one of them for the six
  packing bits (design-review finding PR-2).
- A lost run that spans an APPLY outside a spill keeps its first trigger's packing bits. The
  checker accepts, for a lost event, either its own trigger's bits or those of the run before
  it, because it cannot tell in general where a run closes, so only `top_review_more_lost_apply`
  checks the rule strictly. The model would pair a trigger dropped at a full run queue with an
  unreadable request right after it, and no test builds that case.
- The packer's proof (`rbt_packer_fv`) assumes that the event builder drives it as it does
  (settings loaded while idle, hits only with ready and before the flush, times inside the
  window), starts from reset, and merges the three copies of its triplicated state, so upsets
  and a core reset in mid-event are covered by `event_builder_pack` and `top_pack_reset_core`
  only.
- A hit corrected for walk leaves its group in raw-key order, which can differ from the order
  of corrected times by less than 8 ticks (doc/interface.rst, Time-walk correction).
- The reference model checks each counter exactly, within a bound that doc/interface.rst
  states, or from one side only, as doc/testplan.rst (Counter checks) lists. The trigger and
  event loss counters are checked from below, `QUEUE_LOSSES` and `RING_LOSSES` from above,
  and ECC counts of calibration tables, rings and FIFOs are not followed. After a swapping
  begin-of-spill it leaves the pending bit of `WALK_STATUS` unchecked until calibration's
  longest copy wait has passed, and a begin-of-spill that meets a swap that may still be
  pending leaves that group's hits and status unchecked until it settles. It predicts a
  double-bit table drop only for hits that would carry the walk bit.
- The top-level reference model assumes that no hit is lost in the derandomizer during a
  histogram run, so calibration scenarios keep their rates below the histogram's edge rate.
  It takes a request as holding age-out while its window, or that of an earlier request, is
  still open (doc/interface.rst, Hit retention). A request waiting behind a stalled output
  holds a group's ring only until that group has read it, which the ports do not show, so
  the model excuses an `incomplete` flag, and the hits it covers, for windows that only such
  a request held. A group that frees buckets under its own unread requests is caught by the
  age-out proofs and the unit tests, not at the top level.
- The first-word worst cases under Results are single samples of random traffic at one seed.
  A testbench change that adds a process can change the hits drawn at that seed and move such
  a figure with no RTL change.

Proofs, layout and netlists:

- The proofs run at an 11-bit counter, an 8-entry ring and a 4-entry trigger FIFO. Tail
  order, status accounting and FIFO fill, the matching engine's status, tag and fragment
  accounting, frame tiling with the begin-of-spill cut and the framer's age-out hold, and the
  calibration bank swap by key time with no unwritten table used are proved by induction.
  Age-out safety (depth 20, and depth 20 with the trigger FIFO in front and the latency free
  every cycle), a held hit kept in the ring within its segment (depth 15), age-out reading
  only written index entries (depth 16), "every queued start at or after the export"
  (depth 11), "at most once and never outside the window" and fragments in order (depth 14),
  no error flag without an upset (depth 14), "every hit in the window exactly once" (depth 17,
  with the latency held still and hit kind and ToT fixed) and the trigger FIFO's ordering
  (depths 11 and 18) are bounded. Matching on corrected time runs at a reach of 2 ticks rather
  than 8: the wait for the watermark past the window end plus the reach is proved by
  induction, and every hit whose corrected time lies in the window sent exactly once
  (depth 17, corrections in whole tap steps), the stop at the first hit keyed at or after the
  end plus the reach (depth 16), the loss bit for every loss mark keyed up to there
  (depth 16, not hits dropped at a full ring) and the corrected fields and order (depth 14)
  are bounded. The calibration proof ties flush to 0 and allows at most
  four waiting copies, so a fold is not proved. The framer proof checks the age-out hold in every
  cycle, through runs of frame marks of any length, and proves that it names only a start
  that still stands for a request. It takes a fast-domain reset to block the fast domain for
  at least four core cycles, as the reset control does for five or more, and from the jump
  of the count on it no longer asks for the marks made before the reset, whose requests the
  reset ends. No proof
  covers the end of requests at a fast-domain reset, which `match_restart`,
  `match_reset_expiry`, `top_reset_fast_cr4` and `top_reset_fast_cr4_expiry` test.
- The two chip reset pins of `rbt_reset_ctrl` are false paths in layout (see Layout). The
  minimum port delays are 2% of the period.
- The equivalence proofs of the matching engine and of the whole group take the x of a read
  past the end of the engine's 33-entry status FIFO as don't care, because the pointers wrap
  at 33 and that read never happens. The proofs of the time base, the reset control and the
  whole group, which have two clocks, leave glitches on clocks and resets and the clock
  crossings unchecked. Every proof lets the RTL start in whatever state serves, and pairs no
  register with another one to one (tools/README.rst).
- The netlist test runs group 0 and the shared units as netlists and the other seven groups
  as RTL, and leaves out the testbench's group boundary checks, whose signals a netlist does
  not hold. The whole design was not simulated as a netlist. The trigger unit's head, grant,
  index and message registers have a reset, and `trigger_unit_x` and `regs_x` run their unit
  tests from X, checking that every output is known from reset on.
- `rbt_top` holds only instances and wiring, and its wires between the laid-out blocks are
  not laid out, because the design is laid out block by block. Only the layout estimate of
  `make synth` times them, and synthesis builds each group block without the floorplan, so
  the estimate's wires between a group and the shared units do not follow the distance
  between their tiles, and the 7 ps that the estimate leaves does not account for the length
  of these wires.
- The gate check starts the RAM models of both copies from the same known contents, because
  a RAM holds some value at power-up and an X read from it would reach the voters of the
  register that latches it.
- The upset check compares each routed unit with an undisturbed copy of itself under random
  inputs. It shows that an upset changes no output and is flagged; the units' function rests
  on the equivalence proofs and the RTL tests.
