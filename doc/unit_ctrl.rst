Channel controller
==================

``cg_chan_ctrl`` applies the state rules of the interface specification to
every lock estimator result and turns it into at most one loop update. It
handles one result at a time in a fixed pass of six stages. The channel's
record is read from the record RAM when the result is taken and written
back in the last stage, so the next result, which can belong to the same
channel, always sees the record that the previous one wrote and no
forwarding is needed. A pass takes seven cycles from the take to a valid
update, and the next result can be taken one cycle after the update is
handed on, so the controller accepts a result every eight cycles against
the 64 of the budget. Results without an update are taken every seven cycles.
The smoke bench measures both figures in its ``pass_timing`` case (``make
-f dv/ctrl_tb/build.mk ctrl_tb_run``).
The stream is stalled only by backpressure on the update output.

The unit has three modules: ``cg_chan_ctrl`` (pass, records and update),
``cg_ctrl_overlay`` (rotation matcher) and ``cg_ctrl_regs`` (register
blocks ``0x00400`` and ``0x40000``). Their types are in ``cg_ctrl_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - ``logic``
     - core clock and active-low asynchronous reset
   * - ``lock_i``, ``lock_valid_i``, ``lock_ready_o``
     - in, in, out
     - ``lock_t`` (``cg_lock_result_t``)
     - results from the lock estimators in dump order
   * - ``update_o``, ``update_valid_o``, ``update_ready_i``
     - out, out, in
     - ``update_t`` (``cg_update_t``)
     - loop updates in the order of the results, held stable until ready
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - register bus of blocks ``0x00400`` and ``0x40000``
   * - ``lock_cfg_o``
     - out
     - ``cg_lock_cfg_t``
     - lock estimator settings, straight from their registers
   * - ``state_change_evt_o``, ``lost_evt_o``
     - out
     - ``logic``
     - one-cycle pulses for ``IRQ_STATUS`` bits 7 and 8, raised in the
       cycle an update is handed on

``lock_ready_o`` is low while ``rst_n`` is low and for the 40 cycles after
it rises, while the record RAM is cleared. It is high when no pass is running and the update register is
empty, and it does not depend on ``lock_valid_i`` or ``update_ready_i`` in
the same cycle.

Pass
----

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - take
     - ``lock_i`` and ``CTRL_CFG`` into registers, the record RAM read
   * - 0
     - the RAM output into ``record_q``
   * - 1
     - restart clear and good-word capture, saturating counter steps, the
       threshold comparisons, overlay sign and bit insertion, the pattern
       look-up with ``good_carr + offset`` at the ``next_entry`` left by the
       restart clear, the apply sample, six 16 x 16 squares of the edge and
       prompt rails
   * - 2
     - tap powers (three 32-bit adds); the overlay matcher takes its inputs
       and doubles the collected bits
   * - 3
     - power comparisons; the matcher counts the agreements of the 32
       rotations
   * - 4
     - bump-jump counters and jump decision; the matcher ranks the
       candidates
   * - 5
     - the matcher's winner, the state rules, the update and the record
       write-back

Every common setting is read in stage 1 only, and ``CTRL_CFG`` at the take,
so a settings write lands wholly before or wholly after a result. Stage 1
also looks up whether ``TRACK_MS`` is a multiple of ``i.code_ms`` in a
constant 32 x 16 bit table and keeps the period that lock will stage. The
longest stages are the multiply in stage 1 (about 1.5 ns) and the
matcher's ranking in stage 4, a subtract and a five-level tree of 9-bit
comparisons.

Overlay matcher
---------------

The matcher masks the collected bits to the overlay length ``n`` and ORs
them with a copy shifted up by ``n``, so rotation ``d`` of the bits is the
fixed window ``[d + n - 1 : d]`` of one 64-bit vector and needs no shifter
of its own. Each of the 32 windows is compared with the signs, and the
agreements are counted in adder trees. A key of the error count with the
inverted flag below it is formed for every rotation, rotations at or above
``n`` get the largest key, and a tree of comparisons that keeps the lower
rotation on a tie picks the winner. Confirmation uses the same tree with
the agreement count of rotation 0 and every other rotation out of range.
The latency is three cycles.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Content
   * - counters
     - 40 x 64 bits
     - ``pull_count``, ``qual``, ``loss``, ``early``, ``late``,
       ``ovl_count``, ``ovl_agree``
   * - collection
     - 40 x 64 bits
     - ``ovl_signs``, ``ovl_bits``
   * - good words
     - 40 x 64 bits
     - ``good_carr``, ``good_code``
   * - progress
     - 40 x 88 bits
     - ``next_entry``, ``dwell``, ``last_state``, the last overlay decision
       and the six statistics
   * - lock status
     - 40 x 26 bits
     - ``lock``, ``cn0`` and ``pli`` of the last result

The five groups of a channel form one 306-bit row of the record RAM, a
``cg_ram_sp`` on two ``fakeram7_64x256`` macros with rows 0 to 39 in use.
The macro has no write mask, so a result that is not processed writes back
the row it read with only the lock status replaced. After a core reset the
rows are written with zeros, one per cycle, and no result or record read is
served until the last one is done.

The pass and the register block share the RAM port. The clear, the take and
the write-back come first, and a record read takes a free cycle to fetch the
row and answers from the RAM output in the next one. If a take falls
between the two, the read fetches again. A record read therefore answers
one cycle later than a read of ``CTRL_CFG`` or of a common register.

Synthesis
---------

The figures below come from ``make synth-cg_chan_ctrl
CG_FILE_LIST=rtl/loop/ctrl_elab.f``, which synthesizes the unit alone and
times it at the slow corner before placement, on data pins only.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - cells
     - 37,511
   * - macros
     - 2 (``fakeram7_64x256``, the record RAM)
   * - area
     - 7,866.2 um2, macros included
   * - worst setup slack, WC
     - +365.0 ps (``update_ready_i`` to the event outputs)
   * - worst register-to-register slack, WC
     - +381.6 ps (the matcher's ranking, 44 cells)

With the records in flops the unit had 100,264 cells and 13,834 um2. The
unit has not been placed and routed.

Checks
------

The concurrent assertions at the end of the modules check that both streams
hold their payload until ready, that no result is taken during a pass, that
every processed result gives exactly one update and nothing else does,
that the matcher's winner is ready at the decision, that the update's state
and dump period are in range and that a non-zero overlay step only comes
with the entry to lock and overlay wipe. The register block checks one
``ready`` per request and that a lost event always comes with a state
change.

The smoke bench in ``dv/ctrl_tb`` drives hand-worked results and checks
the updates and registers with random backpressure: register reset values
and refused writes (``cn0_ms`` and ``REACQ_DWELL`` included), the
per-channel ``CN0_OFFSET``, pull-in with a lock drop and the wait for the code
epoch, a restart that clears the counters, an overlay search with the
index off by 7 and inverted, ties between rotations and polarities,
confirmation in phase and a failure, bump-jump and loss of lock, the loss
time in ms of 4 ms dumps, a pull-in
time-out through two pattern entries to lost and a recovery, the dump
period staged on entry to lock for ``TRACK_MS`` of 6, 8 and 20 against
code periods of 4 and 10 ms, results that
give no update, and a core reset during a pass with a read in its first
cycle, register reads that meet takes on the shared read port, and the
latency and interval of 16 results sent back to back. It runs
in ``make test`` as ``ctrl_tb/smoke``. The reference model
and the top-level tests of the controller are written separately from the
interface specification.
