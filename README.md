# Chlef-GNSS

Chlef-GNSS is an L1 baseband for Galileo E1 OS and GPS L1C, written in
SystemVerilog for ASAP7 at a 409.2 MHz core clock. It takes 8-bit complex
samples at 40.92 Msps, requantizes them to 4 bits and correlates them in four
engines of ten channel slots each. Every channel has nine complex correlators
on 1-bit BOC(1,1) and BOC(6,1) replicas, with TMBOC blanking and overlay
wipe. The tracking loops close in hardware: every dump goes through one
time-shared tracking-loop processor, the lock estimators and the channel
controller, and the update returns to its slot 512 samples after the dump.
Measurement, event and dump records are written to two memory rings by an
AXI4 master, and the host reaches everything through an AXI4-Lite slave.

```
            clk_adc domain  |                      clk_core domain
                            |
 adc_i/q --> input reg --> sample FIFO --> pacer --> requantizer --> timebase --> pps_out
 agc_gain <-- gain sync <---+--------------------- FE_GAIN        (sample index,   <-- event_in
                            |                                      epochs, banks,
                            |                                      PPS, marks)
                            |                                            |
                            |                                        strobe
                            |                 +--------------+-----------+-----------+
                            |                 v              v           v           v
                            |          +-----------+  +-----------+     ...    +-----------+
                            |          | engine 0  |  | engine 1  |            | engine 3  |
                            |          | 10 slots  |  | 10 slots  |            | 10 slots  |
                            |          | replica   |  | replica   |            | replica   |
                            |          +-----+-----+  +-----+-----+            +-----+-----+
                            |             ^  |  code memory |  code memory        ^  |
                            |     updates |  +--------------+-----+---------------|--+
                            |             |                       v               |
                            |             |                 dump arbiter          |
                            |             |                  |        \           |
                            |             |             dump queue   dump copies  |
                            |             |                  v            \       |
                            |             |      tracking-loop processor   \      |
                            |             |                  v              v     |
                            |             |          lock estimators   record writer --> AXI4 master
                            |             |                  v        (measurement,       (rings 0, 1)
                            |             +------- channel controller  event, dump)
                            |                                            ^
                            |                      measurement latches --+
 AXI4-Lite <---------------------------> host interface --> registers of every unit, irq
```

## Features

These work now and are covered by the tests in `doc/test_plan.rst`:

- ADC port with a 16-entry asynchronous sample FIFO, reset bridges, pacer and
  4-bit requantizer with a host-set scale, sample-gap and overflow flags, and
  the RF gain word from a host register.
- Four correlator engines, each a ten-slot rotating pipeline with 32-bit
  carrier and code NCOs, 3-bit wipeoff and nine 26-bit saturating complex
  accumulators per slot, dumps on millisecond boundaries aligned to the code
  epoch with periods of 1 to 20 ms. A dump carries the channel state and the
  overlay bit of its code period, and an update can step the overlay index.
- Replica generator with per-slot code windows, tap offsets in 1/64 chip,
  BOC(1,1) and BOC(6,1) subcarriers with the BOC(6,1) sign inversion, the
  33-bit TMBOC mask with both blanking kinds, overlay wipe across code epochs
  and the overlay wrap.
- Code memory of 7,040 words per engine in four SRAM macros, loaded while
  the other channels run.
- Shadowed settings with a commit, host commands on an exact sample with a
  lead check, loop-update registers with stale-update discard, and a stated
  sample for every register access that meets an engine's rotation.
- Tracking-loop processor (`cg_tlp`): block normalization, dual-correlator
  combination, four code discriminators, a 24-stage CORDIC, a pipelined
  normalizing divider, the second-order DLL and third-order PLL with FLL
  assist, two coefficient banks per channel, the carrier mode chosen by the
  channel state, one dump every 64 cycles. A four-entry dump queue in front
  of it lets the arbiter drain the engines at full rate.
- Lock estimators (`cg_lock_est`): filtered phase lock indicator every dump
  and C/N0 by the narrowband-to-wideband power ratio through their own
  divider and a logarithm table, summed within one code period while the
  overlay wipe is off.
- Channel controller (`cg_chan_ctrl`): pull-in, bit sync by alignment to the
  code epoch, overlay confirmation and search over every rotation and
  inverted rotation of overlays up to 32 bits, the half-cycle carrier step
  after an inverted match, lock with bump-jump, reacquisition through a
  host-set pattern and loss of lock, with state-change and lost interrupts.
- 64-bit sample counter, measurement epochs, two measurement banks, PPS
  output with a one-core-cycle phase and a set width, two time-stamped
  event-mark inputs.
- Record writer (`cg_rec_writer`): AXI4 INCR bursts of up to 16 beats that
  never cross 4 KB or a ring end, several bursts outstanding, two rings with
  write and read pointers, thresholds, drop counts and a sticky stop on an
  error response; measurement records per epoch, event records and dump
  records of enabled channels.
- AXI4-Lite slave with SLVERR on undefined addresses, sticky interrupt status
  and enable, and the `irq` output.

The specification is in `doc/interface.rst`, the unit ports in
`doc/microarchitecture.rst` and the `doc/unit_*.rst` documents, the review
findings in `doc/design_review.rst` and synthesis in `doc/synthesis.rst`.
Software uses `sw/cg_regs.h`.

## Running the checks

```
make lint      # Verilator -Wall and slang
make elab      # Yosys: no latch, loop, undriven or multiply driven net
make test      # model self-tests, engine, TLP, controller and top-level testbenches
make mutants   # planted test bugs of dv/mutants/mutants.tsv, each against its test
make model     # Murphi models of the record rings with Rumur (outside CI)
make synth     # synthesis and timing before placement (outside CI)
```

CI runs `.ci/run`, which installs its packages and runs
`make lint elab test mutants` side by side, printing the time of each
stage. The tools it expects on the machine are Verilator 5.052, slang, Yosys
with `read_slang`, eqy and SymbiYosys.

## Measured results

| Figure | Value | Measured by |
|---|---|---|
| Worst dump-to-update time, 40 channels dumping on one sample | 2,710 core cycles (6.6 us) against 5,120 (12.5 us) and the 20 us target, `LATE_UPDATE` never set | `make test` (`tb/loops_all40_latency`) |
| TLP initiation interval and latency | 64 and 111 cycles (budget 64 and 256) | `make test` (`tlp_tb/stream_40`) |
| Controller interval and latency | 7 and 6 cycles (budget 64 and 128) | `make test` (`ctrl_tb/smoke`) |
| Tracking accuracy of the hardware against the twin, 40 channels at 45 dB-Hz, 50 ms after lock | worst channel 0.00098 chip and 0.00093 cycle RMS (targets 0.002 and 0.005), every dump, TLP result and update bit-exact | `make test` (`tb/loops_accuracy_45`) |
| Tracking accuracy against the twin, model only, 50 ms after lock | 35 dB-Hz Galileo: 0.0008 chip and 0.0054 cycle RMS; 45 dB-Hz L1C: 0.0002 chip and 0.0007 cycle | `make test` (`model/loop_selftest`) |
| Replica SNR loss against the model's value, 150 ms run | every combination within 0.3 dB, standard errors 0.04 to 0.4 dB | `make -f dv/tb/Makefile test TEST=replica_snr_loss SEED=3` with `CG_SNR_MS=150` |
| Top-level simulation speed, one thread, assertions on | 33,600 core cycles per processor second (`open_loop_all40`) | `make -f dv/tb/Makefile build`, then `cg_tb open_loop_all40 1` |
| Worst setup slack at 409.2 MHz, WC corner, before placement | engine +391 ps, `cg_tlp` +123 ps, `cg_chan_ctrl` +364 ps, `cg_rec_writer` +199 ps | `make synth-cg_corr_engine`, `make synth-cg_tlp`, `make synth-cg_chan_ctrl`, `make synth-cg_rec_writer` |
| Cells | engine 221,473, `cg_tlp` 106,008, `cg_lock_est` 126,398, `cg_chan_ctrl` 100,264, `cg_rec_writer` 26,270 | the same targets and `make synth-cg_lock_est` |
| Planted test bugs (44) | 30 original rows: 23 killed, 6 proved equivalent, 1 waived; new rows M35 to M44 killed; M31 to M34 not run | `make mutants MUTANTS=all` |

## Known issues

- Not built yet: DC removal, pulse blanker, notch filters, AGC loop and the
  clipped-sample count of the front end, and the acquisition engine.
- The closed-loop top-level tests from handoff to lock, the large-Doppler
  handoff, the half-cycle correction, the overlay search, bump-jump, loss of
  lock and reacquisition, and the tracking-accuracy run at 35 dB-Hz are in
  the suite but have not passed yet, mostly because no run has finished
  within the time limit. Each is listed with its reason in
  `dv/known_failures.txt`, and every record they compared before they were
  stopped was bit-exact. The 35 dB-Hz accuracy is measured on the model
  only, where the carrier figure of 0.0054 cycle misses the 0.005 target.
  The closed-loop runs take 10 to 40 minutes each and may run up to the
  runner's cap of 3,600 s, so a CI run can take about an hour against the
  aim of 10 minutes.
- The replica SNR loss test (`tb/replica_snr_loss`) fails on precision. A
  run that fits CI leaves standard errors of 0.07 to 0.8 dB, not well under
  0.1 dB, so one loss can miss the model's value by more than 0.3 dB by
  chance.
- The dual-combination and multipath checks compare the TLP model's results
  on the design's dumps, not the TLP results seen in the top level.
- The tracking-loop processor runs two contexts instead of four. Its latency
  of 111 cycles fits two dumps in flight at one dump every 64 cycles, and
  four contexts cost 36,761 more cells.
- The lock estimators and the controller keep about 12,000 bits of channel
  state each in flops, in groups of more than 4,096 bits, instead of behind
  the RAM wrapper, which makes them 126,398 and 100,264 cells.
- The full `make synth` of `cg_top` with the loop units and the record
  writer has not completed. The engine (221,473 cells) is too large to lay
  out whole, and its split and reductions are planned in
  `doc/synthesis.rst` but not built. `make pnr` has not been run, so routing,
  hold and the BC corner are not measured.
- Two dumps of one slot closer together than the dump queue drains (a code
  step back across a millisecond boundary while many channels dump on one
  sample) still drop the second dump with `DUMP_OVERRUN`. The record path's
  dump FIFO of four entries drops dump records, and counts them, when many
  channels with dump records enabled dump on one sample.
- PPS and event time stamps are taken against the sample strobe in the core,
  so the offset through the sample FIFO crossing, which can change with each
  reset, is not removed.
- An ADC reset can glitch the overflow event crossing (`cg_pulse_sync`) and
  raise a false `FIFO_OVERFLOW`.
- The lock estimators' interval and latency (8 and 37 cycles by design,
  budget 64 and 128) have not been measured since their C/N0 change.
- The controller does not check that `REACQ_DWELL` is at least the C/N0
  window or that the track dump period is a multiple of the code period.
- The testbench does not compare the ring registers and interrupt bits that
  depend on memory timing on every read, only at quiet moments.
- Planted test bugs M31 to M34 (lock estimators) are not run, because their
  test has not passed yet.
- Coverage and formal targets are not in CI yet. The CI stage times were
  measured only on a machine shared with other jobs.
- A 20 ms dump cannot saturate a 26-bit accumulator (a sample adds at most
  28), so the saturation test stops the code NCO to integrate for 1.3 M
  samples.
