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

These work now and are covered by the tests in `doc/test_plan.rst`:

- ADC port with a 16-entry asynchronous sample FIFO, reset bridges, pacer and
  4-bit requantizer with a host-set scale, sample-gap and overflow flags, and
  the RF gain word from a host register.
- Four correlator engines, each a ten-slot rotating pipeline with 32-bit
  carrier and code NCOs, 3-bit wipeoff and nine 26-bit saturating complex
  accumulators per slot, dumps on millisecond boundaries aligned to the code
  epoch with periods of 1 to 20 ms.
- Replica generator with per-slot code windows, tap offsets in 1/64 chip,
  BOC(1,1) and BOC(6,1) subcarriers with the BOC(6,1) sign inversion, the
  33-bit TMBOC mask with both blanking kinds, overlay wipe across code epochs
  and the overlay wrap.
- Code memory of 7,040 words per engine in four SRAM macros, loaded while
  the other channels run.
- Shadowed settings with a commit, host commands on an exact sample with a
  lead check, loop-update registers with stale-update discard.
- 64-bit sample counter, measurement epochs and two measurement banks.
- AXI4-Lite slave with SLVERR on undefined addresses, sticky interrupt status
  and enable, and the `irq` output.
- Tracking-loop processor (`cg_tlp`) with its own testbench: block
  normalization, dual-correlator combination, four code discriminators, a
  24-stage CORDIC, an exact pipelined divider and the DLL and PLL filters,
  one dump every 64 cycles. It is not connected in the top yet.

The specification is in `doc/interface.rst`, the unit ports in
`doc/microarchitecture.rst`, the review findings in `doc/design_review.rst`
and synthesis in `doc/synthesis.rst`. Software uses `sw/cg_regs.h`.

## Running the checks

```
make lint      # Verilator -Wall and slang
make elab      # Yosys: no latch, loop, undriven or multiply driven net
make test      # model self-tests, engine, TLP and top-level testbenches
make mutants   # planted test bugs of dv/mutants/mutants.tsv, each against its test
make synth     # synthesis and timing before placement (outside CI)
```

CI runs `.ci/run`, which installs its packages and calls
`make lint elab test mutants`. The tools it expects on the machine are
Verilator 5.052, slang, Yosys with `read_slang`, eqy and SymbiYosys.

## Measured results

| Figure | Value | Measured by |
|---|---|---|
| Top-level simulation speed, one core, assertions on | 60,000 to 80,000 core cycles/s | `make test` (each `tb` test prints it) |
| Engine testbench simulation speed | 0.2 to 0.4 M cycles/s | `make test` |
| TLP initiation interval and latency | 64 and 111 cycles (budget 64 and 256) | `make test` (`tlp_tb/stream_40`) |
| Worst setup slack at 409.2 MHz, WC corner, before placement | +391 ps (engine), +1,028 ps (`cg_top`) | `make synth-cg_corr_engine`, `make synth` |
| Cells of one engine, of `cg_top` | 220,797 and 901,590 | `make synth-cg_corr_engine`, `make synth` (run before `bready` got its own flop) |
| Full CI run (`.ci/run`) on 8 cores | 12 minutes (22 with other jobs running) | `.ci/run` |
| Planted test bugs (30) | 23 killed by tests, 3 proved equivalent, 1 waived, 3 proofs unfinished | `make mutants MUTANTS=all` |

## Known issues

- Not built yet: the lock estimators and channel controller, so no loop
  update reaches a slot and the tracking-accuracy and 20 us update targets
  are not measured; the record writer and memory rings (the AXI4 master is
  idle); PPS (`pps_out` stays low) and event marks; DC removal, pulse
  blanker, notch filters and AGC; the acquisition engine. The tests that
  need them are listed as planned in `doc/test_plan.rst`.
- The tracking-loop processor runs two contexts instead of the four the
  plan asks for. Its latency of 111 cycles fits two dumps in flight at one
  dump every 64 cycles, and four contexts would add about 6,000 flops. Its
  divider aligns the numerator to the saturation bound rather than
  normalizing by leading zeros, and gives the exact quotient.
- `cg_tlp` stops in synthesis, because its micro-program table (64 x 121
  bits) is inferred as a memory above the flow's 4,096-bit limit.
- One engine is about 220,000 cells, four times the plan's 50,000, and too
  large to lay out whole on a 24 GB machine. `make pnr` has not been run, so
  routing, hold and the BC corner are not measured.
- An ADC reset can glitch the overflow event crossing (`cg_pulse_sync`) and
  raise a false `FIFO_OVERFLOW`.
- A register access that lands inside an engine's rotation is not tested
  for its sample ordering; the tests keep such accesses clear of it.
- Coverage and formal targets are not in CI yet.
- Three planted test bugs (M19, M22 and M28) are equivalent by reading, but
  their eqy proofs on the engine's register block and the tracking-loop
  processor had not finished after 40 minutes, so they are neither proved nor
  in CI. The test plan gives the reason for each.
- A 20 ms dump cannot saturate a 26-bit accumulator (a sample adds at most
  28), so the saturation test stops the code NCO to integrate for 1.3 M
  samples.
