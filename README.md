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
simulator and synthesis tools listed in tools/README.rst. `.ci/run` installs make and
Python 3 from Debian if they are missing, fails at once if another tool is missing, and
runs the three CI targets, the mutants, the netlist upset check and the proofs.

| command | what it does |
|---|---|
| `make test` | every unit and top-level test in the simulator, from a random initial state, assertions on; ends with `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/rbt_top.f`), waivers in `rtl/lint.vlt` |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make synth` | synthesis of the whole design at both clocks on the ASAP7 slow corner, with a check that no triplicated copy was merged |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` against their unit tests |
| `make gate-check` | synthesizes the FIFO and a triplicated register and forces an upset into every copy in the netlists |
| `make coverage` | RTL line and branch coverage of the listed tests in Verilator, against 90% per file |
| `make formal` | SymbiYosys proofs of age-out, matching and the trigger FIFO at small sizes |

`make test TESTS=regex` runs a subset. Tests are listed in `dv/lists/`, known issues in
`dv/known_issues.list`.

## Results

| figure | target | measured | make target |
|---|---|---|---|
| hits lost or duplicated at 2 MHz per channel, 1 MHz triggers, 100 ns window, 12.8 µs latency, over 2,000 events | none | 0 lost, 0 duplicated | `make test` (`top_target_rated`) |
| window close to first event word at that load, worst and mean | 1 µs | 341 ns worst, 82 ns mean | `make test` (`top_target_rated`) |
| worst setup slack, clk_fast at 1,607.5 ps | >= 0 | +44 ps | `make synth` |
| worst setup slack, clk_core at 3,215 ps | >= 0 | +336 ps | `make synth` |
| size of the whole design | | 1,397,549 cells, 262,706 µm² | `make synth` |
| triplicated register bits kept as three flip-flops | all | 35,187 of 35,187 | `make synth` |
| upsets forced into single copies in synthesized netlists, corrected and flagged | all | 33 of 33 | `make gate-check` |
| deliberate test bugs killed by their unit tests | 30 | 30 of 30 | `make mutants` |
| RTL line and branch coverage of the unit tests and seven top-level scenarios | 90% of each file, every cover point | 97.9% of lines, 99.2% of branches; `rbt_regs.sv` 75% of lines; 33 of 34 cover points (`IrqRaised` never hit) | `make coverage` with those tests |

The slack figures are synthesis's own timing with ideal clocks on the slow-corner (SS,
RVT) libraries. Its layout estimate, which adds wires, clock tree and port buffers, meets
the fast clock by 13 ps. Hold is not timed before layout. Layout (`make pnr`), equivalence
checking and the netlist test are not written yet.

## Known issues

- `dv/known_issues.list` lists the tests that fail, with their reasons.
- Calibration and the streaming framer are not built, so design-review findings DR-5, DR-9
  and DR-10 have no test, and the residual-INL target is not measured.
- The proofs run at an 11-bit counter, 8-entry ring and 4-entry trigger FIFO. Tail
  order, status accounting and FIFO fill are proved by induction; age-out safety (depth 20),
  "at most once and never outside the window" (depth 14) and the trigger FIFO's ordering
  (depths 11 and 18) are bounded. "Every hit in the window exactly once" needs 17 steps and
  is checked to depth 16 only, so it rests on the simulation checker.
- The coverage target is missed: `rbt_regs.sv` has 75% of its lines covered and the
  interrupt cover point is never hit. The top-level testbench compiles in Verilator in
  about 40 minutes, so coverage is not run in CI; the figure comes from the unit tests and
  seven top-level scenarios. Three of those (`unit_top_smoke`, `top_smoke_s2`,
  `top_ring_overflow`) pass in the simulator but fail in Verilator on assertions in the
  first core cycle after power-up (`StreamOneKind` in the fine-time stage,
  `OneRisePerCycle` in capture), which Verilator's random start reaches and the
  simulator's does not; the cause is not yet found. Layout is not run.
- An edge in the last bin of a period that is also the end of a pulse begun in that
  period (a rise and a fall both after tap 28) is decoded as one rising edge; the tracked
  level is wrong until the channel's next snapshot.
- Each channel's dead-time reference is not triplicated; an upset can misjudge pulses for
  up to 128 ticks.
- The fragment FIFOs and the decoded status head register between the matching engines
  and the event builder are flops without protection.
- A request read with a double-bit error leaves as one flagged event; a lost run read that
  way loses the rest of its events uncounted.
- Ring ECC errors are counted per read, so an entry read by two overlapping windows counts
  twice. There is no scrubbing.
- After a latency increase, only the oldest request an engine has not taken holds age-out,
  so a request queued behind it can lose hits for a short time; it is flagged incomplete.
