# Chlef-GNSS

Chlef-GNSS is an L1 baseband for Galileo E1 OS and GPS L1C, written in
SystemVerilog for ASAP7 at a 409.2 MHz core clock. It takes 8-bit complex
samples at 40.92 Msps, requantizes them to 4 bits and correlates them in four
engines of ten channel slots each. Every channel has nine complex correlators
on 1-bit BOC(1,1) and BOC(6,1) replicas, with TMBOC blanking and overlay
wipe, and the host reaches everything through an AXI4-Lite slave.

```
            clk_adc domain  |                      clk_core domain
                            |
 adc_i/q --> input reg --> sample FIFO --> pacer --> requantizer --> timebase
 agc_gain <-- gain sync <---+--------------------- FE_GAIN        (sample index,
                            |                                      epochs, banks)
                            |                                            |
                            |                                        strobe
                            |                 +--------------+-----------+-----------+
                            |                 v              v           v           v
                            |          +-----------+  +-----------+     ...    +-----------+
                            |          | engine 0  |  | engine 1  |            | engine 3  |
                            |          | 10 slots  |  | 10 slots  |            | 10 slots  |
                            |          | replica   |  | replica   |            | replica   |
                            |          +-----+-----+  +-----+-----+            +-----+-----+
                            |                |  code memory |  code memory           |
                            |                +--------------+-----+------------------+
                            |                                     v
                            |                               dump arbiter --> (tracking loops)
                            |
 AXI4-Lite <---------------------------> host interface --> registers of every unit, irq
 AXI4 master (idle until the record writer is built)
```

## Features

These work now and are covered by the tests below:

- ADC port with a 16-entry asynchronous sample FIFO, reset bridge, pacer and
  4-bit requantizer with a host-set scale; sample-gap and overflow flags.
- Four correlator engines, each a ten-slot rotating pipeline with 32-bit
  carrier and code NCOs, 3-bit wipeoff and nine 26-bit saturating complex
  accumulators per slot.
- Replica generator with per-slot code windows, tap offsets in 1/64 chip,
  BOC(1,1) and BOC(6,1) subcarriers, the 33-bit TMBOC mask with both blanking
  kinds, overlay wipe across code epochs and the overlay wrap.
- Code memory of 7,040 words per engine in SRAM macros, loaded while the
  other channels run.
- Shadowed settings with a commit, host commands on an exact sample with a
  lead check, loop-update registers with stale-update discard, dumps on
  millisecond boundaries aligned to the code epoch.
- 64-bit sample counter, measurement epochs and double-banked measurement
  latches.
- AXI4-Lite slave with SLVERR on undefined addresses, sticky interrupt status
  and enable, and the `irq` output.

The specification is in `doc/interface.rst`, the unit ports in
`doc/microarchitecture.rst`, and the review findings in
`doc/design_review.rst`. Software uses `sw/cg_regs.h`.

## Running the checks

```
make lint     # Verilator -Wall and slang
make elab     # Yosys: no latch, loop, undriven or multiply driven net
make test     # model self-test, engine testbench and top-level tests
```

CI runs `.ci/run`, which installs its packages and calls
`make lint elab test`.

## Measured results

| Figure | Value | Measured by |
|---|---|---|
| Simulation speed, top level | not measured yet | `make test` |

## Known issues

Not built yet: the tracking-loop processor, lock estimators and channel
controller; the record writer and memory rings; PPS and event marks; DC
removal, pulse blanker, notch filters and AGC; the acquisition engine.
Coverage, formal and mutation targets are not in CI yet.
