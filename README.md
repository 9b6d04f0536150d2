# Rabat-TDC

Rabat-TDC is the digital core of a 128-channel time-to-digital converter for a
ring-imaging Cherenkov photon detector. It decodes the thermometer snapshots of one
tap-latch macro per channel into hits with 50 ps bins and time-over-threshold, holds them
in eight level-1 rings of 2,048 hits, and sends the hits of every trigger window as an event
on a 64-bit AXI4-Stream. Control is APB4. The target is ASAP7 at 622.08 MHz (capture) and
311.04 MHz (everything else).

```
 tap-latch macros (128)                                    timing receiver
        |                                                        |
  +-----v------------------------ x8 groups ---+          +------v-------+
  | capture (16 slices, fast clock)            |          | trigger unit |--> busy_o
  |   -> edge pairing -> derandomizer (merge)  |          |  FIFO, runs  |
  |   -> fine time -> level-1 ring + index     |<- req ---|  expiry      |
  |   -> matching engine -> fragment, status   |          +------+-------+
  +-----------------------+--------------------+                 |
                          |                                      |
                    +-----v--------------------------------------v--+
                    | event builder (group order, limit, CRC-32)     |
                    +-----------------------+------------------------+
                                            |
                        readout FIFO (SECDED) -> AXI4-Stream master
 time base (coarse count, spill time)   registers and monitors (APB4, irq_o)
```

## Features

Filled in as units pass their tests; see doc/interface.rst for the specification and
doc/design_review.rst for the design review.

## Build and test

The flow needs Verilator, slang, GNU make, Python 3 and the simulator and synthesis tools
named in tools/README.rst.

| command | what it does |
|---|---|
| `make test` | every unit and top-level test in the simulator, from a random initial state, assertions on; ends with `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on the shipped build (`rtl/rbt_top.f`), waivers in `rtl/lint.vlt` |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make synth` | synthesis of the whole design at both clocks on the ASAP7 slow corner |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` against their tests |

`make test TESTS=regex` runs a subset. Tests are listed in `dv/lists/`, known issues in
`dv/known_issues.list`. CI runs `.ci/run`.

## Results

Not measured yet.

## Known issues

See `dv/known_issues.list`.
