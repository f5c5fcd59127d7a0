Design review
=============

Each finding below gives its failing case, its severity, the fix and the
test or run that covers it. A covering test or run that does not exist yet
is marked as planned, and the README lists what it needs among the known
issues. The letter of a finding names its area: R and D the architecture, W
the record writer, A the acquisition engine, F the front end, T the time
reference, I the dump rule, the record buffer, the coefficient banks and the
acquisition status, and L the time-based lock indicators. The C findings
cut across units: the CI tiers, host code steps, coefficient banks, the
C/N0 scale, the pull-in bound, the time reference and the channel
controller. L1 to L7 are not fixed, and the README lists each of them among
the known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 25 8 30 32

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Two TLP contexts with a latency of 1,024 cycles finish 40 dumps of
       one sample after 20,480 cycles, and 30 updates are late.
     - high
     - TLP latency at most 256 cycles (111 with two contexts in flight,
       measured by ``tlp_tb/stream_40`` in ``make test``), lock estimators
       and controller inside the budget, 3,072 cycles for 40 dumps against
       5,120.
     - top-level test ``loops_all40_latency``: 40 channels dump on one
       sample eight times, ``LATE_UPDATE`` must stay clear and the worst
       time from the dump sample's strobe to the update leaving the
       controller is printed against 5,120 cycles
   * - R2
     - A channel reacquired while the record writer is stalled is recorded
       as locked next to a phase from the search, and one latch lets the
       next epoch overwrite a half-read record.
     - high
     - State, lock flags and C/N0 travel in the update and are latched by
       the slot on the epoch sample. Two measurement banks, and an epoch
       that finds both full is dropped whole and counted. With measurement
       records on, the record writer owns the banks, writes one record per
       epoch that names its epoch sample, and frees a bank only after it
       has read all 40 latches, while ``MEAS_RELEASE`` answers SLVERR.
     - the banks and epoch drops: top-level tests ``measurements`` and
       ``epoch_drop``; ``records_stall_state`` stops one channel and
       starts another between an epoch and its record while the memory
       stalls, and compares every record with the model.
       ``records_tracking_one`` and ``records_tracking_all40`` compare the
       records of channels whose state, lock flags and C/N0 come from
       closed loops.
   * - R3
     - A host overlay index or code step pending when the next loop update
       arrives is lost or applied one epoch off.
     - high
     - Separate pending registers for host commands and loop updates, loop
       update first on a shared sample, SLVERR for a second command while
       one is pending.
     - engine tests ``update_and_cmd_same_sample`` and
       ``second_cmd_pending``
   * - R4
     - A core reset after 6 of 16 beats leaves the interconnect owing 10
       beats and a response, which corrupt the next record.
     - high
     - ``rst_core_n`` is the ARESETn of both AXI ports and the interconnect
       is reset with it, as the interface specification states. The record
       writer forgets its outstanding bursts in reset, keeps ``awvalid``,
       ``wvalid`` and ``bready`` low, and returns every ring register to
       its reset value.
     - top-level test ``reset_core_mid`` for the slave;
       ``records_reset_core`` resets the core after part of a burst's beats
       with the testbench memory reset too, then reads ring registers in
       the first cycle after the reset and checks the next record
   * - R5
     - The dump integrated on the old replica is processed with the new
       TLP gains, or the reverse, depending on bus timing.
     - medium-high
     - Discriminator mode, weights and coefficient bank are shadowed with
       the replica settings and switch at the dump.
     - top-level test ``commit_protocol`` checks that every dump carries the
       set it was integrated with; ``loops_mode_change`` commits a new
       replica, mode, weights and bank a few samples before a dump and
       checks that the TLP result of the first new dump is the candidate of
       the new set and differs from that of the old set
   * - R6
     - A handoff at +3,200 Hz finds the TLP integrator stale, and the first
       update pulls the carrier 3.2 kHz away.
     - high
     - The dump carries the frequency words in force, which seed the loop
       integrators, and a restart flag clears the rest of the loop state.
     - the dump fields: every top-level test; the loop side: top-level test
       ``loops_large_doppler`` (handoff at 3,212.5 Hz, first update within
       20 Hz of the handoff word, then lock) and ``loops_loss_reacq``; the
       controller's restart clear and its capture of the seeded words as the
       reacquisition words: smoke bench ``ctrl_tb/smoke``
   * - R7
     - Acquisition summed coherently across a code epoch cancels the peak.
     - high
     - Windows start so that a coherent span stays inside one code period.
     - model test ``acq_trials_epoch_in_span`` (an overlay that flips at
       every epoch, with the epoch in each millisecond, found 12 of 12) and
       whole-search test ``search_epoch_in_span`` (``make regress``), which
       runs the same trials on the RTL and eight more with shorter blocks,
       every one found and bit-exact
   * - R8
     - Pull-in settles at half a cycle and the overlay match never
       succeeds.
     - high
     - Overlay match against inverted rotations and a half-cycle carrier
       step in the update.
     - the carrier step path: engine test ``update_basic``; the inverted
       rotation match, the overlay step and the half-cycle step in the
       update: smoke bench ``ctrl_tb/smoke``; top-level test
       ``loops_half_cycle`` hands off half a cycle off, checks that the
       update entering lock carries the TLP step plus 2^31, and compares the
       accumulated carrier phase of the measurement latches with the model;
       ``loops_overlay_search`` finds the rotation of an 11-bit overlay from
       a handoff seven periods off
   * - R9
     - A data prompt after a two-chip back step needs a dropped word, and an
       edge tap at an overlay word boundary or at the overlay wrap needs a
       bit outside the window.
     - medium
     - Three pilot and three data words and three overlay bits per slot.
     - top-level tests ``overlay`` and ``code_step_minus2``, engine test
       ``code_step_window``
   * - R10
     - The acquisition memory was undercounted.
     - major
     - The memory plan counts every array, about 5.9 Mbit in all. A5 gives
       the macro count.
     - ``make synth-cg_acq`` and the memory plan in the acquisition unit
       document (see A5)
   * - R11
     - Tracking-accuracy runs with overlay sync take 100 ms per level, too
       long for CI.
     - major
     - Handoff with the overlay index, levels in parallel jobs, overlay sync
       tested alone.
     - top-level tests ``loops_galileo_lock`` and ``loops_l1c_lock`` start
       from a handoff with the overlay index, overlay sync has its own tests
       (above), and the accuracy levels run as ``loops_accuracy_45``,
       ``loops_accuracy_35_tracked`` (pulled in at 45 dB-Hz) and
       ``loops_accuracy_levels`` (both levels in one run), each printing the
       simulation speed
   * - D1
     - A loop update in flight after a host handoff restores the old
       satellite's frequency at its apply sample.
     - high
     - The dump and the update carry a count of applied host commands, and
       a slot drops an update whose count is stale.
     - engine test ``stale_update_after_handoff``
   * - D2
     - L1C acquisition cannot integrate past 4 ms, and a second
       non-coherent block crosses a code epoch.
     - high
     - The specification keeps the code spectra of every block in use (up
       to ten), sums products in passes of up to four through a partial-sum
       buffer and places every block inside one code period.
     - model tests ``acq_selftest`` (block placement) and
       ``acq_trials_l1c_long`` (``M`` = 10 found 9 of 10, ``M`` = 4 with
       ``N`` = 2 found 10 of 10); engine tests ``l1c_m10`` and
       ``galileo_n2`` of ``acq_top_tb``, which no make target runs,
       bit-exact with the model on seed 1 when last run; and
       whole-search tests ``search_l1c_m10`` (9 of 10 found) and
       ``search_l1c_n2`` (10 of 10), bit-exact with the model on seeds 1 to
       10
   * - D3
     - A handoff with a new code length starts with the old length, because
       shadowed settings switch only at a dump.
     - high
     - The handoff copies the committed settings when it arms, 32 samples
       before its start sample, and the window is refilled with them.
     - top-level test ``handoff_new_length``
   * - D4
     - A host command whose apply sample has passed blocks the channel or
       loads a stale phase.
     - high
     - ``CMD_ISSUE`` requires the apply sample 64 to 2^31 - 1 samples
       ahead, otherwise SLVERR and nothing changes.
     - top-level test ``cmd_apply_passed``, engine test
       ``second_cmd_pending`` (distances 0, 63, 64, 2^31 - 1 and 2^31)
   * - D5
     - A dump between two setting writes activates half of a settings
       change.
     - medium
     - Settings are copied only after a commit write, and setting writes
       answer SLVERR until the copy.
     - top-level test ``commit_protocol``
   * - D6
     - A channel access that meets the engine's rotation was specified as
       ordered before or after the slot's step for that sample, so the
       model could not decide a commit on a dump sample, a command issue
       that meets the previous command's execution, or the lead check, and
       a test could only keep such accesses out of the rotation.
     - medium
     - The engine already holds an access to a slot while the slot is
       stepped. The specification now places every channel access by the
       cycle of its response against the slot's step and gives the lead
       check its own edge. The harness orders the model the same way. No
       RTL changed.
     - top-level test ``rotation_access`` (every register kind posted on
       every cycle of a rotation), and a harness check that no response to
       a slot is raised while the slot is stepped
   * - W1
     - A memory that holds ``awready`` until it sees ``wvalid``, which AXI
       allows, never gets a beat, because the writer held every beat until
       its AW handshake. The port hangs with the ring busy.
     - high
     - The writer presents a burst's beats as soon as the burst is queued,
       and the specification no longer promises W after AW.
     - top-level test ``records_aw_after_w``
   * - W2
     - Both event inputs lose a mark in the same cycle, and
       ``SOURCE_DROPS`` counts one.
     - medium
     - Each input's loss is counted, so such a cycle adds two.
     - top-level test ``records_source_drops_both``
   * - A1
     - Galileo pilot at 45 dB-Hz: the cells two lags from the peak hold a
       quarter of its power, so peaks 2 and 3 are the main peak's own side
       lobes, and cells on either side of a ``k`` boundary are never
       compared.
     - high
     - A candidate list of eight cells, neighbours within 4 samples and 2
       bins on one circular code phase, and the first three entries
       reported.
     - model tests ``acq_selftest`` (list worked out from the
       specification's rules) and ``acq_trials_review_a1`` (45 and 48
       dB-Hz beside a ``k`` boundary and between bins, 8 of 8 found, second
       and third peaks apart and not detected); whole-search tests
       ``search_review_a1`` (the same trials on the RTL, 8 of 8 found,
       bit-exact) and ``search_peak_wrap`` (peak 0 beside the end and the
       start of the code period). The candidate
       list alone is covered by ``candidates`` in the acquisition testbench,
       which compares it with the model after each of 6,000 cells,
       clusters across the code period boundary included
   * - A2
     - L1C pilot at 42 dB-Hz with a CW at +1 MHz 10 dB above the noise: an
       exponent fitted to the CW bin stores most noise bins as 0.
     - high
     - The exponent of each window comes from its energy, bins saturate at
       ±127 and every window is put on the scale of the search exponent.
     - model test ``acq_trials_review_a2``, which fails: the pilot is found
       on 5 of 10 seeds at ``ACQ_SCALE`` 64 against 8 without the CW, and
       on 0 of 10 at the reset scale, where the 4-bit snapshot clips. The
       twin without saturation finds 0 of 10, so the fix is partial. The
       whole-search test ``search_review_a2`` gives the same counts on the
       RTL, bit-exact, and fails with the model test. With notch 1 of the
       front end placed on the CW ahead of the acquisition tap (pole radius
       250, step shift 12, started on the CW's frequency 10 ms before the
       capture), the pilot is found on 8 of 10 seeds at the reset scale, as
       without the CW (model test ``acq_trials_review_a2_notch`` and
       whole-search test ``search_review_a2_notch``, both in ``make
       regress``). Excision of spectrum bins in the engine was not built,
       because at the reset scale the CW has already clipped the 4-bit
       snapshot before any spectrum is formed
   * - A3
     - The filter's group delay offsets every reported code phase.
     - high
     - 201 taps, so ``D`` = 100, the decimation phase starts at ``S`` and
       the snapshot is dated ``S - 100``.
     - model test ``acq_selftest`` (an impulse lands on the sample that
       carries its date), every model and whole-search trial, which checks
       the code phase within one sample of the truth, and the top-level
       trial ``tb/acq_handoff`` (peak 0 0.00 samples from the centre of the
       reported quarter chip, and the channel locks from its handoff)
   * - A4
     - L1C with ``M`` = 1 and ``N`` = 21 has a span of 21, and the next
       window's FFT overwrites a bank that is still read.
     - medium
     - A start is refused with SLVERR unless ``span + 1`` is at most 21 and
       the snapshot holds ``4,092 (K + span - 2) + 8,192`` samples.
     - model test ``acq_selftest`` (span 20 accepted, 21 refused, a
       snapshot one row short refused) and engine test
       ``acq_top_tb/refusals`` (the same three cases and 200 random starts
       against the model), which also kills the planted faults M57 and M58
       in the start check and its decode
   * - A5
     - The macro count of the acquisition memories was short.
     - medium
     - About 95 macros.
     - the memory plan in the acquisition unit document (95 macros), and
       ``make synth-cg_acq``, which counts 95 macros, among them two
       ``fakeram7_256x256`` and one ``fakeram7_64x256`` that hold the FFT
       delay lines of stages 4 to 6 in place of nine deep ones
   * - F1
     - An ADC reset clears the synchronized overflow toggle and the seen
       flop of the pulse synchronizer with some skew while both hold 1.
       Their XOR, which drove the event, glitches high, and the core's
       sticky ``FIFO_OVERFLOW`` can take the glitch at a clock edge,
       because the core is not in reset.
     - medium
     - The event leaves ``cg_pulse_sync`` from a flop, which only clears
       during a reset. An assertion checks that the pulse is registered.
     - top-level test ``fe_adc_reset_overflow`` (24 ADC resets of 1 to 24
       ADC cycles at random phases, every second one with the toggle
       left high by a real overflow). The glitch needs reset skew, so a
       zero-delay simulation cannot show it before the fix.
   * - F2
     - The notch's LMS loop, from the zero through the prediction, the
       resonator, the error and the gradient back to the zero, needs about
       13 cycles on two shared multipliers, more than the ten cycles
       between samples.
     - high
     - The gradient and the band power use the error and resonator values
       of the previous sample, so the loop closes in nine cycles.
     - notch bench ``tb_fe_notch`` against the notch pair of the
       front-end model (two CW at the BOC(6,1) lobes, one CW that both
       notches start on, notch 2 watching and notch 2 off)
   * - F3
     - With a 26-cycle chain, a stage setting written between two strobes
       reaches the early stages one sample before the late ones, so one
       sample is cleaned with a mix of old and new settings.
     - high
     - Stage settings are staged and committed on one sample. The commit
       flag travels with that sample, every stage switches when it sees it,
       and the staged registers are locked until it leaves the chain. The
       blanker restarts its automatic threshold in the cycle that loads the
       settings, so the committed sample never meets the old automatic
       threshold with its new hold.
     - the stage bypass tests of the front-end verification, against the
       model with ``FE_COMMIT`` at a known sample
   * - F4
     - Two notches in auto mode on one CW both converge to it, because the
       second one adapts before the first one is applied.
     - medium
     - Notch 2 filters the output of notch 1, and when both are locked
       within ``NOTCH_SEP`` of each other notch 2 restarts from its own
       start value.
     - notch bench, case of one CW that both notches start on
   * - F5
     - CW interferers at +6.02 and -6.17 MHz, each 40 dB above the noise,
       both notches in auto mode: notch 1 sees both and settles 31.6 kHz
       off its CW with 22 dB of suppression, short of the stated 5 kHz and
       40 dB, because the second CW in its own error biases its gradient.
     - medium
     - While notch 1 is applied and notch 2 adapts, notch 1 steps on the
       error at the output of notch 2 with its own resonator value as the
       regressor. Notch 2 hands that error back in the last cycle of the
       next sample in notch 1, so the step uses the error of two samples
       back and the loop still closes within ten cycles.
     - top-level test ``fe_notch_two_cw`` of the front-end verification,
       and the lobes case of the notch bench, whose samples arrive ten to
       22 cycles apart
   * - F6
     - ``NOTCHn_Z`` read in the cycle between the updates of ``zr`` and
       ``zi`` returns the two halves of different samples. With two CWs the
       zero moves by about 40 units of ``2^-14`` per sample, so the read
       matches no sample.
     - low
     - Both halves of the zero are updated in the same cycle, and the
       specification states that every field of a state register belongs
       to one sample.
     - ``NOTCH1_Z`` reads of the top-level test ``fe_notch_two_cw``
   * - C1
     - A rounding change in the loops stays bit-exact with the model, so
       ``make test`` passes, while the 35 dB-Hz carrier error grows past
       0.005 cycle unseen, because the accuracy runs moved to the longer
       tier.
     - high
     - Partly met. ``make test`` measures the 40-dump update time, the
       search times and the seeded detection trials. The tracking accuracy
       at 45 and 35 dB-Hz (``tb/loops_accuracy_levels``, one 40-channel run
       of both levels, or the two separate runs) and the SNR losses run in
       ``make regress`` only, because with them the stages add up to more
       than the 10,000 processor seconds that CI allows. The README lists
       this as a known issue.
     - ``tb/loops_accuracy_levels``, the tier table of the test plan and
       the processor time of each CI stage printed by ``.ci/run``
   * - C2
     - An open-loop NCO command with a +1.5 chip code step applies one chip
       before a millisecond boundary. The step crosses the boundary and ends
       the integration, and the update computed from that dump replaces the
       host's frequency 512 samples later.
     - high
     - A forward step across a boundary makes a step dump on the command's
       sample. The dump holds only samples from before the command and
       carries the ``cmd_seq`` from before it, so its update is discarded
       with ``UPDATE_DISCARD``. A slot dumps once per millisecond boundary,
       and a step back over a boundary that has dumped makes no second dump.
     - engine tests ``host_step_stale_dump`` and ``host_step_stale_update``,
       top-level test ``integrity_host_step``, and ``step_boundary_sizes``,
       ``step_boundary_periods``, ``step_boundary_sweep`` and
       ``integrity_step_burst`` for the boundary rule
   * - C3
     - The host selects bank B. The dump that activates B still uses bank A
       and is read by the TLP up to 6.7 us later, while the host already
       rewrites A.
     - medium
     - A bank is busy while the channel's active set names it or a dump
       that uses it is in flight, from its dump sample until its result
       leaves the TLP. A write to a busy bank answers SLVERR, and
       ``COEF_STATUS`` shows the busy state of both banks.
     - TLP test ``bank_busy`` and top-level test ``integrity_coef_banks``:
       40 channels switch banks on one sample, every write to an old bank
       is refused at once and accepted once ``COEF_STATUS`` shows it free
   * - C4
     - The estimator sees the prompt of the tracked pilot, so at a
       whole-signal 35 dB-Hz it reads about 31.6 dB-Hz on E1 and 32.6 on
       L1C with the BOC(1,1) replica, and one threshold means a different
       signal level for each signal and replica.
     - medium
     - The reported C/N0 is the pilot's post-correlation value plus a
       per-channel ``CN0_OFFSET`` (1/32 dB) that you write for the pilot's
       share and the prompt replica's loss. The specification tabulates the
       offsets for the whole-signal scale and gives ``cn0_thresh`` on the
       reported scale.
     - model tests ``loop_scale_35`` and ``loop_scale_45``
       (``loop_model_selftest scale LEVEL 1``): six channels for each of
       Galileo E1 and L1C with the BOC(1,1) prompt, TM61 and the dual
       combination, the mean reported C/N0 within 2 dB of the set C/N0. The
       35 dB-Hz test passes, and at 45 dB-Hz two Galileo cases read up to
       3.2 dB low, a listed known issue. The lock estimator bench
       ``lock_tb`` checks the offsets bit for bit with random values, and
       ``tb/cn0_report_short`` reads the reported value through
       ``LOCK_STATUS`` at 35 dB-Hz for the same six cases and passes
   * - C5
     - "One sample" of acquisition accuracy reads as 0.025 chip elsewhere,
       while a snapshot sample is 0.25 chip. At 0.25 chip the BOC(6,1)
       early and late taps of TM61 sit outside their main lobe, so a
       channel handed off at that error cannot pull in on them.
     - medium
     - Not built. The pull-in bound is 0.25 chip and 125 Hz (one snapshot
       sample and one bin), and pull-in must use BOC(1,1) early and late
       taps wide enough for it. A revision with the early-minus-late power
       discriminator on BOC(1,1) taps at 0.25 chip in pull-in was tried
       and not kept (README known issues), and so was a second one with a
       four-quadrant FLL within a code period and pull-in on code-period
       dumps, which locked 9 of 20 Galileo and 18 of 20 L1C model trials
       at 35 dB-Hz. The closed-loop tests hand off the present pull-in set
       from smaller errors.
     - ``tb/pullin_trials_45`` and ``tb/pullin_trials_35`` (``make
       regress``): 20 trials per pilot and level, the four corners of
       0.25 chip and 125 Hz for each prompt replica and eight seeded points
       inside, listed known failures. ``tb/acq_handoff`` and
       ``tb/acq_handoff_l1c`` pull in from the acquisition's own result
   * - C6
     - A PPS edge or an event mark taken during or just before an ADC reset
       names a sample index that the first sample after the reset takes
       again.
     - low
     - PPS edges and event marks refer to the sample at the ADC port, and
       those whose sample never reached a strobe are flagged invalid (T1).
     - ``time_tb/marks`` on the front end and timebase alone, and the
       top-level test ``time_ref_adc_window``: marks 1, 0 and -1 cycles from
       the assertion of ADC resets, at the edges of the ``L``-cycle window
       and inside the reset, each stamp and valid bit compared with the
       model, and each valid stamp checked against the ADC edge of its
       sample within one core cycle
   * - T1
     - An event mark one cycle before an ADC reset is published (registers,
       interrupt, record) a few cycles later, while the sample it names is
       still in the ADC register or the FIFO and is then lost, so its index
       is reused and the flag cannot be attached afterwards. The same holds
       for any reset up to ``L`` cycles after a mark, and for a PPS edge,
       which cannot be recalled.
     - high
     - The timebase holds every mark for ``L`` = 51 cycles and stamps it
       against the strobes only then, when the strobe of its sample has
       left. The stamp is valid when it falls less than ten cycles after
       that strobe. The valid bit is in ``EVENTk_INFO`` bit 4 and event
       record byte 5 bit 4. A PPS pulse is judged when the strobe of its
       own sample leaves, and one with a strobe gap behind it sets the
       sticky ``PPS_STATUS.invalid`` and writes its index to
       ``PPS_INVALID``. The window is ``L`` cycles before the reset.
     - ``time_tb/marks`` and ``time_tb/pps``, and the top-level test
       ``time_ref_adc_window``: single pulses whose run an ADC reset
       breaks, every edge compared with the model, and ``PPS_STATUS`` and
       ``PPS_INVALID`` read after each reset
   * - T2
     - A pulse referred to the ADC port must start from the strobe ``D``
       samples earlier. With ``PPS_NEXT`` less than ``D`` samples ahead no
       strobe ever matches, ``PPS_NEXT`` never advances and PPS stays dead,
       as with the reset value 0 enabled before the first strobe.
     - high
     - A strobe for which ``PPS_NEXT - n - D`` is negative skips the pulse,
       sets the sticky ``PPS_STATUS.skipped`` and advances ``PPS_NEXT`` by
       ``PPS_PERIOD`` (or clears the enable with a period of 0), so the
       schedule never stalls. ``D`` = 6.
     - ``time_tb/lead``, and the top-level test ``time_ref_pps_lead``:
       enable with ``PPS_NEXT`` 0 and a period of 300, then single pulses
       written 2 to 14 samples ahead and a running train moved inside the
       lead, every edge and ``PPS_STATUS`` compared with the model
   * - T3
     - A FIFO latency measured from the fill count knows the write time of
       the newest entry only within ten cycles, and with the synchronizer
       and the clock phase within 13 cycles (31.8 ns), more than a sample.
     - medium
     - The latency is not measured. The pacer starts each run in the exact
       cycle in which the read-side count steps to the fill of 2 and then
       pops every ten cycles, so every sample of a run has the latency of
       the first.
     - ``time_tb/latency`` (27 clock phases), and the top-level test
       ``time_ref_resets``: the strobe cycle of every sample against the
       ADC edge that took it, after core and ADC resets released at ten
       phases of the ADC clock, within the specification's bound
       ``R(n) <= T(n) < R(n) + 1`` of a simulation without delays
   * - T4
     - The review found the fixed fill sound: the residual stays under
       three cycles (clock phase, the synchronizer's step of two or three
       cycles, the setup and hold of an event input), and a core or ADC
       reset while the pacer is filling is sound if the pacer returns to
       the fill wait whenever the FIFO runs empty.
     - none
     - The pacer waits for the fill after a core reset and whenever a pop
       is due and the FIFO is empty, which includes every ADC reset.
     - ``time_tb/latency``, whose ADC and core resets fall at random points
       including the fill wait, and ``time_ref_resets``, with resets of
       either domain after the FIFO fill was raised by up to three samples
   * - C7
     - A channel at its last reacquisition entry gets an NCO command between
       dump D and D + 512. The controller raises ``CHANNEL_LOST`` and counts
       the entry when it hands the update on, and the slot then drops the
       update and stays in state 5.
     - low
     - The flags and counts are raised at the handshake, as specified, and
       the specification now states that a dropped update takes none of
       them back. The restart of the command clears the controller at the
       next dump, which starts the pattern again at entry 0. The controller
       RTL took the entry's step and offset from the record before that
       clear and gave the step of entry 1, and now takes them after it.
     - top-level test ``loops_stale_lost``, which checks the flags, the
       dropped update and the update of the next dump
   * - I1
     - Forty channels dump on one sample and about five dumps pass the
       arbiter within five cycles. A record written over 21 cycles into a
       39-bit macro cannot take them, so records are lost or the dump stream
       stalls.
     - medium
     - The buffer holds a whole record in one RAM word, three 64-word macros
       side by side, so a record is written in the cycle its dump passes and
       the stream is never held. A record is lost at the buffer only when 40
       are held, counted in ``SOURCE_DROPS``, and at the ring in
       ``RING1_DROPS``.
     - top-level test ``integrity_dump_burst``: eight bursts of 40 dumps
       with random memory timing and no loss, exactly 160 ring drops with a
       small ring and exactly 40 buffer drops with ``wready`` held; unit
       bench ``rec_tb``
   * - I2
     - A step of -2 chips just after a boundary has dumped, then a step of
       +1.98 chips 64 samples later, crosses the same boundary forward again
       and dumps it a second time. With a 20 ms dump period, a step back
       over a boundary that did not dump counts it twice, and every later
       dump leaves the code epoch.
     - medium
     - A step back across a boundary sets ``rewound``, and the next forward
       crossing of that boundary, by the NCO or by a step, clears it
       without a count or a dump. Only a forward crossing with ``rewound``
       clear counts a millisecond.
     - engine tests ``step_back_then_forward`` and ``step_back_dump_20ms``
   * - I3
     - The host commits a switch to bank B and writes B before and after the
       dump that copies the set, so the words written before the copy are
       accepted and the rest refused. Whether an idle channel's bank is busy
       was not stated.
     - medium
     - An idle slot holds no bank, so every bank is free after a reset. A
       committed set that has not been copied does not make its bank busy,
       so the host must write a bank before it commits the switch to it.
       Every refused word answers SLVERR. This partial write is listed in
       the known issues.
     - top-level test ``integrity_coef_banks``, which writes the newly named
       bank across the copy and checks every response against the model
   * - I4
     - An ADC reset during a capture leaves a snapshot that spans the gap,
       and its peaks are still reported as detected with no flag.
     - low
     - The snapshot keeps a gap flag, set when more than 32 core cycles
       without a strobe lie between two input samples of its filter
       windows (``S - 200`` to the last sample). Every search reports it
       in ``ACQ_STATUS`` bit 11 and in bit 7 of record byte 31, beside its
       peaks.
     - top-level test ``acq_capture_gap``: a capture without a reset that
       must not flag, one with an ADC reset halfway through it and a search
       of its held snapshot that must, every read and record compared with
       the model. Engine test ``gap_edges``: gaps just outside and just
       inside both edges of the windows
   * - I5
     - The snapshot registers and the held bit change "when a capture
       starts", which can be read as the accepted start or the sample S, up
       to 52 s apart.
     - low
     - The specification takes the accepted start.
     - top-level test ``records_acq``, which compares every status read of a
       search with the model
   * - L1
     - At a whole-signal 35 dB-Hz a 1 ms pull-in dump gives the E1 pilot
       prompt an SNR of about 1.4, so the instantaneous PLI averages about
       0.47 even at zero phase error (0.54 on L1C). The 16 ms filter
       removes its spread but not this bias, so with ``pli_thresh`` 0.5 few
       channels reach ``PULL_QUAL`` qualifying dumps in a row. The same mean
       is about 0.83 on 4 ms dumps and 0.97 on 20 ms dumps, so one threshold
       cannot serve every dump period.
     - high
     - None yet. Forming the PLI from the rail sums of a whole code period in
       pull-in, or a pull-in threshold of its own, with the expected PLI at
       35 dB-Hz stated for each dump period, would remove it.
     - ``tb/pullin_trials_35`` and ``model/pullin_plan_35`` (``make
       regress``), both listed known failures
   * - L2
     - On 20 ms track dumps a 20 ms C/N0 window closes on its second dump
       and spans 40 ms, as long as ``LOSS_MS`` 40, so one low estimate ends
       lock. A two-dump estimate spreads by about 5.7 dB against 2.7 dB for
       five dumps, and about 4 % of windows read below 30 dB-Hz at 35 dB-Hz.
       On 10 ms L1C dumps two low values in a row end lock. After a host
       NCO command in lock the first value decides alone.
     - high
     - None yet. The window must hold at least five dumps of the track
       period and ``LOSS_MS`` must exceed the longest window by one dump,
       with the loss bound stated per track period.
     - planned: the 35 dB-Hz accuracy run on 20 ms and 10 ms track dumps.
       ``tb/loops_accuracy_35_tracked`` and ``tb/loops_accuracy_levels``
       use 4 ms track dumps
   * - L3
     - A handoff from the acquisition, 125 Hz off, enters lock with 0.7 to
       3.4 Hz of frequency error, which swings a 5 Hz track PLL by 0.1 to
       0.2 cycle for 40 to 100 ms and clears the phase lock flag, so lock
       ends at ``LOSS_MS`` 40. ``LOSS_MS`` 100 holds lock but misses a
       half-cycle jump for up to 308 ms, beyond the specification's 100 ms.
       No stated setting does both.
     - high
     - None yet. Entering lock only once the frequency error is inside
       what the track loop holds, for example by a condition on the FLL
       error, would remove it.
     - planned: the top-level handoff trials (``tb/acq_handoff``,
       ``tb/acq_handoff_l1c``) on the specification's lock settings
   * - L4
     - With ``TRACK_MS`` 4, ``cn0_ms`` 20 and ``REACQ_DWELL`` 20, the first
       dumps of a reacquisition entry still join the window of the lock
       dumps before it, so the C/N0 of each entry is judged in the next
       one, and a value measured in lock can end reacquisition on its first
       dump.
     - medium
     - None yet. Clearing the C/N0 window on the first whole dump of each
       entry and accepting a recovery only from a window inside the entry
       would remove it.
     - planned: a reacquisition test whose signal returns during one entry
   * - L5
     - A write of ``TRACK_MS`` 20 in lock on 4 ms dumps keeps the track set
       designed for 4 ms, so the frequency path gain grows fivefold and the
       rate path 25-fold per update, and a third-order 5 Hz set becomes
       unstable. The order of a ``TRACK_MS`` write and a bank switch is not
       stated.
     - medium
     - None yet. The specification must say that a track set serves one
       ``TRACK_MS`` and give the order of the bank switch and the write.
     - planned: ``tb/loops_mode_change`` with the order stated
   * - L6
     - The lock study gives a lowest channel mean of 30.0 dB-Hz at
       35 dB-Hz and no lock dump with the code lock flag clear. With whole
       dB-Hz values and a spread of about 2.7 dB both cannot hold, so
       either the threshold has no margin on that channel or the figure is
       wrong.
     - medium
     - None yet. The study must give each channel's mean and lowest
       value, and ``cn0_thresh`` must be set from the measured low tail.
     - ``loop_model_selftest study 45 35 SEED`` (``model/loop_study_35_1`` to
       ``_3``), to be extended
   * - L7
     - The interface specification does not define the TLP result's
       ``prompt_i``, ``prompt_q`` and ``exponent``, which the lock
       estimators and the C/N0 scale use, so a test cannot tell which
       ``CN0_OFFSET`` row applies to a combined channel.
     - low
     - None yet. The TLP result record must be added to the interface
       specification with the source of each field.
     - planned: ``model/loop_scale_35`` and ``model/loop_scale_45`` once the
       record is specified
