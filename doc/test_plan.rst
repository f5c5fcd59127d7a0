Test plan
=========

The block is verified against one transaction-level reference model in C++
(``dv/model``), written from the interface specification alone. The model is
bit-exact in fixed point and runs sample by sample, so every dump, register
read and measurement latch of the RTL is compared with it bit for bit. The
testbenches drive the RTL from random initial state (Verilator
``--x-initial unique`` with ``+verilator+rand+reset+2``) with assertions on,
on fixed seeds, and every test prints its progress and ends with a line of
the form ``N passed, N failed``.

You run the per-landing tests with ``make test`` and the longer runs with
``make regress``. Each builds the suites below side by side and runs every
test of its tier as its own job. Tests listed in
``dv/known_failures.txt`` still run in either tier, and their failures are
reported but do not fail the target.

Test tiers
----------

The tier of a test is the third column of ``dv/test_weights.tsv``
(``test`` or ``regress``). A test that the file does not list belongs to
``make test``, so a new test runs on every landing until it is moved.
``scripts/run_tests.sh`` selects by that column (``TIER=test``,
``TIER=regress`` or ``TIER=all``), and a row named ``suite/test@N`` adds a
run of that top-level test with seed N. ``make regress`` builds only the
suites that hold one of its tests.

``make test`` runs every unit bench, the model self-tests and the directed
and random top-level tests, and it measures the stated targets in the
tests below, except the tracking accuracy and the replica SNR loss. Those
two runs stay in ``make regress`` because the whole CI run would otherwise
use more than 10,000 processor seconds (see `Run time of the checks`_),
which leaves part of review finding C1 open. You must run them with
``make regress``.

.. list-table::
   :header-rows: 1

   * - Target
     - Test
     - Tier
   * - tracking accuracy at 45 dB-Hz and at 35 dB-Hz, 40 channels, 50 ms
       after lock
     - ``tb/loops_accuracy_levels``, ``tb/loops_accuracy_45``,
       ``tb/loops_accuracy_35_tracked``
     - regress
   * - replica SNR loss
     - ``tb/replica_snr_loss``
     - regress
   * - dump-to-update time, 40 dumps on one sample
     - ``tb/loops_all40_latency``
     - test
   * - search time
     - ``acq_top_tb/galileo``, ``acq_top_tb/l1c``
     - test
   * - detection at 42 dB-Hz
     - ``model/acq_trials_galileo_42``, ``model/acq_trials_l1c_42``,
       ``acq_search/search_trials_galileo_42``,
       ``acq_search/search_trials_l1c_42``
     - test

``tb/loops_accuracy_levels`` hands 40 channels off exactly onto eight
Galileo pilots at 45 dB-Hz (five channels each) with lock settings that
reach lock a few dumps after the first C/N0 estimate (``PULL_QUAL`` 1,
``OVL_CONFIRM`` 2, ``OVL_ERRORS`` 0). Each channel is compared with a twin
started from its slot for 50 ms, the signal then drops to 35 dB-Hz, and
fresh twins compare another 50 ms. Every channel must be beside its twin
within 150 ms of the handoff and within 5 ms of the drop. It measures
both levels at the cost of one pull-in. With the lock indicators on a time
base it keeps the specification's lock settings (a 20 ms C/N0 window and a
16 ms PLI), so lock comes later than with the short tests' settings. A
run with these settings is estimated at about 3,000 processor seconds, so
it runs in ``make regress`` with the two separate accuracy runs.

The test prints ``part 45_dBHz`` and ``part 35_dBHz`` with the errors of
each level. A known issue can name one part (``suite/test:part`` in
``dv/known_failures.txt``), and the runner then counts the failure as known
only when the errors of the failed parts add up to all of the test's
errors. A failure at 45 dB-Hz, a crash or a failed closing check therefore
fails ``make test`` while the 35 dB-Hz part is a listed failure, and so
does a failed assertion of the design in either part. The closed-loop
model self-tests ``model/loop_selftest`` and ``model/loop_scale_35`` and
``_45`` print a part for each case in the same way, and their known issues
name only the cases that miss.

The short closed-loop tests ``tb/loops_*_short`` reach lock, the half-cycle
step, the overlay match, the bump-jump step and the loss of lock within
fewer dumps of an accurate handoff than their long runs (see `Tests`_), and
compare every dump, TLP result and update with the model. They take about
half the cycles of the long runs, which is still too long for the budget,
so they run in ``make regress`` as well, together with
``tb/loops_mode_change``, ``tb/accum_saturation``,
``tb/multipath_discriminators``, ``tb/dump_periods`` and
``tb/records_tracking_one`` (``tb/records_tracking_all40`` stays).
``tb/open_loop_one`` is also in ``make regress``, because every ``make
test`` build runs it as the training run of the profile-fed bench, and a
failure there fails the build.

``make regress`` holds the longer runs:

.. list-table::
   :header-rows: 1

   * - Group
     - Tests
   * - pull-in at 35 dB-Hz
     - ``tb/loops_accuracy_35``
   * - pull-in from a search result's accuracy, and the reported C/N0
     - ``tb/pullin_trials_45``, ``tb/pullin_trials_35``,
       ``tb/cn0_report_short``
   * - full closed-loop runs
     - ``tb/loops_galileo_lock``, ``tb/loops_l1c_lock``,
       ``tb/loops_large_doppler``, ``tb/loops_half_cycle``,
       ``tb/loops_overlay_search``, ``tb/loops_bump_jump``,
       ``tb/loops_loss_reacq``
   * - search and handoff from the ADC port
     - ``tb/acq_handoff``
   * - long acquisition cases
     - ``acq_search/search_strong``, ``acq_search/search_review_a1``,
       ``acq_search/search_review_a2``, ``acq_search/search_review_a2_notch``,
       ``acq_search/search_epoch_in_span``, ``acq_search/search_l1c_m10``,
       ``acq_search/search_l1c_n2``, ``model/acq_trials_review_a2``,
       ``model/acq_trials_review_a2_notch``, ``model/acq_trials_l1c_long``,
       ``model/acq_margins_l1c_42``, ``model/acq_false_alarm_l1c``
   * - more seeds
     - ``tb/fe_notch_two_cw`` and ``tb/fe_commit_random`` with seeds 2 and 3

You must run ``make regress`` before a release and after any change to the
replica, code memory, timebase, update delivery, loops, front end or
acquisition engine. A figure that it measured names ``make regress``.

Suites
------

.. list-table::
   :header-rows: 1

   * - Suite
     - Design under test
     - Stimulus
   * - ``model``
     - the reference model itself
     - values worked out from the specification
   * - ``engine_tb``
     - one correlator engine with its code memory
     - strobes with random gaps of 10 to 14 cycles, register bus with random
       idle gaps, loop updates, dump sink with random backpressure
   * - ``tb``
     - ``cg_top``
     - both clocks at 10:1 with a seeded phase, ADC samples from the signal
       synthesizer, AXI4-Lite master with random valid and ready timing,
       resets of each domain
   * - ``tlp_model``, ``tlp_tb``
     - the TLP model and the tracking-loop processor on its own
     - dumps with random accumulators, modes and coefficients, result sink
       with random backpressure
   * - ``ctrl_tb``
     - the channel controller on its own
     - lock estimator results set by the test, register bus, update sink with
       random backpressure
   * - ``lock_tb``
     - the lock estimators (``cg_lock_est``) alone
     - TLP results of 40 channels with pilots in Gaussian noise, random dump
       and code periods, exponents 0 to 10 and random gaps, lock result sink
       with random backpressure. Every lock result is compared with the lock
       estimator model (``cg::LockModel``)
   * - ``rec_tb``
     - the dump buffer of the record writer (``cg_rec_dump_buf``) alone
     - dump records of random content pushed and popped with random
       probabilities, gated by the full flag as in ``cg_rec_writer``, and
       compared with a queue kept by the bench
   * - ``fe_tb``
     - the two notch filters of the front end, chained as in ``cg_frontend``
     - one word every ten cycles, a quarter of them up to twelve cycles
       later, from ``dv/fe_tb/notch_vectors.cpp``, which
       runs the notch pair of the front-end model, so the bench and the top
       level check the same arithmetic. It also gives every output word,
       ``zs``, band power and locked flag
   * - ``time_tb``
     - the front end and the timebase, with the reset and event
       synchronizers of the top level
     - both clocks at 10:1 with the ADC edge at each eighth of a core cycle,
       ADC samples that carry their own number, resets of either domain,
       event rises and timebase register accesses. Expected stamps, PPS
       edges and flags come from the rules of the specification applied to
       the strobes seen, and each one is also checked against the ADC edge
       that took its sample

The signal synthesizer builds the Galileo E1-C pilot as CBOC('-') and the
E1-B data as CBOC('+'), and the L1C pilot as TMBOC (BOC(6,1) on chips 0, 4,
6 and 29 of every 33) with BOC(1,1) data, from the composite formulas and
power splits of "1-Bit Processing of Composite BOC (CBOC) Signals and
Extension to Time-Multiplexed BOC (TMBOC) Signals" (ION NTM 2007, section
"Presentation of CBOC and TMBOC Signals and their Main Tracking
Performances"). Codes and overlays are seeded random sequences loaded through the
host path. It adds Doppler with code Doppler, thermal noise at a set C/N0, a
reflected path, CW interferers, DME-like pulse pairs, an antenna power step,
an RF gain set by ``agc_gain``, a DC offset on each rail and 8-bit ADC
quantization.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``model/selftest``
     - requantizer, carrier table, tap signs, a closed-form dump, saturation,
       register rules, command lead check, stale-update discard, measurement
       banks, ring registers, record layouts, event stamps and PPS
   * - ``engine_tb/update_basic``
     - loop updates with frequency words, code and carrier steps, dump period
       and overlay wipe, each on its apply sample
   * - ``engine_tb/update_and_cmd_same_sample``
     - a loop update and a host command on one sample, loop update first
   * - ``engine_tb/second_cmd_pending``
     - SLVERR for a second command while one is pending, and the lead check
       at distances 0, 63, 64, 2^31 - 1 and 2^31
   * - ``engine_tb/stale_update_after_handoff``
     - an update computed before a handoff is dropped whole
   * - ``engine_tb/late_update``
     - an update after its apply sample is applied late and flagged
   * - ``engine_tb/update_overrun``
     - a second update replaces a pending one and is flagged
   * - ``engine_tb/dump_backpressure``
     - a slot that dumps twice while its entry is held drops the second dump
   * - ``engine_tb/all_slots_same_sample``
     - ten slots dumping and updating on one sample
   * - ``engine_tb/code_step_window``
     - code steps of -128 and +127 around word boundaries, an overlay word
       boundary, the overlay wrap and the code epoch
   * - ``engine_tb/step_boundary_sizes``
     - every code step from -128 to +127 by loop update and by host command,
       and summed pairs of both on one sample, placed on the dump sample,
       up to ten samples before the boundary or after it, while all ten
       slots dump on one sample into a sink that takes a dump one cycle in
       16; no dump dropped, no ``DUMP_OVERRUN``, no two dumps of a slot
       within 900 samples
   * - ``engine_tb/step_boundary_periods``
     - random steps by update, command or both on 120 consecutive
       boundaries, on the boundary sample or up to three samples from it,
       with dump periods of 1, 2, 3, 4, 5, 10 and 20 ms on codes of 1, 4 and
       10 ms, so steps cross boundaries that count, end an integration or
       end a code period
   * - ``engine_tb/host_step_stale_dump``
     - an NCO command with a 1.5-chip step one chip before a boundary and
       before a code epoch makes a step dump with the old ``cmd_seq``, whose
       update 512 samples later is discarded with ``UPDATE_DISCARD`` while
       the host words stay; the same with an older update pending, and a
       command that crosses again a boundary that a step has just taken
       back, which makes no dump
   * - ``engine_tb/reset_mid_traffic``
     - a core reset under traffic and an access in the first cycle after it
   * - ``engine_tb/random_mix``, ``engine_tb/random_mix_tight``
     - random commands, updates, commits and code rewrites of idle slots
   * - ``engine_tb/step_boundary_sweep``
     - ten slots on one code phase dump on the same sample, and each takes a
       code step on a sample from six before to five after it: every size
       from -128 to 127 with 1 ms dumps, the sizes -128, ±65, ±64, ±63, ±1
       and 127 on each side with dump periods of 1, 4 and 20 ms, by update,
       by host command and by both on one sample (up to four chips), with
       the overlay wiped across code epochs. The opposite step in the middle
       of the millisecond puts the slots back on one phase
   * - ``engine_tb/step_back_then_forward``
     - a step back on or just after the shared dump sample with the code NCO
       stopped, then a step forward over the same boundary 64 samples later
       by update or 104 samples later by host command: exactly one dump per
       slot for that boundary
   * - ``engine_tb/step_back_dump_20ms``
     - 20 ms dumps with a 4 ms code, steps back and forward over the
       boundaries that do not dump: every dump stays on the code epoch, five
       code periods after the last
   * - ``engine_tb/host_step_stale_update``
     - a host step of 64 to 127 applied on the first sample of the last chip
       before a dump boundary: the step dump carries the old ``cmd_seq``,
       its update is discarded with ``UPDATE_DISCARD``, the host's carrier
       word stays, and the next dump carries ``restart`` and the new
       ``cmd_seq``
   * - ``engine_tb/saturation_stopped_code``
     - full-scale samples (7, 7 after the requantizer) on a slot whose code
       NCO is stopped on one chip, until the model flags saturation after
       about 1.2 M samples. The code NCO is then restarted, and the dump
       that closes the integration carries the saturated flag and clamped
       values, bit-exact with the model. The next dump is not saturated
   * - ``engine_tb/nco_on_code_epoch``
     - host NCO commands applied on the sample that opens a code period with
       a dump, and one sample before and after it, every dump bit-exact
   * - ``tb/reg_smoke``
     - identification, reset values, SLVERR rules, W1C and ``irq``
   * - ``tb/axil_random``
     - AXI4-Lite with random valid and ready timing on all five channels
   * - ``tb/open_loop_one``
     - one channel on a Galileo pilot, open loop, every dump bit-exact
   * - ``tb/open_loop_all40``
     - all 40 slots at once
   * - ``tb/replica_kinds``
     - every pilot replica selection, BOC(6,1) blanking and sign inversion
       on TMBOC and CBOC signals
   * - ``tb/code_lengths``
     - code periods of 4 ms (4,092 chips) and 10 ms (10,230 chips)
   * - ``tb/dump_periods``
     - dump periods of 1 and 20 ms
   * - ``tb/overlay``
     - an overlay bit transition, an overlay word boundary and the overlay
       wrap with overlay wipe on
   * - ``tb/code_step_minus2``
     - an NCO command with a code step of minus two chips, and positive steps
   * - ``tb/cmd_on_epoch``
     - a host command applied on a code-epoch sample
   * - ``tb/accum_saturation``
     - a strong CW at the tracked frequency saturates the accumulators
   * - ``tb/code_load_while_running``
     - code loaded for one channel while the others run bit-exact
   * - ``tb/reset_adc_mid``
     - ADC reset under traffic: the sample gap is flagged, no sample index
       repeats, an access in the first cycle after the reset
   * - ``tb/reset_core_mid``
     - core reset under traffic and an access in the first cycle after it
   * - ``tb/handoff_running``
     - a handoff to a running channel discards the old integration
   * - ``tb/cmd_apply_passed``
     - a command whose apply sample has passed answers SLVERR
   * - ``tb/commit_protocol``
     - setting writes during a commit answer SLVERR, and a dump between
       uncommitted writes changes nothing
   * - ``tb/handoff_new_length``
     - a handoff from a 10 ms code to a 4 ms code at chip 3,500 uses the new
       length from its start sample
   * - ``tb/measurements``
     - epochs at a host-set period, one on a dump sample and one on a
       handoff's apply sample, every channel's latch read back
   * - ``tb/epoch_drop``
     - both banks full, dropped epochs counted and left without a trace,
       single epochs with a period of 0, SLVERR while no bank is readable
   * - ``tb/meas_read_during_stall``
     - epochs while the host reads with random valid and ready timing
   * - ``engine_tb/acq_reads``
     - the code memory's acquisition read port against the words the host
       wrote, beside refills, host traffic and a core reset
   * - ``tb/fifo_overflow``
     - an ADC clock faster than one tenth of the core clock: strobes exactly
       ten cycles apart, dropped samples, ``FIFO_OVERFLOW`` and its W1C
   * - ``time_tb/latency``
     - every strobe against the ADC edge of its sample at 27 clock phases,
       each run crossing three ADC resets and a core reset:
       ``R(n) <= T(n) < R(n) + 1``
   * - ``time_tb/marks``
     - 600 rounds of marks on both inputs at random cycles, ADC resets of 1
       to 40 ADC cycles with marks inside them, and core resets. Every mark
       is published ``L + 1`` cycles after its rise with the stamp and valid
       bit of the rule, a valid mark lies within one cycle of its sample at
       the ADC port, and an invalid one has no sample at the port that
       reached a strobe. One stamp is read back through ``EVENT1_*``
   * - ``time_tb/pps``
     - pulses every 13 samples across 40 ADC resets: every rise from the
       strobe ``D`` samples ahead, every pulse with its strobes in step at
       the port time of its sample, and ``PPS_STATUS.invalid`` and
       ``PPS_INVALID`` after each reset
   * - ``time_tb/lead``
     - the reset ``PPS_NEXT`` enabled before the first strobe is skipped,
       ``PPS_NEXT`` at ``D - 1``, ``D`` and ``D + 1`` samples beyond the next
       strobe, and a period of one sample with phase 15, whose starts
       overlap
   * - ``tb/time_ref_resets``
     - twelve resets of the ADC or core domain alone at ten release phases
       and FIFO fills raised by up to three samples: every strobe's ADC
       edge within ``[R(n), R(n) + 1)``, marks at every cycle of two samples
       stamped as the model gives and within one cycle of their sample at
       the ADC port, and each pulse rising in ``R(n_p) + 1 + phase``
   * - ``tb/time_ref_adc_window``
     - marks 1, 0 and -1 cycles from an ADC reset assertion, at 50 to 52
       cycles before it, inside the reset and in the refill after it, with
       pulses whose run the reset breaks: valid bits, ``PPS_STATUS`` and ``PPS_INVALID`` against
       the model, and no mark more than 51 cycles before the reset flagged
       invalid
   * - ``tb/time_ref_pps_lead``
     - ``PPS_NEXT`` at its reset value 0 with a period, and single pulses
       written 2 to 14 samples ahead while running: every one is sent or
       skipped with ``PPS_STATUS.skipped``, never held
   * - ``fe_tb/notch_lobes``
     - two CW interferers at +6.05 and -6.2 MHz, 40 dB above the noise, each
       tracked by its own notch in auto mode over 6,000 samples, notch 1 on
       the cascade error once it is applied
   * - ``fe_tb/notch_same``
     - one CW at +6.1 MHz that both notches start on, notch 1 watching:
       notch 2 restarts by the separation rule each time both lock. In
       every cycle of every ``fe_tb`` test, notch 2's ``z``, band power and
       lock flag must each show the value that the last finished sample or
       the sample in flight leaves
   * - ``fe_tb/notch_watch``
     - the two CWs of ``notch_lobes`` with notch 1 on and notch 2 watching,
       so notch 1 takes the error that notch 2 forms but does not apply
   * - ``fe_tb/notch_alone``
     - the two CWs with notch 1 on and notch 2 off, so notch 1 steps on its
       own error
   * - ``model/fe_selftest``
     - the front-end model in its reset state against the plain requantizer,
       the notch figures of the specification on the model and its twin,
       the two CWs of ``tb/fe_notch_two_cw`` on three noise seeds, and the
       automatic blanker threshold against a separate implementation of the
       blanker rule and values worked out from the specification: fully blanked
       windows from 1,000
       and from 0, the start at 150 and the burst of
       ``tb/fe_blank_auto_low_start`` and ``tb/fe_blank_auto_burst`` on
       three noise seeds, 600 samples of (0, 0) followed by noise of 2 to 4
       ADC LSB and a start at 0 on noise of 2 to 7 ADC LSB (both with a hold
       of 0, six seeds each, settled within 20 % of four times the mean
       magnitude above 0 of the rounded Gaussian samples), noise of 0.1 to
       32 ADC LSB with holds of 0, 20 and 255 from 0 and from 4,095 (under a
       quarter of the samples of windows 21 to 40 blanked), and the committed
       sample of ``tb/fe_blank_commit_restart``
   * - ``tb/fe_dc_removal``
     - DC offsets of 9.3 and -5.6 ADC LSB removed from the stream, with the
       time constant changed and symmetric rounding turned on mid-run
   * - ``tb/fe_agc``
     - the AGC loop closed through the RF gain model, from gain words 0 and
       63, then under a 10 dB step of input power, then frozen
   * - ``tb/fe_blanker``
     - DME-like pulse pairs blanked, ``BLANK_COUNT`` against the blanker
       rule applied to the ADC samples, the automatic threshold and
       ``BLANK_RATE``
   * - ``tb/fe_notch_two_cw``
     - two CW interferers 40 dB above the noise near the BOC(6,1) lobes,
       each tracked by its own notch in auto mode, with the tracked
       frequencies, the suppression and the channel's prompt power
   * - ``tb/fe_jammer_saturation``
     - the same jammers with the notches off: ``REQ_CLIPS`` against the
       requantizer formula, no saturation flag on 1 ms dumps, then the
       notches on from a known sample
   * - ``tb/fe_stage_bypass``
     - every stage turned on and off on known samples, the requantizer
       bypassed and enabled again with each strobe checked against the
       formulas, an immediate commit, and the SLVERR and cancel rules of a
       pending commit
   * - ``tb/fe_reset_adc_notch``
     - two ADC resets alone while both notches track: state, lock and
       ``FE_SAMPLE`` carry on, and ``FIFO_OVERFLOW`` stays clear
   * - ``tb/fe_adc_reset_overflow``
     - 24 ADC resets alone, of 1 to 24 ADC cycles at random phases, every
       second one after a real overflow: ``FIFO_OVERFLOW`` stays clear and
       ``SAMPLE_GAP`` is raised each time
   * - ``tb/fe_stages_short``
     - every cleaning stage on together for eight AGC windows of 256 samples
       with a DC offset, pulse pairs and the RF gain model, the gain word
       written to 0 and then 63, a scale that clips, window exponents below
       and above their range, the bypass with the loop frozen, a cancelled
       commit and an immediate one. The harness compares every strobe and
       register access with the model, with no channel running
   * - ``tb/fe_count_clear_short``
     - the run of ``fe_stages_short`` with ``BLANK_COUNT`` and ``REQ_CLIPS``
       cleared by host writes while pulse pairs are being blanked (seeds 1
       and 2). A clearing write may belong to any sample from one before to
       three after the last strobe, so the harness accepts the model's
       count plus the difference that a clear on each of those samples
       leaves, and a later read keeps only the differences it matches
   * - ``tb/fe_blank_auto_burst``
     - the automatic threshold on noise of 20 ADC LSB per rail from
       ``BLANK_CTRL`` 2,000 with a hold of 20, factor 16 and windows of 256
       samples, then a burst of 600 full-scale samples. After eight windows
       ``BLANK_THRESH`` must lie in the noise band and ``BLANK_WINDOW`` must
       read 0. Nine windows after the burst ``BLANK_THRESH`` must lie in the
       band and within 20 % of its value before the burst, which is more
       than four standard deviations (68) of the difference between two
       windows, and ``BLANK_WINDOW`` must read at most 42. Over the next two
       1 ms dumps fewer than half the strobes may be (0, 0), and the prompt
       and edge power of each of four open-loop channels must be above 0
   * - ``tb/fe_blank_auto_low_start``
     - the same noise and settings from ``BLANK_CTRL`` 150: ``BLANK_THRESH``
       must enter the noise band within six windows and stay in it up to
       window 12, with at most 42 samples blanked in each window from window
       8 on, and the strobes and dumps must then carry the noise as above.
       Each fully blanked window doubles the threshold, so it passes 1,200
       within four windows
   * - ``tb/fe_blank_auto_dropout``
     - the automatic threshold settled on noise of 20 ADC LSB per rail from
       ``BLANK_CTRL`` 2,000 with a hold of 0, factor 16 and windows of 256
       samples, then 600 samples of (0, 0) from 100 samples into a window and
       noise of 2 ADC LSB per rail after them. Before the zeros
       ``BLANK_THRESH`` must lie in the noise band and ``BLANK_WINDOW`` must
       read at most 4. The window of 100 noise samples and 156 zeros must
       give the noise value, because zeros are left out of the mean, and the
       window that holds only zeros must raise the threshold to ``2t + 1``.
       In the 21 windows after the zeros ``BLANK_THRESH`` must enter the
       band of the weak noise within four windows and stay in it, and from
       the window after it enters ``BLANK_WINDOW`` must read at most 4. With
       ``FE_CTRL`` at 160, the strobes and dumps must then carry the noise
       as above. No nonzero magnitude lies below 16, so the window that
       holds the end of the zeros leaves at least 64, and from there the
       next window reaches the band
   * - ``tb/fe_blank_auto_zero_start``
     - ``BLANK_CTRL`` 0 with a hold of 0 and the other settings above, on
       noise of 4 ADC LSB per rail. ``BLANK_THRESH`` must read exactly 1, 3,
       7, 15, 31 and 63 after windows 1 to 6, because a threshold below 32
       passes under 9 % of this noise. It must enter the band within 11
       windows and stay in it up to window 24, with at most 4 samples
       blanked in each window after it enters. With ``FE_CTRL`` at 80, the
       strobes and dumps must then carry the noise as above
   * - ``tb/fe_blank_commit_restart``
     - the automatic threshold settled on the noise from ``BLANK_CTRL``
       3,000, then ``BLANK_CTRL`` 3,000 with a hold of 5 committed on sample
       ``j`` while samples ``j - 8`` to ``j + 8`` have a magnitude of 2,000
       (I 125, Q alternately 60 and -60 ADC LSB). The strobes of ``j - 8`` to
       ``j - 1`` must be (0, 0) and those from ``j`` on must carry the
       requantized sample, ``BLANK_COUNT`` must rise by exactly 8 across the
       span, ``BLANK_THRESH`` must read 3,000, and each of the four channels
       must compare a dump across ``j`` with the model
   * - ``tb/fe_blank_auto_random``
     - 24 commits that keep ``blank_auto`` set, on random samples and a
       quarter of them immediate, with random thresholds (64 to 4,095),
       holds (0 to 40), factors (4 to 40), rate limits (0 to 300), windows
       of 256 to 1,024 samples and DC removal on or off, on noise with
       DME-like pulse pairs. Three quarters of the timed commits have a
       short pulse across the committed sample, and full-scale bursts of
       300 to 1,500 samples blank whole windows. Every strobe, dump and
       register read is compared with the model. At least three committed
       samples must lie between the old threshold in force and the new
       ``BLANK_CTRL.threshold``, counted on the model, so that the run
       tests the restart on the committed sample
   * - ``tb/fe_commit_random``
     - 36 commits at random samples, each of a random subset of the staged
       front-end settings: every stage bit on and off, notch modes 0 to 3
       with starts and stops of both notches, the DC shift, the blanker
       threshold and hold, the AGC window and targets, the notch settings,
       the separation and the scale. Some are immediate, and others fall on
       the first or the last sample of an AGC window or on the first
       samples after a pulse. The signal holds noise, a CW near the upper
       BOC(6,1) lobe, pulse pairs and a DC offset, with the RF gain model
       on and three channels dumping. Every front-end state register is
       read after each commit, and ``blank_auto`` stays clear. Seed 10 also
       runs in ``make test``, and seeds 2 and 3 run in ``make regress``
   * - ``tb/replica_snr_loss``
     - post-correlation SNR loss of every pure replica on the CBOC and TMBOC
       pilots, across 40 channels, against the model's expressions (see
       `Replica performance`_)
   * - ``model/snr_selftest``
     - the paired SNR loss estimator on the model, its mean against the
       expressions and its standard error against the spread over 30 seeds
   * - ``tb/dual_combination``
     - the TLP's combined prompt and code error against a double-precision
       composite correlation, for CBOC, blanked TMBOC and TM61 mode
   * - ``tb/multipath_discriminators``
     - the TLP's dot-product and double-delta code errors against the
       double-precision twin with a reflected path at six delays, and the
       error envelope
   * - ``tb/axi_mem_check``
     - the testbench memory against a software master: W ahead of AW,
       response delays and stalls, reordering across IDs only, injected
       SLVERR and DECERR, and a report for every broken burst rule
   * - ``tb/records_meas_one``
     - ADC samples to measurement records of one channel in ring 0, with a
       wrap, one-unit bursts below a 4 KB boundary and a memory with random
       timing and stalls; ``MEAS_RELEASE`` refused while the writer owns the
       banks
   * - ``tb/records_meas_all40``
     - measurement records of 40 running channels
   * - ``tb/records_stall_state``
     - a stop and a handoff between an epoch and its record while the
       memory stalls through three epochs; each record holds its own epoch
       and drops are counted
   * - ``tb/records_ring_full``
     - a full ring drops whole records, counts them and shows the gap in
       the sequence numbers; writing resumes once ``READ`` moves
   * - ``tb/records_error_restart``
     - SLVERR inside a record stops ring 0, ``WRITE`` stays before the
       record, later records are dropped, and the ring restarts at ``WRITE``
   * - ``tb/records_dumps``
     - dump records of enabled channels in dump stream order, then DECERR on
       ring 1 while ring 0 carries on
   * - ``tb/records_pps_events``
     - ``pps_out`` edges for several phases and widths, started six strobes
       ahead as the model gives them, and event marks at every offset from
       a strobe on one input and on both
   * - ``tb/records_reset_adc``
     - ADC reset while records flow: the next strobe carries an epoch, and
       an access and a mark in the first cycle after the reset
   * - ``tb/records_source_drops``
     - eight dumps on one sample and four marks while the memory is held:
       the 40-record dump buffer keeps all eight dump records, the two marks
       behind the waiting mark are lost and counted in ``SOURCE_DROPS``, and
       every record is compared with the model
   * - ``tb/records_source_drops_both``
     - as ``tb/records_source_drops`` with one mark on input 1 and then three
       on both inputs, so that four marks are lost
   * - ``tb/records_aw_after_w``
     - measurement records through a memory that raises ``awready`` only
       once a beat of the burst has arrived
   * - ``tb/records_reset_core``
     - core reset in the middle of a burst with the memory reset too, ring
       registers read in the first cycle after it, then the next record
   * - ``tb/records_irq_quiet``
     - ``RECORD_DROP`` and the ``irq`` pin stay clear after the power-on
       reset and after a core reset while no ring is enabled
   * - ``tb/records_acq``
     - two searches of a preloaded snapshot on the model's acquisition
       block with ``ACQ_CTRL.record`` set, with ``ACQ_STATUS`` and
       ``IRQ_STATUS`` read and compared every 4,000 cycles: the first
       record holds a measurement and an event record behind it in ring 0
       and all three are compared byte for byte, the second is dropped by
       the disabled ring and counted in ``RING0_DROPS``
   * - ``tb/acq_capture_gap``
     - three searches with K, M and N of 1 on a random pilot code, each
       with an acquisition record in ring 0: a capture with no reset, a
       capture with the ADC domain held in reset for 20 ADC cycles halfway
       through it, and a search of the held snapshot of the second.
       ``ACQ_STATUS.gap`` and bit 7 of record byte 31 must be clear in the
       first and set in the other two, ``SAMPLE_GAP`` must follow the reset,
       and every register read and record is compared with the model
   * - ``tb/records_tracking_one``
     - measurement records of one Galileo pilot channel with closed loops,
       an epoch every 0.5 ms from the handoff through pull-in until the
       controller leaves pull-in, so that the records carry the state, lock
       flags and C/N0 of the updates. Every record, dump and update is
       compared with the model, and the memory has random timing.
   * - ``tb/records_tracking_all40``
     - as ``tb/records_tracking_one`` with 40 channels on eight satellites
       for eleven epochs in pull-in, long enough for the first C/N0 value
   * - ``tlp_model/selftest``
     - the TLP model against values worked out from the specification:
       CORDIC, divider,
       normalization, rounding, loop filters, restart
   * - ``tlp_tb/coef_regs``
     - coefficient words of several channels, banks and sets, ``COEF_STATUS``,
       and errors
   * - ``rec_tb/burst``
     - 45 dump records on consecutive cycles with nothing leaving: 40 kept
       and 5 lost, then drained in order; the same burst while the writer
       pops
   * - ``rec_tb/random``
     - 240,000 cycles of push and pop rates from an idle to a stalled
       writer: every record leaves unchanged and in order, and ``full``
       shows exactly when 40 are held
   * - ``rec_tb/reset``
     - resets with up to 40 records held, then traffic again
   * - ``tlp_tb/bank_busy``
     - writes refused to a bank held by the channel, to the bank of a dump
       whose result is held back and to the bank of the last of 40 dumps
       until its result leaves, reads of busy banks, and ``COEF_STATUS``
   * - ``tlp_tb/modes_single``
     - every discriminator and filter mode on accumulators from zero to full
       scale
   * - ``tlp_tb/stream_40``
     - 40 dumps back to back: the initiation interval and the latency
   * - ``tlp_tb/loop_state``, ``tlp_tb/back_to_back``
     - loop state carried across dumps, interleaved channels, restarts, and
       dumps of one channel with no gap
   * - ``tlp_tb/random_mix``, ``tlp_tb/reset_traffic``
     - random modes, coefficients and backpressure, and a reset under traffic
   * - ``tb/rotation_access``
     - channel accesses posted 0 to 19 cycles after a strobe, so that they
       reach the engine on every cycle of its rotation: status and
       frequency reads around an NCO command, a command issue that meets
       the previous command's execution, command issues with the shortest
       lead, setting writes, commits and active-set reads on dump samples,
       measurement reads and code memory accesses
   * - ``tlp_tb/mode_by_state``
     - channel states 0 to 15 against random modes: pull-in, overlay sync
       and reacquisition force Costas, FLL assist and the pull-in set. Every
       ``tlp_tb`` test also compares the result's loop information with the
       dump it came from
   * - ``ctrl_tb/smoke``
     - controller register reset values and refused writes (a
       ``REACQ_DWELL`` below ``cn0_ms`` included), ``CN0_OFFSET`` reaching
       the lock estimators for its own channel only, pull-in and its
       alignment to the code epoch, overlay search and confirmation,
       bump-jump, loss of lock, ``LOSS_MS`` counted in ms of 4 ms dumps and
       restarted by a locked dump, reacquisition to lost and a recovery, the
       dump period staged in lock for four ``TRACK_MS`` and code period
       pairs, results without an update, the interval and latency of the
       controller and of the lock estimators, and a reset during a pass. Its expected
       values are worked out from the specification, and the controller's
       model tests are written separately.
   * - ``lock_tb/random``
     - 19,200 dumps over 40 channels in eight rounds of random settings
       (``cn0_ms`` 1 to 80, PLI shift 0 to 8, random thresholds and
       per-channel ``cn0_offset``), with
       pilots from -10 to 30 dB above the noise of one dump, restarts, dump
       period and exponent changes, offers on half or all of the cycles and
       the sink ready on 60 % or all of them. Every lock field and the TLP
       fields carried through must match the model
   * - ``lock_tb/edges``
     - windows at the ends of the C/N0 ratio: constant prompts (a full
       ratio, C/N0 255), zero prompts (no value), prompts of alternating sign
       (``acc_n`` below zero), full-scale prompts with exponent 10, one-dump
       blocks, small noisy prompts, an inverted prompt with and without
       overlay wipe (four- and two-quadrant PLI), offsets of 110 and 255,
       and a restart and a dump period change inside an open window
   * - ``lock_tb/reset``
     - three core resets with results in flight. No result may be taken in
       the first cycle after a reset, nothing from before it may come out,
       and every result after it must match a model cleared at the reset

   * - ``model/loop_selftest``
     - the model's closed loops (TLP, lock estimators, controller) from a
       handoff to lock on a Galileo and an L1C pilot at 45 dB-Hz and a
       Galileo pilot at 35 dB-Hz, with the twin started in lock beside the
       model for 50 ms. Each pilot and level is a part (``galileo_45``,
       ``l1c_45``, ``galileo_35``), and each part checks that the channel
       reaches lock, holds it for the 50 ms and stays within 0.002 chip and
       0.005 cycle RMS of the twin
   * - ``model/loop_study_35_1`` to ``_3``
     - ``loop_model_selftest study 45 35 SEED``: 40 channels on eight
       Galileo satellites with the settings of the accuracy runs pull in at
       45 dB-Hz, the signal drops to 35 dB-Hz, and every channel must stay
       in lock for 50 ms beside its twin
   * - ``model/loop_loss_galileo_removed``, ``_galileo_slip``,
       ``_l1c_removed``, ``_l1c_slip``
     - ``loop_model_selftest loss SIGNAL EVENT 1``: eight channels track at
       35 dB-Hz for 60 ms, then the signal is removed or its carrier phase
       jumps by half a cycle, and every channel must leave lock within
       100 ms of the event
   * - ``model/pullin_plan_45``, ``model/pullin_plan_35``
     - ``pullin_plan_selftest LEVEL 1``: the plan of the top-level pull-in
       trials on the model alone, without the twin, for up to 2,140 ms of
       signal. Every channel must lock, hold lock for 50 ms and end within
       0.125 chip and 5 Hz of the truth
   * - ``model/loop_scale_35``, ``model/loop_scale_45``
     - ``loop_model_selftest scale LEVEL 1``: six channels on their own
       satellites for each of Galileo E1 and L1C with the BOC(1,1) prompt,
       TM61 and the dual combination, with the ``CN0_OFFSET`` of the
       specification's table, pulled in at 45 dB-Hz and set to the level on
       lock. The mean of the values whose windows lie wholly at the level,
       over 90 ms, must lie within 2 dB of the set whole-signal C/N0. Each
       signal and replica is a part (``galileo_boc11``, ``galileo_tm61``,
       ``galileo_combination``, ``l1c_boc11``, ``l1c_tm61``,
       ``l1c_combination``). A part also fails when one of its channels is
       still out of lock at 400 ms, because the level is then never set
   * - ``tb/loops_galileo_lock``, ``tb/loops_l1c_lock``
     - a Galileo CBOC and an L1C TMBOC pilot from a handoff with the overlay
       index through pull-in and overlay confirmation to lock, every dump,
       TLP result and update bit-exact
   * - ``tb/loops_large_doppler``
     - a handoff at 3,212.5 Hz seeds the loops: the first update stays
       within 20 Hz of the handoff word
   * - ``tb/loops_half_cycle``
     - a handoff half a cycle off; the update entering lock carries the
       TLP step plus 2^31, and the measurement latches follow the model
   * - ``tb/loops_overlay_search``
     - an 11-bit overlay searched from a handoff seven periods off, and the
       overlay step of 4 that corrects it
   * - ``tb/loops_bump_jump``
     - a handoff half a chip off on the BOC side peak, and the bump-jump
       step that follows in lock
   * - ``tb/loops_loss_reacq``
     - two channels lose their satellites in lock; one runs through the
       reacquisition pattern to lost with ``CHANNEL_LOST``, the other is
       recovered to pull-in when its satellite returns
   * - ``tb/loops_stale_lost``
     - a channel with no signal at its last reacquisition entry gets an NCO
       command between its dump and the update's apply sample: the update
       is dropped with ``UPDATE_DISCARD``, the slot stays in state 5 and
       ``CHANNEL_LOST`` is set. The next dump carries ``restart``, and its
       update must start reacquisition entry 0 again, with
       ``REACQ_STATUS`` showing entry 1 next and a dwell of 0
   * - ``tb/loops_all40_latency``
     - 40 channels dump on one sample eight times; ``LATE_UPDATE`` stays
       clear and the worst time from the dump sample to the update is
       printed against the 5,120 cycles of 512 samples
   * - ``tb/loops_mode_change``
     - replica, mode, weights and coefficient bank committed six samples
       before a dump; the TLP result of the first dump with the new set
       is checked against the candidates of both sets
   * - ``tb/loops_accuracy_45``, ``tb/loops_accuracy_35``
     - 40 channels on eight Galileo pilots from handoff to lock, then 50 ms
       per channel beside the double-precision twin; the worst RMS
       difference must stay within 0.002 chip and 0.005 cycle
   * - ``tb/loops_accuracy_35_tracked``
     - as ``loops_accuracy_35``, but the channels pull in at 45 dB-Hz and
       the signal drops to 35 dB-Hz once all 40 are in lock, before the
       twins start
   * - ``tb/pullin_trials_45``, ``tb/pullin_trials_35``
     - 40 channels handed off from a search result's accuracy, 20 on four
       Galileo E1 pilots and 20 on four L1C pilots, each prompt replica at
       the four corners of 0.25 chip and 125 Hz, with the reset lock
       settings. Every channel must reach lock, stay 50 ms beside its twin
       and end on the main peak (see `Pull-in trials`_)
   * - ``tb/cn0_report_short``
     - 36 channels, one for each signal and prompt replica on each of
       twelve satellites, lock at 45 dB-Hz and the signal drops to
       35 dB-Hz. Three C/N0 values per channel are read from
       ``LOCK_STATUS`` and must equal the model's, and the mean of each
       signal and replica must lie within 2 dB of 35 dB-Hz (see
       `Reported C/N0`_)
   * - ``tb/integrity_dump_burst``
     - 40 channels at half a chip per sample dump on one sample with dump
       records on and random memory timing. Eight bursts into a ring with
       room give 320 records and no drop, eight into a ring of 41 units give
       exactly 160 records and ``RING1_DROPS`` 160, and two bursts with
       ``wready`` held from an empty buffer lose exactly 40 records in
       ``SOURCE_DROPS``. Every record is compared with the model
   * - ``tb/integrity_step_burst``
     - host code steps of ±32 and ±96 (bump-jump sizes), ±1, ±63, ±64,
       ±65, -128 and 127 on the shared dump sample of 40 channels and up to
       two samples before and after it, every dump bit-exact, no
       ``DUMP_OVERRUN``
   * - ``tb/dump_burst_short``
     - twelve channels, three on each engine, at half a chip per sample dump
       on one sample twice, so the dump arbiter and the four-entry TLP queue
       fill and wait. All 24 dump records reach ring 1, each compared with
       the model byte for byte
   * - ``tb/integrity_host_step``
     - four closed-loop channels take a host step forward on the first
       sample of the last chip before a dump boundary: the step dump carries
       the old ``cmd_seq``, the controller's update for it is discarded and
       the host's carrier word stays
   * - ``tb/integrity_coef_banks``
     - a switch to bank 1 of all 40 channels on one dump sample, then a write
       to bank 0 of each: refused while its dump is in the TLP, accepted once
       ``COEF_STATUS`` shows it free, which must be by the dump sample plus
       512. Then ten channels name bank 0 again and write it word by word
       across the copy, and each answer is compared with the model
   * - ``tb/loops_galileo_lock_short``, ``tb/loops_l1c_lock_short``
     - the lock runs with the short lock settings below: the handoff falls
       so that the first C/N0 estimate ends a code period, and the channel
       tracks two dumps of one code period after lock
   * - ``tb/loops_large_doppler_short``, ``tb/loops_half_cycle_short``,
       ``tb/loops_bump_jump_short``, ``tb/loops_loss_reacq_short``
     - the checks of the long runs with the short lock settings
   * - ``tb/loops_overlay_search_short``
     - a 5-bit overlay searched from a handoff three periods off, and the
       overlay step of 2 that corrects it

The short closed-loop tests program ``PULL_QUAL`` 1, ``OVL_CONFIRM`` 2 and
``OVL_ERRORS`` 0 (1 for the overlay search), with the other settings of the
long runs. A channel then leaves pull-in on the first dump that ends a code
period with both lock flags set, and two overlay bits with no error still
tell an inverted match from an upright one. Every dump, TLP result and
update is compared with the model as in the long runs.

The harness compares every TLP result (its loop information included) and
every update record with the model's at the observation points of the
specification, in the order of each channel. The model runs the TLP, the
lock estimators and the controller on each of its own dumps and posts the
update to the slot at once, and the slot applies it on its apply sample.
The design may deliver an update at any time before that sample, so a read
of ``CH_STATUS`` while an update is in flight can differ in the pending bit.
The closed-loop tests do not make such reads.

The twin (``dv/model/cg_twin_model.*``) starts from a slot in lock and its
TLP loop state, and then runs on its own on the same requantized samples:
an exact carrier wipeoff, replica signs from its own code phase, unrounded
sums and the loop equations on real numbers, with the same dump rule and
the update applied 512 samples after its own dumps. It compares code phase
(chips since the handoff's period 0) and accumulated carrier phase with the
slot once per code period. It does not model the controller, so it is only
compared while the channel stays in lock, which the accuracy tests check.

The closed-loop tests program the gains of ``dv/tests/loop_plan.cpp``: a
second-order PLL of 10 Hz and a DLL of 1 Hz for the pull-in set, which also
runs overlay sync on dumps of one code period, and a PLL of 5 Hz and a DLL of
0.5 Hz on the track dumps. They hand off on a code epoch, so that C/N0
windows of 1 ms dumps hold whole code periods. They use the lock settings
of the specification's table for tracking down to 35 dB-Hz (``cn0_ms`` 20,
``pli_shift`` 4, ``LOSS_MS`` 40, ``cn0_thresh`` 30 on the whole-signal
scale through ``CN0_OFFSET``). The short closed-loop tests keep windows of
4 ms (Galileo) and 5 ms (L1C) and a PLI time constant of 4 ms, so that
pull-in qualifies on its first window.

Every gain is computed from a noise bandwidth and the dump period, never
fitted to a run. The PLL uses the usual second-order design with a damping
of 0.707 (natural frequency Bn / 0.53, proportional gain 1.414 w and
frequency gain w squared per dump, where w is the natural frequency times
the dump period), and the DLL a first gain of 4 Bn T with the second gain
half its square. The FLL assist of the pull-in set is 0.002 per millisecond
of dump. The rate integrator (``R``) is left at zero, because it would carry
a rate learnt on 1 ms dumps into the longer dumps of the lock state. Each
gain is then rounded to the coefficient word with the largest mantissa that
fits. The bandwidths are the same at both levels. A narrower PLL for
35 dB-Hz was tried in the model (below) and is not used, because it drops
lock on a residual frequency error that the 5 Hz loop absorbs.

Loop results
~~~~~~~~~~~~

The table gives the latest result of each closed-loop top-level test on
seed 1. The runs marked "bench" were made with the bench binary as
``cg_tb TEST 1``, outside any make target, and the others by a full
``.ci/run`` in which these tests were still in ``make test``. ``cg_tb TEST
1`` is the test and seed that ``make regress TESTS='^tb/TEST$'`` runs
(``make test`` for ``tb/loops_all40_latency``, ``tb/loops_stale_lost`` and
``tb/records_tracking_all40``). Every run shared the machine with other
jobs, so the times are well above those of an idle core. The runs marked
"time-based" were made on the design with the lock indicators on a time
base, and the others on the design before it, whose lock indicators counted
dumps. The model's own closed-loop figures are given in `Closed-loop model
self-tests`_.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Core cycles, time
     - Run
   * - ``tb/loops_galileo_lock``
     - pass, 29 TLP results and updates bit-exact
     - 19.7 M, 1,135 s wall
     - ``.ci/run``
   * - ``tb/loops_l1c_lock``
     - pass, 35 TLP results and updates bit-exact
     - 36.8 M, 2,006 s wall
     - ``.ci/run``
   * - ``tb/loops_large_doppler``
     - pass, first update 0.12 Hz from the handoff word
     - 19.7 M, 1,156 s wall
     - ``.ci/run``
   * - ``tb/loops_half_cycle``
     - pass, lock entered with the half cycle found
     - 19.7 M, 969 s wall
     - ``.ci/run``
   * - ``tb/loops_overlay_search``
     - pass, the search decided rotation 4
     - 31.1 M, 1,654 s wall
     - ``.ci/run``
   * - ``tb/loops_bump_jump``
     - pass, a bump-jump step of -32/64 chip
     - 22.9 M, 1,122 s wall
     - ``.ci/run``
   * - ``tb/loops_loss_reacq``
     - pass, 93 TLP results and 91 updates bit-exact through loss of lock
       and reacquisition
     - 28.7 M, 1,541 s wall
     - ``.ci/run``
   * - ``tb/loops_accuracy_35``
     - stopped by the runner's cap, which was 3,600 s in that run
     - 3,600 s wall
     - ``.ci/run``
   * - ``tb/loops_mode_change``
     - pass, the first dump with the new set gives the new set's candidate
       (``code_error`` -34,684, against -6,931 for the old set)
     - not recorded
     - bench
   * - ``tb/loops_overlay_search_short``
     - pass, the search decided rotation 2, lock at sample 1,147,536
     - 14.75 M, 518 processor s
     - bench
   * - ``tb/loops_accuracy_levels``
     - every channel beside its twin by core cycle 8.1 M. Part
       ``45_dBHz`` passes with the worst channel 0.00049 chip and 0.00137
       cycle RMS from its twin and no channel out of lock. Part ``35_dBHz``
       fails as listed, with 30 of 40 channels out of lock and the worst
       channel 0.00550 chip and 0.02002 cycle RMS, the lost ones included.
       1,735 TLP results and updates bit-exact, worst dump-to-update time
       2,712 core cycles
     - 48.5 M, 2,031 processor s
     - bench
   * - ``tb/loops_accuracy_35_tracked``
     - pass, every channel in lock at sample 2,144,162 and none out of lock
       after the drop to 35 dB-Hz, worst of 40 channels 0.00118 chip and
       0.00310 cycle RMS from the twin, 2,200 TLP results and updates
       bit-exact, worst dump-to-update time 2,713 core cycles
     - 42.3 M, 2,909 processor s
     - bench, time-based
   * - ``tb/loops_accuracy_45``
     - pass, worst of 40 channels 0.00027 chip and 0.00120 cycle RMS,
       2,200 TLP results and updates bit-exact
     - 42.3 M, 1,605 processor s
     - bench, time-based
   * - ``tb/loops_all40_latency``
     - pass, 320 dumps bit-exact
     - 3.4 M
     - bench, time-based
   * - ``tb/loops_galileo_lock_short``
     - pass, 12 dumps bit-exact
     - 9.8 M, 406 processor s
     - bench, time-based
   * - ``tb/loops_half_cycle_short``
     - pass, 12 dumps bit-exact
     - 9.8 M, 466 processor s
     - bench, time-based
   * - ``tb/loops_large_doppler_short``
     - pass, 12 dumps bit-exact
     - 9.8 M, 434 processor s
     - bench, time-based
   * - ``tb/records_tracking_all40``
     - pass, 200 dumps bit-exact
     - 2.1 M, 110 processor s
     - bench, time-based
   * - ``tb/records_tracking_one``
     - pass, 8 dumps bit-exact
     - 4.3 M, 199 processor s
     - bench, time-based
   * - ``tb/loops_stale_lost``
     - pass in ``make test``
     - not recorded
     - the last full ``.ci/run``, time-based

No result is recorded here for ``tb/loops_l1c_lock_short`` and
``tb/loops_bump_jump_short``, and ``tb/loops_loss_reacq_short`` is a listed
known failure. The worst dump-to-update time of ``tb/loops_all40_latency``,
2,722 core cycles (6.65 us) against 5,120, was measured by the same
``.ci/run`` as the long closed-loop runs.

The records tracking tests use a 4 ms PLI, as the short closed-loop tests
do, so pull-in ends within their 22 epochs. The accuracy runs take 42.3 M
core cycles, because pull-in waits for a first 20 ms C/N0 window, and each
channel then spends 51 ms beside its twin. That is longer than the runner's
default limit of 1,200 s on a shared machine, so the runner gives a test
four times its expected run time, capped at ``TEST_TIMEOUT_CAP`` (5,400 s,
see `Run time of the checks`_). The watchdog of 110 M core cycles leaves
about two and a half times the run.

The model self-test measures the model against the twin. The design
matches the model bit for bit wherever the top-level tests have compared
them, so its figures stand for the design only as far as those tests have
run.

Closed-loop model self-tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below were measured with ``make test
TESTS='^model/loop_selftest$'`` and ``make regress
TESTS='^model/loop_scale_(35|45)$'`` on seed 1 with the time-based lock
settings. ``model/loop_selftest`` took 15 processor seconds, and
``model/loop_scale_35`` and ``model/loop_scale_45`` took 42 and 43. In
``model/loop_selftest`` each pilot is handed off 0.02 chip and 5 Hz off
(both negative for L1C), and the differences are RMS over 50 ms of lock
beside the twin (targets 0.002 chip and 0.005 cycle).

.. list-table:: ``model/loop_selftest``
   :header-rows: 1

   * - Part
     - Lock
     - Code from the twin
     - Carrier from the twin
     - Result
   * - ``galileo_45``
     - at 52.0 ms, held
     - 0.0001 chip
     - 0.0009 cycle
     - pass
   * - ``l1c_45``
     - at 70.0 ms, held
     - 0.0001 chip
     - 0.0006 cycle
     - pass
   * - ``galileo_35``
     - at 72.0 ms, held
     - 0.0003 chip
     - 0.0064 cycle
     - fail as listed

In both scale runs every channel was in lock at 70.2 ms, when the level was
set. Each mean below is of 24 values unless noted, against a tolerance of
2 dB. At 35 dB-Hz channel 30 (L1C, TMBOC combination) left lock, which the
test prints but does not judge, so ``l1c_combination`` passed.

.. list-table:: Reported whole-signal C/N0 of the model
   :header-rows: 1

   * - Part
     - ``model/loop_scale_35``
     - ``model/loop_scale_45``
   * - ``galileo_boc11``
     - 33.38 dB-Hz (-1.62 dB)
     - 43.04 dB-Hz (-1.96 dB)
   * - ``galileo_tm61``
     - 33.42 dB-Hz (-1.58 dB)
     - 42.04 dB-Hz (-2.96 dB), fails as listed
   * - ``galileo_combination``
     - 33.21 dB-Hz (-1.79 dB)
     - 41.79 dB-Hz (-3.21 dB), fails as listed
   * - ``l1c_boc11``
     - 35.33 dB-Hz (+0.33 dB)
     - 43.58 dB-Hz (-1.42 dB)
   * - ``l1c_tm61``
     - 36.04 dB-Hz (+1.04 dB)
     - 44.21 dB-Hz (-0.79 dB)
   * - ``l1c_combination``
     - 34.43 dB-Hz (-0.57 dB, 23 values)
     - 43.58 dB-Hz (-1.42 dB)

Carrier difference at 35 dB-Hz
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The twin can take on one hardware effect at a time (``TwinEffects`` in
``dv/model/cg_twin_model.h``): the slot's 16-entry wipeoff table, the TLP's
own normalization, CORDIC and divider on the twin's sums, or the TLP's
rounding of every loop filter term and word. Run
``loop_model_selftest split N`` (built by the ``loop-model-selftest`` target
of ``dv/model/Makefile.inc``) to print the model's carrier difference from
each twin over 50 ms after lock on one Galileo pilot, for seeds 1 to N.
``SPLIT_CASE`` picks one row. For the plain self-test, ``LOOP_ONLY`` picks
a case, ``LOOP_TRACK_MS``, ``LOOP_DOPPLER``, ``LOOP_CN0_DUMPS`` and
``LOOP_PLI_SHIFT`` override its track dump period, Doppler and lock
estimator settings, and ``LOOP_TRACE`` prints the lock values and every
dump in lock. The figures below are cycles RMS for seed 1,
with the handoff 0.02 chip and 5 Hz off unless the level reads 45/35, where
the handoff is exact and the signal drops to 35 dB-Hz at lock.

.. list-table::
   :header-rows: 1

   * - Level (dB-Hz)
     - Track dump
     - PLL
     - Exact twin
     - Wipeoff table
     - TLP discriminators
     - Rounded words
     - All three
   * - 35
     - 4 ms
     - 5 Hz
     - 0.00136
     - 0.00003
     - 0.00135
     - 0.00124
     - 0.00000
   * - 35
     - 4 ms
     - 2.5 Hz
     - 0.00040
     - 0.00015
     - 0.00040
     - 0.00035
     - 0.00000
   * - 35
     - 4 ms
     - 10 Hz
     - 0.00368
     - 0.00018
     - 0.00368
     - 0.00328
     - 0.00000
   * - 35
     - 8 ms
     - 5 Hz
     - 0.00245
     - 0.00010
     - 0.00245
     - 0.00262
     - 0.00000
   * - 35
     - 20 ms
     - 5 Hz
     - 0.00542
     - 0.00006
     - 0.00541
     - 0.00543
     - 0.00000
   * - 45/35
     - 4 ms
     - 5 Hz
     - 0.00115
     - 0.00010
     - 0.00116
     - 0.00119
     - 0.00000
   * - 45
     - 4 ms
     - 5 Hz
     - 0.00048
     - 0.00006
     - 0.00048
     - 0.00047
     - 0.00000

Nearly all of the carrier difference comes from the 3-bit wipeoff. A twin
with the wipeoff table alone comes within 0.0002 cycle of the model, while
the TLP's discriminator resolution and its rounding leave the difference as
it is. The 16 carrier phases of the table act as extra noise that the twin
does not see, and the loop passes it on in proportion to its bandwidth
times the dump period: the difference grows about ninefold from 2.5 Hz to
10 Hz and fourfold from 4 ms to 20 ms dumps. The self-test's 0.0054 cycle
at 35 dB-Hz is therefore a property of its 20 ms track dumps (Bn T = 0.1),
and the accuracy tests, which track on 4 ms dumps, are expected near
0.0014 cycle. With seeds 2 and 3 the 45/35 row gives 0.00062 and 0.00154
cycle.

Two limits of the loop settings showed up in these runs. At 35 dB-Hz the
model reached lock within 300 ms on seed 1 only of seeds 1 to 3, because the
lock flags of 1 ms pull-in dumps do not stay set for ``PULL_QUAL`` dumps in
a row. It still failed with a PLI shift of 5 and windows of 40 dumps, in the
dump-counted lock estimators of that time. That is
why ``loops_accuracy_35_tracked`` pulls in at 45 dB-Hz. At 45 dB-Hz with a
5 Hz handoff error and 4 ms track dumps, the model left lock about 28 ms
after entering it on every seed and Doppler tried (0, 600, -1,200 and
2,345 Hz), because pull-in ends 2.5 to 3.6 Hz off and the 5 Hz PLL cannot
absorb that within its phase range. The accuracy tests hand off with no
frequency error, so they do not exercise this. The 2.5 Hz PLL at 45/35
left lock the same way on seed 2.

A 20 ms dump cannot saturate a 26-bit accumulator, because a 4-bit sample
wiped off by the 3-bit table adds at most 28, and 20 ms add at most 22.9 M.
``accum_saturation`` therefore stops the code NCO so that one integration
runs for 1.3 M samples, and then runs out a 20 ms dump.

Invariants
----------

.. list-table::
   :header-rows: 1

   * - Invariant
     - Checked by
   * - Every dump is bit-exact to the model
     - every ``engine_tb`` and ``tb`` test
   * - No slot skips or repeats a sample
     - concurrent assertions in the engine pipeline, on in every test
   * - A slot dumps at most once for each millisecond boundary
     - a concurrent assertion in the engine pipeline, on in every test, and
       the gap check of ``engine_tb/step_boundary_sizes`` and
       ``engine_tb/step_boundary_periods``
   * - Every record is latched on one sample
     - ``tb/measurements``, ``tb/epoch_drop``, the ``MEAS_*`` reads of
       ``engine_tb/random_mix``, and every measurement record of the
       ``tb/records_*`` tests, compared byte for byte
   * - The dual combination equals the composite correlation
     - ``tb/dual_combination``, on the TLP results of the top

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - An NCO write on a code-epoch sample
     - ``tb/cmd_on_epoch``, ``engine_tb/nco_on_code_epoch``
   * - A replica or mask change at a dump
     - ``tb/commit_protocol``, ``tb/handoff_new_length``
   * - An overlay bit transition
     - ``tb/overlay``, ``engine_tb/code_step_window``
   * - Side-peak lock
     - ``tb/loops_bump_jump``
   * - Accumulator saturation under a strong jammer
     - ``tb/accum_saturation``, ``engine_tb/saturation_stopped_code``,
       ``tb/fe_jammer_saturation``

Front end
---------

The front-end model (``dv/model/cg_fe_model.*``) runs the chain of the
specification on every strobe's ADC sample, so every dump through the chain
is compared bit for bit as before. Its double-precision twin runs DC removal
and the two notches with the same structure on real numbers. The tests
measure the notch figures on the model's stage outputs, which the dumps and
strobes tie to the design, and on the twin. Suppression is the CW power in
over the CW power out, and the noise is the power left after the CWs, both
from one least-squares fit of all the synthesizer's CWs over samples 20,000
to 40,000 after the notch starts. The CWs are fitted together because each
one projected on its own leaks the other into a residual 40 dB below it,
which moved the measured noise by a few dB between runs. The tracked
frequency error is the largest one over the same samples, taken from the
model's ``zs``, and the last ``NOTCHn_Z`` read is reported beside it.

The tests commit their settings with ``FE_COMMIT[0]`` on a sample they
choose, except for the immediate commits of ``tb/fe_stage_bypass``,
``tb/fe_commit_random`` and the ``tb/fe_blank_*`` tests, whose sample the tests take from
``FE_APPLIED``. A read of a front-end state register may show the state
that any one sample from the one before the last strobe to three samples
after it left, and the harness accepts each of those values. The two notch
bits of ``FE_STATUS`` may come from different samples.

The blanker tests run on noise of 20 ADC LSB rms per rail (320 input LSB).
The magnitude ``max(|i|, |q|)`` of such a sample has a mean of 361 and a
standard deviation of 193, so with factor 16 the automatic threshold settles
near 4 × 361 = 1,444, and the mean over one window of 256 samples moves it by
48 rms. The noise band of these tests is 1,444 ± 200, about four of those
deviations either side. A noise sample lies above that threshold about once
in 40,000, so a window on noise blanks nothing or a peak or two with their
holds of 20, at most 42 samples.

``tb/fe_blank_auto_dropout`` and ``tb/fe_blank_auto_zero_start`` also run on
weak noise of 2 and 4 ADC LSB per rail, where the nonzero magnitudes have a
mean of 37.6 and 72.9 and a standard deviation of 18.8 and 38.4 input LSB.
The tests work out their bands from the rounded Gaussian rails as 150 ± 23
and 292 ± 43, which is four deviations of the threshold over one window plus
one step of 4 of the integer quotient. The window of 100 noise samples of
20 ADC LSB before the zeros has the band 1,445 ± 313 in the same way. The
hold of these tests is 0, so each blanked sample counts once. At the lower
edge of any of their bands a noise sample lies above the threshold with a
probability of at most 3.5e-4, under 0.1 per window, so they allow at most 4
blanked samples in a settled window. Weak noise leaves most strobes (0, 0)
at the reset scale, so before the stream check the tests set ``FE_CTRL`` to
160 and 80, which loads the requantizer as the 20 ADC LSB noise does at 16.

The model rows below come from the ``fe-model-selftest`` target of
``dv/model/Makefile.inc``. The top-level rows on seed 1 were measured with
the bench binary of the default ``dv/tb/Makefile`` build as ``cg_tb TEST
1``, outside any make target, and ``make test TESTS='^tb/TEST$'`` runs the
same test and seed. The rows of the ``tb/fe_blank_*`` tests on seed 1 and
their processor times come from ``make test TESTS='^tb/fe_' JOBS=2`` at a
load average of about 12 on 8 cores. The other seeds were run with the
bench binary as ``cg_tb TEST SEED``. Of them, ``make regress`` also runs
seeds 2 and 3 of ``tb/fe_notch_two_cw`` and ``tb/fe_commit_random``, and
``make test`` runs seed 10 of ``tb/fe_commit_random``. The top-level runs
shared the machine with other jobs and ran at 3,900 to 15,000 core
cycles/s, about 1 M core cycles and 70 to 250 s each.

.. list-table:: Front-end results
   :header-rows: 1

   * - Run
     - Result
   * - ``fe-model-selftest``, one CW at +6.0 MHz, notch 1 from +6.1 MHz
     - model 1,182 Hz worst frequency error, 91.1 dB suppression, noise
       +0.28 dB; twin 1,015 Hz, 100.3 dB, +0.28 dB (targets 5 kHz, 40 dB,
       1 dB)
   * - ``fe-model-selftest``, start value 0, CW from -18 to +18 MHz
     - eight runs, model at least 91.6 dB and at most 1,412 Hz
   * - ``fe-model-selftest``, sweep of 1 MHz/ms from +5.6 MHz
     - model and twin 55.7 dB, 2,175 Hz behind the sweep
   * - ``fe-model-selftest``, CWs at +6.02 and -6.17 MHz, noise seeds 1 to 3
     - notch 1 at most 1,391 Hz off and at least 91.2 dB (twin 1,305 Hz,
       100.1 dB), notch 2 at most 1,511 Hz off and at least 94.7 dB (twin
       1,381 Hz, 99.6 dB), noise +0.55 dB (twin +0.54 dB)
   * - ``fe-model-selftest``, DC offsets 9.3 and -5.6 ADC LSB, shift 11
     - model 9.266 and -5.682 against the twin's 9.293 and -5.621 ADC LSB,
       averaged over 200,000 samples after 100,000
   * - ``fe-model-selftest``, automatic blanker threshold
     - equal to the separate implementation of the rule on every sample of
       every case. From 1,000 on magnitudes of 2,000, 2,001 after the
       blanked window, then 4,095, then 960 on magnitudes of 320 and 160.
       From 0 on magnitudes of 1,008, 2^k - 1 after window k up to 1,023,
       then 4,032. From 150 with a hold of 20 on noise seeds 1 to 3, 301 and
       603 after the first two windows and in the noise band from window 3
       or 4 on, with no sample blanked after window 7. The burst on seeds 1
       to 3 blanks 156 samples of its first window, more than half, which
       takes the threshold to 2,809 to 2,929 and then 4,095, and nine windows
       later it reads 1,412 to 1,548 with none blanked. After the dropout the
       threshold is in its band from the first whole window of weak noise on
       (144 to 312, none blanked). From 0 it doubles to 63 or 127 and is in
       its band from window 7 to 9, with at most 1 sample blanked per window
       after window 10. Over the noise levels and holds at most 5.0 % of the
       samples are blanked (2 ADC LSB, hold 255, from 4,095). The commit of
       ``tb/fe_blank_commit_restart`` gives 3,000 on the committed sample and
       8 blanked samples
   * - ``tb/fe_notch_two_cw``
     - pass: notch 1 at +6.0198 MHz for the CW at +6.02 MHz, at most
       1,313 Hz off over the window, 91.1 dB (twin 99.7 dB); notch 2 at
       -6.1702 MHz for -6.17 MHz, at most 1,420 Hz off, 95.3 dB (twin
       104.1 dB); noise +0.56 dB (twin +0.54 dB); both locked; channel
       prompt power 6.26e6 against 2.17e5 on the edge taps over two 1 ms
       dumps; seed 2 gives at most 1,309 and 1,279 Hz, 91.0 and 93.7 dB,
       +0.56 dB, and seed 3 at most 1,309 and 1,420 Hz, 91.1 and 94.0 dB,
       +0.56 dB
   * - ``tb/fe_jammer_saturation``
     - pass: with the notches off ``REQ_CLIPS`` 63,003 against 63,002 from
       the formula, no saturation flag; with the notches on, no clipped
       sample in 10,000
   * - ``tb/fe_agc``
     - pass: gain word 34 from 0 in 48 windows of 256 samples, 38 from 63
       in 37 windows, 28 after +10 dB in 24 windows, each held for 12
       windows, and held when frozen
   * - ``tb/fe_blanker``
     - pass: ``BLANK_COUNT`` 12,987, equal to the rule, in 61 pulses for
       60 sent; automatic threshold 1,305, ``BLANK_RATE`` raised at 935
       blanked per window; also passes with seed 2
   * - ``tb/fe_dc_removal``
     - pass: mean rails 0.641 and -0.348 steps before, -0.012 and 0.008
       after; ``DC_I`` and ``DC_Q`` at 8.63 and -4.91 ADC LSB for offsets
       of 9.3 and -5.6, 8,192 samples after the shift went to 11
   * - ``tb/fe_stage_bypass``
     - pass: with ``FE_CTRL`` at 64 the requantizer is bypassed on samples
       38,818 to 42,261, every strobe follows the unit-scale formula and
       ``REQ_CLIPS`` holds at 1,154, then counts again to 3,325 in 3,000
       scaled samples; also passes with seeds 2 and 3
   * - ``tb/fe_reset_adc_notch``
     - pass: both notches stay locked through two ADC resets, ``FE_SAMPLE``
       holds in each, notch 1 stays at +6.0196 MHz and notch 2 at
       -6.1703 MHz, ``FIFO_OVERFLOW`` stays clear
   * - ``tb/fe_blank_auto_burst``
     - pass: ``BLANK_THRESH`` 1,428 with ``BLANK_WINDOW`` 0 after eight
       windows, 4,095 with none blanked in the first window after the
       burst, then 1,340 to 1,560 with none blanked, and 1,424 in the ninth;
       8,099 of 83,840 strobes (0, 0) over the next two dumps; 911,243 core
       cycles in 17 processor seconds. Seeds 2 and 3 also pass (1,396 and
       1,424 before the burst, 1,480 and 1,524 after it)
   * - ``tb/fe_blank_auto_low_start``
     - pass: 301 and 603 with every sample blanked in the first two
       windows, 1,207 after the third (234 blanked), 1,432 after the fourth
       (14 blanked), then 1,388 to 1,548 with none blanked from window 5 to
       12; 888,203 core cycles in 17 processor seconds. Seeds 2 and 3 also
       pass
   * - ``tb/fe_blank_auto_dropout``
     - pass: 1,428 with none blanked before the zeros, 1,452 after the
       window that holds 100 noise samples and 156 zeros and 2,905 after
       the window of zeros; on noise of 2 ADC LSB in the band 150 ± 23 from
       the first window after the zeros (136 to 160) with none blanked, and
       3,248 of 83,840 strobes (0, 0) at a requantizer scale of 160;
       944,533 core cycles in 18 processor seconds. Seeds 2 and 3 also pass,
       in the band from the first window
   * - ``tb/fe_blank_auto_zero_start``
     - pass: 1, 3, 7, 15, 31, 63 and 127 with 145 to 255 blanked, 248 with
       28 blanked, then 272 to 316 with none blanked from window 9 (band
       292 ± 43) to 24; 7,104 of 83,840 strobes (0, 0) at a scale of 80;
       918,933 core cycles in 18 processor seconds. Seeds 2 and 3 also pass,
       in the band from window 9 and 8
   * - ``tb/fe_blank_commit_restart``
     - pass: automatic threshold 1,428, strobes (0, 0) on ``j - 8`` to
       ``j - 1`` and the requantized (7, ±4) from ``j`` to ``j + 8``,
       ``BLANK_COUNT`` up by 8, ``BLANK_THRESH`` 3,000, one dump of each
       channel across ``j``; 200,223 core cycles in 4 processor seconds.
       Seed 2 also passes
   * - ``tb/fe_blank_auto_random``
     - pass: 24 commits, 6 committed samples between the old and the new
       threshold, 12 dumps compared; 1,018,623 core cycles in 21 processor
       seconds. Seeds 2 and 3 also pass, with 8 and 7 such samples
   * - ``tb/fe_commit_random``, seeds 1 to 5
     - pass, every strobe, dump and register read bit-exact: per seed 36
       commits, of them 9 immediate, 4 to 6 on the first and 4 or 5 on the
       last sample of an AGC window and 6 just after a pulse; notch 1
       started 5 to 10 times and notch 2 7 to 11 times, the separation rule
       restarted notch 2 once on seed 1 and four times on seed 3; 1.29 to
       1.95 M core cycles and 12 or 13 dumps per seed, 22 processor seconds
       for seed 1 in ``make test``
   * - ``tb/fe_commit_random``, seeds 6 to 19
     - pass, every strobe, dump and register read bit-exact, run with the
       bench binary (``cg_tb fe_commit_random SEED``). Seeds 10, 14 and 18
       reach a staged ``NOTCH_SEP`` write while both notches run locked,
       and seed 10 reads ``FE_STATUS`` while the separation rule restarts
       notch 2 in every sample in which it locks

Before notch 1 adapted on the cascade error, it settled 31.6 kHz off its CW
with 22 dB of suppression in ``tb/fe_notch_two_cw``, because the other CW
pulled the LMS minimum of its own output away. The noise figures of that
time (+0.82 and +2.63 dB) came from fitting each CW on its own, which the
joint fit above replaced.

The rounded DC update still settles slightly below the offset. Against
double precision on the same samples, ten noise seeds with offsets of 9.3
and -5.6 ADC LSB, noise of 8 LSB and a shift of 11 settle 0.025 and
0.051 ADC LSB low on average (floor rounding gave 0.25). Every input is a
multiple of 4,096 units of the estimate, so the rounding error of each step
depends on the estimate alone and does not average out. The effect is
below 1/300 of a requantizer step at the reset scale.

Replica performance
-------------------

Three top-level tests measure the replicas against the synthesizer's pilots.
Each hands its channels off open loop on the synthesizer's true code phase
and Doppler, with 1 ms dumps and overlay wipe, and every dump is still
compared bit for bit with the model. The loops are open (``tlp_mode`` bit 7
clear), so no update moves a channel. Each test writes zeros to every
coefficient word of its channels before the handoff, because the
coefficient memory is not reset and the TLP results would otherwise differ
from the model's.

Post-correlation SNR loss
~~~~~~~~~~~~~~~~~~~~~~~~~

``tb/replica_snr_loss`` runs a Galileo CBOC('-') pilot alone for 20 ms and
then an L1C TMBOC pilot alone for 20 ms, both without their data components.
Each satellite is set to 86 dB-Hz, so the Galileo pilot has 83 dB-Hz and the
L1C pilot 84.8 dB-Hz once the data share is removed. The synthesizer's noise
is 16 LSB per rail, so the reset requantizer scale of 16 gives a step of one
noise sigma and keeps the pilot and the noise inside the requantizer's
range. Twenty channels sit on each pilot's true code phase, five of each
type below. The loss uses the taps at 0 chips (P and P6).

.. list-table::
   :header-rows: 1

   * - Type
     - ``pilot_sel``
     - ``b6_blank``
     - Rows it carries
   * - A
     - 0
     - 0
     - pilot BOC(1,1), BOC(6,1) taps, the CBOC composite
   * - B
     - 2
     - 1
     - pilot BOC(1,1) blanked, BOC(6,1) taps blanked, the TMBOC composite
   * - C
     - 1
     - 1
     - pilot BOC(6,1)
   * - D
     - 3
     - 0
     - pilot BOC(6,1) blanked

The loss of a replica ``r`` against the matched composite ``c`` is
``10 log10(g^2 G_c / G_r)``. Here ``g`` is the mean of the in-phase rail of
``r`` over the pilot's dumps divided by that of ``c`` on the same dumps, and
``G`` is the noise gain of a replica, the sum of ``r^2 (cos^2 + sin^2)``
over the wiped samples of those dumps with the carrier table of the slot
arithmetic. The composite is formed in double precision from the taps of
one channel: ``sqrt(10/11) P + sqrt(1/11) P6`` on type A for CBOC and
``P + P6`` on type B for TMBOC.

The requantized noise is white, so every rail has a noise variance of
``sigma^2 G`` and the noise ratio ``G_c / G_r`` carries no error. Only
``g`` does. Because ``r`` and ``c`` correlate the same samples, their noise
is shared in part, and the standard error of ``g`` is taken from the scatter
of ``r - g c`` over the ``n`` dumps:
``sqrt(sum (r - g c)^2 / (n (n - 1))) / |mean c|``. The standard error of
the loss is ``20 log10(e)`` times its relative value.

The pilots run alone and strong because the error of ``g`` falls with the
signal energy of the weak replicas. The other pilot and the data component
add a code cross-correlation that grows with the signal, and at 62 dB-Hz
the BOC(6,1) rows would need seconds of signal. Up to 86 dB-Hz the
four-level CBOC signal stays in the linear range of the requantizer. With
20 LSB of noise the requantizer clips at 84 dB-Hz, and the self-test run as
``CG_NOISE_SIGMA=20 snr_model_selftest 30 10 84`` shows a bias of 0.63 to
0.67 dB on the CBOC BOC(6,1) rows.

The noise gains come from double-precision correlators in the model
(``cg::CompositeCorrelator``) on the same samples, one for each row's
replica and one for each matched composite. The test checks that their
correlations equal the design's taps and the composite formed from them,
so the gains belong to the replicas that the design used. The test fails
when a loss is more than 0.3 dB from the model, a standard error is
0.05 dB or more, or a correlation differs by more than 1e-6. It also checks
that every channel of a type gives the same P and P6 dumps, and that taps
with the same replica at the same position give equal dumps (for example P
of type C and P6 of type A).

The model (``cg::snr_degradation``) gives each loss as the squared
normalized cross-correlation at zero delay, from "1-Bit Processing of
Composite BOC (CBOC) Signals and Extension to Time-Multiplexed BOC (TMBOC)
Signals" (ION NTM 2007). There, ``P`` is the BOC(1,1) weight and ``Q`` the
BOC(6,1) weight (``P^2 = 10/11`` for CBOC, with ``p = 1/11`` from section
"The Current Main Candidate for Galileo E1", and ``P^2 = 29/33`` for TMBOC
from equation (5)).

.. list-table::
   :header-rows: 1

   * - Replica
     - CBOC
     - TMBOC
     - Source
   * - BOC(1,1)
     - ``P^2``, -0.414 dB
     - ``P^4``, -1.122 dB
     - section "Method 1: 1-Bit Processing of MBOC Using One Correlator"
       (``(P + alpha (Q - P))^2`` at ``alpha = 0``), equation (13)
   * - BOC(6,1)
     - ``Q^2``, -10.414 dB
     - ``Q^4``, -18.329 dB
     - the same at ``alpha = 1``, equation (13)
   * - BOC(1,1) blanked
     - ``P^2 * 29/33``, -0.975 dB
     - ``P^2``, -0.561 dB
     - equations (14) and (18)
   * - BOC(6,1) blanked
     - ``Q^2 * 4/33``, -19.578 dB
     - ``Q^2``, -9.165 dB
     - equations (14) and (18)

Equations (13) and (14) are in section "Extension to TMBOC Tracking", and
equation (18) is in section "Method 2: 1-Bit Processing of MBOC Using Two
Correlators". The paper gives no blanked replica against CBOC. The model
takes it from the sum over the two chip classes of equation (18) with the
CBOC weights, which is the same calculation.

``model/snr_selftest`` checks the estimator on the model before the top
level uses it. It runs each pilot alone with the test's settings and
timing for 30 seeds (the TMBOC pilot is measured 12 to 22 ms after its
handoff), correlates the requantized samples with every pure replica and
the matched composite in double precision, and applies the same estimator.
It fails when a row's mean is more than four standard errors of the mean
(plus 0.02 dB) from the expression, or when the spread over the seeds is
not between 0.6 and 1.33 times the mean of the estimator's own standard
error. The table gives the results of ``make -f dv/model/Makefile.inc
snr-model-selftest`` in dB.

.. list-table::
   :header-rows: 1

   * - Pilot
     - Replica
     - Model
     - Mean
     - Spread
     - Own error
   * - CBOC
     - BOC(1,1)
     - -0.414
     - -0.414
     - 0.002
     - 0.001
   * - CBOC
     - BOC(6,1)
     - -10.414
     - -10.417
     - 0.016
     - 0.015
   * - CBOC
     - BOC(1,1) blanked
     - -0.975
     - -0.975
     - 0.003
     - 0.003
   * - CBOC
     - BOC(6,1) blanked
     - -19.578
     - -19.574
     - 0.047
     - 0.045
   * - TMBOC
     - BOC(1,1)
     - -1.122
     - -1.121
     - 0.002
     - 0.002
   * - TMBOC
     - BOC(6,1)
     - -18.329
     - -18.343
     - 0.029
     - 0.036
   * - TMBOC
     - BOC(1,1) blanked
     - -0.561
     - -0.560
     - 0.002
     - 0.002
   * - TMBOC
     - BOC(6,1) blanked
     - -9.165
     - -9.173
     - 0.012
     - 0.014

Every mean is within 0.014 dB of the expression, and the spread is 0.79 to
1.15 times the estimator's own standard error. Where it is below 1 (the
TMBOC rows), the own error overstates the spread, which errs on the safe
side.

Both the self-test and ``tb/replica_snr_loss`` draw each pilot's Doppler
between 1.5 and 4 kHz, with either sign. With the full range of -4 to
4 kHz and the TMBOC pilot measured 12 to 22 ms after its handoff, the
self-test failed: the TMBOC spread was 1.34 to 2.37 times the own error,
while the means stayed within 0.016 dB. One seed at -86 Hz showed the
pure-to-composite ratio of BOC(6,1) falling from 0.121 to 0.099 over a few
dumps, far beyond its noise. Measured in the first 10 ms after the
handoff, the same rows passed. The cause is most likely the sample grid
drifting slowly past the BOC(6,1) edges, where the synthesizer's and the
NCO's rounding can disagree on whole groups of samples, but it is not
proven.

The next table gives the top-level losses in dB, measured with
``make -f dv/tb/Makefile test TEST=replica_snr_loss SEED=1`` and
``SEED=2``. The pilot taps and the BOC(6,1) taps with the same replica gave
equal dumps, so they share a row. These figures were measured when each
phase lasted 10 ms, so each has 10 dumps, and ``e`` is its standard error.
In a full CI run the same 10 ms test with seed 1 gave 0.055 dB on the
blanked BOC(6,1) rows of CBOC, above the test's limit of 0.05 dB, so each
phase now lasts 20 ms. With seed 1 the 20 ms run (``cg_tb replica_snr_loss
1``, 17.4 M core cycles) gives a largest difference of 0.012 dB from the
model and a largest standard error of 0.035 dB.

.. list-table::
   :header-rows: 1

   * - Pilot
     - Replica
     - Model
     - Seed 1
     - e
     - Seed 2
     - e
   * - CBOC
     - BOC(1,1)
     - -0.414
     - -0.414
     - 0.001
     - -0.415
     - 0.001
   * - CBOC
     - BOC(6,1)
     - -10.414
     - -10.413
     - 0.013
     - -10.401
     - 0.007
   * - CBOC
     - BOC(1,1) blanked
     - -0.975
     - -0.975
     - 0.003
     - -0.975
     - 0.002
   * - CBOC
     - BOC(6,1) blanked
     - -19.578
     - -19.535
     - 0.040
     - -19.492
     - 0.051
   * - TMBOC
     - BOC(1,1)
     - -1.122
     - -1.120
     - 0.002
     - -1.118
     - 0.004
   * - TMBOC
     - BOC(6,1)
     - -18.329
     - -18.371
     - 0.039
     - -18.354
     - 0.037
   * - TMBOC
     - BOC(1,1) blanked
     - -0.561
     - -0.559
     - 0.002
     - -0.559
     - 0.003
   * - TMBOC
     - BOC(6,1) blanked
     - -9.165
     - -9.181
     - 0.015
     - -9.178
     - 0.024

Every loss is within 0.087 dB of the model, far inside the 0.3 dB target.
Seed 1 passes with standard errors of 0.001 to 0.040 dB. With seed 2 the
blanked BOC(6,1) replica on CBOC has a standard error of 0.051 dB, just over
the 0.05 dB limit, and its difference of 0.087 dB is 1.7 standard errors.

The test prints the scatter of the composite over the dumps beside the
white-noise figure from the noise gain. On CBOC the two agree (531 and 665
against 632). On TMBOC the composite scattered by 1,173 with seed 1 but by
10,634 with seed 2, which is 2.3 % of its mean per dump and 17 times the
noise. An earlier seed 1 run, before the coefficient writes moved the
handoff by 900 samples, scattered by 28 %. A scatter that the pure rail
shares cancels in the paired estimator, and the losses show no sign of it,
but its source is not found.

Each run takes about 9.6 M core cycles (10 ms per pilot and the setup),
489 s at 19,500 core cycles per second for seed 1 on the shared machine.
Halving the errors of the two weakest rows needs four times the signal
energy. That is 40 ms per pilot, or about 6 dB more signal, which would clip the
CBOC pilot in the requantizer.

Dual-combination invariant
~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb/dual_combination`` runs four channels at 65 dB-Hz with ``rho`` and
``beta`` at the incoming weights: CBOC with ``rho`` = 15,622 and ``beta`` =
4,940 (``sqrt(10/11)`` and ``sqrt(1/11)`` rounded to 2^-14) in dot-product
and in TM61 mode, and blanked TMBOC with both weights 16,384 in the same two
modes. A double-precision correlator in the model (``cg::CompositeCorrelator``)
follows each channel's open-loop NCOs through the specification's tap
arithmetic and correlates the same requantized, wiped-off samples with the
composite replica at the E, P and L offsets. For every dump and rail, the
test checks two things:

* ``sqrt(10/11) x + sqrt(1/11) x6`` (or ``x + x6``) of the raw taps equals
  the composite correlation to double-precision rounding.
* The combination of the specification, scaled back by its normalization
  shift ``s``, is within
  ``|rho/2^14 - a| |v| + |beta/2^14 - b| |v6| + (|rho| + |beta|)(2^s - 1)/2^14 + 2^(s-1)``
  of it, where ``a`` and ``b`` are the exact weights and ``v``, ``v6`` the
  raw taps. The terms are the weight rounding, the truncation of the
  normalization and the final rounding.

The test takes every TLP result of the four channels from the top's
``tlp_result`` stream and checks, for every dump:

* The exponent equals the normalization shift of the dump's taps.
* The prompt, scaled by ``2^s``, is within the bound above of the composite
  correlation at 0 chips.
* The code error is within the change that these bounds allow of
  ``2^16 N / D`` formed from the composite E, P and L in double precision,
  plus one for the truncation. TM61 takes the uncombined P, E6 and L6, so
  its reference uses the raw taps with a radius of ``2^s`` per rail.
* There is exactly one result per dump.

The dot product takes the combined E and L, so the code error checks them
against the composite too.

With ``make -f dv/tb/Makefile test TEST=dual_combination SEED=1``, all 40
results passed. The raw taps matched the composite correlation within
1.6e-9, and the normalization shifts were 0 and 1. The largest prompt error
was 0.64 of its bound for CBOC and 0.67 for TMBOC, where both weights are
exact. The largest code error was 0.43 of its bound in dot-product mode and
0.20 in TM61 mode. Seed 2 also passed, with a prompt error of up to 0.94 of
its bound.

Multipath
~~~~~~~~~

``tb/multipath_discriminators`` runs twelve Galileo pilots at 48 dB-Hz
with a reflected path of half the direct amplitude, in phase and in
opposition, at delays of 0.05 to 1 chip, and a thirteenth pilot without
one. Each reflected pilot has a dot-product and a double-delta channel, with
the combination at the CBOC weights, E and L at -1/16 and 1/16 chip and VE
and VL at -1/8 and 1/8 chip. The code error of every TLP result on the top's
``tlp_result`` stream (``e_c`` of the specification) is compared with the
double-precision twin on the same dump
within the error its 16-bit taps allow:
``2^16 sqrt(2) u (2 |y_P| + 3 |d|) / |y_P|^2 + 2``, where ``d`` is the
discriminator's early-late difference and ``u`` is 3 for the dot product
and 4.5 for double delta. The clean pilot gives the discriminator gain from
prompts 1/64 chip either side, and each envelope point is the mean code
error over 16 dumps divided by that gain, which is where the loop would
settle. The double-delta processing is that of "MBOC: The New Optimized
Spreading Modulation Recommended for Galileo L1 OS and GPS L1C" (Inside
GNSS, May/June 2006), section "Multipath Performance with Double-Delta
Processing". The clean pilot's own error must stay under 0.01 chip, and the
envelope points are printed, not checked against a target. Note that the
double-delta channels run with combine set, which the specification advises
against because the uncombined VE and VL then no longer cancel the far lobes
of the combined E and L. Their envelope includes that bias.

With ``make -f dv/tb/Makefile test TEST=multipath_discriminators SEED=1``,
all 510 code errors were within 0.09 of their bound. The gains were
8.591e5 per chip for the dot product and 5.952e5 for double delta, and the
twin's agreed to four digits. Without a reflection, the dot product settled
0.0094 chip and double delta 0.0099 chip behind the direct path, close to
the 0.01 chip limit. The table gives the envelope points in chips, positive
when the prompt settles behind the direct path. With 16 dumps at 48 dB-Hz,
each point has a standard error of 0.0015 to 0.0064 chip, so the shape of
the envelope is only roughly resolved.

.. list-table::
   :header-rows: 1

   * - Delay (chip)
     - Dot product, in phase
     - Dot product, opposed
     - Double delta, in phase
     - Double delta, opposed
   * - 0.05
     - 0.0108
     - -0.0184
     - 0.0152
     - -0.0173
   * - 0.10
     - 0.0067
     - -0.0086
     - -0.0052
     - 0.0093
   * - 0.20
     - 0.0197
     - -0.0231
     - 0.0091
     - -0.0034
   * - 0.35
     - 0.0167
     - -0.0165
     - 0.0030
     - -0.0051
   * - 0.50
     - -0.0039
     - 0.0052
     - -0.0097
     - 0.0144
   * - 1.00
     - 0.0003
     - 0.0042
     - 0.0029
     - 0.0028

Coverage
--------

You measure coverage with ``make coverage``. It builds each of the nine
suites of ``make test`` again (``tb``, ``engine_tb``, ``tlp_tb``,
``ctrl_tb``, ``lock_tb``, ``fe_tb``, ``acq_tb``, ``acq_top_tb`` and
``acq_search``) with Verilator's ``--coverage-line --coverage-user`` and the
cover-point checkers of its units, runs the tests listed in
``dv/cover/runs.txt``, merges the data of every test with
``verilator_coverage`` and prints lines and branches per ``rtl/`` folder and
per file (``scripts/coverage_report.py``). A bench built with coverage writes
the counts of each simulation context to a file of its own in
``CG_COVERAGE_DIR``. The builds keep every Verilator flag of ``make test``.
Only the run-once C++ (constructors and the initial settle) is compiled with
``-O0`` (``SLOW_OPT``), because one of its files takes over three minutes at
``-O1`` and all of it runs once. The suites run side by side, ``JOBS`` at a
time, and the top-level build gets half of the jobs. A test is stopped, and
fails, after ``COVERAGE_TEST_TIMEOUT`` seconds (900 by default).

Only the RTL is counted. The testbenches, the checkers and the memory models
in ``dv/models`` are not. A source line is covered when every line point that
Verilator places on it was hit, summed over all instances and suites, and a
branch is one arm of an ``if``, a ``case`` or a ``?:``. The target is 90 % of
the lines and 90 % of the branches, with the exclusions below taken out, and
the report also prints both figures with every point in. The target fails
with a message when a figure is under 90 %, and it also fails on a build or
test that fails, a test that leaves no data file, a line of the data that the
reader does not understand, and a cover point that a checker declares but the
data does not hold. A missed cover point is listed and does not fail the
target. Every point that was not hit is written to
``build/coverage/missed.txt``, and the tests of each suite that were not run
to ``build/coverage/logs/not_run.txt``.

Exclusions
~~~~~~~~~~

``dv/cover/exclusions.tsv`` holds every exclusion, each with its reason. A
rule names a file, the kind of point and a pattern on the source text (one
line, or a region from one match to the next), so it does not depend on line
numbers. The report prints how many points each rule took out and warns about
a rule that takes none.

Every rule was compared with the merged data of the run given under Results
below. No rule takes out only points that a test hits, so none was removed. Some
points of two rules are hit: the preload hook by the testbenches that call
it, and the TLP program checks by the start-up assertion of ``cg_tlp``.

.. list-table::
   :header-rows: 1

   * - Excluded code
     - Files
     - Reason
   * - constant functions of ROMs and tables
     - ``cg_tlp_pkg``, ``cg_acq_fft_twiddle``, ``cg_acq_plan``,
       ``cg_acq_mix``, ``cg_chan_ctrl``
     - evaluated by Verilator during elaboration, never at run time
   * - program checks of the TLP package
     - ``cg_tlp_pkg``
     - called only by the start-up assertion of ``cg_tlp``
   * - ``preload_row``
     - ``cg_acq_snap``
     - simulation-only hook inside ```ifndef SYNTHESIS``, used by testbenches
   * - ``default`` arms of five state machines
     - ``cg_acq``, ``cg_acq_plan``, ``cg_acq_search`` (two),
       ``cg_host_if``
     - unreachable, because each reset state register only takes the listed
       states

Cover points
~~~~~~~~~~~~

The cover points are concurrent ``cover property`` statements in checker
modules under ``dv/cover``, which ``bind`` places into the RTL modules from
the testbench side, so no RTL file carries them. Verilator counts them with
``--coverage-user`` and the report reads the counts by name from the data.
The first six rows are the corner cases of the requirements, and the rest
are the cover points of the acquisition unit testbench.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Placed in
     - Condition
     - Result
   * - ``nco_write_on_code_epoch``
     - ``cg_engine_pipe``
     - an NCO command executes on the sample where a slot opens a code
       period with a dump
     - hit by ``engine_tb/nco_on_code_epoch``. ``engine_tb/update_and_cmd_same_sample``
       aims at a millisecond boundary that its random start decides, and no
       longer lands on a code epoch
   * - ``replica_change_at_dump``
     - ``cg_engine_pipe``
     - settings with a new pilot selection or BOC(6,1) blanking or sign are
       copied at a dump
     - hit by ``engine_tb/random_mix_tight``
   * - ``mask_change_at_dump``
     - ``cg_engine_pipe``
     - settings with a new TMBOC mask are copied at a dump
     - hit by ``engine_tb/random_mix_tight``
   * - ``overlay_bit_transition``
     - ``cg_engine_pipe``
     - the overlay bit of a slot's wiped dump differs from that of its
       previous wiped dump
     - hit by ``engine_tb/random_mix_tight`` and four other ``engine_tb`` tests
   * - ``side_peak_jump_early``, ``side_peak_jump_late``
     - ``cg_chan_ctrl``
     - a bump-jump step toward the very early or very late tap in the lock
       state
     - both hit by ``ctrl_tb/smoke`` (``bump_jump`` and ``bump_jump_late``)
   * - ``accumulator_saturation``
     - ``cg_engine_pipe``
     - a dump record with its saturated flag
     - hit by ``engine_tb/saturation_stopped_code``
   * - ``coherent_sum_saturated``
     - ``cg_acq_corr``
     - the sum of the lanes is beyond the range of the coherent sum
     - hit by ``acq_tb/product_sum``
   * - ``spectrum_bin_saturated``
     - ``cg_acq_store``
     - a scaled spectrum value beyond 127 in size
     - hit by ``acq_tb/fft_impulse``, ``acq_tb/fft_full_scale`` and three more tests
   * - ``candidate_equal_value``
     - ``cg_acq_cand``
     - a cell equal in value to a listed entry
     - hit by ``acq_tb/candidates``, ``acq_tb/candidate_merges`` and
       ``acq_search/search_window_exponents``
   * - ``candidate_neighbour_across_period_end``
     - ``cg_acq_cand``
     - a cell that is a neighbour of an entry only across the end of the
       code period
     - hit by ``acq_tb/candidates`` and ``acq_tb/candidate_merges``
   * - ``candidate_replaces_two``
     - ``cg_acq_cand``
     - a kept cell that removes two neighbouring entries
     - hit by ``acq_tb/candidate_merges`` and
       ``acq_search/search_window_exponents``
   * - ``windows_with_different_exponents``
     - ``cg_acq_search``
     - a window exponent that differs from an earlier window of the same
       search
     - hit by ``acq_search/search_window_exponents``

Runs
~~~~

The whole of ``make coverage`` must stay within 1,200 processor seconds,
builds included, so that CI fits 10,000 processor seconds on a two-core
machine. The builds take most of it, so the runs are chosen by the lines and
branches each test adds over the others, measured on per-test data. The
long closed-loop, accuracy, acquisition trial and SNR-loss runs add almost
nothing to the line and branch figures and would each take several times the
budget on a coverage build.

.. list-table::
   :header-rows: 1

   * - Suite
     - Tests run
     - Tests not run, and why
   * - ``tb``
     - ``reg_smoke``, ``axil_random``, ``axi_mem_check``,
       ``records_irq_quiet``, ``records_pps_events``,
       ``records_stall_state``, ``records_ring_full``,
       ``time_ref_adc_window``, ``time_ref_pps_lead``,
       ``fe_adc_reset_overflow``, ``fe_stages_short``, ``dump_burst_short``
     - The closed-loop, accuracy and handoff runs (``loops_*``,
       ``acq_handoff``) take 4 to 35 minutes each on the fast build without
       coverage. ``replica_snr_loss``, ``accum_saturation``,
       ``multipath_discriminators``, ``dump_periods``, ``rotation_access``,
       ``dual_combination``, ``commit_protocol`` and ``handoff_running``
       take 43 to 450 s each on an idle core without coverage. Of the other
       short tests (``open_loop_one``, ``open_loop_all40``,
       ``replica_kinds``, ``code_lengths``, ``overlay``,
       ``code_step_minus2``, ``cmd_on_epoch``, ``code_load_while_running``,
       ``reset_adc_mid``, ``reset_core_mid``, ``cmd_apply_passed``,
       ``handoff_new_length``, ``measurements``, ``epoch_drop``,
       ``meas_read_during_stall``, ``fifo_overflow``, the other
       ``records_*`` and ``fe_*`` tests), those timed on the coverage build
       took 13 to 143 processor seconds each, and those with per-test data
       (``cmd_on_epoch``, ``epoch_drop``, ``meas_read_during_stall``) added
       8 points (``cmd_on_epoch``, 125 processor seconds) or none. The others
       were not measured. ``fe_stage_bypass`` and ``fe_dc_removal`` were
       stopped after about 60 processor seconds on the coverage build
       before they ended. The coverage build of the top level ran at 4,400
       to 6,300 core cycles per second here, so each 1 ms dump that these
       tests wait for (409,200 core cycles) costs over a minute.
       ``fe_stages_short`` and ``dump_burst_short`` were written for the
       front end and the dump path instead. ``fe_count_clear_short`` was
       left out while it failed and has not been run on the coverage build
       since it passes. ``records_error_restart`` (19 processor seconds on
       the coverage build) adds one branch of ``cg_rec_regs`` and is left
       out to keep the budget, and ``time_ref_resets`` adds no point over
       the other two ``time_ref`` tests
   * - ``engine_tb``
     - ``update_and_cmd_same_sample``, ``late_update``,
       ``dump_backpressure``, ``acq_reads``, ``random_mix_tight``,
       ``saturation_stopped_code``, ``nco_on_code_epoch``,
       ``step_back_then_forward``, ``host_step_stale_update``,
       ``host_step_stale_dump``
     - ``update_basic``, ``second_cmd_pending``,
       ``stale_update_after_handoff``, ``update_overrun``,
       ``all_slots_same_sample`` and ``code_step_window`` together add no
       point over the tests run, on per-test data (``code_step_window``
       alone took 56 processor seconds). ``step_back_dump_20ms`` adds one
       branch for 6 processor seconds. ``random_mix`` and
       ``reset_mid_traffic`` added no point in an earlier measurement, and
       ``step_boundary_sizes``, ``step_boundary_periods`` and
       ``step_boundary_sweep`` were not measured
   * - ``tlp_tb``, ``ctrl_tb``, ``lock_tb``, ``fe_tb``, ``acq_tb``
     - every test
     - none
   * - ``acq_top_tb``
     - ``refusals``, ``preload``, ``blank_regs``
     - ``reset`` added no point, and ``galileo`` and ``l1c`` are search
       trials of 60 and 130 s on an idle core without coverage
   * - ``acq_search``
     - ``search_window_exponents``
     - ``search_start_checks`` (38 processor seconds) adds five points of
       the start checks in ``cg_acq`` and is left out to keep the budget.
       ``search_silent``, ``search_snapshot_length``, ``search_peak_wrap``
       and ``search_reset_mid_capture`` added 2 points or none each over the
       other measured tests. The trials, review cases and the other searches
       (``search_trials_*``, ``search_review_*``, ``search_record_hold``, ``search_reset_mid_search``, ``search_time``,
       ``search_strong``, ``search_epoch_in_span``, ``search_l1c_*``) take
       15 to 1,000 s each on an idle core without coverage and were not
       measured

Results
~~~~~~~

In the last full ``.ci/run``, ``make coverage`` gave the figures below in
462 processor seconds, against its budget of 1,200. The figures are with
the exclusions out unless the row says otherwise. ``make coverage`` prints
the same figures for every unit and file.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``rtl/frontend``
     - 95.4 %
     - 95.5 %
   * - ``rtl/record``
     - 86.7 %
     - 95.0 %
   * - ``rtl/timebase``
     - 100 %
     - 95.0 %
   * - ``rtl/top``
     - 100 %
     - 100 %
   * - all of ``rtl``
     - 96.9 %
     - 97.0 %
   * - all of ``rtl``, every point in
     - 92.9 %
     - 96.1 %

Both targets are met, with the exclusions out and with every point in.
All 13 cover points are hit. The front end outside the notch, the dump
arbiter and queue (``rtl/top``) and the record path's branches reach 90 %
through ``tb/fe_stages_short`` and ``tb/dump_burst_short``, and the
timebase's branches through ``tb/time_ref_adc_window`` and
``tb/time_ref_pps_lead``.

The figures of the other units were not kept from that run. In an earlier
run of ``make coverage JOBS=2`` at a load average of 20 to 29 on 8 cores,
``rtl/acq``, ``rtl/code_mem``, ``rtl/common``, ``rtl/engine``,
``rtl/host``, ``rtl/loop``, ``rtl/replica`` and ``rtl/tlp`` each reached
at least 96.2 % of lines and of branches with the exclusions out.
``rtl/tlp`` holds the most excluded points, with 77.7 % of its lines
covered when every point is in.

One unit stays below 90 % with the exclusions out. The lines of
``rtl/record`` reach 86.7 %, because the acquisition record layout needs a
search at the top level (``tb/records_acq``, 64 s on an idle core without
coverage, several times that on the coverage build). The lines of the
measurement record layout are not hit either, although
``tb/records_stall_state`` writes two measurement records that match the
model. Why Verilator counts those lines as missed was not looked into.
``time_tb`` and ``rec_tb`` are not coverage suites.

In the earlier run, ``cg_rec_build`` reached 73.0 % of its lines, and
``cg_acq_plan`` and ``cg_acq_queue`` (the unmeasured search trials), the
branches of ``cg_acq_store`` and ``cg_engine_acc_lane``, the lines of
``cg_fe_dc`` and ``cg_fe_requant`` (the saturation of the DC estimate and
of the requantizer input) and the branches of ``cg_rec_regs`` stayed below
90 % on their own. ``build/coverage/missed.txt`` lists every point that
was not hit.

The builds take most of the processor time. The table gives the split of
the earlier run.

.. list-table::
   :header-rows: 1

   * - Suite
     - Build, processor seconds
     - Tests, processor seconds
   * - ``tb``
     - 312
     - 45
   * - ``engine_tb``
     - 120
     - 96
   * - ``tlp_tb``
     - 41
     - 3
   * - ``ctrl_tb``
     - 41
     - 0
   * - ``lock_tb``
     - 22
     - 0
   * - ``fe_tb``
     - 5
     - 0
   * - ``acq_tb``
     - 33
     - 3
   * - ``acq_top_tb``
     - 35
     - 11
   * - ``acq_search``
     - 38
     - 10

``engine_tb/saturation_stopped_code`` took 53 of the 96 processor seconds
of its suite, because the saturation needs about 1.2 M samples of 10 core
cycles each.

Without the checkers, the top-level coverage build took 714 processor
seconds with the C++ optimization of ``make test`` and 406 with the
run-once code at ``-O0``. The builds share the compiler cache of the build
folder, and 47 of the 331 compiles of the earlier run
(the Verilator runtime and the model sources that several suites use) came
from it.

Partial runs
~~~~~~~~~~~~

You can build and run a subset of the suites with ``SUITES`` (for example
``make coverage SUITES="acq_tb acq_top_tb"``). The report of such a run
counts every unit of the other suites as missed and fails its targets, so
only its per-line results are of use.

The lines of the ``ACQ_BLANK`` mask were checked with that example at
``JOBS=1``.
Every line and branch of the code generator (``cg_acq_code``, 40 lines and
24 branches) was hit by the ``acq_tb`` tests, among them both arms of the
mask position wrap and of the chip zeroing. The write and read lines of
``ACQ_BLANK_LO`` and ``ACQ_BLANK_HI`` in ``cg_acq`` were hit only by
``acq_top_tb/blank_regs``, because neither ``refusals`` nor ``preload``
accesses the mask. ``make coverage`` runs ``blank_regs`` as well, and the
figures under Results include it.

Planted test bugs
-----------------

The table ``dv/mutants/mutants.tsv`` holds 69 deliberate test bugs, one-line
faults drawn with ``shuf`` by ``scripts/mutants_draw.sh``, each with its fault
from a fixed operator list. The first 30 rows were drawn over the shipped RTL
and the tracking-loop processor (15 from control lines, 15 from datapath
lines), rows M31 to M64 over the units added later, and rows M65 to M69 were
chosen over the ``ACQ_BLANK`` mask. The front-end
register lines of M02 and M04 were replaced when the cleaning chain moved the
registers to ``cg_fe_regs``, so both rows now carry the same fault (an AND of
the write decode made an OR) on the matching lines of ``cg_fe_regs``, and
both are killed by ``tb/reg_smoke``. The table was committed before the first
run, and a row leaves it only if it does not build. ``make mutants`` applies each fault to a
copy of the RTL, never to the product, and runs the row's test against it.
``dv/mutants/waivers.tsv`` gives the reason of each waived row.

The test of a row is the fastest test that was seen to kill its fault, not
always the one named when the row was drawn, because the stage must fit its
share of the CI budget. Fifteen of the 22 top-level rows fail
``tb/reg_smoke`` within about 12,000 core cycles, and of the five rows that
ran the whole search of ``acq_top_tb/galileo``, four now fail
``acq_top_tb/preload`` and one ``acq_top_tb/refusals``. Each change of a test column was checked by running
the fault against the new test on the shared copy. The top-level copies are
compiled with C++ ``-O1``, which cut the compile time of a generated file by
about a third, because their builds cost far more than the short tests run
on them.

A row names its line by number and by its text. When other edits have moved
the text, the fault goes on the occurrence of the text nearest to the
recorded line, and the run prints the new line number. A row whose text is
no longer in the file is reported as gone and fails the target.

The faults of one testbench share one build. Every fault that sits on an
assignment, a statement or an ``if`` condition (also one followed by its
statement on the same line, and a statement after a sized case label such
as ``8'h74:``) is planted in one copy of the RTL behind its own select (``cg_mutant_pkg::selected``), which is read
once from the plusarg ``+mutant=N``. A run with ``+mutant=N`` therefore sees
the original RTL except for fault N, and a run without the plusarg sees the
original RTL. Before the faults run, every test of a shared copy is run once
with no fault selected, and a row whose control run fails is reported as
broken rather than killed. A fault on another kind of line (M12 on a continued
expression, M18 on a list of case labels, M60 on a function argument) is
built alone in its own copy.

A row whose test column starts with ``eqy`` or ``prove`` is proved
equivalent to the original instead. ``eqy`` rows are proved by eqy on the
whole module with its default parameters. The faulty copy is read with
slang's out-of-range index error lowered to a warning, because a fault on a
generate bound (M31) adds a stage that writes one element past its arrays.
Verilator builds such a copy with a warning and drops the write. ``prove`` rows are proved by SymbiYosys on a reduced copy of
both the original and the faulty module. The two are matched signal by
signal into one module with an assertion per matched signal (Yosys
``equiv_make``), and the assertions are proved by k-induction, so the proof
shows that equal state stays equal and that the outputs agree. The signals
that the fault may change are left unmatched.

.. list-table::
   :header-rows: 1

   * - Row
     - Proof
     - Reduction and unmatched signals
   * - M19
     - ``prove/regs_commit``
     - The engine's register block with two slots and its 4-bit slot
       field kept, so slot numbers 2 to 15 name missing slots as 10 to 15 do
       in the full block. ``commit_write`` is unmatched.
   * - M22
     - ``prove/regs_answer``
     - The same two-slot block inside ``cg_engine_regs_answer``, which
       passes the error flag only with ``ready``, as ``cg_host_if`` samples
       it. The flag register and the raw answer are unmatched.
   * - M28
     - ``prove/tlp_factor``
     - The tracking-loop processor with its RAM macros cut away. Their
       outputs become inputs shared by both sides and their inputs are
       compared.
   * - M60
     - ``prove/acq_search``
     - The sequencer ``cg_acq_search`` whole, with its RAM macros as black
       boxes and no signal unmatched. Yosys proves each of the 49,598
       matched signals from the matched signals before it
       (``equiv_simple``, ``equiv_struct``, then ``equiv_induct``) in
       about four minutes of processor time. eqy did not finish
       partitioning this module in 13 minutes, and a single SymbiYosys
       induction was not tried.

As a check of the method, the same proofs fail on M18 (register block) and
M23 (tracking-loop processor), which tests kill. The ``acq_search`` proof
fails on M61 (planner), which a test kills, with 8 matched signals left
unproven.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rows
   * - killed by a test
     - M01 to M06, M08 to M14, M16, M18, M20, M21, M23 to M25, M27, M29, M30
   * - proved equivalent by eqy
     - M07, M15, M26
   * - proved equivalent by SymbiYosys
     - M19, M22, M28
   * - waived
     - M17

Eight rows survived their first test. M11, M16 and M20 are now killed by
``engine_tb/acq_reads``, ``engine_tb/update_overrun`` and
``tb/fifo_overflow``, and the other five were proved equivalent. CI runs all
30 rows.

Rows of the loop and record units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows M31 to M44 were drawn later over the lock estimators, the channel
controller, the record writer and the timebase marks. The draw script was
called once per unit with that unit's files, and the row counts follow the
units' candidate lines (116, 123, 169 and 36): four rows each from the lock
estimators, the controller and the record writer, and two from the marks.
Seven rows come from control lines and seven from datapath lines. The
commands are kept as comments in the table.

The controller rows run on the controller smoke bench, which runs all of
its cases in one simulation and stops as a failure after 20,000 cycles. A
row joins CI only after its test has passed without the fault. Rows that
are not in CI give their reason in the table's last column.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit and fault
     - Test
     - Outcome
     - In CI
   * - M31
     - lock estimators, divider stage condition ``<`` to ``<=``
     - ``eqy/cg_lock_div``
     - proved equivalent, survived ``lock_tb/random``
     - yes
   * - M32
     - lock estimators, full-ratio flag ``==`` to ``!=``
     - ``lock_tb/random``
     - killed
     - yes
   * - M33
     - lock estimators, no-value flag ``==`` to ``!=``
     - ``lock_tb/random``
     - killed
     - yes
   * - M34
     - lock estimators, divider difference sign bit ``1'b0`` to ``1'b1``
     - ``lock_tb/random``
     - killed
     - yes
   * - M35
     - controller, processed state range ``&&`` to ``||``
     - ``ctrl_tb/smoke``
     - killed
     - yes
   * - M36
     - controller, pull-in ready ``&&`` to ``||``
     - ``ctrl_tb/smoke``
     - killed
     - yes
   * - M37
     - controller, saturating pull-in count ``!=`` to ``==``
     - ``ctrl_tb/smoke``
     - killed
     - yes
   * - M38
     - controller, record clear after reset ``1'b1`` to ``1'b0`` (moved from
       the ready flop, which the record RAM's clear replaced)
     - ``ctrl_tb/smoke``
     - killed
     - yes
   * - M39
     - record writer, measurement entry padding bit ``1'b0`` to ``1'b1``
     - ``tb/records_meas_one``
     - killed
     - yes
   * - M40
     - record writer, event record header beat ``==`` to ``!=``
     - ``tb/records_pps_events``
     - killed, survived ``tb/records_meas_one``
     - yes
   * - M41
     - record writer, drop event reset value ``1'b0`` to ``1'b1``
     - ``tb/records_reset_core``
     - killed
     - yes
   * - M42
     - record writer, unit pointer step ``+`` to ``-``
     - ``tb/records_meas_one``
     - killed
     - yes
   * - M43
     - timebase marks, cycle counter hold ``!=`` to ``==``
     - ``tb/records_pps_events``
     - killed
     - yes
   * - M44
     - timebase marks, mark count step ``1'b1`` to ``1'b0``
     - ``tb/records_pps_events``
     - killed
     - yes

The ten controller, record writer and marks rows were run with
``make mutants`` and all were killed. M40 survived its first test, which
writes no event record, and is now run against ``tb/records_pps_events``.
M38 holds the controller's ready low, so it is killed by the bench's cycle
watchdog rather than by a compare. M41 is also killed by
``tb/records_irq_quiet``. These ten rows join CI.

The four lock estimator rows were first given ``tb/loops_large_doppler``,
which takes about 15 minutes of processor time and did not fit in CI. They
now run on the lock estimator testbench (``lock_tb``), which compares every
lock result with the model and runs its random test in about one second.
M32, M33 and M34 are killed by ``lock_tb/random`` with wrong C/N0 values,
C/N0 flags and PLI values. M31 builds with Verilator's range warnings and
survived ``lock_tb/random``. It makes the last divider stage also drive a
stage past the end of the divider's arrays, a write that every tool drops,
and eqy proves ``cg_lock_div`` equivalent with it. All four rows join CI.

Rows of the front end and the acquisition units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Rows M45 to M48 were drawn over the acquisition datapath units when their
own tests first passed, and rows M49 to M56 over the rewritten front end.
Faults in the notch filter run on the notch bench (``fe_tb``).

.. list-table::
   :header-rows: 1

   * - Rows
     - Outcome
   * - M45 to M47
     - killed by ``acq_tb/capture`` (M45, M46) and ``acq_tb/fft_random``
       (M47)
   * - M48
     - waived (``dv/mutants/waivers.tsv``): the pair phase of a delay line
       in a macro cannot be seen at the ports
   * - M49, M51
     - proved equivalent by eqy on ``cg_fe_dc``: the changed compare only
       moves a value on the saturation limit to the branch that returns the
       same value
   * - M50
     - killed by ``tb/fe_blanker``; it survived ``tb/reg_smoke``, which never
       turns the blanker on
   * - M52 to M54, M56
     - killed by ``tb/reset_core_mid``, ``fe_tb/notch_lobes`` and
       ``tb/reg_smoke``
   * - M55
     - killed by ``tb/fe_reset_adc_notch``; it survived ``tb/reg_smoke``,
       which never reaches the notch registers

Every one of these rows runs in CI.

Rows of the engine top
~~~~~~~~~~~~~~~~~~~~~~

Rows M57 to M64 were drawn when the engine top (``cg_acq``) joined the top
level, with one call of the draw script for each of its parts: the register
and start block (``cg_acq``), the sequencer (``cg_acq_search`` and
``cg_acq_queue``), the planner (``cg_acq_plan``) and the product sums
(``cg_acq_sum``). Each call drew one control line and one datapath line. The
draw found no line of the record path, which is part of ``cg_acq``. The rows
run on the engine testbench (``acq_top_tb``), whose ``galileo`` test captures
a Galileo pilot, searches it twice and compares every result register with
the model, and whose ``refusals`` test checks 205 starts against the
model's rules.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit and fault
     - Test
     - Outcome
   * - M57
     - start check, capture lead test ``&&`` to ``||``
     - ``acq_top_tb/refusals``
     - killed, starts refused that the model accepts
   * - M58
     - start write decode ``==`` to ``!=``
     - ``acq_top_tb/refusals``
     - killed, start checks differ and register accesses go unanswered
   * - M59
     - sequencer, code frame ready ``==`` to ``!=``
     - ``acq_top_tb/galileo``
     - killed, ``ACQ_DONE`` never raised
   * - M60
     - sequencer, bank row function argument width ``-1`` to ``+1``
     - ``prove/acq_search``
     - proved equivalent, survived ``galileo``, ``galileo_m1``, ``l1c``,
       ``refusals`` and ``reset``
   * - M61
     - planner, offset step condition ``!=`` to ``==``
     - ``acq_top_tb/galileo``
     - killed, ``ACQ_DONE`` never raised
   * - M62
     - planner, forward count step ``1'b1`` to ``1'b0``
     - ``acq_top_tb/galileo``
     - killed by the assertion on a signal bank read and written at once
   * - M63
     - product sums, stage 1 valid reset value ``1'b0`` to ``1'b1``
     - ``acq_top_tb/galileo``
     - killed by the assertion on a pop from an empty tag queue
   * - M64
     - product sums, pass cleared after its last bin ``1'b0`` to ``1'b1``
     - ``acq_top_tb/galileo``
     - killed, ``ACQ_DONE`` never raised

Under load the ``galileo`` test killed its rows in 3 to 55 s and
``refusals`` in a few seconds. ``acq_top_tb/reset`` also kills M62 and M63,
but not M59, M61 or M64. It took longer than ``galileo`` on M62, and on M63
it would save 3 s against a control run of its own of about 18 s, so every
row keeps the test above. Every fault that was killed was stopped by a hang or an assertion,
none by a wrong result word.

M60 widens the argument of the function that maps a bin to its bank row by
two bits. It survived every test of the engine testbench, and Yosys proves
``cg_acq_search`` equivalent with it (``prove/acq_search``), so the callers
never pass a value that the original argument would cut.

Rows of the blank mask
~~~~~~~~~~~~~~~~~~~~~~

Rows M65 to M69 were chosen over the ``ACQ_BLANK`` mask rather than
drawn, because the keyword split of the draw script finds no control line
in it. Each row carries the first fault of the fixed operator list that its
line holds, and its class follows the role of the line. The write and read
of ``ACQ_BLANK_LO`` hold no operator of the list, so they have no row. The
code rows run on the unit testbench (``acq_tb``), whose ``code_blocks`` test
compares every code block of four channels with the model's code samples,
two of them with a mask set (the TMBOC positions and a random mask with bit
32 set). The register rows run on the engine testbench (``acq_top_tb``).

.. list-table::
   :header-rows: 1

   * - Row
     - Unit and fault
     - Test
     - Outcome
   * - M65
     - code generator, chip zeroing ``||`` to ``&&``
     - ``acq_tb/code_blocks``
     - killed in 5 s, the 4,100 samples after the code are no longer zero
   * - M66
     - code generator, mask position wrap ``==`` to ``!=``
     - ``acq_tb/code_blocks``
     - killed in 4 s, masked runs differ from the model (1,488 samples of
       a block in the random mask run)
   * - M67
     - code generator, mask position step ``1'b1`` to ``1'b0``
     - ``acq_tb/code_blocks``
     - killed in 3 s, as M66
   * - M68
     - ``ACQ_BLANK_HI`` write, slice bound ``-1`` to ``+1``
     - ``acq_top_tb/blank_regs``
     - survived, eqy stopped undecided
   * - M69
     - ``ACQ_BLANK_HI`` read, slice bound ``-1`` to ``+1``
     - ``acq_top_tb/blank_regs``
     - survived, eqy stopped undecided

M68 and M69 widen the slice of ``ACQ_BLANK_HI`` past the 33-bit register.
They survived ``acq_top_tb/refusals``, which never accesses the mask, and
then ``acq_top_tb/blank_regs``, which writes and reads both halves. In M68 bit 32
still takes ``wdata[0]`` and the write to bits 33 and 34 is dropped, so the
fault looks equivalent. M69 reads bits 33 and 34 into bits 1 and 2 of
``ACQ_BLANK_HI``. Verilator reads them as 0, while the language leaves them
unknown, so no Verilator test can kill it. Both were given to
``scripts/mutants_eqy.sh`` on ``cg_acq``, which now reads out-of-range part
selects of the faulty copy as warnings. Neither proof got past the partition
step of eqy, which had run for 14 minutes (M68, with a log of 485 MB) and 7
minutes (M69) when both were stopped. The two rows are therefore counted as
survivors, and a proof on a reduced copy of the register block
(``prove``) has not been written.

The five rows were run with ``scripts/mutants.sh`` on a table of these rows
alone (``TABLE`` set to it, ``MUTANTS=all``, ``JOBS=2``) at a load average of
about 15 on 8 cores, in 478 s of wall time with an empty cache for these
copies. M68 and M69 then had ``acq_top_tb/refusals`` as their test. A second
run of the five rows as they now stand in the table, with the compiler cache
holding every copy, took 52 s and gave 3 killed and 2 survived. ``make mutants`` runs only the
rows marked for CI. ``make mutants MUTANTS=all`` runs every row, and
``TABLE`` names another table, such as the header and a few rows of this one.

None of the five rows runs in CI. ``.ci/run`` fails only on the total of
10,000 processor seconds, and the share of each stage is set in the CI
budget table (see `Run time of the checks`_). The mutation stage took 763
processor seconds of its 1,500 share in the last full ``.ci/run``, and
these rows would add to it. M65 adds one run of about 5 s on the shared
``acq_tb`` copy that CI builds for M45 to M47. M66 and M67 sit on continued
lines that cannot carry a select, so each needs an ``acq_tb`` build of its
own (201 s and 135 s of wall time with one compile job under that load).
M68 and M69 run on the shared ``acq_top_tb`` copy that CI already builds,
and ``blank_regs`` takes under a second, but both survive and would fail the
target. The whole table with the new rows has not been run.

Run time of the table
~~~~~~~~~~~~~~~~~~~~~

In the last full ``.ci/run``, ``make mutants`` ran the 64 rows marked for
CI on two jobs beside the tests. Every row passed (52 killed, 10 proved
equivalent, 2 waived) in 763 processor seconds and 269 s of wall time. In
a run of ``make mutants JOBS=7`` on a clean checkout the longest proofs
were M15 (218 s) and M60 (245 s).

A proof is limited to 1,200 s of processor time (``PROVE_CPU_LIMIT``)
rather than to wall time, with a wall-clock backstop of 6,000 s
(``PROVE_TIMEOUT``). In CI the mutation stage runs beside the tests at a
lower priority, where a wall-clock limit can stop a proof undecided, and an
undecided proof counts as a survivor.

The rows M31 to M34 and M57 to M64 add two shared builds (``lock_tb`` and
``acq_top_tb``, 180 s and 276 s with one compile job on a loaded
machine), seven ``acq_top_tb`` runs of 0 to 66 s, and two proofs (M31 in
43 s and M60 in about four minutes of one core). The proofs start beside
the builds, because they need no testbench.

Record checks
-------------

Every record is rebuilt from the bursts the testbench memory answered, in
response order, and compared byte for byte with the record the model offered
to that ring. The checker also requires each burst to start where the rules
of the interface specification put it and to have the length they give, and
the bytes of a written record to be in memory at its units. During traffic
the tests read ``WRITE`` every 100 cycles, and each value must be the end of
a record whose last response came before the read, no older than the records
answered six cycles before it. At quiet moments ``WRITE`` must equal the end
of the records written. The memory
itself reports a burst that crosses 4 KB, a wrong ``awsize``, ``awburst`` or
``wlast``, a valid dropped or changed before its ready, more than eight
bursts outstanding, and
``bready`` low out of reset.

Memory timing decides a few things that the model cannot know, so the
model takes them from the design or leaves them to the tests. An epoch that
the design drops while the writer owns the banks is taken from the strobe's
epoch flag. ``RINGn_WRITE``, ``RINGn_DROPS``, the busy bits, ``SOURCE_DROPS``
and the ring interrupt bits are not compared on every read, and the tests
check them at quiet moments instead. Dumps and marks lost before a ring are
allowed only where a test says so, and the order of records from different
sources in ring 0 is free.

Acquisition engine
------------------

The acquisition model (``dv/model/cg_acq_*``) is written from the
specification alone. Each step of a search is a function of its own (mixing,
window energy and exponent, stored spectrum, code block, FFT, candidate
list), so a unit testbench can compare any internal stream with it, and
``search`` runs a whole search on a snapshot. The double-precision twin
``twin_search`` runs the same search with exact mixing, FFTs and sums and
no saturation, and the ratio of the two peak-to-mean values is the
implementation loss. The model suite runs the checks below. You can run one
case with ``acq_model_selftest CASE`` after
``make -f dv/model/Makefile.inc acq-model-selftest``, and ``units`` runs
every case that is not a trial.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``model/acq_selftest``
     - twiddle table, FFT against a double-precision DFT (impulses, tones,
       random input, forward and inverse), the inverse as the forward
       transform with swapped rails, twiddle saturation, filter coefficients
       against their rule and response, requantizer rounding, snapshot dating
       and RAM layout, code samples, block placement and the start checks
       (span 20 accepted and 21 refused), rotor and exponent rules, the
       candidate list against cells worked out from its rules, and a silent
       snapshot with its peaks
       in output order
   * - ``model/acq_trials_galileo_42``, ``model/acq_trials_l1c_42``
     - the detection target, seeds 1 to 10 with ``M`` = 4 and ``N`` = 1,
       each beside the twin on the 4-bit snapshot and on the unquantized
       filter output: found on at least 9 of 10, and every trial found also
       detected at the reset ``ACQ_CFAR``. The L1C search sets ``ACQ_BLANK``
       to the TMBOC chips of the pilot
   * - ``model/acq_trials_noise_only``
     - eight Galileo and four L1C searches of noise alone: the share of
       cells above 4, 8, 10, 12, 14 and 16 times the mean cell against
       ``exp(-t)`` (within 0.75 to 1.33 times wherever 50 crossings are
       expected), and no detection at the reset ``ACQ_CFAR``
   * - ``model/acq_trials_review_a1``
     - Galileo pilot at 45 and 48 dB-Hz, 62.5 Hz from a bin and within
       2.5 samples of a ``k`` boundary: peak 0 found, peaks 1 and 2 neither
       neighbours of it nor detected
   * - ``model/acq_trials_review_a2``
     - L1C signal at 42 dB-Hz with a CW at +1 MHz, 10 dB above the noise
       after the decimator, at scales 128 and 64
   * - ``model/acq_trials_review_a2_notch``
     - the same CW at scale 128, with the synthesizer's samples passed
       through the front-end model with notch 1 on (pole radius 250, step
       shift 12, ``ps`` 8), started on the CW's frequency 409,200 samples
       before the capture: found on at least 7 of 10, one fewer than the 8
       that the same seeds give without the CW
   * - ``model/acq_margins_l1c_42``
     - the L1C target on seeds 11 to 60, each trial with the costs of six
       causes in cell SNR (see below), in ``make regress``
   * - ``model/acq_false_alarm_l1c``
     - 200 noise-only L1C searches set as the target: the share of
       searches whose largest cell reaches 15 to 19.625 times the mean, an
       effective cell count fitted from the mean of the largest cells, and
       at most 6 false detections at the reset ``ACQ_CFAR``, a count that a
       rate of 1 % exceeds with a chance under 0.5 %, in ``make regress``
   * - ``model/acq_trials_epoch_in_span``
     - Galileo pilot at 45 dB-Hz with an overlay that flips at every epoch,
       and the epoch placed in each millisecond of the code period
   * - ``model/acq_trials_l1c_long``
     - L1C signal at 42 dB-Hz with ``M`` = 10, and with ``M`` = 4 and
       ``N`` = 2
   * - ``model/acq_rates_galileo_42``, ``model/acq_rates_l1c_42``
     - the detection target on seeds 11 to 60, without the twin: found on
       at least 45 of 50, outside ``make test`` in ``make regress``

The trials draw the Doppler uniformly over ±4.9 kHz and the code and
carrier phase uniformly, from the signal synthesizer at 8-bit ADC
quantization with 20 LSB of noise per rail. The synthesizer's samples go to
the decimator as the acquisition tap with every front-end stage off.

The detection target and the test for a found trial are those of the
interface specification. The pilot alone is at 42 dB-Hz and the data
component is added at its signal's power split, which the synthesizer does
when ``cn0_of_pilot`` is set on a satellite. The ``*_42`` and ``rates_*``
trials, ``acq_search/search_trials_*_42``, the ``acq_top_tb`` trials and
``tb/acq_handoff_l1c`` use this definition. The review, epoch and long
trials set the whole signal, pilot and data together, to their C/N0, as
every tracking test does.

A trial compares the centre of the reported quarter chip (``phase`` plus
half a sample) with the truth, not the bare index ``phase``.

Results of the model
~~~~~~~~~~~~~~~~~~~~

The figures below were measured with ``acq_model_selftest`` from the
``acq-model-selftest`` target of ``dv/model/Makefile.inc``.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Result
   * - FFT against a double-precision DFT, random rails of 16 and 12 bits
     - none stated
     - SNR 86.5 dB and 72.4 dB, forward and inverse
   * - FFT, full-scale tones at bins 1, 1,000 and 8,191
     - none stated
     - SNR 85.8 to 91.9 dB
   * - decimator response
     - low-pass of about ±1.8 MHz
     - within 0.02 dB up to 1.4 MHz, -6 dB at 1.8 MHz, at most -58.7 dB
       from 2.5 MHz
   * - Galileo pilot at 42 dB-Hz, ``M`` = 4, ``N`` = 1, seeds 1 to 10
       (``model/acq_trials_galileo_42``)
     - 9 of 10 within one sample and one bin
     - 10 of 10, and 10 for the twin, every one detected
   * - L1C pilot at 42 dB-Hz, ``M`` = 4, ``N`` = 1, seeds 1 to 10
       (``model/acq_trials_l1c_42``)
     - 9 of 10 within one sample and one bin
     - 9 of 10 (seed 1 missed), and 9 for the twin, every one detected,
       with ``ACQ_BLANK`` (weakest found peak 32.7 times the mean cell)
   * - code phase and bin error of the trials found, seeds 1 to 10
     - within one sample and one bin
     - code phase -0.35 to +0.41 samples from the centre of the reported
       quarter chip, bin -0.58 to +0.75
   * - Galileo pilot at 42 dB-Hz, seeds 11 to 60
       (``model/acq_rates_galileo_42``)
     - 45 of 50
     - 50 of 50, every one detected (weakest peak 20.8 times the mean cell)
   * - L1C pilot at 42 dB-Hz, seeds 11 to 60 (``model/acq_rates_l1c_42``)
     - 45 of 50
     - 50 of 50, of which 48 detected with ``ACQ_BLANK`` on the TMBOC chips
       (seeds 53 and 56 have peaks of 18.6 and 18.2 times the mean cell),
       and 47 with every chip in the replica (seeds 33, 53 and 56 at 18.1,
       15.1 and 17.1)
   * - implementation loss against the twin on the same 4-bit snapshot,
       over the trials that both find, seeds 1 to 10
     - none stated
     - 0.00 dB (Galileo) and 0.01 dB (L1C with ``ACQ_BLANK``)
   * - loss against the twin on the unquantized filter output
     - none stated
     - 0.03 dB (Galileo) and 0.01 dB (L1C with ``ACQ_BLANK``)
   * - noise-only searches, cells above ``t`` times the mean
       (``model/acq_trials_noise_only``)
     - ``exp(-t)`` of the cells
     - 1.00 to 1.07 times ``exp(-t)`` for ``t`` from 4 to 12 over
       10.6 million Galileo and 13.3 million L1C cells, 8 and 8 cells
       above 14 (8.8 and 11.0 expected), no false detection in 12 searches
   * - L1C signal at 42 dB-Hz, ``M`` = 10, and ``M`` = 4 with ``N`` = 2
     - none stated
     - 9 of 10 and 10 of 10
   * - Galileo pilot at 45 and 48 dB-Hz beside a ``k`` boundary and
       between bins
     - peaks 1 and 2 apart from peak 0 and not detected
     - 8 of 8 found, every second and third peak apart and not detected
   * - overlay flipping at every epoch, epoch in each millisecond
     - found
     - 12 of 12
   * - L1C signal at 42 dB-Hz, CW at +1 MHz 10 dB above the noise
     - as the model predicts
     - 0 of 10 at ``ACQ_SCALE`` 128 (the 4-bit snapshot clips), 5 of 10
       at 64, and 0 of 10 for the twin, which does not saturate
   * - the same CW with notch 1 on it, ``ACQ_SCALE`` 128
       (``model/acq_trials_review_a2_notch``)
     - 7 of 10, one fewer than without the CW
     - 8 of 10, every one detected, the notch within 4.1 kHz of the CW at
       the end of each run

Both pilots are found on 50 of seeds 11 to 60. The found peaks lie within
0.67 samples and 0.75 bins of the truth. The twin finds the same trials as
the fixed-point search on seeds 1 to 10 and is within 0.03 dB of it, on the
4-bit snapshot and on the unquantized filter output.

``model/acq_margins_l1c_42`` splits the cell SNR of the L1C target into its
costs, trial by trial. The straddles, the passband and the BOC(6,1) chips
are measured on a signal-only copy of each trial (the same seed with the
noise and the data component off and the pilot 40 dB up), each over the
noise that the filter's own correlation gives to the replica:

* code phase straddle, the best cell at the truth's Doppler against the
  same cell with the filter output shifted in tenths of a sample,
* Doppler bin straddle, the best of the searched bins beside the truth
  against the truth's own Doppler,
* decimator passband, the filter against a brick-wall low-pass at
  2.046 MHz (1,001 Blackman-windowed taps),
* BOC(6,1) chips, the replica with every chip against the replica with
  the TMBOC chips blanked.

The 4-bit snapshot and the search arithmetic come from the twin beside the
noisy trial, as the ratios of the twin's peak-to-mean values on the
unquantized filter output and on the 4-bit snapshot to the search's own.

.. list-table:: Costs in cell SNR, L1C pilot at 42 dB-Hz, seeds 11 to 60, from ``make regress`` (``model/acq_margins_l1c_42``)
   :header-rows: 1

   * - Cause
     - Mean (dB)
     - Largest (dB)
   * - code phase straddle
     - 0.67
     - 1.82
   * - Doppler bin straddle
     - 0.31
     - 0.86
   * - decimator passband
     - 0.00
     - 0.00
   * - BOC(6,1) chips in the replica
     - 0.52
     - 0.53
   * - 4-bit snapshot
     - 0.05
     - 0.28
   * - spectra exponents, saturation and search arithmetic
     - 0.00
     - 0.05

The two straddles are the largest costs, and the search grid sets them.
Halving the code phase step or the bin spacing doubles the 810 inverse
transforms of an L1C search, which would add about 16.6 ms to the 17.70 ms
it takes, against the 2.3 ms that the 20 ms budget leaves, so neither was
changed. The decimator costs nothing against a brick-wall filter, because
the signal power that it takes above 1.4 MHz is matched by the noise that it
takes there. The BOC(6,1) chips of the TMBOC pilot do not pass the
decimator, so their replica samples only added noise. ``ACQ_BLANK`` now
leaves them out, which recovers the 0.52 dB (0.56 dB from the chip count
alone). The
trials of ``model/acq_margins_l1c_42`` use it, so its 4-bit and search
figures are those of the blanked search. With ``ACQ_BLANK`` set, 48 of the
50 pilots found on seeds 11 to 60 are detected at the reset factor. The
two that are not, seeds 53 and 56, lie 0.47 and 0.42 samples from the
centre of the reported quarter chip, where the code phase straddle costs
1.66 and 1.62 dB, and their noise draws are low: the signal-only copies
predict 28.1 and 28.0 times the mean cell on the grid before blanking, and
the searches see 18.6 and 18.2.

The largest noise cell of the twelve noise-only searches is 13.6 to 16.0
times the mean, with averages of 14.5 (Galileo) and 14.8 (L1C) against 14.7
and 15.6 for as many independent cells. Neighbouring cells are correlated,
so the false-alarm probability of the specification is an upper bound.

``model/acq_false_alarm_l1c`` measures the false detection of the L1C
search set as the target, ``ACQ_BLANK`` included, on 200 noise-only
searches. The bound turns out to be close. The mean largest cell is 15.60
times the mean cell, which fits 1.01 times the 3,314,520 cells of the
search as independent cells, so the correlation of neighbouring cells
hardly thins them out.

.. list-table:: Noise-only L1C searches, from ``make regress`` (``model/acq_false_alarm_l1c``)
   :header-rows: 1

   * - Largest cell over the mean cell
     - Searches of 200
     - Share
     - From the law of a cell
   * - 15
     - 138
     - 69.0 %
     - 63.7 %
   * - 16
     - 65
     - 32.5 %
     - 31.1 %
   * - 17
     - 24
     - 12.0 %
     - 12.8 %
   * - 18
     - 9
     - 4.5 %
     - 4.9 %
   * - 18.19 (``ACQ_CFAR`` 291)
     - 7
     - 3.5 %
     - 4.1 %
   * - 19
     - 2
     - 1.0 %
     - 1.8 %
   * - 19.625 (reset ``ACQ_CFAR`` 314)
     - 1
     - 0.5 %
     - 1.0 %

The reset factor therefore keeps the stated 1 % per L1C search. It lies
under the peaks of 117 of the 119 pilots found on seeds 1 to 60 with
``ACQ_BLANK`` set (seeds 1 to 10 and the Galileo trials as before). A
factor of 291 would detect the two others, seeds 53 and 56, at about 4 %
false detection per L1C search, and it was not adopted.

Tests of the RTL
~~~~~~~~~~~~~~~~

The whole-search tests of the acquisition testbench (``acq_search``, listed
with their results in the acquisition unit document) preload the snapshot
through the engine's simulation-only hook, or capture it through the
acquisition tap where the capture is under test, and compare every result
with the model. The checks below are required of them and of the top level.

.. list-table::
   :header-rows: 1

   * - Check
     - Pass condition
   * - FFT alone, forward and inverse, impulses and random input
     - every output bit-exact with ``fft`` and in bit-reversed order,
       back-to-back transforms with no idle cycle
   * - capture from a driven acquisition tap
     - every snapshot sample and the snapshot date bit-exact with
       ``capture``
   * - the ten seeded trials per signal of the detection target
     - every peak, the noise sum and ``e_max`` bit-exact, peak 0 within one
       sample and one bin of the truth on at least 9 of 10, and every
       trial found also detected
   * - search time, Galileo and L1C pilots with ``M`` = 4 and ``N`` = 1
     - at most 8,184,000 core cycles (20 ms) from the ``ACQ_START``
       response to ``ACQ_DONE``, printed by the test
   * - the trials of ``acq_trials_review_a1``, ``acq_trials_review_a2``,
       ``acq_trials_review_a2_notch``, ``acq_trials_epoch_in_span`` and
       ``acq_trials_l1c_long``
     - bit-exact with the model and found as the model finds them
   * - start checks
     - SLVERR and nothing changed for span 21 (L1C, ``M`` = 1,
       ``N`` = 21), for a snapshot one row too short, for a second start
       while busy and for a capture start with a lead under 64, and
       acceptance at span 20
   * - core reset during a capture and during a search
     - every register at its reset value, no interrupt and no record, and
       a start in the first cycle after the reset handled like any other
   * - silent snapshot
     - the three peaks of the model self-test's silent case
   * - top level, one trial per signal from the ADC port
     - capture, search, result and acquisition record bit-exact with the
       model, then a handoff from the reported code phase and bin that the
       channel pulls in from

The engine testbench (``acq_top_tb``) covers the capture from a driven tap,
the search time, the start checks, a reset during a search, a search of a
snapshot written through the preload hook with ``ACQ_CTRL.record`` set
during it (``preload``), the gap flag of a snapshot with gaps placed at
both edges of its filter windows (``gap_edges``), the ``ACQ_BLANK`` registers
(``blank_regs``), and single trials of Galileo and L1C with ``M`` = 4 and
``N`` = 1 (``galileo`` and ``l1c``), each bit-exact with the model.
``make test`` runs these tests on seed 1. The bench binary
(``Vtb_acq_top``) also accepts the trials ``galileo_m1``, ``galileo_n2``,
``l1c_m10`` and ``l1c_n2`` (Galileo with ``M`` = 1 and with ``N`` = 2, L1C
with ``M`` = 10 and with ``N`` = 2), which no make target runs. The
acquisition record in ring 0 is covered at the top level by
``tb/records_acq`` and ``tb/acq_capture_gap``. The ten seeded trials per
signal were run with the bench binary on seeds 1 to 10, one seed at a
time, outside any make target. They are bit-exact on the pilot
definition, with 10 of 10 found for Galileo and 9 of 10 for L1C (seed 1
missed, as in the model). The review trials, the silent snapshot and a
reset during a capture are run by the whole-search tests.
``blank_regs`` writes 40 words to ``ACQ_BLANK_LO`` and ``ACQ_BLANK_HI`` (five
fixed words to the high half, then random words to either half) and reads
both halves back after every write. The expected values follow the register
rule of the specification in the test itself, in which the high half keeps
bit 0 alone. The test then checks that a core reset clears the mask.
Cover points of the unit testbench: windows of one search with different
exponents, saturated spectrum bins, a saturated coherent sum, a candidate
list replacing two entries with one cell, equal cell values, and cells that
are neighbours across the end of the code period.

Top-level trial
~~~~~~~~~~~~~~~

``tb/acq_handoff`` runs one acquisition from the ADC port and hands its
result to a channel, on the fast build. The top-level model answers the
acquisition registers (``dv/model/cg_acq_regs.*``). It captures its own
acquisition tap of the same strobes and runs the model search on that
snapshot, so every register read in the trial is compared bit for bit. The
end of a search depends on the design's timing, so the test reports it to
the model when ``irq`` rises, and until then ``ACQ_STATUS`` bits 0 to 3 and
``IRQ_STATUS.ACQ_DONE`` are not compared. The trial runs as follows:

1. The synthesizer drives one Galileo pilot at 45 dB-Hz and +2,310 Hz (bin
   18.48, so the handoff is about half a bin off) with every front-end
   stage off. The pilot has an overlay of 7 bits, because the overlay search
   takes one code period per bit and a 25-bit overlay would add 72 ms.
2. The test loads channel 5 with the pilot code, its settings and the
   pull-in set below, sets ``ACQ_CTRL`` to capture and record, ``S`` 2,000
   samples ahead, ``M`` = 4, ``N`` = 1 and the shortest snapshot the search
   accepts (32,744 samples), and writes ``ACQ_START``.
3. It waits for ``ACQ_DONE`` on ``irq``, prints the search time from the
   last snapshot sample, reads every result register and checks peak 0
   against the truth (within one sample and one bin).
4. It hands channel 5 off at ``(phase + 0.5) / 4`` chips, carried at the
   code rate of ``f0 + 125 b`` to the next code epoch of that estimate, at
   ``f0 + 125 b`` with carrier phase 0, overlay index 0 and overlay search
   on, with 1 ms dumps and no overlay wipe.
5. The channel must reach lock and hold it for two 4 ms track dumps, with
   every dump, TLP result and update bit-exact with the model. The overlay
   step of the lock decision must equal the incoming overlay index, and in
   lock the code must be within 0.05 chip and the carrier within 5 Hz of
   the truth.

Ring 0 is enabled during the search, and the memory holds ``awready`` low
until the model has offered its acquisition record, so the record that the
writer puts in ring 0 is compared byte for byte with the model's record.

The results below were measured with the bench binary of the default
build (``make -f dv/tb/Makefile build``, not the fast build) as ``cg_tb
acq_handoff 1``, outside any make target. It is the test and seed that
``make regress TESTS='^tb/acq_handoff$'`` runs on the profile-fed build.
The machine was loaded with other jobs, and the bench ran 14,000 to 19,000
core cycles per second.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Result
   * - search time, last snapshot sample to ``ACQ_DONE``
     - at most 8,184,000 core cycles
     - 3,056,450 core cycles (7.5 ms)
   * - ``ACQ_START`` response to ``ACQ_DONE``, capture included
     - none stated
     - 6,350,657 core cycles
   * - result registers, snapshot registers and the record in ring 0
     - bit-exact with the model
     - bit-exact
   * - peak 0 against the truth
     - within one sample and one bin
     - 0.00 samples from the centre of the reported quarter chip and +0.52
       bins (bin 19 for 2,310 Hz)
   * - handoff against the truth
     - none stated
     - +0.001 chip and +65.0 Hz
   * - pull-in and lock
     - lock, held for two track dumps
     - overlay sync 75 ms and lock 104 ms after the handoff, overlay step 6
       equal to the incoming index, in lock -0.012 chip and -0.74 Hz from
       the truth
   * - dumps, TLP results and updates
     - bit-exact with the model
     - 85 of each, worst dump-to-update time 232 core cycles

The run took 52.5 M core cycles, about 21 minutes at the 41,000 core
cycles per second of the fast build, mostly because pull-in and the overlay
search take 104 ms of signal. The comparison of the record in ring 0 comes
from a later run on the build with the record writer, which was stopped
once the record had been compared. The test has not been run since the
reset ``ACQ_CFAR`` changed to 314.

``tb/acq_handoff_l1c`` runs the same steps on the L1C detection target and
belongs to ``make regress``, because it takes over an hour on a loaded
machine. You run it with ``make regress TESTS='^tb/acq_handoff_l1c$'``.
It differs from the Galileo trial as follows:

1. The synthesizer drives the L1C pilot alone at 42 dB-Hz, with the data at
   its split, at -1,830 Hz (bin -14.64) and with the full 1,800-bit
   overlay.
2. The search uses channel 22, ``K`` = 10, ``M`` = 4, ``N`` = 1 and a
   snapshot of 57,296 samples.
3. The handoff also gives the code period count and the overlay index of
   the apply sample, which the host takes from receiver time, and overlay
   search is off, so the controller confirms the index by sign agreement.
4. The lock estimator takes five dumps per C/N0, and the track dumps are
   20 ms. The overlay step of the lock decision must be 0.

The results below were measured with the bench binary of ``make -f
dv/tb/Makefile build VARIANT=fast`` (without profile feedback) as ``cg_tb
acq_handoff_l1c 1``, outside any make target. It is the test and seed that
``make regress TESTS='^tb/acq_handoff_l1c$'`` runs on the profile-fed
build. The machine was loaded with other jobs, and the bench ran 12,041
core cycles per second.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Result
   * - search time, last snapshot sample to ``ACQ_DONE``
     - at most 8,184,000 core cycles
     - 7,234,688 core cycles (17.7 ms)
   * - ``ACQ_START`` response to ``ACQ_DONE``, capture included
     - none stated
     - 12,984,100 core cycles
   * - result registers, snapshot registers and the record in ring 0
     - bit-exact with the model
     - bit-exact, peak 0 detected and peaks 1 and 2 not
   * - peak 0 against the truth
     - within one sample and one bin
     - +0.30 samples from the centre of the reported quarter chip and
       -0.36 bins (bin -15 for -1,830 Hz)
   * - handoff against the truth
     - none stated
     - +0.074 chip and -45.0 Hz
   * - pull-in and lock
     - lock, held for two track dumps
     - overlay sync 69 ms and lock 100 ms after the handoff, overlay step 0
       with a half-cycle correction, in lock 0.0000 chip and -1.37 Hz from
       the truth
   * - dumps, TLP results and updates
     - bit-exact with the model
     - 75 of each, worst dump-to-update time 230 core cycles

The run took 70.0 M core cycles in 5,810 s, or about
28 minutes at the 41,000 core cycles per second of the fast build with
profile feedback. On a machine as loaded as in that run, the runner's cap
of 5,400 s would stop the test before its end.

Pull-in from a search result
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A handoff from the search can be off by one sample (a quarter chip) and one
bin (125 Hz), and half a bin (62.5 Hz) is common. The usual pull-in set of
the closed-loop tests does not pull in from 40 Hz or more within 200 ms.
Its gains are designed for dumps of one code period, so on the 1 ms pull-in
dumps the PLL is damped at about 1.4 and its slow pole leaves the carrier
several hertz off for about 75 ms while the phase looks locked. Its FLL
assist of 0.002 per dump takes about 500 ms to remove a frequency error.

For a handoff from the search you should program the pull-in set with the
gains below (``kAcqPullIn`` in ``dv/tests/loop_plan.h``). The track set
stays as in the closed-loop tests, so the loops narrow when the controller
enters lock.

.. list-table::
   :header-rows: 1

   * - Term
     - Usual pull-in set
     - Pull-in set after a search
   * - PLL
     - 10 Hz, designed for one code period
     - 40 Hz, designed for 1 ms dumps
   * - FLL assist
     - 0.002 per millisecond of dump
     - 0.05 per millisecond of dump
   * - DLL
     - 1 Hz, second order
     - 10 Hz designed for 1 ms dumps, first order (``k_ci`` = 0)

A DLL integrator winds up while the code phase is pulled in, and a narrow
loop then carries that code rate for seconds, so the DLL of this set has
none. Carrier aiding keeps the code rate. The FLL gain trades pull-in speed
against the frequency noise it adds (a few hertz rms at 0.05 per 1 ms dump
and 45 dB-Hz), which the PLL must absorb before the lock flags qualify.
Switching to a narrow set in the second coefficient bank 25 to 30 ms after
the handoff was also tried, and it left the PLL holding several hertz of
error on its phase steps, so it is not used.

The table below was measured with the loop model, with ``LOOP_ACQ_PLAN=1
LOOP_TRACK_MS=4 loop_model_selftest handoff CHIPS HZ SEED`` after ``make -f
dv/model/Makefile.inc loop-model-selftest``, on the Galileo pilot at
45 dB-Hz with overlay confirmation (which takes three code periods, where
the top-level trial searches seven).

.. list-table::
   :header-rows: 1

   * - Code error (chip)
     - Carrier error (Hz)
     - Seed
     - Result within 200 ms
   * - 0
     - 0
     - 1
     - lock at 36 ms
   * - 0.25
     - 0
     - 1
     - lock at 52 ms
   * - 0
     - 62.5
     - 3
     - lock at 96 ms
   * - 0
     - -62.5
     - 1
     - lock at 88 ms
   * - -0.125
     - 62.5
     - 3
     - lock at 64 ms, reacquisition 24 ms later
   * - 0.125
     - -62.5
     - 2
     - lock at 84 ms
   * - 0
     - 125
     - 1
     - lock at 100 ms
   * - 0.25
     - 125
     - 2
     - lock at 108 ms
   * - -0.25
     - 125
     - 1
     - lock at 104 ms
   * - 0.25
     - -125
     - 2
     - lock at 112 ms
   * - -0.25
     - -125
     - 1
     - lock at 100 ms
   * - 0 (L1C pilot)
     - -125
     - 1
     - lock at 120 ms

The set pulls in from every corner of one sample and one bin within 120 ms
on these seeds. In one run of twelve (seed 3, -0.125 chip and 62.5 Hz) the
channel left lock 24 ms after entering it. Pull-in handed 1.8 Hz of
frequency error to the 5 Hz track loop, and the phase lock flag cleared as
the phase error grew (see the unit document of the loop chain). Without a Doppler rate in
the synthesizer the pull-in range beyond one bin was not measured.

Pull-in trials
~~~~~~~~~~~~~~

``tb/pullin_trials_45`` and ``tb/pullin_trials_35`` hand 40 channels off on
one sample, each as the host would from a search result whose code phase
and carrier are off by up to one snapshot sample (0.25 chip) and one bin
(125 Hz). Four Galileo E1 and four L1C satellites at the test's level
carry five channels each, and every channel has its own handoff error and
prompt replica:

.. list-table::
   :header-rows: 1

   * - Channels (E1, L1C)
     - Prompt replica
     - Handoff error
   * - 0 to 3, 20 to 23
     - BOC(1,1), dot product
     - the four corners, +-0.25 chip with +-125 Hz
   * - 4 to 7, 24 to 27
     - TM61, BOC(6,1) taps at +-6/64 chip
     - the four corners
   * - 8 to 11, 28 to 31
     - dual combination, dot product, weights and offset of the
       ``CN0_OFFSET`` table, BOC(6,1) taps at the BOC(1,1) offsets
     - the four corners
   * - 12 to 19, 32 to 39
     - BOC(1,1), TM61 and the combination in turn
     - seeded points inside the corners

The handoff carries the erroneous code phase, the erroneous carrier
frequency, a code rate aided from that frequency and carrier phase 0. The
host is taken to know receiver time, so the handoff gives the period count
and overlay index, and the controller confirms the overlay (25 bits on E1,
1,800 on L1C). The lock estimator and controller settings are the reset
values, which the specification gives for tracking down to 35 dB-Hz, and
``CN0_OFFSET`` follows its table. The pull-in set is the one given above
for a handoff after a search, and the track set has a 5 Hz pilot PLL and a
0.5 Hz DLL on 4 ms dumps (E1) and 10 ms dumps (L1C).

The interface specification states no pull-in time other than the
controller's own limit of ``PULL_TIMEOUT`` dumps of pull-in and overlay
sync (reset 2,000), after which it enters reacquisition. A trial therefore
fails when its channel enters reacquisition or lost before lock, and the
run allows 2,140 ms of signal after the handoff. The pull-in time is
counted from the apply sample to the first sample on which the slot is in
lock with no update pending, where the twin starts. Each channel must then
stay in lock for 50 ms within 0.002 chip and 0.005 cycle RMS of its twin,
and it must end within 0.125 chip (half a snapshot sample) and 5 Hz of the
truth. The interface specification gives no figure for this, and the bound
only tells a lock on the main peak from a false lock on the BOC(6,1) lobes,
which the model puts about 0.23 chip out. Every dump, TLP result and
update is compared with the model. The test prints ``part boc11``, ``part
tm61`` and ``part combination`` with the errors of each replica.

The specification lets TM61 and the combination run in pull-in, because
the code discriminator and combine bits of ``tlp_mode`` apply in every
state, so the trials include them. A TM61 channel handed off 0.25 chip out
has its BOC(6,1) early and late taps outside their main lobe (review
finding C5).

On this design neither trial has been run to its end at the top level.
Channels that do not pull in stay in pull-in until ``PULL_TIMEOUT``, so a
run lasts about 2,000 ms of signal (about 820 M core cycles), beyond the
runner's cap of 5,400 s at the 20,400 core cycles per processor second
that ``tb/cn0_report_short`` measured on the same build beside other jobs
(about 11 hours). To find the outcome, the same trial
plan was run on the model alone with other noise by the model program
``pullin_plan_selftest LEVEL SEED`` (``model/pullin_plan_45`` and
``model/pullin_plan_35`` in ``make regress``), without the twin, for up to
2,140 ms of signal:

.. list-table:: ``model/pullin_plan_45``, seed 1
   :header-rows: 1

   * - Channels
     - Outcome
     - Pull-in time
     - Error from the truth 50 ms after lock
   * - BOC(1,1), E1 and L1C, corners and inside
     - 14 of 14 in lock
     - 120 to 220 ms
     - -0.058 to -0.014 chip, -0.6 to +1.9 Hz
   * - combination, E1 and L1C, corners and inside
     - 12 of 12 in lock
     - 152 to 220 ms
     - -0.050 to -0.023 chip, -1.3 to +1.9 Hz
   * - TM61, handed off at -0.25 chip (channels 6, 7, 26 and 27)
     - reacquisition at ``PULL_TIMEOUT``
     - none
     -
   * - TM61, E1, +0.19 to +0.25 chip (channels 4, 5 and 16)
     - in lock on a false peak
     - 600 to 624 ms
     - -0.247 to -0.227 chip
   * - TM61, the other seven
     - in lock
     - 150 to 424 ms
     - -0.124 to -0.017 chip

The trials judge only the first 50 ms of lock, but the model run went on
for 2,000 ms and shows that lock does not last. Of the 36 channels that
locked, 28 left lock again: every Galileo channel 400 to 790 ms after
entering it (72 to 276 ms for TM61), the L1C TM61 channels after 230 to
460 ms, and the L1C channels 20, 21, 28, 29 and 37 after 60 to 70 ms.
Only eight L1C channels with the BOC(1,1) prompt or the combination held
lock. Channels 20, 21, 28, 29 and 37 had the largest frequency errors of
those two groups 50 ms after lock (1.1 to 1.9 Hz, against 0.94 Hz or less
for the eight that held), as in review finding L3. The error from the
truth of -0.014 to -0.058 chip after 50 ms of lock on every BOC(1,1) and
combination channel fits the drift of the narrow track DLL after pull-in
that the README lists under known issues.

At 35 dB-Hz (``model/pullin_plan_35``, seed 1) none of the 40 channels
left pull-in, and every one entered reacquisition when ``pull_count``
reached ``PULL_TIMEOUT``, 2,000 ms after the handoff. Pull-in needs
``PULL_QUAL`` (50) consecutive 1 ms dumps with both lock flags set, and
review finding L1 expects the PLI of a 1 ms dump at this level to average
about 0.47 against ``pli_thresh`` 0.5. The run did not log the PLI, so this
cause has not been measured. The two model runs took 494 and 479 processor
seconds beside other jobs.

Both top-level trials were stopped by the runner's cap of 5,400 s in
``make regress``, after 188.1 M core cycles (459 ms after the handoff) and
about 4,800 processor seconds each, at about 35,000 core cycles per
processor second. ``tb/pullin_trials_45`` then had 29 channels in lock, 2 in
overlay sync and 9 in pull-in, and ``tb/pullin_trials_35`` had all 40
channels in pull-in. Every dump, TLP result and update compared up to then
was bit-exact with the model.

Reported C/N0
~~~~~~~~~~~~~

``tb/cn0_report_short`` checks the reported C/N0 at the top level. Twelve
satellites (six E1, six L1C) carry one channel for each prompt replica, 36
channels in all, with the ``CN0_OFFSET`` of the specification's table
(110, 96, 76 and 73) and the weights of that table for the combination.
The lock indicators and ``LOSS_MS`` keep their reset values, and the
controller locks after the first C/N0 estimate (``PULL_QUAL`` 1,
``OVL_CONFIRM`` 2, ``OVL_ERRORS`` 0) from an exact handoff. Every channel
locks at 45 dB-Hz and tracks on dumps of one code period, and the signal
then drops to a whole-signal 35 dB-Hz. From each of the first three C/N0
windows that lie wholly at 35 dB-Hz, ``LOCK_STATUS`` is read 1,024 samples
after the dump that closed the window, and its ``cn0`` must equal the
model's value for that window. The mean of the read values of each signal
and replica must lie within 2 dB of 35 dB-Hz, and no channel may leave
lock. The test prints a part for each signal and replica.

The results below were measured with the bench binary of the profile-fed
build as ``cg_tb cn0_report_short 1``, outside any make target, beside other
jobs. It is the test and seed that ``make regress
TESTS='^tb/cn0_report_short$'`` runs. Every channel was in lock 50.0 ms
after the handoff, and the 108 values were read over the 80.0 ms after the
drop. Each read equalled the model's value for its window, and every dump,
TLP result and update was bit-exact (1,620 of each, worst dump-to-update
time 2,457 core cycles).

.. list-table:: ``tb/cn0_report_short``, seed 1, set 35 dB-Hz
   :header-rows: 1

   * - Signal
     - Prompt replica
     - ``CN0_OFFSET``
     - Mean of 18 values
   * - Galileo E1
     - BOC(1,1)
     - 110
     - 34.78 dB-Hz (-0.22 dB)
   * - Galileo E1
     - TM61
     - 110
     - 34.44 dB-Hz (-0.56 dB)
   * - Galileo E1
     - combination
     - 96
     - 34.72 dB-Hz (-0.28 dB)
   * - GPS L1C
     - BOC(1,1)
     - 76
     - 34.33 dB-Hz (-0.67 dB)
   * - GPS L1C
     - TM61
     - 76
     - 34.17 dB-Hz (-0.83 dB)
   * - GPS L1C
     - combination
     - 73
     - 34.56 dB-Hz (-0.44 dB)

The run took 53.4 M core cycles in 2,615 processor seconds, which is
20,400 core cycles per processor second, and 4,307 s of wall time at a
load of 13 to 17 on 8 cores. It is therefore in ``make regress``.

Formal proofs
-------------

``make formal`` proves the parts of the design that random simulation
reaches least often: the dump path, the sample FIFO crossing, the engine's
command and update order, the TLP contexts and the record writer's bursts
and ring. Each proof has a harness in ``dv/formal`` that instantiates the
unit and drives it only with legal stimulus, so the proofs need no
assumptions beyond a reset at the start and, for the FIFO, a ratio of the
two clocks. Yosys reads the RTL with ``read_slang`` and ``SYNTHESIS``
defined, so the design's own concurrent assertions are left out of the
proofs.

Every property is written twice in its harness. Under ``FORMAL`` it is a
clocked ``assert property`` of one expression, which is the form Yosys
accepts. Otherwise it is a concurrent SVA assertion with ``disable iff``
and an implication, which Verilator checks. The bench ``tb_formal``
(``dv/formal/build.mk``) runs all harnesses together for 200,000 core
cycles from random inputs, with random resets of the two FIFO sides. It
fails unless every harness met the cases its properties are about: FIFO
reads across resets, dumps, shared samples, refused commands, TLP results,
ring pointer moves, drops and stops, and records of several bursts. ``make formal`` runs the
bench first and then each proof under its own processor-time limit (the
``# cpu limit`` line of its ``.sby`` file). A proof that ends in anything
but a pass, a time-out included, fails the target, as does a missing tool.
A total over the stage's share of 400 processor seconds is reported and
does not fail, because ``.ci/run`` fails on the budget of the whole run.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and sizes
     - Property
   * - ``dump``
     - ``cg_dump_arb`` with four engines and ``cg_dump_fifo`` of depth 4
     - Two marked dumps of one engine, chosen freely in reset, leave the
       queue once each and in the order sent. A marked dump leaves within
       24 cycles, an offered dump is taken within 20 cycles, and no
       engine waits through more than three grants to other engines,
       while the queue is drained at least every fourth cycle. Order per
       slot follows from order per engine.
   * - ``fifo``
     - ``cg_async_fifo`` of depth 4, two free clocks, both resets free
     - Samples carry a generation, which a reset of either side starts
       anew, and a number. Within a generation the reader gets every
       number once and in order, and a new generation starts at zero.
       ``wr_full_o`` never meets ``wr_ready_o``. A write over an unread
       sample shows as a gap and a read of an empty FIFO as a repeat, so
       full and empty are checked through the order.
   * - ``steps``
     - ``cg_engine_steps`` (combinational)
     - On a sample with an applicable loop update and a host NCO command,
       the frequencies are the host's, both carrier steps and both code
       steps are added, the state, lock and C/N0 are the update's and
       ``cmd_seq`` steps. A step dump (``step_dump_o``) is raised when the
       summed code steps cross a millisecond boundary forward with
       ``rewound`` clear and the count or the code epoch ends the
       integration, and at no other time. The staged period is the
       command's when it stages one and the update's otherwise, and a step
       dump moves it into ``dump_ms`` at once. ``restart`` is set either
       way. With a stop instead, the slot idles and keeps the update's
       frequencies.
   * - ``regs``
     - ``cg_engine_regs`` with its ten slots
     - A write to ``CMD_ISSUE`` of a slot with a pending command answers
       SLVERR and leaves the command as it was. One to a slot without a
       command answers SLVERR or stores the written kind.
   * - ``tlp``
     - ``cg_tlp`` with its two contexts, each dump reported on
       ``coef_use_i`` when it is first offered
     - A dump is taken only into a free context, the busy contexts equal
       the dumps in flight and never exceed two, a context retires only
       while busy and not done, and two marked results leave once each
       and in order.
   * - ``rec_axi``
     - ``cg_rec_axi`` with two bursts outstanding, ring of up to 32 units
       placed anywhere in a 4 KB page
     - No two-unit burst crosses 4 KB and no burst passes the ring end. A
       record ends with the response of its last unit, with the units it
       was given, and ends OKAY only when every response was OKAY.
   * - ``rec``
     - ``cg_rec_writer`` with two bursts outstanding, a dump buffer of 4
       records, ring 1 of 2 to 5 units, dump records only
     - The write pointer passes only units whose response came back OKAY.
       No burst crosses 4 KB or the ring end or writes a unit the host has
       not read. Every drop adds one to ``RING1_DROPS``. After an error
       response the ring stays disabled, reserves nothing and keeps its
       pointer until the host enables it again.

The ``rec`` harness sets up the ring through the register port and reaches
the writer's internal ring and pointer state (``u_regs``) by hierarchical
names. It uses no signal of the dump buffer. The buffer still sits in the
path of every dump record, so the proof reads the behavioural model of
``fakeram7_64x256`` from ``dv/models`` in place of the synthesis blackbox.
The harness sets the writer's ``DumpDepth`` to 4 records, which still
occupy one macro of 64 words because ``cg_ram_sp`` has no behavioural
option.

The ``steps`` harness checks only positions that the NCO can reach:
``chip_in_ms`` below 1023, and 0 on a sample with ``dump_due`` set. The
``tlp`` harness reports each dump's coefficient bank on ``coef_use_i`` in
the cycle it is first offered, as an engine does on its dump sample, and
holds no bank for an active set.

Results
~~~~~~~

``make formal`` took 219.9 processor seconds of its 400 in the last full
``.ci/run``, with the bench and every proof passing. The processor seconds
of each proof in the table come from a separate run of ``make formal`` at a
load average of 13 to 15 on the shared machine, which raises processor
time, with the bench rebuilt through the shared compiler cache. On a busy
machine, or with a bench built without a compiler cache, the total can
pass the stage's share.

.. list-table::
   :header-rows: 1

   * - Proof
     - Engine
     - Depth
     - Result
     - Processor seconds
   * - ``bench``
     - Verilator, 200,000 core cycles
     - build and run
     - pass
     - 13.9
   * - ``dump``
     - ``abc pdr``
     - unbounded
     - pass
     - 18.4
   * - ``fifo``
     - ``abc pdr``, two clocks (``multiclock on``)
     - unbounded
     - pass
     - 138.6
   * - ``steps``
     - ``smtbmc yices``, k-induction
     - unbounded (k = 1)
     - pass
     - 1.0
   * - ``regs``
     - ``smtbmc yices``, k-induction
     - unbounded (k = 3)
     - pass
     - 10.4
   * - ``tlp``
     - ``abc pdr``
     - unbounded
     - pass
     - 148.2
   * - ``rec_axi``
     - ``smtbmc yices``, BMC
     - bounded, 13 cycles
     - pass
     - 11.0
   * - ``rec``
     - ``smtbmc yices``, BMC
     - bounded, 25 cycles
     - pass
     - 44.3
   * - total of that run
     -
     -
     - pass
     - 385.8

Limits
~~~~~~

The proofs of the record writer are bounded. In the ``rec`` harness the
first dump record passes the dump buffer and reaches the memory port in
step 15 of the trace at the earliest, its last beat in step 22 and its
response in step 23 (found with cover statements in a copy of the
harness). The depth of 25 cycles therefore takes in the first response
and the cycle after it, but no pointer move, which was not reached within
30 cycles. Within that depth it checks the drop count, the 4 KB and
ring-end rules, the unread units of the first bursts and the stop after an
error response. The ``rec_axi`` depth of 13 cycles lets at most one
single-burst record finish. Both depths are set by the processor-time
budget (``rec`` took 25 s at depth 24 and 34 s at depth 26, and ``rec_axi``
over a minute to reach depth 15), and unbounded runs of both with ``abc
pdr`` did not close within 150 s. The bench checks every ``rec`` and ``rec_axi`` property over the
whole run.

The FIFO proof assumes that the read clock has at least two edges between
two write edges (the core clock is ten times the ADC clock). With the read
clock stopped, a write reset that comes and goes before the read side sees
it lets the reader pop a sample of the new generation from the old read
position followed by a stale sample. The reader's own checking state
restarts with the FIFO's read-side reset, and a stale sample that carries
number zero is taken for the start of a new generation, so it is not
caught.

The ``dump`` and ``tlp`` proofs follow two marked items of one stream at a
time instead of numbering every item, because numbering made the solvers
count and left the proof open after several minutes. The ``tlp`` proof
follows the first two marks only, while the bench starts over after each
pair, and it leaves the datapath out (Yosys removes it, since no checked signal depends
on it), so it covers the context control only. The check that every loop read
finds its coefficient bank busy is one of the TLP's own simulation
assertions, so only the bench checks it.

Gate-level checks
-----------------

The gate-level checks run on the stitched netlist of ``make synth``,
outside CI, and the synthesis document describes them.

.. list-table:: Gate-level checks
   :header-rows: 1

   * - Target
     - Simulator and scope
     - Pass condition
   * - ``make gate-reset``
     - Icarus, each unit netlist of ``cg_top`` alone, from unknown state
     - every control output known in each of the 400 core cycles after
       reset
   * - ``make gate-reset-random``
     - Verilator, the whole netlist, from the random start states of
       ``GATE_SEEDS``
     - the start states differ between seeds, and the control outputs
       follow the same course on every seed for 400 core cycles after
       reset
   * - ``make gate-open-loop``
     - Verilator, the whole netlist in the top-level testbench
     - ``open_loop_one`` with seed 1 passes, every dump bit-exact with the
       model

The whole netlist does not fit in Icarus here, so its reset is checked
from random states in Verilator. Both Verilator checks share the build of
``make gate-build``, in which every unit is a library of its own.
``make gate-reset`` passed on a netlist whose channel controller, lock
estimator, record writer, acquisition engine and glue were older than their
sources. ``make gate-reset-random`` fails on the present netlist, because
one seed of four ends with ``update_ready`` low. ``make gate-open-loop``
fails, because the strobe samples after reset do not match the ADC
samples. The README lists both among the known issues.

Run time of the checks
----------------------

CI runs ``.ci/run``, which installs its packages and runs lint, elab, test,
coverage, formal and mutants. CI's limit is 120 minutes on a machine that
may have only two cores, so the run must stay within 10,000 processor
seconds, and ``.ci/run`` fails above that and names the largest stages. On
fewer than six cores the stages run one after another on every core, with
lint and elab side by side. On six or more, ``make test`` takes all cores
but two and the other stages run beside it on two jobs at a lower priority
(``nice -n 10``), because the tests make up the longest path. Each
stage prints its lines with its name in front, and the run ends with a
table of the wall time and processor time of every stage. Every build
caches its compiled objects with ccache in the build folder
(``CCACHE_DIR``), so a run with an empty ``HOME`` still hits the cache.

.. list-table:: CI budget
   :header-rows: 1

   * - Stage
     - Share, processor s
     - Processor s
     - Wall s
     - Measured by
   * - lint and elab
     - 500
     - 28 and 21
     - 101 and 22
     - ``.ci/run``
   * - test
     - 5,500
     - 2,599 (651 in builds, 1,941 in tests)
     - 474
     - ``.ci/run``
   * - coverage
     - 1,200
     - 462
     - 504
     - ``.ci/run``
   * - formal
     - 400
     - 220
     - 210
     - ``.ci/run``
   * - mutants
     - 1,500
     - 763
     - 269
     - ``.ci/run``
   * - whole run
     - 10,000
     - 4,093, about 35 minutes on two cores
     - 1,106
     - ``.ci/run``

The ``.ci/run`` rows come from one full run on a clean checkout, so with an
empty compiler cache, and an empty ``HOME``, on 8 cores while two layouts
ran on six cores beside it. Lint and elab ran at the lower priority of the
second lane, beside the builds of the tests. In that run the 156 tests of
``make test`` passed and the listed part ``model/loop_selftest:galileo_35``
failed as listed, and the 64 planted bugs gave 52 killed, 10 proved
equivalent and 2 waived.

``tb/replica_snr_loss`` (900 processor seconds in a full run), the
two-level accuracy run and the short closed-loop runs (about 4,500
together) stay in ``make regress``, because with them the run would pass
the 10,000 processor seconds that ``.ci/run`` allows.

A CI run compiles these builds:

.. list-table::
   :header-rows: 1

   * - Stage
     - Builds
   * - test
     - eleven unit, model and acquisition builds of one compile each, and
       the profile-fed top level (an instrumented compile, a training run
       of ``open_loop_one`` and a second compile of the same generated
       C++ with the profile)
   * - coverage
     - one coverage build of each of the nine suites
   * - mutants
     - one shared copy of each testbench that has planted faults, one copy
       for each fault whose line cannot carry a select, and the copies that
       eqy and SymbiYosys read
   * - formal
     - the proof harnesses

No two builds of a stage use the same flags on the same sources. The
coverage builds differ from the test builds in their coverage flags, and
every planted-fault copy differs in its RTL. The compiler cache shares what
is identical. After one build of ``engine_tb`` from the checkout, a build
from an unchanged copy of the RTL took all 32 of its compiles from the
cache. With one fault planted in that copy, 17 of the 21 files that
Verilator wrote again came from the cache, and the shared ``engine_tb``
copy took 14 of its 34 compiles from it (the Verilator runtime and the
bench C++). The
compiles name generated files relative to the object folder, so no base
folder (``CCACHE_BASEDIR``) is needed for these hits. The shared copy adds
a package of fault selects, which changes a header that every generated
file of the design includes, so those files never hit.

The tests, model and stimulus of the top-level bench never include a
header of the design. ``dv/tb/Makefile`` compiles them at ``-O2`` into a
library of their own (``bench/libbench.a`` in the build folder), outside
Verilator, and every build of the top level links it, so the two compiles
of the profile-fed build no longer compile them twice at ``-O3``. With one
compile job each at a load average of about 25, the library took 109
processor seconds at ``-O2`` and 125 at ``-O3`` with the profile
instrumentation. Their code takes about 4 % of a run (see `Where the time
goes`_), so the profile feedback is kept for the design.

``make test`` starts every build of its tier at once and queues the tests
of a suite as soon as its own build is done, so the model and the unit
testbenches run their tests while the top-level bench is still compiling.
One profile-fed build (``make -f dv/tb/Makefile pgo VARIANT=fast``) serves
every top-level test, and it gets half of the compile jobs, because the
accuracy runs wait for it. While builds run, tests take only the cores that
the builds leave free, and at least one. Waiting tests start longest first.
Their expected run times on one idle core are the second column of
``dv/test_weights.tsv``, and a top-level test that is missing there is
estimated from its watchdog at 60,000 core cycles per second, so a newly
added long run still starts early. The runner prints when each build ends
and how much processor time it took, how many tests it queued, the longest
runs with their start times and processor times, and the processor time of
the builds and of the tests. Add a line to the weights file when you add a
test of more than a few seconds.

You can run part of a tier with ``TESTS``, an extended regular
expression on ``suite/test`` (for example
``make test TESTS='^tb/open_loop|^model/'``). Every build of the tier still
runs. ``BUILD`` can be relative to the checkout or absolute.

Every test is stopped after ``TEST_TIMEOUT`` seconds (1,200 by default) or
four times its expected run time (``TEST_TIMEOUT_FACTOR``), whichever is
longer, but never after more than ``TEST_TIMEOUT_CAP`` seconds (5,400 by
default), and a test that is stopped fails. The cap keeps a closed-loop run
that never ends on its own inside the budget. ``loops_accuracy_35`` (in
``make regress``) stops by itself as soon as a channel that is not yet in
lock could no longer get its 51 ms beside the twin before the 260 ms limit,
which gives the verdict of the limit at 85 M instead of 106 M core cycles.

The profile-fed build is skipped when no source, file list or the makefile
itself has changed since the last one, so a second ``make test`` in the
same build folder does not compile it again. Its second compile cannot come
from the cache, because the profile is new, but it reuses the C++ that
Verilator wrote for the first, so Verilator runs once. Do not edit a source
of the bench while this build runs, because the profile then no longer
matches the source and the second compile fails.

The top-level bench is compiled from many small files (Verilator
``--output-split 5000 --output-groups 0``), so its compile runs in parallel.
A few evaluation functions still reach 8,000 to 14,000 lines and make files
of 1 to 2 MB that end every build (the combinational logic of the channel
controller, the TLP and the acquisition engine, and the initial settle of
the whole design). ``--output-split-cfuncs 5000`` was tried and left these
functions whole, so it is not used. A one-line fault still changes almost
every generated file, which is why ``make mutants`` plants the faults of
one testbench in one shared copy (see `Planted test bugs`_) rather than
relying on the cache.

Measured build times
~~~~~~~~~~~~~~~~~~~~

The figures below were measured one build at a time beside other jobs, at
a load average of 25 to 33 on 8 cores, so the wall times are well above
those of an idle machine. The last full ``.ci/run`` spent 651 processor
seconds in the builds of ``make test``.

.. list-table::
   :header-rows: 1

   * - Step
     - Command
     - Wall time
     - Processor time
   * - profile-fed bench, instrumented compile with Verilator (63 s of it
       Verilator's own elaboration and conversion)
     - ``make -f dv/tb/Makefile pgo VARIANT=fast BUILD_JOBS=2``
     - 637 s
     - not taken apart
   * - training run (``open_loop_one``, 2.2 M core cycles)
     - as above
     - 150 s
     - not taken apart
   * - second compile with the profile, without Verilator
     - as above
     - about 217 s
     - not taken apart
   * - the whole profile-fed build
     - as above
     - 1,004 s
     - 1,021 s
   * - the same again with no source changed
     - as above
     - 0.04 s
     - 0.03 s
   * - model self-tests
     - the ``model`` build of ``scripts/run_tests.sh``
     - 171 s
     - 67 s
   * - engine testbench
     - ``make -f dv/engine_tb/build.mk engine_tb ENGINE_TB_JOBS=1``
     - 289 s
     - 122 s
   * - TLP testbench and model self-test
     - ``make -f dv/tlp_tb/build.mk tlp_tb TLP_TB_JOBS=1``
     - 108 s
     - 58 s
   * - controller testbench
     - ``make -f dv/ctrl_tb/build.mk ctrl_tb CTRL_TB_JOBS=1``
     - 67 s
     - 60 s
   * - acquisition unit testbench
     - ``make -f dv/acq_tb/build.mk acq_tb ACQ_TB_JOBS=1``
     - 52 s
     - 44 s
   * - acquisition engine testbench
     - ``make -f dv/acq_top_tb/build.mk acq_top_tb ACQ_TOP_TB_JOBS=1``
     - 70 s
     - 59 s
   * - front-end notch testbench
     - ``make -f dv/fe_tb/build.mk fe_tb FE_TB_JOBS=1``
     - 6 s
     - 5 s

A run of the runner with the suites already built (``JOBS=3`` and a
``TESTS`` subset of 13 tests from every suite) started its first test 2 s
after the start. With the model build forced to run again, the top-level
tests ran from 2 s while that build ended at 17 s.

Where the time goes
~~~~~~~~~~~~~~~~~~~

The profile below was taken on the profile-fed build with
``perf record -F 499 -- cg_tb TEST 1`` for the first 240 s of each run
(handoff and pull-in, before any twin starts), and read with
``perf report --no-children --sort dso,symbol``. Two runs were recorded side
by side at a load average of 20 to 30 on 8 cores.

.. list-table::
   :header-rows: 1

   * - Share of samples
     - ``loops_galileo_lock``
     - ``loops_accuracy_45``
   * - Verilated design and Verilator runtime
     - 96.7 %
     - 94.5 %
   * - of which the assertion switch (``VerilatedContext::assertCtlGet``)
     - 3.0 %
     - 2.7 %
   * - Harness and tests (clocks, port sampling, AXI master and memory,
       monitors)
     - 1.5 %
     - 1.8 %
   * - Reference model
     - 0.3 %
     - 1.8 %
   * - Signal synthesizer
     - 0.1 %
     - 0.3 %
   * - C++ library and kernel
     - 1.3 %
     - 1.6 %

The bench spends nearly all of its time in the design, so no change to the
harness or the model can make it more than a few percent faster, and none
was made. The largest single item outside the generated code is the check
of the assertion switch, which Verilator makes for every assertion on
every evaluation.

Two later profiles split the time further. The first covers the whole of
``open_loop_all40`` on the ``-O3`` build without profile feedback
(``make -f dv/tb/Makefile build VARIANT=fast``). The second covers 60 s of
``loops_accuracy_levels`` on the profile-fed build during the 45 dB-Hz
comparison, with all 40 twins running (``perf record -F 499 -p PID``).
Both were taken at a load average of about 23 on 8 cores.

.. list-table::
   :header-rows: 1

   * - Share of samples
     - ``open_loop_all40``
     - ``loops_accuracy_levels``
   * - Verilated design (RTL evaluation and assertion sampling)
     - 93.3 %
     - 91.5 %
   * - Verilator runtime, mostly the assertion switch
     - 2.7 %
     - 2.6 %
   * - Harness
     - 1.7 %
     - 1.7 %
   * - Reference model
     - 1.0 %
     - 1.2 %
   * - Double-precision twins
     - none running
     - 1.7 %
   * - Signal synthesizer
     - 0.2 %
     - 0.2 %
   * - C++ library, ``libm`` and kernel
     - 1.0 %
     - 1.1 %

The sampling of the concurrent assertions' values
(``_eval_sample``) alone takes 5.2 % of ``open_loop_all40``, because
Verilator copies them on every evaluation, the falling core edge and both
ADC edges included. The twins cost about as much as the harness, so the 40-channel
comparison adds almost nothing to the time of the design.

Inside the design no single function stands out. The three largest
combinational functions (``_nba_comb__TOP__0`` to ``2``) take 13.7 % of the
samples in ``loops_galileo_lock``, and they mix the logic of the channel
controller and the TLP with that of the acquisition engine, which is idle
in every closed-loop test but is still evaluated on every core cycle.

Simulation speed
----------------

The top level simulates at 60,000 to 80,000 core cycles per second on one
idle core with assertions on (the ``tb`` tests print their own rate), which
is 0.15 to 0.2 ms of signal per second. The engine testbench runs at 0.2 to
0.4 M cycles per second. Tests are sized to fit: the longest open-loop top-level test
(``accum_saturation``) runs about 13 M core cycles and the next
(``replica_snr_loss``) about 17.4 M.

The builds below were measured on ``tb/open_loop_all40`` (1,338,760 core
cycles, all 40 slots running) with ``make -f dv/tb/Makefile build`` and the
variables shown, and run as ``cg_tb open_loop_all40 1``. The machine was
shared with other jobs at a load average of 22 to 28 on 8 cores, so the
wall rates are several times below the idle figure. For a one-thread build
the rate per second of processor time is nearly free of that load. Every
build keeps ``--x-initial unique`` and the seeded random initial values.

.. list-table::
   :header-rows: 1

   * - Build
     - Make variables
     - Core cycles/s, wall
     - Core cycles per processor second
   * - default: Verilator ``-O3``, C++ ``-O2``, ``--x-assign unique``, one
       thread, assertions on
     - none
     - 5,539
     - 33,600
   * - C++ ``-O3``, ``--x-assign fast``
     - ``CXX_OPT=-O3 X_ASSIGN=fast``
     - 5,569
     - 33,400
   * - two threads
     - ``THREADS=2``
     - 1,543
     - not comparable
   * - default, assertions switched off at run time (``--no-assert``)
     - none
     - 10,594, against 10,329 with assertions in the same pair of runs
     - not measured

On the loaded machine neither C++ ``-O3`` with ``--x-assign fast`` nor two
threads made the bench faster, and the two-thread build was 3.6 times
slower, because its threads wait for each other when the cores are
oversubscribed. Assertions cost about 2.5 % at run time.

Closed-loop speed
~~~~~~~~~~~~~~~~~

The builds below were measured on the first 5 M core cycles of
``cg_tb loops_galileo_lock 1`` (one channel from handoff through pull-in),
with the processor time of the process read when the bench printed its
5 M cycle progress line. The machine was shared with other jobs at a load
average of 25 to 31 on 8 cores, which gave each simulation about a fifth
of a core, so only the rate per processor second says how fast a build is.

.. list-table::
   :header-rows: 1

   * - Build
     - Make variables
     - Core cycles/s, wall
     - Core cycles per processor second
   * - default, one thread
     - none
     - 6,253 (load 30), 11,078 (load 16 to 23, beside the profile-fed run)
     - 23,785 and 30,971
   * - C++ ``-O3``, ``--x-assign fast``, one thread
     - ``CXX_OPT=-O3 X_ASSIGN=fast``
     - 4,975 (load 30)
     - 22,809
   * - as above with the compiler's profile feedback, trained on
       ``open_loop_one``
     - ``VARIANT=fast``, built with the ``pgo`` target
     - 24,950 (load 19), 14,190 (load 23, beside the default run)
     - 41,186 and 46,053
   * - two threads, C++ ``-O3``, ``--x-assign fast``
     - ``VARIANT=fast`` before this change
     - 2,907 at the start of pull-in, against 6,765 for the one-thread
       ``-O3`` build at the same point and load
     - not comparable

In lock, from 15 M to 20 M core cycles, the default build ran 25,700 core
cycles per processor second. Four and eight threads, Verilator's
``--prof-pgo`` (which only schedules threads) and eight runs side by side
were not measured. The three-simulation limit of the shared machine did
not allow eight copies, and a threaded build cannot be judged on a machine
whose cores are already oversubscribed. CI runs about eight jobs on 8 cores,
where every extra thread of one test takes a core from another, so the
long tests are kept on one thread.

The profile-fed build is the fastest. Run side by side with the default
build it gave 1.5 times the default's core cycles per processor second, and
1.7 times against the earlier default run. It is now the only top-level
build of ``make test`` and ``make regress`` (``VARIANT=fast``, made by
``make -f dv/tb/Makefile pgo VARIANT=fast``), and every top-level test runs
on it. The default build is left to the planted-fault copies and to your
own runs. The training run (``open_loop_one``) exercises the engines, which
take most of the bench's time, but not the loop chain. The build keeps
``--assert``, ``--x-initial unique`` and the seeded initial values.

The profile-fed build that ``make test`` now uses for every top-level test
ran ``cg_tb open_loop_all40 1`` (1,368,363 core cycles, all 40 slots) in
52.0 s of processor time, which is 26,300 core cycles per processor second,
at a load average of about 30 on 8 cores (measured with ``/usr/bin/time`` on
the binary of ``make -f dv/tb/Makefile pgo VARIANT=fast``). In that build
the harness and model objects came from the compiler cache of another
folder and lost their profile (see ``PGO_USE_CFLAGS`` in
``dv/tb/Makefile``), while the generated design code kept it. The same test
ran at 33,600 on the default build before the acquisition engine was
connected. The 40-channel accuracy runs of about 37 M core cycles therefore
take about 1,400 processor seconds each at that rate.

With the acquisition engine in the top level, two profile-fed builds ran
the first 5 M core cycles of ``cg_tb loops_galileo_lock 1`` side by side at
a load average of 15 to 28. The build whose second compile skips Verilator
took 142.6 s of processor time (35,100 core cycles per processor second,
25,524 core cycles/s of wall time), and the build of the earlier flow
took 150.5 s (33,200 and 24,644). Both are about a fifth below the 41,186
and 46,053 core cycles per processor second recorded before the engine was
connected, and the weights file still uses 41,000. The idle engine's logic
shares the largest evaluation functions (see `Where the time goes`_), but
its share of the slowdown was not measured apart.

With the bench library, the profile-fed build and the ``-O3`` build
without profile feedback were run in turn on ``cg_tb open_loop_all40 1``
(1,351,913 core cycles), twice each, beside one other simulation of this
project at a load average of 20 to 23 on 8 cores.

.. list-table::
   :header-rows: 1

   * - Build
     - Processor s
     - Core cycles per processor second
   * - profile-fed, ``make -f dv/tb/Makefile pgo VARIANT=fast``
     - 52.6 and 61.5
     - 25,700 and 22,000
   * - ``-O3`` without profile feedback, ``make -f dv/tb/Makefile build
       VARIANT=fast``
     - 67.2 and 94.5
     - 20,100 and 14,300

The whole ``tb/loops_accuracy_levels`` took 2,031 processor seconds for
48.5 M core cycles on the profile-fed build (23,900 core cycles per
processor second), and its 3,209 s of wall time at a load average of 20 to
30 show how far a shared machine stretches it. The profile feedback costs
the instrumented compile and a training run of about 150 s in every
``make test``, and it saves more than that on this one run alone.
