Correlator engine
=================

``cg_corr_engine`` runs ten channel slots in one rotating pipeline. A
sample strobe starts a round in which the slots enter the pipeline one per
cycle, in slot order, so that slot ``s`` of the strobe in cycle ``t`` is
read in cycle ``t + 1 + s``. Every slot performs the steps of the interface
specification for that sample, and its state is written back no later than
seven cycles after it was read. The next read of the same slot comes at
least ten cycles later, so no state is forwarded between samples. The
engine holds its own replica generator (``cg_replica``) and passes the
window refills of that generator straight to the code memory.

Pipeline
--------

The table gives the work of each stage for slot ``s`` of a strobe that
arrives in cycle ``t``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - S0, read
     - ``t + 1 + s``
     - Reads the slot state, the settings, the pending command and the
       pending update. Decides whether the update is taken, whether the
       command executes or arms and whether a dump of step 1 copies the
       commit. Empties the pending update register.
   * - S1, steps
     - ``t + 2 + s``
     - Performs the control part of steps 1 to 4 (dump, loop update, host
       command, step boundary) and writes the control state and the active
       set back. Sums the code and carrier steps of the update and the
       command, decides whether the move crosses a millisecond boundary,
       claims the dump buffer entry for a dump of step 1 or a step dump and
       writes its record fields. Returns the consumed commit and command to
       the register block and raises the channel flags. Adds the update's
       overlay step to ``overlay_index`` modulo ``overlay_len`` and loads a
       handoff position.
   * - S2, move
     - ``t + 3 + s``
     - Moves the code counters by the summed step (at most four chips either
       way) and adds the carrier step. Adds the code increment. Registers the
       replica request.
   * - S3, advance
     - ``t + 4 + s``
     - Sends the replica request. Advances the carrier and code NCOs, closes
       the millisecond and the code period and decides ``dump_due``. Looks up
       the carrier table and wipes off the sample.
   * - S4, write-back
     - ``t + 5 + s``
     - Writes the NCO state back and writes the measurement latch on an
       epoch strobe.
   * - S5
     - ``t + 6 + s``
     - Waits for the replica.
   * - S6, products
     - ``t + 7 + s``
     - Takes the replica response and forms the nine tap products. Keeps
       the response's raw prompt overlay bit as ``prompt_overlay`` of a
       correlated slot.
   * - S7, accumulate
     - ``t + 8 + s``
     - Adds the products to the accumulators with saturation, keeps the
       finished integration for a dump and places the slot in the dump
       order.

Each stage other than S1 holds at most one 32-bit add, or a 14-bit add
and a compare. S1 holds the step sums (9 and 10 bits), the 12-bit add and
compare of the move against the millisecond, and the claim that depends on
them. Synthesized alone with the flow steps of
``make synth-cg_engine_pipe``, the pipeline part has 1,149.9 ps of slack on
its worst register path at 409.2 MHz before placement, with a logic depth
of 25, against 1,209.1 ps before the step dump was added.
The 64-bit carrier phase is split so that the carry into ``carr_cycles`` is
added in the stage after its low word. The handoff mask index
``chip_in_ms mod 33`` is computed without a divider: with
``chip_in_ms = 32 h + l`` it equals ``l - h``, plus 33 when negative.

Replica requests
----------------

The engine sends one request per slot and sample. During arming the
request carries the handoff position and the handoff overlay wipe with
``hold`` set, rather than the stopped position of the slot, so the replica
window stays on the position it was loaded with. An idle slot sends its own
position with ``hold`` set. The response is expected exactly
``RepLatency`` cycles after the request, and an assertion checks its slot.
A request on which a non-zero overlay step was applied has
``overlay_step`` set, so the window refetches its overlay bits.

The dump record takes ``state`` from the control state and
``overlay_bit`` from ``prompt_overlay`` in S1, before the loop update of
the dump sample is applied. ``prompt_overlay`` is written in S6 of the
previous sample, at least three cycles before it is read.

Step boundaries
---------------

S1 takes the move in whole chips from the step sum it already forms for
the code counters, ``(code_frac[31:26] + s2 + s3) >>> 6``, and adds it to
``chip_in_ms``. A sum of 1,023 or more is a forward crossing and a negative
sum a back crossing. Both are ignored on a handoff sample and on a slot
that is idle or arming after the command. A back crossing sets
``rewound`` in the NCO state. A forward crossing clears it, and when it was
clear the crossing counts a millisecond in ``ms_count`` and may make a step
dump. S3 clears ``rewound`` at the NCO's own boundary instead of counting
it. A dump of step 1 and a step dump never meet on one sample, which an
assertion checks.

A step dump is claimed and written like a dump of step 1, from the same S1
snapshot of the slot, so its ``cmd_seq``, ``restart`` and ``state`` are
those before the command and the update. Only ``period_count``,
``ms_in_code`` and ``overlay_index`` are replaced by the counters after the
move, which S1 forms from the candidates it already prepares for S2. The
step dump clears the accumulators through the same ``clear`` flag that
travels to S7, so the sample of the step opens the next integration.

The step dump copies a committed shadow set after the steps.
``cg_engine_steps`` therefore keeps two sets: the one after a dump of step 1, with which the
steps wrap ``chip``, ``ms_in_code`` and ``overlay_index``, and the one after
the step dump, which is written back and used for the replica and the
advance of the sample. S2 receives ``code_ms`` of the first separately.

An assertion keeps, for every slot, the ``period_count`` and
``ms_in_code`` of its last dump and fails when the next dump of the slot
names the same millisecond before a handoff, so a boundary never dumps
twice.

Arrays
------

Every array is a flop array under 4,096 bits.

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Reset
     - Contents
   * - NCO state
     - 10 x 180 bits
     - yes
     - carrier and code NCOs, code counters, ``ms_count``, ``dump_due``,
       ``rewound``
   * - Control state
     - 10 x 98 bits
     - yes
     - ``active``, ``arming``, frequency words, dump period and wipe with
       their staged values, ``restart``, ``cmd_seq``, state, lock, C/N0
   * - Active and shadow sets
     - 2 x 10 x 142 bits
     - yes
     - settings in use and settings written by the host
   * - Command parameters, pending command
     - 2 x 10 x 232 bits
     - yes
     - ``CMD_*`` registers and the copy taken at the issue
   * - Pending update
     - 10 x 166 bits
     - valid bits only
     - one update record per slot
   * - Accumulators
     - 9 lanes x 10 x 52 bits
     - no
     - running integration, one lane per tap
   * - Dump buffer
     - 9 lanes x 10 x 52 bits, 10 x 329 bits
     - occupancy only
     - finished integration and record fields per slot
   * - Measurement latches
     - 2 banks x 10 x 157 bits
     - no
     - one bank per epoch

How requests meet a slot
------------------------

All requests that reach a slot are ordered against its read cycle
``t + 1 + s``. A request that takes effect before that cycle is seen by
the sample, and one that takes effect in it or later is seen by the next
sample of the slot.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Host access to a slot while the slot is in the pipeline (S0 to S7)
     - The access waits until the slot has left S7, for at most eight
       cycles, and then takes effect. A write is seen from the next sample
       of the slot, and a read returns the state after the sample. Writes to
       a slot therefore never split one sample.
   * - Update accepted in the read cycle of its slot
     - Stored for the next sample. When its apply sample is the sample just
       read, it is applied on the next sample with ``LATE_UPDATE``.
   * - Update accepted in the read cycle of its slot, with an older update
       pending
     - If the older update is taken or dropped in that cycle, the new one
       is stored without ``UPDATE_OVERRUN``. Otherwise it replaces the older
       one and raises ``UPDATE_OVERRUN``.
   * - Dump taken in the S1 cycle of the slot that dumps again
     - The entry counts as free, and the new dump is kept.
   * - Hardware flag and ``CH_FLAGS`` clear in one cycle
     - The flag stays set.
   * - Loop update and host command on one sample
     - The update is applied first, and the phase steps of both are added.
       Their code steps make one move and at most one step dump.

A write to ``CMD_ISSUE`` checks its lead against the index of the last
strobe that reached the engine before the write. After reset, before any
strobe, that index is taken as ``2^32 - 1``.

An update is taken on the first sample of its slot whose index is not
before the apply sample, with the comparison made on the low 32 bits
modulo ``2^32``. ``LATE_UPDATE`` is raised in the cycle in which a late update is
applied, not when it arrives. Updates whose channel is not in the engine
are accepted and dropped, so a loop processor can send one update to every
engine. Such an update changes no pending update and raises no
``UPDATE_OVERRUN``, which an assertion checks.

Dump path
---------

A dump claims the buffer entry of its slot in S1 and writes the record
fields in the same cycle and the accumulators in S7. The slot then enters a
ten-entry order queue, and ``dump_o`` shows the record of the oldest slot in the
queue. The entry stays occupied until ``dump_o`` is taken, so a record is
stable while ``dump_valid_o`` is high. A slot whose entry is still occupied
when it dumps again drops the new dump, raises ``DUMP_OVERRUN`` in
``CH_FLAGS`` and pulses ``dump_overrun_o``. ``dump_valid_o`` rises at the
earliest eight cycles after the read of the slot.

Register access
---------------

The register block answers every request in the cycle after it takes
effect. It waits while the addressed slot is in the pipeline and answers at
once for slots 10 to 15 and undefined offsets. A write to a read-only
register answers OKAY and changes nothing, except that the ``MEAS_*``
registers answer SLVERR while no bank is readable. The answer to a write
carries no data.

Modules
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``cg_corr_engine``
     - engine top level and dump record assembly
   * - ``cg_engine_pipe``
     - strobe sequencer, stages S0 to S7, slot state arrays
   * - ``cg_engine_steps``
     - control part of steps 1 to 4, step sums and the step boundary
   * - ``cg_engine_code_move``
     - code counter move by a phase step
   * - ``cg_engine_advance``
     - NCO advance and dump decision, passing a rewound boundary
   * - ``cg_engine_wipeoff``
     - carrier table and wipeoff
   * - ``cg_engine_acc_pilot``, ``cg_engine_acc_boc6``
     - layout parts holding the accumulators of taps VE to VL and of taps E6
       to DP, each with its own saturation flags
   * - ``cg_engine_acc_bank``, ``cg_engine_acc_lane``
     - accumulators and dump copies, one lane per tap
   * - ``cg_engine_dump_buf``
     - dump record fields, occupancy and order queue
   * - ``cg_engine_meas``
     - measurement latches
   * - ``cg_engine_update``
     - pending loop updates
   * - ``cg_engine_regs``
     - channel registers, shadow sets, command registers and flags
   * - ``cg_engine_pick``
     - slot array read with a one-hot select, where an empty select reads zero
