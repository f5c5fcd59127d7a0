# Chlef-GNSS

Chlef-GNSS is an L1 baseband for Galileo E1 OS and GPS L1C, written in
SystemVerilog for ASAP7 at a 409.2 MHz core clock. It takes 8-bit complex
samples at 40.92 Msps, cleans them in a front end (DC removal, pulse
blanker, two adaptive notch filters, AGC), requantizes them to 4 bits and
correlates them in four engines of ten channel slots each. Every channel has
nine complex correlators on 1-bit BOC(1,1) and BOC(6,1) replicas, with TMBOC
blanking and overlay wipe. The tracking loops close in hardware: every dump
goes through one time-shared tracking-loop processor, the lock estimators and
the channel controller, and the update returns to its slot 512 samples after
the dump. Measurement, event and dump records are written to two memory rings
by an AXI4 master, and the host reaches everything through an AXI4-Lite
slave. An FFT acquisition engine captures a decimated snapshot of the cleaned
stream and searches one PRN at a time over code phase and Doppler.

```
            clk_adc domain  |                      clk_core domain
                            |
 adc_i/q --> input reg --> sample FIFO --> pacer --> DC removal --> blanker --> notch 1 --> notch 2
 agc_gain <-- gain sync <---+---------- AGC loop <-- AGC statistics <-- requantizer <--+------+
                            |                                              |        (acquisition tap
                            |                                              v         to cg_acq)
                            |                                          timebase --> pps_out
                            |                                     (sample index,    <-- event_in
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

The features below are built. The test plan names the tests of each, and
the known issues below list what misses.

- ADC port with a 16-entry asynchronous sample FIFO, reset bridges, a pacer
  that starts each run at a fill of two samples, so a sample reaches its
  strobe 51 core cycles after the ADC port to within one cycle after any
  reset (`time_tb/latency`), sample-gap and overflow flags.
- Front end (`cg_frontend`) on one sample per strobe: DC removal by a
  first-order high-pass per rail, a pulse blanker with hold count, blanked
  count and an automatic threshold, two complex LMS notch filters with
  host or detection enable, lock flags and a rule that keeps them off one
  interferer (notch 1 adapts on the error after notch 2, so two notches hold
  two CWs near the BOC(6,1) lobes), AGC statistics and a gain loop that
  drives `agc_gain`, and a 4-bit requantizer with symmetric rounding, a
  clipped-sample count and a fixed-scale bypass. Stage settings are staged
  and take effect together on one sample, and every stage can be bypassed.
- Four correlator engines, each a ten-slot rotating pipeline with 32-bit
  carrier and code NCOs, 3-bit wipeoff and nine 26-bit saturating complex
  accumulators per slot, dumps on millisecond boundaries aligned to the code
  epoch with periods of 1 to 20 ms. A slot dumps once per millisecond
  boundary of its code phase, and a code step forward across a boundary
  dumps at the step. A dump carries the channel state and the overlay bit of
  its code period, and an update can step the overlay index.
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
  assist, two coefficient banks per channel with writes refused to a bank
  in use and `COEF_STATUS` to show when a bank is free, the carrier mode
  chosen by the channel state, one dump every 64 cycles. A four-entry dump queue in front
  of it lets the arbiter drain the engines at full rate.
- Lock estimators (`cg_lock_est`): a phase lock indicator filtered over a
  set time, four-quadrant while the overlay is wiped, and C/N0 by the
  narrowband-to-wideband power ratio over a window set in ms, through their
  own divider and a logarithm table, summed within one code period while
  the overlay wipe is off. A per-channel offset puts the C/N0 on the
  whole-signal scale, and loss of lock is declared after a set time without
  both lock flags.
- Channel controller (`cg_chan_ctrl`): pull-in, bit sync by alignment to the
  code epoch, overlay confirmation and search over every rotation and
  inverted rotation of overlays up to 32 bits, the half-cycle carrier step
  after an inverted match, lock with bump-jump, reacquisition through a
  host-set pattern and loss of lock, with state-change and lost interrupts.
- 64-bit sample counter, measurement epochs, two measurement banks, PPS
  output with a one-core-cycle phase and a set width, two time-stamped
  event-mark inputs. PPS edges and event stamps refer to the sample at the
  ADC port, and those that an ADC reset leaves without their sample are
  flagged invalid (`time_tb/marks`, `time_tb/pps`, `time_tb/lead`).
- Record writer (`cg_rec_writer`): AXI4 INCR bursts of up to 16 beats that
  never cross 4 KB or a ring end, several bursts outstanding, two rings with
  write and read pointers, thresholds, drop counts and a sticky stop on an
  error response; measurement records per epoch, event records and dump
  records of enabled channels, held in a buffer of 40 records in RAM, so
  that 40 channels dumping on one sample lose no record while the ring has
  room (`tb/integrity_dump_burst`, and `rec_tb` for the buffer alone).
- Acquisition engine (`cg_acq`, registers at 0x00500): a 201-tap
  decimating filter to 4.092 Msps, a snapshot of up to 32 ms, code samples
  from the code memory with the chips of a 33-bit mask left out (the BOC(6,1)
  chips of the L1C pilot), one 8,192-point radix-2² single-path delay-feedback
  FFT for every forward and inverse transform, mixing by four fractional
  offsets, coherent sums up to the code period, non-coherent blocks, a
  candidate list with the exclusion of finding A1, a CFAR test and three
  peaks, with the acceptance check of finding A4 and the `ACQ_DONE`
  interrupt. A snapshot whose filter windows span a sample gap (an ADC
  reset while its samples arrive) is flagged in `ACQ_STATUS.gap` and in
  the acquisition record (`tb/acq_capture_gap`). Every result word is
  bit-exact with the model.
- AXI4-Lite slave with SLVERR on undefined addresses, sticky interrupt status
  and enable, and the `irq` output.

The specification is in `doc/interface.rst`, the unit ports in
`doc/microarchitecture.rst` and the `doc/unit_*.rst` documents, the review
findings in `doc/design_review.rst` and synthesis in `doc/synthesis.rst`.
Software uses `sw/cg_regs.h`.

## Running the checks

```
make lint      # Verilator -Wall and slang, on cg_top and each acquisition unit
make elab      # Yosys: no latch, loop, undriven or multiply driven net
make test      # per-landing tier: unit benches, model self-tests and the short top-level tests
make regress   # longer runs: pull-in, full closed loops, handoff trials, long acquisition cases, more seeds
make coverage  # line, branch and cover-point coverage
make formal    # SymbiYosys proofs
make mutants   # planted test bugs of dv/mutants/mutants.tsv marked for CI (MUTANTS=all for every row)
make model     # Murphi models of the record rings with Rumur (outside CI)
make synth     # every unit synthesized alone, stitched into cg_top and timed before placement (outside CI)
make gate-reset         # each unit netlist leaves reset from X in Icarus (outside CI)
make gate-build         # Verilator build of the stitched netlist, one library per unit (outside CI)
make gate-reset-random  # whole netlist leaves reset alike from random start states (outside CI)
make gate-open-loop     # open_loop_one on the stitched netlist in Verilator (outside CI)
make pnr       # layout of the block unit by unit, PNR_UNITS (outside CI)
make pnr-table # layout figures of the unit build folders
make retime-UNIT # time a finished layout against the present constraints
```

The block is past 40,000 cells, so `make pnr` lays it out unit by unit
from one configuration and one SDC, each unit whole with its default
parameters and the correlator engine as its parts. The TLP, the
acquisition engine and the logic of `cg_top` and of the engine top outside
their units are laid out as partitions, in which the large instances are
cut out and laid out alone, and the TLP register bank, multiplier and
engine each stand for their identical copies ("Synthesis and layout").
What has no layout is listed under known issues.

The tests come in two tiers. `make test` runs on every landing: every unit
bench, the model self-tests and the directed and random top-level tests.
It measures the 40-dump update time, the search times and the seeded
detection trials in the model and on the whole-search bench. Every dump,
TLP result and update is compared bit for bit with the model. The tracking
accuracy and the replica SNR losses are measured by `make regress` only,
which is a known issue below. `make regress` holds the longer runs: the
two-level accuracy run (40 channels locked at 45 dB-Hz and compared with
their twins for 50 ms, then for another 50 ms at 35 dB-Hz), the separate
accuracy runs, the SNR-loss run, the full closed-loop runs and their short
forms, the 35 dB-Hz pull-in run, both handoff trials from the ADC port, the
long acquisition cases, the saturation, multipath and dump-period runs and
more seeds. You must run `make regress` as well as `make test` before a
release and after any change to the replica, code memory, timebase, update
delivery, loops, front end or acquisition engine. The tier of every test is
the third column of `dv/test_weights.tsv`, and a test that is not listed
there belongs to `make test`.

CI runs `.ci/run`, which installs its packages and runs lint, elab, test,
coverage, formal and mutants, and prints the wall time and processor time of
every stage. On fewer than six cores the stages run one after another on
every core, with lint and elab side by side. On six or more cores the tests
take all cores but two, and the other stages run beside them on two jobs.
The run fails when its stages together use more than 10,000 processor
seconds, which keeps it within CI's 120 minutes on a two-core machine, and
it then names the stages that used the most. It also prints the minutes
that its processor time needs on two cores. The tools it expects on the
machine are Verilator 5.052, slang, Yosys with `read_slang`, eqy and
SymbiYosys.

| Stage | Processor s | Wall s | Measured by |
|---|---|---|---|
| lint | 32 | 32 | `.ci/run` |
| elab | 25 | 25 | `.ci/run` |
| test | 3,222 (886 in builds, 2,322 in tests) | 896 | `.ci/run` |
| coverage | 678 | 200 | `.ci/run` |
| formal | 261 | 245 | `.ci/run` |
| mutants | 1,116 | 256 | `.ci/run` |
| whole run | 5,334 (about 45 minutes on two cores) | 1,629 | `.ci/run` |

These figures come from one full `.ci/run` of this design on a clean
checkout with an empty HOME, with `CI_CORES=4` on an 8-core machine while
a `make regress` run used five cores beside it. Every test of `make test`
passed (158), the one listed part `model/loop_selftest:galileo_35` failed
as listed, coverage reached 96.9 % of lines and 97.0 % of branches with 13
of 13 cover points, and the 64 planted bugs gave 52 killed, 10 proved
equivalent and 2 waived. Earlier full runs took 4,093 processor seconds
beside two layouts and 8,947 s at a load average of 10 to 15, so the
figure varies with the load of the machine. The last full run, on the
design with the TLP register file and the decimator split and beside one
layout, passed all six stages in 2,021 s of wall time and 7,518 processor
seconds.

## Measured results

| Figure | Value | Measured by |
|---|---|---|
| Worst dump-to-update time, 40 channels dumping on one sample | 2,722 core cycles (6.65 us) against 5,120 (12.5 us) and the 20 us target, `LATE_UPDATE` never set | `make test` (`tb/loops_all40_latency`) |
| TLP initiation interval and latency | 64 and 111 cycles (budget 64 and 256) | `make test` (`tlp_tb/stream_40`) |
| Controller interval and latency | 8 and 7 cycles (budget 64 and 128) | `make test` (`ctrl_tb/smoke`) |
| Lock estimator interval and latency | 8 and 38 cycles (budget 64 and 128) | `make test` (`ctrl_tb/smoke`, case `estimator_timing`) |
| Closed loops at the top level, every dump, TLP result and update bit-exact | Galileo pilot locks at sample 1,474,893 and L1C pilot at 2,457,307 (design before the time-based lock indicators, L1C from a partial run); large-Doppler handoff, half-cycle correction, overlay search, bump-jump, and loss of lock with reacquisition pass | `make regress` (`tb/loops_galileo_lock`, `tb/loops_l1c_lock`, `tb/loops_large_doppler`, `tb/loops_half_cycle`, `tb/loops_overlay_search`, `tb/loops_bump_jump`, `tb/loops_loss_reacq`) |
| Tracking accuracy of the hardware against the twin, 40 channels at 45 dB-Hz, 50 ms after lock | worst channel 0.00027 chip and 0.00120 cycle RMS (targets 0.002 and 0.005), 2,200 TLP results and updates bit-exact, 1,605 processor seconds | `make regress` (`tb/loops_accuracy_45`) |
| Tracking accuracy against the twin at 35 dB-Hz, 50 ms after lock | top level, 40 channels locked at 45 dB-Hz and dropped to 35 dB-Hz: every channel holds lock, worst channel 0.00118 chip and 0.00310 cycle RMS (targets 0.002 and 0.005), 2,200 TLP results and updates bit-exact, 42.3 M core cycles in 2,909 processor seconds; model, Galileo on 20 ms dumps: 0.0003 chip and 0.0064 cycle (target 0.005 missed in part `galileo_35`; parts `galileo_45` and `l1c_45` pass at 0.0001 chip and 0.0009 and 0.0006 cycle) | `make regress` (`tb/loops_accuracy_35_tracked`), `make test` (`model/loop_selftest`) |
| Lock at 35 dB-Hz in the model, 40 Galileo channels pulled in at 45 dB-Hz and dropped to 35 dB-Hz, 50 ms beside the twin | 0 of 40 channels lost on each of seeds 1 to 9 (15, 30 and 10 lost on seeds 1 to 3 with the dump-counted indicators) | `make regress` (`model/loop_study_35_1` to `_3`), seeds 4 to 9 with `loop_model_selftest study 45 35 SEED` outside any make target |
| Loss of lock at 35 dB-Hz in the model, 8 channels, signal removed or carrier jumped by half a cycle | every channel leaves lock, latest 52 ms (Galileo, removed), 40 ms (Galileo, jump) and 40 ms (L1C, both) after the event, against the specification's 100 ms | `make test` (`model/loop_loss_galileo_removed`, `_galileo_slip`, `_l1c_removed`, `_l1c_slip`) |
| Reported against set whole-signal C/N0, model, six channels for each of Galileo and L1C with the BOC(1,1) prompt, TM61 and the dual combination | at 35 dB-Hz from 1.79 dB low to 1.04 dB high (tolerance 2 dB); at 45 dB-Hz from 3.21 to 0.79 dB low (parts `galileo_tm61` and `galileo_combination` fail, the other four pass) | `make regress` (`model/loop_scale_35`, `model/loop_scale_45`) |
| Pull-in from 0.25 chip and 125 Hz, model alone, 40 channels on both pilots and every prompt replica, corners and seeded points, reset lock settings | at 45 dB-Hz 33 of 40 pass, BOC(1,1) and combination channels in lock 120 to 220 ms after the handoff, TM61 fails from 0.25 chip (4 never lock, 3 lock 0.23 to 0.25 chip off); at 35 dB-Hz 0 of 40 leave pull-in within 2,000 ms | `make regress` (`model/pullin_plan_45`, `model/pullin_plan_35`) |
| Reported whole-signal C/N0 at the top level through `LOCK_STATUS`, 36 channels, six for each of Galileo and L1C with the BOC(1,1) prompt, TM61 and the dual combination, set 35 dB-Hz | every read equal to the model's value; means from 0.83 to 0.22 dB low (tolerance 2 dB), 53.4 M core cycles at 20,400 core cycles per processor second | `make regress` (`tb/cn0_report_short`) |
| Tracking accuracy against the twin, 40 channels in one run, 50 ms after lock at 45 dB-Hz, then 50 ms after a drop to 35 dB-Hz | 45 dB-Hz: worst channel 0.00090 chip and 0.00078 cycle RMS; 35 dB-Hz: worst channel 0.00141 chip and 0.00276 cycle RMS (targets 0.002 and 0.005); no channel left lock, 2,040 TLP results and updates bit-exact, worst dump-to-update time 2,713 core cycles, 55.0 M core cycles in 979 processor seconds | `make regress` (`tb/loops_accuracy_levels`) |
| Replica SNR loss, every pure replica against the matched composite, both pilots, with and without blanking | every loss within 0.022 dB of the model's value (target 0.3 dB), largest standard error 0.019 dB | `make regress` (`tb/replica_snr_loss`) |
| Dual-combination invariant on the observed TLP results (CBOC, TMBOC with blanking, TM61) | prompt error at most 0.67 of the weight-rounding bound | `make test` (`tb/dual_combination`) |
| Notch, one CW 40 dB above the noise, model | 1,182 Hz frequency error, 91.1 dB suppression, +0.28 dB noise (targets 5 kHz, 40 dB, 1 dB) | `make -f dv/model/Makefile.inc fe-model-selftest` |
| Two notches on two CWs 40 dB above the noise at +6.02 and -6.17 MHz, top level, seeds 1 to 3 | notch 1 within 1,313 Hz and at least 91.0 dB, notch 2 within 1,420 Hz and at least 93.7 dB, noise +0.56 dB (targets 5 kHz, 40 dB, 1 dB) | `make test` (`tb/fe_notch_two_cw`, seed 1) and `make regress` (seeds 2 and 3) |
| Automatic blanker threshold, top level, noise of 20 ADC LSB rms per rail, W 8, factor 16, seed 1 | 1,428 before a 600-sample full-scale burst and 1,424 nine windows after it with no sample blanked (band 1,444 +- 200); from a start at 150 with a hold of 20 in the band from the fourth window; after 600 samples of (0, 0) and then noise of 2 ADC LSB rms, with a hold of 0, in the band 150 +- 23 from the first window after the zeros with none blanked; from a start at 0 on noise of 4 ADC LSB rms, with a hold of 0, in the band 292 +- 43 from window 9 with none blanked; a commit that keeps `blank_auto` set compares its committed sample with `BLANK_CTRL.threshold`; 24 random commits with every strobe, read and dump bit-exact with the model | `make test` (`tb/fe_blank_auto_burst`, `tb/fe_blank_auto_low_start`, `tb/fe_blank_auto_dropout`, `tb/fe_blank_auto_zero_start`, `tb/fe_blank_commit_restart`, `tb/fe_blank_auto_random`) |
| Random front-end commits across every stage, top level, noise with a CW, pulse pairs and a DC offset, three channels dumping | seeds 1 to 19 pass with every strobe, dump and register read bit-exact, 36 commits each (9 immediate, the others on window edges, after pulses or at random samples), 22 processor seconds for seed 1 | `make test` (`tb/fe_commit_random`, seeds 1 and 10), `make regress` (seeds 2 and 3), the bench binary on seeds 4 to 19, outside any make target |
| Acquisition FFT against a double-precision DFT | 86.5 dB SNR on 16-bit random input; latency 8,246 cycles back to back | `make test` (`model/acq_selftest`, `acq_tb/fft_impulse`) |
| Acquisition model, pilot alone at 42 dB-Hz with the data at its split, M = 4, N = 1, seeds 1 to 10, L1C with `ACQ_BLANK` on the TMBOC chips | Galileo found on 10 of 10, L1C on 9 of 10 (target 9), every one found also detected | `make test` (`model/acq_trials_galileo_42`, `model/acq_trials_l1c_42`) |
| Acquisition model, the same target on seeds 11 to 60 | Galileo found on 50 of 50 and L1C on 50 of 50 (target 45); detected 50 and 48 (47 with every L1C chip in the replica) | `make regress` (`model/acq_rates_galileo_42`, `model/acq_rates_l1c_42`) |
| Costs in cell SNR on the L1C target, seeds 11 to 60, from a signal-only input, the filter's noise correlation and the twin, mean and largest | code phase straddle 0.67 and 1.82 dB, Doppler bin straddle 0.31 and 0.86 dB, decimator passband 0.00 dB against a brick-wall filter at 2.046 MHz, BOC(6,1) chips in the replica 0.52 dB (removed by `ACQ_BLANK`), 4-bit snapshot 0.05 and 0.28 dB, spectra and search arithmetic 0.00 and 0.05 dB | `make regress` (`model/acq_margins_l1c_42`) |
| Acquisition false detection at the reset `ACQ_CFAR` (314, 19.625 times the mean cell) | 1.0 % per L1C search and 0.4 % per Galileo search from the exponential law of a noise cell; noise-only cells above 4 to 12 times the mean at 1.00 to 1.07 times that law, no false detection in 12 searches | `make test` (`model/acq_trials_noise_only`) |
| Acquisition false detection measured on 200 noise-only L1C searches with `ACQ_BLANK` on the TMBOC chips | 1 search of 200 detected at the reset factor (0.5 %, 1.0 % from the law); largest cell at least 18.19 times the mean in 7 (3.5 %, law 4.1 %) and at least 17 in 24 (12.0 %, law 12.8 %); the mean largest cell of 15.60 fits 1.01 times the search's 3,314,520 cells | `make regress` (`model/acq_false_alarm_l1c`) |
| Acquisition search of a held snapshot on the RTL, pilot alone at 42 dB-Hz, M = 4, N = 1, seed 1, `ACQ_START` response to `ACQ_DONE` | Galileo 3,072,779 core cycles (7.51 ms), L1C 7,242,826 (17.70 ms), target 20 ms; result words bit-exact with the model | `make test` (`acq_top_tb/galileo`, `acq_top_tb/l1c`) |
| Acquisition whole-search trials on the RTL, pilot alone at 42 dB-Hz, M = 4, N = 1, seeds 1 to 10, L1C with `ACQ_BLANK` on the TMBOC chips | Galileo found on 10 of 10, L1C on 9 of 10 (target 9), every one found also detected, every result word bit-exact with the model | `make test` (`acq_search/search_trials_galileo_42`, `acq_search/search_trials_l1c_42`) |
| Acquisition with a CW at +1 MHz 10 dB above the noise after the decimator, L1C signal at 42 dB-Hz, seeds 1 to 10, reset `ACQ_SCALE` | found on 0 of 10 without a notch (8 of 10 without the CW); with notch 1 of the front end on the CW (pole radius 250, step shift 12) found on 8 of 10, every one found detected, notch within 4.1 kHz of the CW, the same on the RTL with every result word bit-exact | `make regress` (`model/acq_trials_review_a2`, `model/acq_trials_review_a2_notch`, `acq_search/search_review_a2_notch`) |
| Top-level trial from the ADC port, Galileo pilot at 45 dB-Hz | search 3,056,450 core cycles from the last snapshot sample, registers and ring 0 record bit-exact, peak 0 0.00 samples (from the centre of the reported quarter chip) and +0.52 bins from the truth, lock 104 ms after the handoff with every dump bit-exact | `make regress` (`tb/acq_handoff`) |
| Top-level trial from the ADC port, L1C pilot alone at 42 dB-Hz | search 7,234,688 core cycles from the last snapshot sample, registers and ring 0 record bit-exact, peak 0 +0.30 samples and -0.36 bins from the truth and detected, lock 100 ms after the handoff with every dump bit-exact, 70.0 M core cycles | `make regress` (`tb/acq_handoff_l1c`) |
| Top-level simulation speed of the bench that `make test` uses (profile-fed, one thread, assertions on) | 23,900 core cycles per processor second on `loops_accuracy_levels` (48.5 M core cycles, 40 channels and their twins), 22,000 and 25,700 on `open_loop_all40` (1,351,913 core cycles), against 14,300 to 20,100 for the same build without profile feedback, at a load average of 20 to 30 on 8 cores | `make -f dv/tb/Makefile pgo VARIANT=fast` and `make -f dv/tb/Makefile build VARIANT=fast` |
| Whole design at 409.2 MHz, WC corner, before placement, every unit synthesized alone and stitched | 1,312,861 cells (206,254 flops), 120 macros, 572,405.2 um2 (388,771.5 um2 in macros); worst setup slack +381.6 ps (channel controller overlay match), worst path between units +807.8 ps (timebase to record writer), no failing endpoint | `make synth` |
| Cells (macros) in the stitched top | each engine 185,159 to 185,720 (none), `cg_acq` 287,504 (95, architecture estimate about 95), `cg_tlp` 92,154 (2), `cg_lock_est` 68,283 (2), `cg_chan_ctrl` 37,511 (2), `cg_frontend` 32,236, `cg_rec_writer` 16,271 (3), each code memory 1,748 (4) | `make synth` |
| Verilator build of the stitched netlist, 41 unit libraries and the testbench at `-O0` | 5,177 processor s, largest process 2.52 GB (limit 6 GB) | `make gate-build` |
| Reset from X in Icarus, each unit netlist of an earlier stitched top alone (ten units and the four engines with their parts), five of its builds older than their sources | every control output known in each of the 400 core cycles after reset | `make gate-reset` |
| Worst setup slack of units alone, with the port budgets | engine +157 ps (before the step dump), `cg_tlp` +166 ps, `cg_lock_est` +952 ps and `cg_chan_ctrl` +365 ps (both before the time-averaged lock indicators), `cg_rec_writer` +170 ps, `cg_frontend` +749.8 ps (with the blanker's divider, before the notch changes), `cg_acq_fft` +28 ps (15 deep delay-line macros), `cg_acq` +631.2 ps (before the gap flag and `ACQ_BLANK`); the record registers of the engine, TLP and lock estimators were not timed in these runs | `make synth-cg_corr_engine`, `make synth-cg_tlp`, `make synth-cg_lock_est`, `make synth-cg_chan_ctrl`, `make synth-cg_rec_writer`, `make synth-cg_frontend`, `make synth-cg_acq_fft`, `make synth-cg_acq` |
| Layout of `cg_engine_acc_boc6` at 30 % utilization, budgets of the connection table | 20,595 cells, 3,147.2 um2, 31.3 % utilization, every net routed, 0 router DRC violations, worst setup slack +134.2 ps WC and +298.2 ps BC, worst hold slack +47.4 ps WC and +49.2 ps BC, 1:09:19 | `make pnr-cg_engine_acc_boc6`, `make pnr-table` |
| Layout of `cg_timebase` and `cg_host_if`, whole | every net routed, 0 router DRC violations; worst setup slack +60.1 and +879.2 ps (WC), +279.8 and +1,201.7 ps (BC); worst hold slack +20.3 and +14.9 ps (WC), +26.4 and +33.7 ps (BC) | `make pnr-cg_timebase`, `make pnr-cg_host_if`, `make pnr-table` |
| Layout of `cg_engine_acc_pilot` at 30 % utilization | 25,766 cells, 3,945.2 um2, 31.2 % utilization, every net routed, 0 router DRC violations, worst setup slack +100.2 ps WC and +279.1 ps BC, worst hold slack +55.1 ps WC and +45.2 ps BC, 2:29:41 | `make pnr-cg_engine_acc_pilot`, `make pnr-table` |
| Layout of `cg_engine_update` at 45 % utilization, budgets of the connection table | 8,063 cells, 1,184.2 um2, 54.0 % utilization, every net routed, 0 router DRC violations, worst setup slack +383.5 ps WC and +455.4 ps BC, worst hold slack +40.5 ps WC and +39.0 ps BC, 0:23:53 | `make pnr-cg_engine_update`, `make retime-cg_engine_update`, `make pnr-table` |
| Layout of `cg_engine_pipe` at 30 % utilization, budgets of the connection table | 49,275 cells, 6,123.2 um2, 35.9 % utilization, every net routed, 0 router DRC violations, worst setup slack +3.0 ps WC (dump claim to `meta_valid_o`) and +119.6 ps BC, worst hold slack +33.1 ps WC and +20.2 ps BC, 1:03:24 | `make pnr-cg_engine_pipe`, `make pnr-table` |
| Layout of `cg_engine_dump_buf` at 30 % utilization, budgets of the connection table | 17,303 cells, 2,524.8 um2, 32.7 % utilization, every net routed, 0 router DRC violations, worst setup slack +45.0 ps WC (`pop_i` to `claim_ok_o`) and +167.1 ps BC, worst hold slack +45.4 ps WC and +37.2 ps BC, 0:42:34 | `make pnr-cg_engine_dump_buf`, `make pnr-table` |
| Layout of `cg_engine_regs` at 20 % utilization, budgets of the connection table | 47,411 cells, 5,778.7 um2, 24.6 % utilization, every net routed, 0 router DRC violations, worst setup slack +15.8 ps WC (`reg_req_i` to `cmd_o`) and +112.5 ps BC, worst hold slack +83.0 ps WC and +37.2 ps BC, 1:38:57 | `make pnr-cg_engine_regs`, `make pnr-table` |
| Layout of `cg_engine_meas` at 30 % utilization, budgets of the connection table | 15,185 cells, 2,295.3 um2, 31.7 % utilization, every net routed, 0 router DRC violations, worst setup slack +9.1 ps WC (`read_slot_i` to `read_data_o`) and +253.2 ps BC, worst hold slack +38.9 ps WC and +51.4 ps BC, 1:07:48 | `make pnr-cg_engine_meas`, `make pnr-table` |
| Layout of `cg_frontend` at 30 % utilization | 37,620 cells, 4,656.4 um2, 31.7 % utilization, every net routed, 0 router DRC violations, worst setup slack +353.2 ps WC (notch 2 step to `z`) and +1,070.9 ps BC, worst hold slack +38.5 ps WC and +25.8 ps BC | `make pnr-cg_frontend`, `make pnr-table` |
| Layout of `cg_code_mem` at 55 % utilization, aspect ratio 1.4, hold repair allowance 60 % | 4,900 cells, 366.8 um2, 55.7 % utilization, every net routed, 0 router DRC violations, worst setup slack +804.6 ps WC and +1,124.6 ps BC, worst hold slack +71.3 ps WC and +21.6 ps BC, 0:44:35 | `make pnr-cg_code_mem`, `make pnr-table` |
| Layout of `cg_dump_arb` at 15 % utilization, pins on M4 to M7, hold repair allowance 60 % | 8,383 cells, 993.9 um2, 22.3 % utilization, every net routed, 0 router DRC violations, worst setup slack +163.0 ps WC (`in_valid_i` to `in_ready_o`) and +335.7 ps BC, worst hold slack +31.6 ps WC and +47.1 ps BC, 0:54:58 | `make pnr-cg_dump_arb`, `make pnr-table` |
| Layout of `cg_dump_fifo` at 35 % utilization, pins on M4 to M7, hold repair allowance 60 % | 24,143 cells, 2,906.3 um2, 43.0 % utilization, every net routed, 0 router DRC violations, worst setup slack +300.7 ps WC (`head_q` to `out_o`) and +884.5 ps BC, worst hold slack +36.1 ps WC and +47.4 ps BC, 1:20:19 | `make pnr-cg_dump_fifo`, `make pnr-table` |
| Layout of `cg_chan_ctrl` at 45 % utilization, hold repair allowance 60 % | 44,477 cells (39,287 after synthesis), 5,379.4 um2, 47.2 % utilization, every net routed, 0 router DRC violations, worst setup slack +30.7 ps WC (`update_ready_i` to `state_change_evt_o`) and +282.1 ps BC, worst hold slack +57.3 ps WC and +11.3 ps BC, 2:38:50 | `make pnr-cg_chan_ctrl`, `make pnr-table` |
| Layout of `cg_rec_writer` at 45 % utilization, hold repair allowance 60 % | 27,224 cells (16,478 after synthesis), 3,059.1 um2, 50.1 % utilization, every net routed, 0 router DRC violations, worst setup slack +112.8 ps WC (`acq_valid_i` to `acq_taken_o`) and +314.3 ps BC, worst hold slack +35.2 ps WC and +19.9 ps BC, 2:58:09 | `make pnr-cg_rec_writer`, `make pnr-table` |
| Layout of `cg_replica` at 45 % utilization | 36,456 cells, 4,348.6 um2, 47.0 % utilization, every net routed, 0 router DRC violations, worst setup slack +453.2 ps WC and +1,242.7 ps BC, worst hold slack +54.4 ps WC and +22.7 ps BC, 1:45:04 | `make pnr-cg_replica`, `make pnr-table` |
| Layout of the partition `cg_top_own` and of the units `cg_tlp_alu`, `cg_tlp_cordic`, `cg_tlp_div`, `cg_tlp_mul`, `cg_acq_cand`, `cg_acq_detect` and `cg_acq_decim_mac`, 40 % and 45 % utilization | every net routed, 0 router DRC violations; worst setup slack at WC from +95.5 ps (`cg_acq_detect`) to +1,109.9 ps (`cg_tlp_div`); lowest worst hold slack +9.1 ps at WC (`cg_tlp_alu`) and +23.1 ps at BC (`cg_tlp_div`); 689 to 19,905 cells | `make pnr-UNIT`, `make pnr-table` |
| Port budgets between engine parts, every connection of the SDC's table, each part synthesized alone | every connection sums to at most one period; worst setup slack `cg_engine_pipe` +174.0 ps, `cg_engine_regs` +115.0, `cg_engine_update` +268.4, `cg_engine_dump_buf` +117.7, `cg_engine_meas` +219.3, `cg_engine_acc_pilot` +341.9, `cg_engine_acc_boc6` +315.4 | `make synth-cg_engine_pipe` and the other parts' `make synth-PART` |
| Planted test bugs (69), deliberate faults applied to copies of the RTL | the 64 rows of CI: 52 killed, 10 proved equivalent, 2 waived. Rows M65 to M69 of the `ACQ_BLANK` mask, outside CI: 3 killed by `acq_tb/code_blocks` (M65 to M67), 2 survived `acq_top_tb/blank_regs` with their eqy proofs stopped undecided (M68, M69) | `make mutants`, and `make mutants MUTANTS=all` on a table of rows M65 to M69 |
| Coverage of the RTL from the coverage builds of nine suites (`time_tb`, `rec_tb` and the model left out), exclusions of `dv/cover/exclusions.tsv` out | 96.9 % of lines and 97.0 % of branches (target 90 % each), or 92.9 % and 96.1 % with every point in, 13 of 13 cover points hit, in 462 processor seconds (budget 1,200). Front end 95.4 % and 95.5 %, record path 86.7 % and 95.0 %, top level with the dump arbiter and queue 100 % and 100 %, timebase 100 % and 95.0 % | `make coverage` |
| Formal proofs of the dump path, sample FIFO, engine command order, TLP contexts and record writer | 5 unbounded proofs and 2 bounded ones (25 and 13 cycles) pass, harness bench passes, 219.9 processor seconds in all (budget 400) | `make formal` |

## Known issues

Acquisition:

- A snapshot that spans a sample gap is still searched, and its peaks are
  reported as detected with the gap flag set beside them, so software must
  check `ACQ_STATUS.gap` or bit 7 of record byte 31 before it uses them.
  `tb/acq_capture_gap` resets the ADC domain halfway through a capture,
  and `acq_top_tb/gap_edges` places gaps at both edges of the filter
  windows but reads only the snapshot's own flag, not `ACQ_STATUS` or the
  record. No test resets the ADC domain between an accepted start and
  sample `S - 200`, which must not flag. The gap flag and `ACQ_BLANK`
  have not been through `make synth-cg_acq`, so the engine's synthesis
  figures in the results table come from the design without them.
- The detection target names the pilot alone at 42 dB-Hz, with the data at
  its split, while the review, epoch and long acquisition trials set the
  whole signal to their C/N0. The L1C top-level trial
  (`tb/acq_handoff_l1c`, 70.0 M core cycles) belongs to the regress tier and
  is left out of `make test`, and `tb/acq_handoff` takes about 21 minutes of
  a 15-minute budget.
- At the reset `ACQ_CFAR` of 314, 2 of the 50 L1C pilots found on seeds 11
  to 60 are not detected, even with `ACQ_BLANK` on the TMBOC chips (seeds
  53 and 56, peaks of 18.6 and 18.2 times the mean cell against 19.625,
  `model/acq_rates_l1c_42`). Both lie about half a sample off the code
  phase grid, where the straddle on the narrow BOC(1,1) peak costs 1.6 dB
  (`model/acq_margins_l1c_42`). The code phase and Doppler bin straddles
  are the largest costs, 0.67 and 0.31 dB on average, and they are not
  reduced, because halving either grid doubles the 810 inverse transforms
  of an L1C search and takes it past the 20 ms budget. A factor of 291
  (18.19) would detect both, but 7 of 200 noise-only L1C searches reach
  it (3.5 %, against 4.1 % from the law of a cell,
  `model/acq_false_alarm_l1c`), so the reset factor was kept. The L1C miss
  of the target trials (seed 1) is noise, and the twin misses it too.
- `tb/records_acq` polls `ACQ_STATUS` and `IRQ_STATUS` through each search
  and compares them with the model's acquisition block, with an
  acquisition record that holds a measurement and an event record behind
  it in ring 0. The preload hook of the testbenches writes the snapshot
  macros directly and checks nothing.
- The whole engine meets 409.2 MHz before placement with 631.2 ps to spare
  (`make synth-cg_acq`, 287,504 cells and 95 macros), but it has not been
  placed. The FFT step enable (about 11,000 flops) and the 62 bank macros
  behind one read select and one write bus will lose the most slack once
  wires are added.
- Every planted bug in the acquisition top that a test kills is caught by a
  hang or an assertion, never by a wrong result word.
- Planted bugs M68 and M69 widen the `ACQ_BLANK_HI` slice past the 33-bit
  mask register and survive every test. M69 puts bits that do not exist into
  bits 1 and 2 of the read word, which Verilator reads as 0, so no Verilator
  test can see it. eqy on `cg_acq` did not get past its partition step, so
  neither row is proved equivalent, and neither runs in CI.
- An in-band CW 10 dB above the noise after the decimator leaves the L1C
  signal at 42 dB-Hz found on 0 of 10 trials at the reset `ACQ_SCALE`,
  where it clips the 4-bit snapshot, and on 5 of 10 at scale 64
  (`model/acq_trials_review_a2`, `acq_search/search_review_a2`, both
  listed failures). You must place a front-end notch on such a CW. With
  notch 1 on it (pole radius 250, step shift 12) the signal is found on 8
  of 10 at the reset scale, as without the CW
  (`model/acq_trials_review_a2_notch`). With the reset step shift of 8 the
  zero wandered up to 56 kHz from the CW and the signal was found on 4 of
  10 in a run of the same test. The notch sits on the BOC(1,1) lobe, and
  its cost to the pilot, computed from the BOC(1,1) spectrum and not
  measured, is about 0.8 dB at pole radius 250 and 1.9 dB at the reset
  230. The test starts the notch on the CW's frequency, and a notch that
  has to find a CW this weak from far away was not tried. No spectral
  excision was built in the engine, because at the reset scale the CW has
  clipped the snapshot before any spectrum exists.
- Of the whole-search tests outside `make test`, only `search_review_a1`
  and `search_strong` have been run again since the reset `ACQ_CFAR` and
  the target's definition changed. The top-level Galileo trial
  `tb/acq_handoff` has not been run again either.
- `acq_top_tb` also accepts `galileo_m1`, `galileo_n2`, `l1c_n2` and
  `l1c_m10`, but no make target runs them. They were bit-exact with the
  model on seed 1 when last run.
- The FFT flushes itself after eight idle cycles at a frame boundary. The decimator starts
  only on an exact match of the start sample.

Front end:

- A burst that blanks more than half of a window doubles the automatic
  threshold, to about 2,800 from about 1,400 on noise of 20 ADC LSB rms,
  which is above full scale. The rest of such a burst therefore passes
  unblanked in the next window, and the threshold is 4,095 for the window
  after that before it returns near its noise value (`model/fe_selftest`,
  600 samples from 100 samples into a window of 256). No test runs the
  automatic threshold with the blanker itself off, where every sample
  counts as passed.
- With a factor below the reset 16 the automatic threshold lies inside the
  noise, and with a long hold it can blank much of it, as the specification
  says. Only the factor of 16 is judged against this in the tests
  (`model/fe_selftest` over noise of 0.1 to 32 ADC LSB rms and holds of 0,
  20 and 255).
- A probe of the automatic threshold rule, written from the specification
  and run outside the project's tests, found inputs that still hold the
  threshold below most of the noise at factor 16: more than half of the
  samples at one small value other than 0, such as (-1, -1); noise whose
  level changes by ten times or more from one window to the next; and dense
  full-scale pulse trains with a hold of 32 or more. With one rail stuck at
  0 and a hold of 255, noise crosses the threshold often enough to blank
  about a quarter of the samples. No project test covers these cases.
- The specification calls both `FE_STAGE[9:8]` and `[11:10]` and
  `NOTCHn_CTRL[1:0]` the notch mode, and says that `NOTCHn_CTRL.mode`
  chooses what a notch does. The design and the model take the mode from
  `FE_STAGE` alone, and `tb/fe_commit_random` writes both fields
  independently with no mismatch, so `NOTCHn_CTRL[1:0]` has no effect.
- The LMS update is not normalized, so the notch step must follow the
  interferer level. Notch 1's cascade step uses a regressor that notch 2
  has not filtered, so it is right only while notch 2 sits well away from
  notch 1's interferer, which the start values and the separation rule
  ensure.
- Each front-end state register belongs to one sample, from one sample
  before to three after the last strobe before the read's response, and
  registers of different stages can belong to different samples. The DC
  estimate settles 0.025 to 0.05 ADC LSB low (0.25 before its update was
  rounded), and the specification gives no DC accuracy figure.
- The false `FIFO_OVERFLOW` after an ADC reset needs reset skew, so no
  zero-delay simulation can show it, and `tb/fe_adc_reset_overflow` runs
  no channel, so it compares strobes only.
- A write that clears `BLANK_COUNT` or `REQ_CLIPS` belongs to one sample
  of the same span as a read, so a count cleared while its stage counts
  can differ by up to three samples from a clear at the last strobe. The
  harness keeps one expected difference for every sample of the span after
  a clear and drops those that later reads rule out. A count is therefore
  checked only to within the span until a read made while its stage
  counts nothing leaves one difference, which `tb/fe_count_clear_short`
  reaches once the stages are turned off.
- A `FE_GAIN` write also belongs to a sample of that span, but the harness
  applies it at the last strobe. A test that writes the gain word within
  three samples of an AGC window end can therefore report a mismatch that
  the specification allows.

Tracking loops:

- `tb/loops_accuracy_35` (`make regress`), which pulls 40 channels in at
  35 dB-Hz, fails: none of them reached lock, and the run stopped at core
  cycle 85,195,974 with 8,280 dumps compared bit-exact. On 1 ms pull-in
  dumps at 35 dB-Hz the PLI averages about 0.47 against `pli_thresh` 0.5
  (design review, L1). `tb/loops_accuracy_35_tracked` and
  `tb/loops_accuracy_levels`, which pull in at 45 dB-Hz, measure the
  tracking at 35 dB-Hz and pass. On 20 ms dumps
  the model's carrier phase stays 0.0064 cycle RMS from the twin (target
  0.005, `model/loop_selftest:galileo_35`, the only part of that test that
  is listed). The 16-phase carrier wipeoff table causes it (see the next
  item).
- The carrier wipeoff table has 16 phases of 3-bit entries whose
  magnitudes differ (|c|^2 of 8, 9 or 10). A harmonic of that ripple meets
  the 31 kHz repetition of the TMBOC mask near +-2,583 Hz, where single
  10 ms model runs over 6 seeds came up to 0.353 dB from the expression for
  the TMBOC BOC(6,1) row (target 0.3 dB). No test seed draws that Doppler.
  Two 32-phase tables, one of them with dithered rails, met the carrier
  target in the model and were built outside the repository, but neither
  was kept. With the first, `tb/replica_snr_loss` and `model/snr_selftest`
  failed their 0.05 dB standard-error limit (0.060 dB on the CBOC BOC(6,1)
  blanked rows), and with the second, `tb/loops_accuracy_45` left channel 5
  0.044 cycle RMS from its twin, for a cause that was not found.
- The lock indicators are averaged over time (a 20 ms C/N0 window, a 16 ms
  PLI, `LOSS_MS` 40), and the C/N0 is put on the whole-signal scale by a
  per-channel `CN0_OFFSET`. In the model's C/N0 scale test at 35 dB-Hz
  (`model/loop_scale_35`) one of the six L1C channels with the TMBOC
  combination and no blanking left lock within 120 ms, and the cause has
  not been studied. The scale tests print a channel that leaves lock but
  do not judge it, so that part (`l1c_combination`) still passes. At
  45 dB-Hz (`model/loop_scale_45:galileo_tm61` and `:galileo_combination`)
  the Galileo TM61 and CBOC combination channels read 2.96 and 3.21 dB
  below the set C/N0 against a tolerance of 2 dB. With the 16 ms PLI a narrow track loop that
  pull-in hands a few Hz of frequency error clears its phase lock flag for
  40 to 100 ms without slipping, so the single-channel runs of
  `model/loop_selftest` (5 Hz handoff error) use `LOSS_MS` 100. A
  `LOSS_MS` of 100 would miss a half-cycle carrier jump for up to 308 ms,
  so the specification keeps 40 ("Loop chain and lock estimators", "Lock
  behaviour at low C/N0").
- Each coefficient bank holds two sets, pull-in and track, so overlay
  sync runs on the pull-in set, and the loop state is not rescaled when the
  dump period changes. Pull-in from the acquisition's accuracy (0.25 chip
  and 125 Hz) at 35 dB-Hz is not met after two attempts. Two revisions
  with more coefficient sets, a power discriminator on BOC(1,1) taps in
  pull-in and, in the second, a four-quadrant FLL within a code period were
  built outside the repository, bit-exact with their models. In the model
  the second locked 20 of 20 seeds for both pilots at 45 dB-Hz but 9 of 20
  (Galileo) and 18 of 20 (L1C) at 35 dB-Hz within 400 ms. It was not kept,
  because `model/loop_scale_35` then failed (the L1C TM61 channels read
  3.04 dB high against 2 dB). At 35 dB-Hz the 1 ms FLL wanders outside the
  62.5 Hz range of the 4 ms loop, a code-period set can settle with a
  static phase offset that holds the PLI near 0.4, and channels enter lock
  0.05 to 0.1 chip from the code. Longer pull-in dumps or a frequency
  search ahead of the FLL are not built.
- The pull-in trials from the acquisition's accuracy fail on this design
  (`make regress`, `tb/pullin_trials_45`, `tb/pullin_trials_35`,
  `model/pullin_plan_45`, `model/pullin_plan_35`). They hand 40 channels
  off 0.25 chip and 125 Hz from the signal, at the corners and inside, on
  both pilots with the BOC(1,1) prompt, TM61 and the dual combination, and
  use the reset lock settings. In the model at 45 dB-Hz every BOC(1,1) and
  combination channel locks within 220 ms, but the TM61 channels handed off
  at -0.25 chip never lock and enter reacquisition at `PULL_TIMEOUT`, and
  three Galileo TM61 channels lock 0.23 to 0.25 chip from the signal after
  about 600 ms. Lock also does not last beyond the 50 ms that the trials
  judge: 28 of the 36 channels that locked left lock again within 790 ms,
  every Galileo channel among them. At 35 dB-Hz no channel of the model run
  left pull-in before `PULL_TIMEOUT`. The top-level runs have not been run
  to their end, because with a channel left in pull-in a run lasts about
  2,000 ms of signal (about 11 hours), beyond the runner's time limit. In
  `make regress` both were stopped by the runner's 5,400 s cap after
  459 ms of signal, bit-exact with the model up to then, with 29 channels
  in lock, 2 in overlay sync and 9 in pull-in at 45 dB-Hz and all 40 in
  pull-in at 35 dB-Hz.
- A review of the specification of the time-based lock indicators found
  seven faults that are not fixed (design review, L1 to L7). On
  1 ms pull-in dumps at 35 dB-Hz the PLI averages about 0.47 at zero phase
  error, below `pli_thresh` 0.5. On 20 ms track dumps a 20 ms C/N0 window
  holds two dumps and spans as long as `LOSS_MS`, so one low estimate ends
  lock. No stated `LOSS_MS` both holds lock after an acquisition handoff
  and declares a half-cycle jump within 100 ms. The C/N0 window runs across
  reacquisition entries. A write of `TRACK_MS` in lock keeps the track set
  of the old period, and the specification does not give the order of a
  `TRACK_MS` write and a coefficient bank switch. The lock study's lowest
  channel mean of 30.0 dB-Hz needs rechecking. The TLP result record is
  not in the interface specification. The accuracy runs that pass use 4 ms track dumps. A
  revision of the lock rules for L1, L2, L4 and L6, built outside the
  repository, passed `model/loop_selftest`, `tb/loops_loss_reacq_short`
  and `tb/loops_accuracy_35_tracked` and lost no channel of the lock study
  on seeds 1 to 3. It was not kept, because its longer C/N0 windows read
  every case of `model/loop_scale_35` 1.58 to 2.11 dB low and five of six
  cases of `model/loop_scale_45` beyond the 2 dB tolerance, and its loss
  bound for a removed signal is 150 ms on 10 ms and 300 ms on 20 ms track
  dumps. It also left L3 open.
- After pull-in the narrow track DLL (0.5 Hz) lets the code drift by about
  0.25 chip per second on Galileo and up to 0.45 chip per second on L1C with
  TM61 in the model, so a channel that tracks for several hundred ms loses
  prompt power and, at 35 dB-Hz, lock. The twin drifts the same way, so the
  accuracy runs do not see it.
- The pull-in set of most closed-loop tests locks from a 20 or 30 Hz carrier
  error but not from 40 Hz or more within 200 ms. The set that
  `tb/acq_handoff` uses after a search (PLL 40 Hz and DLL 10 Hz for 1 ms
  dumps, FLL assist 0.05) locked from up to 0.25 chip and 125 Hz in 36 to
  120 ms on 12 model runs, but one run (-0.125 chip, 62.5 Hz, seed 3) left
  lock 24 ms after entering it. A 5 Hz error with 4 ms track dumps makes a
  channel leave lock 28 ms after it enters it. In both runs pull-in hands a
  frequency error of 1.8 or 3.6 Hz to the 5 Hz track loop, whose phase error
  grows until the phase lock flag clears. Neither loop slips. In the first
  run the first lock dump, still integrated without the overlay wipe, also
  puts the four-quadrant PLL half a cycle off.
- `tb/loops_loss_reacq_short` (`make regress`) fails on seed 1. Both
  satellites go off at sample 656,744 once both channels are in lock, and
  when the satellite of channel 6 returns at sample 984,103 both channels
  enter reacquisition. Channel 5 is in pull-in from sample 1,311,453, and
  neither channel reaches lock again before the cycle watchdog stops the
  run at 60,000,001 core cycles, after 179 dumps that were all bit-exact.
  The cause has not been looked into.
- The TLP runs two contexts instead of four. Its latency of 111 cycles fits
  two dumps in flight at one dump every 64 cycles, and four contexts cost
  about 36,800 cells more.
- The loop coefficient memory is not reset, so software must write every
  coefficient word of a channel before its handoff. The channel-state RAMs
  of the TLP, lock estimators and controller use 40 rows of 64 and 113 to
  306 bits of 256, and their rule that a read and a write never meet is
  checked only by simulation assertions.

Replica performance and synthesis:

- The paired SNR-loss estimator reaches its precision only with the pilot
  alone at 86 dB-Hz and Doppler between 1.5 and 4 kHz, and it needs 20 ms
  per pilot to keep every standard error under the test's own 0.05 dB limit
  (10 ms gave 0.055 dB in a full CI run). The
  multipath test's clean pilot settles 0.0099 chip behind the direct path
  against its 0.01 chip limit, and the combined early and late values are
  checked only through the code error.
- `make synth` times the whole design before placement only, on data
  pins at the WC corner, from netlists synthesized unit by unit. It has
  not been run since the lock indicators were averaged over time, the
  reacquisition restart after a dropped update was mended, the snapshot
  gap flag and `ACQ_BLANK` were added, and the blanker's divider, the
  notch's committed separation and status copies and the renamed record
  registers were built. In that run, and in the unit runs of the engine,
  the TLP and the lock estimators, the synchronizer exception also took
  the paths into the record registers of the dump buffer, the TLP and the
  lock estimators, so those paths were not timed. The
  front end alone met 409.2 MHz before placement with the divider and
  before the two notch changes (`make synth-cg_frontend`, 33,033 cells,
  worst setup slack +749.8 ps). The
  synthesis of `cg_top` in one run (`make synth-whole`) has not completed
  on the connected design. The engine's command-issue path has 157 ps of
  slack when the engine is timed alone with its port budgets.
- `cg_engine_acc_pilot` was laid out with its accumulator inputs at 20 %
  of the period, before they moved to 30 %. Its final database was
  re-timed with the present budgets by a separate OpenSTA run, not by
  `make pnr-cg_engine_acc_pilot`, and kept the same worst slacks.
- `make pnr` fails. It lays out the block unit by unit, because the
  block is past 40,000 cells, and the TLP, the acquisition engine and the
  logic of `cg_top` and of the engine top outside their units as the
  partitions of "Synthesis and layout". It fails by name on the lock
  estimators (`PNR_UNBUILT`, 68,283 cells), which are not split and have
  no layout. Of the new builds, `cg_top_own`, `cg_tlp_alu`,
  `cg_tlp_cordic`, `cg_tlp_div`, `cg_tlp_mul`, `cg_acq_cand`,
  `cg_acq_detect` and `cg_acq_decim_mac` pass (`make pnr-UNIT`). These
  miss:
  - `cg_tlp_regfile_bank` (38,289 cells) fails setup on its read ports,
    by up to 222.9 ps at WC with 450 failing outputs after clock-tree
    synthesis, where the run was stopped. The read path runs from the
    sequencer's instruction register through the bank into the ALU and the
    multipliers in one cycle, and the unit-port budgets of 40 % on each
    side leave the bank a fifth of the period. A budget table for the TLP
    like the engine's connection table has not been made.
  - `cg_corr_engine_own`, the engine top's own logic, fails setup at WC
    by 13.7 ps on 11 outputs in its second run (44.6 ps at 4 %
    utilization in the first), from the pipeline's read select through
    the slot selects. Its 6,363 ports set a die of about 100 um for
    568 um2 of cells, and the select fans out across it. The engine's
    connection table gives these selects only 10 % of the period, and the
    partition was laid out with the default 20 %.
  - `cg_tlp_own` has no finished layout. The coefficient macros needed a
    fitted die, global routing overflowed on M6 with pins on M4 to M7,
    and with pins on M4 and M5 detailed routing was ended twice by the
    memory limit while other layouts ran.
  - `cg_acq_own` failed twice: a clock buffer could not be legalized after
    clock-tree synthesis at 40 % utilization, and global routing overflowed
    between its 16 macros at 30 % (32,792 edges).
  - `cg_acq_corr` was ended by the memory limit in detailed routing at
    10.6 GB, and `cg_acq_sum_own` and `cg_acq_decim_front` were stopped in
    global and detailed routing to free memory. `cg_acq_search_own`,
    `cg_acq_decim_back` and the four FFT partitions have not been run. So
    the acquisition engine has no complete layout.
  - Every port of a partition or of a unit laid out inside another has the
    default unit-port budgets, so a path through two of them is checked
    against budgets that do not add up to one period. Such paths are timed
    whole only in `make synth`, before placement.
- Of `PNR_UNITS`, `cg_code_mem` and `cg_dump_arb` pass on the present
  design (`make pnr-cg_code_mem`, `make pnr-cg_dump_arb`), and so does the
  dump queue (`make pnr-cg_dump_fifo`), the channel controller (`make
  pnr-cg_chan_ctrl`) and the record writer (`make pnr-cg_rec_writer`).
  `cg_timebase`, `cg_host_if`, `cg_engine_update`, `cg_engine_pipe`,
  `cg_engine_dump_buf`, `cg_engine_regs` and `cg_frontend` passed in
  earlier runs on the present RTL and were not run again after the flow
  changes here. None of the units of `PNR_UNITS` that passed before was
  run again after the partitions were added, which change the settings of
  partitions only. `cg_engine_acc_boc6` and `cg_engine_meas` pass with the budgets of the
  connection table (`make pnr-cg_engine_acc_boc6`, `make
  pnr-cg_engine_meas`, +9.1 ps of setup slack at WC from `read_slot_i` to
  `read_data_o`), and `cg_engine_acc_pilot` passed with the earlier
  budgets (above). `cg_replica` passes (`make pnr-cg_replica`). The pipeline passes with 3.0 ps
  of setup slack at WC on the dump claim (`claim_ok_i` to
  `meta_valid_o`).
- The units of `CG_HOLD_UNITS` need many hold buffers on their input
  paths, because their dies are set by macros or pins and the 5 % minimum
  input delay is counted from the ideal clock edge: 876 in the code
  memory (4,900 cells after layout), 2,743 in the channel controller,
  6,557 in the record writer and 2,850 in the dump queue after clock-tree
  synthesis. `syn/cts_repair.tcl` lets the repair insert up to 60 % of the
  instance count. In the record writer, 188 of the 270 endpoints that the
  repair log samples are write-data pins of the dump buffer's macro, whose
  hold time is 50 ps at both corners and which take the record from
  `dump_i` through a few gates. Registers on the falling clock edge
  in front of the macro pins in `cg_ram_sp` would remove those buffers,
  and have not been tried.
- `open_loop_one` fails on the stitched netlist (`make gate-open-loop`).
  The Verilator build of `make gate-build` fits the 6 GB limit with every
  unit a library of its own (Verilator's hierarchical mode, `make
  gate-build-hier`, passed 5.7 GB while parsing the whole netlist and
  failed). Stimulus: seed 1 of the test on that build. Expected: the
  strobe samples after reset match a run of requantized ADC samples, as
  on the RTL. Seen: no run matches from core cycle 245 on (strobe 0
  carries (0, 0) where ADC sample 8 requantizes to (1, -2)). The run had
  not finished, and the cause, in the front-end netlist or in the
  evaluation of the two-clock front end through its library wrapper, has
  not been looked for.
- `make gate-reset-random` fails. From random start states on seeds 1 to
  4 the whole netlist leaves reset with the same control word, but seed 3
  ends the 400 core cycles with `update_ready` low where seeds 1, 2 and 4
  have it high. Stimulus: both resets held 40 core cycles with every input
  low, then released. Expected: one course of the control outputs on every
  seed. Seen: two courses. Whether the ready follows the channel field of
  an update that is not valid, which would make this harmless, has not
  been checked.
- The reset check from X in Icarus runs on each unit netlist alone (`make
  gate-reset`), because Icarus passed 13.8 GB while elaborating the whole
  one (`make gate-reset-top`) and was stopped. Its result is from a
  netlist whose channel controller, lock estimator, record writer,
  acquisition engine and glue were older than their sources. The logic of
  `cg_top` itself (reset and event synchronizers, dump queue, update
  routing and interrupt collection) has been checked only from random
  start states in Verilator (`make gate-reset-random`, above).
- The whole engine has not been synthesized alone since the dump claim
  moved into pipeline stage S1, so its figure in the results table (`make
  synth-cg_corr_engine`, +157 ps) comes from the design before. The
  stitched top of `make synth` uses the present parts.

Other:

- `make regress` was run in full on this design (JOBS=5, 7,502 s wall,
  33,303 processor seconds in tests): 47 of its 56 tests passed and the 9
  listed ones failed as listed (`tb/loops_accuracy_35`,
  `acq_search/search_review_a2`, `model/acq_trials_review_a2`, both
  pull-in trials and both pull-in plans, `tb/loops_loss_reacq_short` and
  two parts of `model/loop_scale_45`). Rows of the results table that name
  an earlier design still give that design's figures.
- The whole `.ci/run` must stay within 10,000 processor seconds to finish
  in CI's 120 minutes on two cores. The full run of the table in "Running
  the checks" took 5,334 processor seconds, an earlier one at a load of 10
  to 15 from other jobs took 8,947, and the last one, beside two layout
  jobs, took 8,587 (5,562 of them in `make test`). The two-level accuracy run
  (about 3,000 processor seconds) and `tb/replica_snr_loss` (about 900)
  fit the first figure but not the second, so both stay in `make
  regress`, and `make test` does not measure the tracking-accuracy and
  SNR-loss targets, against review finding C1. The short forms of the
  other closed-loop runs (about 4,500 processor seconds together) are not
  in `make test` either.
  The top-level bench spends about 92 % of its time in the design itself
  (profile of `tb/loops_accuracy_levels` with its 40 twins running), 2.6 %
  in the Verilator runtime, 1.7 % in the harness, 1.7 % in the twins, 1.2 %
  in the model and 0.2 % in the signal synthesizer, so only a faster
  design evaluation can bring them back.
- The wall-clock limits of the test runner and of `make mutants` assume a
  machine that is not oversubscribed. At a load of 30 on 8 cores
  `acq_search/search_trials_l1c_42` was stopped after 180 processor seconds
  of its 1,520 s limit.
- The testbench does not compare the ring registers and interrupt bits that
  depend on memory timing on every read, only at quiet moments.
- The record path's dump buffer holds 40 dump records, one for every
  channel. `tb/integrity_dump_burst` shows 40 channels dumping on one sample
  eight times with no record lost, exactly 160 records dropped by a ring too
  small for the bursts, and exactly 40 lost at the buffer when `wready` is
  held over two bursts.
- A slot that drops a loop update with `UPDATE_DISCARD` keeps the
  `CHANNEL_LOST` and `STATE_CHANGE` bits that the controller raised when it
  handed the update on (`tb/loops_stale_lost`). The restart of the command
  clears the controller at the next dump, which starts the reacquisition
  pattern again at entry 0, so software must read `CH_STATUS` to know the
  state of such a channel.
- After a core reset the first mark that the synchronizer can show comes
  after `R(0)`, so no top-level test gives a mark flagged invalid before the
  first strobe. The model and the model self-test cover that case.
- A write to a busy coefficient bank answers SLVERR (`tlp_tb/bank_busy` and
  `tb/integrity_coef_banks`). A bank named by a committed set becomes busy
  only on the sample that copies the set, not at the commit (review
  finding I3). A host that writes that bank between the commit and the
  copy therefore has the words served before the copy sample accepted and
  the later ones refused. Every dump that the channel integrates after the
  copy is then processed with a set whose accepted words are new and whose
  refused words hold what the bank held before, which is undefined if the
  bank was never written after power-on. Every refused word answers SLVERR,
  but no register shows which words were taken, so software must keep the
  response of every write. To recover, it writes the whole set into the
  other bank once `COEF_STATUS` shows that bank free, and commits the
  switch back. The specification requires the bank to be
  written before the commit, so only a host that breaks that rule meets
  this. Making the bank busy from the commit would remove it, and has not
  been done.
- The engine testbench sends a loop update as soon as the model has taken
  the strobe of the previous update's apply sample, up to 18 cycles before
  the engine steps the slot for it. An update sent that early replaces the
  pending one in the design, as the specification says, but not in the
  model. The step tests (`engine_tb/step_*`) wait four samples, and the
  older engine tests have no such guard.
- PPS edges and event stamps refer to the sample at the ADC port. The
  top-level tests (`tb/time_ref_*`) and the unit bench `time_tb` check the
  residual only in its form for a simulation without delays, because their
  clocks have no jitter and their synchronizers never resolve late.
- `make coverage` runs a short subset of the tests to stay within its
  budget of 1,200 processor seconds. One unit stays under 90 % on its
  own. The lines of `rtl/record` reach 86.7 %, because the acquisition
  record layout needs a top-level search, and the measurement record
  layout's lines are counted as missed although two measurement records
  are written. The test plan lists the modules under 90 % and the tests
  left out with their cost. The figure of processor time varies by about
  a quarter from run to run on a shared machine. `tb/fe_count_clear_short`
  is not in the coverage runs.
- The proofs of the record writer are bounded (25 cycles for the whole
  writer and 13 for its burst engine). The writer proof reaches the first
  response and the cycle after it, but no pointer move or record of two
  bursts, so the write-pointer and multi-burst rules are checked by the
  harness bench only. The sample FIFO is proved only
  with at least two read-clock edges between write-clock edges, and a
  stale sample that carries number zero would not be caught. The dump
  service bound is proved with the queue drained every fourth cycle, not
  at the TLP's one dump per 64 cycles. The stage reports a run over its share of 400
  processor seconds without failing, and at a load average of 13 to 15 it
  has taken up to 442.6.
- A 20 ms dump cannot saturate a 26-bit accumulator (a sample adds at most
  28), so the saturation test stops the code NCO to integrate for 1.3 M
  samples.
