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

You run everything with ``make test``. It builds the suites below side by
side and runs every test as its own job. Tests listed in
``dv/known_failures.txt`` still run, and their failures are reported but do
not fail the target.

Suites
------

.. list-table::
   :header-rows: 1

   * - Suite
     - Design under test
     - Stimulus
   * - ``model``
     - the reference model itself
     - values worked by hand from the specification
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
     - the TLP model and the tracking-loop processor, which is not connected
       in the top yet
     - dumps with random accumulators, modes and coefficients, result sink
       with random backpressure
   * - ``ctrl_tb``
     - the channel controller, which is not connected in the top yet
     - hand-worked lock estimator results, register bus, update sink with
       random backpressure

The signal synthesizer builds the Galileo E1-C pilot as CBOC('-') and the
E1-B data as CBOC('+'), and the L1C pilot as TMBOC (BOC(6,1) on chips 0, 4,
6 and 29 of every 33) with BOC(1,1) data, from the composite formulas and
power splits of "1-Bit Processing of Composite BOC (CBOC) Signals and
Extension to Time-Multiplexed BOC (TMBOC) Signals" (ION NTM 2007, section
"Presentation of CBOC and TMBOC Signals and their Main Tracking
Performances"). Codes and overlays are seeded random sequences loaded through the
host path. It adds Doppler with code Doppler, thermal noise at a set C/N0, a
reflected path, a CW interferer and 8-bit ADC quantization.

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
   * - ``engine_tb/reset_mid_traffic``
     - a core reset under traffic and an access in the first cycle after it
   * - ``engine_tb/random_mix``, ``engine_tb/random_mix_tight``
     - random commands, updates, commits and code rewrites of idle slots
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
     - ``pps_out`` edges for several phases and widths, and event marks at
       every offset from a strobe on one input and on both
   * - ``tb/records_reset_adc``
     - ADC reset while records flow: the next strobe carries an epoch, and
       an access and a mark in the first cycle after the reset
   * - ``tb/records_source_drops``
     - eight dumps on one sample and four marks while the memory is held:
       the dumps and marks lost before the rings equal ``SOURCE_DROPS``,
       and every dump still reaches the tracking loops
   * - ``tb/records_reset_core``
     - core reset in the middle of a burst with the memory reset too, ring
       registers read in the first cycle after it, then the next record
   * - ``tb/records_irq_quiet``
     - ``RECORD_DROP`` and the ``irq`` pin stay clear after the power-on
       reset and after a core reset while no ring is enabled
   * - ``tlp_model/selftest``
     - the TLP model against values worked by hand: CORDIC, divider,
       normalization, rounding, loop filters, restart
   * - ``tlp_tb/coef_regs``
     - coefficient words of several channels, banks and sets, and errors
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
     - controller register reset values and refused writes, pull-in and its
       alignment to the code epoch, overlay search and confirmation,
       bump-jump, loss of lock, reacquisition to lost and a recovery,
       results without an update, and a reset during a pass. Its expected
       values are worked by hand, and the controller's model tests are
       written separately.

   * - ``model/loop_selftest``
     - the model's closed loops (TLP, lock estimators, controller) from a
       handoff to lock on a Galileo and an L1C pilot at 45 dB-Hz and a
       Galileo pilot at 35 dB-Hz, with the twin started in lock beside the
       model for 50 ms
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
runs overlay sync on dumps of one code period, and a PLL of 8 Hz and a DLL of
0.5 Hz on the track dumps. They hand off on a code epoch, so that C/N0
windows of 1 ms dumps hold whole code periods, with ``cn0_dumps`` 4 for
Galileo and 5 for L1C.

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
   * - Every record is latched on one sample
     - ``tb/measurements``, ``tb/epoch_drop``, the ``MEAS_*`` reads of
       ``engine_tb/random_mix``, and every measurement record of the
       ``tb/records_*`` tests, compared byte for byte
   * - The dual combination equals the composite correlation
     - planned with the tracking-loop processor

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - An NCO write on a code-epoch sample
     - ``tb/cmd_on_epoch``
   * - A replica or mask change at a dump
     - ``tb/commit_protocol``, ``tb/handoff_new_length``
   * - An overlay bit transition
     - ``tb/overlay``, ``engine_tb/code_step_window``
   * - Side-peak lock
     - ``tb/loops_bump_jump``
   * - Accumulator saturation under a strong jammer
     - ``tb/accum_saturation``

Planted test bugs
-----------------

The table ``dv/mutants/mutants.tsv`` holds 44 deliberate test bugs, one-line
faults drawn with ``shuf`` by ``scripts/mutants_draw.sh``, each with its fault
from a fixed operator list. The first 30 rows were drawn over the shipped RTL
and the tracking-loop processor (15 from control lines, 15 from datapath
lines), and rows M31 to M44 over the units added later.
The table was committed before the first run, and a row leaves it only if it
does not build or its line is gone. ``make mutants`` applies each fault to a
copy of the RTL, never to the product, and runs the row's test against it.
``dv/mutants/waivers.tsv`` gives the reason of each waived row.

A row names its line by number and by its text. When other edits have moved
the text, the fault goes on the occurrence of the text nearest to the
recorded line, and the run prints the new line number. A row whose text is
no longer in the file is reported as gone and fails the target.

The faults of one testbench share one build. Every fault that sits on an
assignment, a statement or an ``if`` condition is planted in one copy of
the RTL behind its own select (``cg_mutant_pkg::selected``), which is read
once from the plusarg ``+mutant=N``. A run with ``+mutant=N`` therefore sees
the original RTL except for fault N, and a run without the plusarg sees the
original RTL. A fault on another kind of line (M12 on a continued
expression, M18 on a list of case labels) is built alone in its own copy.

A row whose test column starts with ``eqy`` or ``prove`` is proved
equivalent to the original instead. ``eqy`` rows are proved by eqy on the
whole module. ``prove`` rows are proved by SymbiYosys on a reduced copy of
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

As a check of the method, the same proofs fail on M18 (register block) and
M23 (tracking-loop processor), which tests kill.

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
     - ``tb/loops_large_doppler``
     - not run
     - no
   * - M32
     - lock estimators, full-ratio flag ``==`` to ``!=``
     - ``tb/loops_large_doppler``
     - not run
     - no
   * - M33
     - lock estimators, no-value flag ``==`` to ``!=``
     - ``tb/loops_large_doppler``
     - not run
     - no
   * - M34
     - lock estimators, divider difference sign bit ``1'b0`` to ``1'b1``
     - ``tb/loops_large_doppler``
     - not run
     - no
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
     - controller, ready after reset ``1'b1`` to ``1'b0``
     - ``ctrl_tb/smoke``
     - killed by the watchdog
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

The four lock estimator rows were not run. Their test is a closed-loop run
that is still listed as a known failure and has not yet finished a run
without the fault, so they stay out of CI until it passes. M31 changes a
generate condition and builds with Verilator's range warnings, so it cannot
carry a run-time select and is built on its own.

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
``wlast``, a valid dropped or changed before its ready, a beat before the
cycle after its AW handshake, more than eight bursts outstanding, and
``bready`` low out of reset.

Memory timing decides a few things that the model cannot know, so the
model takes them from the design or leaves them to the tests. An epoch that
the design drops while the writer owns the banks is taken from the strobe's
epoch flag. ``RINGn_WRITE``, ``RINGn_DROPS``, the busy bits, ``SOURCE_DROPS``
and the ring interrupt bits are not compared on every read, and the tests
check them at quiet moments instead. Dumps and marks lost before a ring are
allowed only where a test says so, and the order of records from different
sources in ring 0 is free.

Planned
-------

These need units that are not built yet: the
acquisition trials with a code epoch and an overlay transition inside the
coherent span. The acquisition trials include an L1C search with a coherent
length of 10 ms and one with two non-coherent blocks of 4 ms, each block
inside one code period.

Run time of the checks
----------------------

CI runs ``.ci/run``, which installs its packages and then runs the four make
targets side by side: ``lint`` and ``elab`` are single jobs, and ``test``
and ``mutants`` share the cores. Each stage prints its lines with its name
in front, and the run ends with the wall time and the processor time of
every stage. Every build caches its compiled objects with ccache in the
build folder (``CCACHE_DIR``), so a run with an empty ``HOME`` still hits
the cache.

``make test`` starts the longest tests first. Their expected run times on
one idle core are listed in ``dv/test_weights.tsv``, and a top-level test
that is missing there is estimated from its watchdog at 60,000 core cycles
per second, so a newly added long run still starts early. Before the tests
start, the runner prints the planned order and the finish time of that
schedule, and after them it prints the longest runs with their start times.
Add a line to the weights file when you add a test of more than a few
seconds.

The top-level bench is compiled from many small files (Verilator
``--output-split 5000 --output-groups 0``), so its compile runs in parallel.
A one-line fault still changes almost every generated file, which is why
``make mutants`` plants the faults of one testbench in one shared copy (see
`Planted test bugs`_) rather than relying on the cache.

Simulation speed
----------------

The top level simulates at 60,000 to 80,000 core cycles per second on one
idle core with assertions on (the ``tb`` tests print their own rate), which
is 0.15 to 0.2 ms of signal per second. The engine testbench runs at 0.2 to
0.4 M cycles per second. Tests are sized to fit: the longest top-level test
(``accum_saturation``) runs about 13 M core cycles.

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
oversubscribed. Assertions cost about 2.5 % at run time. A build without
``--assert``, four threads and profile-guided builds (Verilator
``--prof-pgo`` and the compiler's profile feedback) were not measured.

The second build (``VARIANT=fast``, see ``dv/tb/README.rst``) uses two
threads, C++ ``-O3`` and ``--x-assign fast``. It must be measured on an idle
machine before a long test is moved to it, so no test is marked for it yet
and ``make test`` does not build it.
