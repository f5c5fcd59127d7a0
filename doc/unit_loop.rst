Loop chain and lock estimators
==============================

The tracking loops of the 40 channels run as one chain of units in
``cg_top``. Each dump leaves the dump arbiter, passes the tracking-loop
processor (TLP), the lock estimators and the channel controller, and comes
back to its engine as one loop update. Every link is a valid and ready
stream, no unit drops a record, and every unit passes its results on in the
order of the dumps. This document describes the chain as it is wired in
``cg_top`` and the lock estimator unit ``cg_lock_est``. The TLP and the
controller have unit documents of their own, and the arithmetic of every
unit is given in the interface specification.

Loop chain
----------

.. list-table:: Streams of the chain
   :header-rows: 1

   * - Stream in ``cg_top``
     - Type
     - From
     - To
   * - ``dump_out``
     - ``cg_dump_t``
     - ``u_dump_arb``
     - ``u_dump_fifo``
   * - ``dump_queue``
     - ``cg_dump_t``
     - ``u_dump_fifo``
     - ``u_tlp``
   * - ``tlp_result``
     - ``cg_tlp_result_t``
     - ``u_tlp``
     - ``u_lock_est``
   * - ``lock_result``
     - ``cg_lock_result_t``
     - ``u_lock_est``
     - ``u_chan_ctrl``
   * - ``loop_update``
     - ``cg_update_t``
     - ``u_chan_ctrl``
     - the engine of the update's channel

Each stream has the signals ``<name>``, ``<name>_valid`` and
``<name>_ready``, and the testbench watches every stream except
``dump_queue`` by hierarchical reference. The record writer copies each
dump at the ``dump_out`` handshake.

``u_dump_fifo`` (``cg_dump_fifo``) is a queue of four dumps in flops (4 x
808 bits). The TLP takes a dump only at the start of its 64-cycle frame, and
each engine holds only one dump per slot, so without the queue a slot that
dumps on two consecutive samples would lose the second dump. Its ready and
valid outputs come from its count register. The update record is presented to every engine, and only the
engine whose channels include ``channel`` sees ``update_valid_i`` high.
The engine is chosen by comparing the channel with the first channel of
each engine, so no division is needed, and ``loop_update_ready`` is that
engine's ``update_ready_o``.

The chain also carries these side connections:

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
   * - coefficient register block ``0x30000``
     - ``u_host_if`` (``coef_req``, ``coef_rsp``)
     - ``u_tlp``
   * - common and per-channel register blocks ``0x00400`` and ``0x40000``
     - ``u_host_if`` (``loop_req``, ``loop_rsp``)
     - ``u_chan_ctrl``
   * - lock estimator settings (``cg_lock_cfg_t``)
     - ``u_chan_ctrl`` (``lock_cfg_o``)
     - ``u_lock_est``
   * - ``IRQ_STATUS`` bit ``STATE_CHANGE``
     - ``u_chan_ctrl`` (``state_change_evt_o``)
     - ``u_host_if``
   * - ``IRQ_STATUS`` bit ``CHANNEL_LOST``
     - ``u_chan_ctrl`` (``lost_evt_o``)
     - ``u_host_if``

Lock estimator ports
--------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1 each
     - core clock and active-low asynchronous reset
   * - ``result_i``, ``result_valid_i``, ``result_ready_o``
     - in, in, out
     - ``result_t`` (``cg_tlp_result_t``)
     - TLP results, one per dump
   * - ``lock_o``, ``lock_valid_o``, ``lock_ready_i``
     - out, out, in
     - ``lock_t`` (``cg_lock_result_t``)
     - lock results in the order of the TLP results, held stable until
       taken
   * - ``cfg_i``
     - in
     - ``cg_lock_cfg_t``
     - settings from the channel controller's common registers

``result_ready_o`` and ``lock_valid_o`` depend on flops only, so neither
handshake has a combinational path through the unit.

Pipeline
--------

The unit is one fixed pipeline of 37 stages that never stalls. A taken
result enters stage 1 in the next cycle, and its lock result is presented
in the 38th cycle after it was taken. Every stage does the same work for
every dump, and the block and C/N0 stages run on every dump and are used
only when a block or a window ends.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - squares ``y_i^2`` and ``y_q^2``, reads the channel's block and window
   * - 2
     - clears the window, adds the denormalized prompt to the rail sums,
       adds the dump period to the window time, forms ``a`` and ``b`` of
       the PLI (``a = -b`` for a negative in-phase rail under overlay wipe)
   * - 3
     - scales the prompt power by ``2^2e`` and adds its low 30 bits to
       ``block_wbp``, takes ``|a|`` and normalizes ``b``
   * - 4
     - adds the high bits of ``block_wbp``, finds the end of the block and
       of the window, writes the channel's block and window back
   * - 5
     - rail sum magnitudes, ``block_count * block_wbp`` as two products
   * - 6 to 8
     - each 33-bit square as three products (16 by 16, 16 by 17 and 17 by
       17 bits) folded into 67 bits
   * - 9 and 10
     - the block's ``NBP`` in two halves of 34 and 33 bits
   * - 11 and 12
     - the block's ``NBP - WBP`` and ``count * WBP - NBP`` in two halves
   * - 13 and 14
     - reads ``acc_n`` and ``acc_d``, adds the block in two halves and
       writes them back at the end of a block
   * - 15
     - ``acc_n <= 0``, ``acc_d == 0`` and no-value flags, leading-zero
       normalization of ``acc_n`` and ``acc_d`` to 32-bit mantissas
   * - 16 to 32
     - two restoring dividers, one quotient bit per stage, for the ratio and
       for the PLI
   * - 33
     - exponent, logarithm and offset tables, instantaneous PLI, reads the
       channel's ``pli``, PLI weight ``min(dump_ms, 2^pli_shift)``
   * - 34
     - sums the logarithm and ``32 * cn0_offset``, multiplies the PLI step
       by its weight (17 by 6 bits)
   * - 35
     - shifts the step, filters and writes ``pli``, phase lock
   * - 36
     - rounds and clamps C/N0, reads the channel's ``cn0``
   * - 37
     - writes ``cn0``, code lock, finishes the buffer entry

No adder in the pipeline is wider than 38 bits, and the widest multiplier
is 17 by 17 bits.

The dividers load a stage only behind a valid dump, as those of the TLP do.
Both dividers take the quotient to 17 bits (``floor(n * 2^16 / d)`` for
``n`` below ``2 d``). The PLI uses the top 16 bits, which equal
``floor(|a| * 2^15 / b)``, so both dividers have the same latency and one
module serves both. The logarithm and offset tables are the constant
package ``cg_lock_log_pkg``, written by ``rtl/loop/gen_cg_lock_log_pkg.py``.
Run the script from ``rtl/loop`` to rebuild it.

Flow control
------------

A taken TLP result is stored whole in one of eight buffer entries together
with the settings of that cycle, of which only the ``cn0_offset`` of the
result's own channel is kept. Only the channel, the prompt, the
exponent, ``restart``, ``dump_ms``, ``overlay_wipe`` and whether
``info.ms_in_code`` is 0 enter the pipeline. The last stage
writes the lock fields into the entry, and the oldest finished entry is
presented on ``lock_o``. The unit takes a result only when an entry is free
and at least eight cycles have passed since the last one was taken.

The channel state is read and written within stages 1 to 4, 13 and 14, 33
to 35, and 36 and 37. Because results are taken at least eight cycles
apart, two dumps of one channel never meet inside one of these windows, and
no forwarding is needed. The unit therefore takes one result every eight
cycles against the 64-cycle budget, and its latency of 38 cycles is inside
the 128-cycle budget. When the controller holds ``lock_ready_i`` low, up to
eight results wait in the buffer and the unit then stops taking results.

The controller's smoke bench measures both figures in its
``estimator_timing`` case, which offers 16 results back to back with no
backpressure (``make -f dv/ctrl_tb/build.mk ctrl_tb_run``).

.. list-table:: Measured timing
   :header-rows: 1

   * - Figure
     - Measured
     - Budget
   * - worst interval between takes
     - 8 cycles
     - 64 cycles
   * - worst latency from take to lock result
     - 38 cycles
     - 128 cycles

Channel state
-------------

The rail sums and the block and window fields of a channel share one row of
the block RAM, and ``acc_n`` and ``acc_d`` share one row of the totals RAM.
Both are ``cg_ram_sp`` instances on one ``fakeram7_64x256`` macro each, with
rows 0 to 39 in use. The block row is read in the cycle the result is taken
and written in stage 4. The totals row is read in stage 12, so that it is
on the RAM output in stage 13, and written in stage 14 at the end of a block
or when the window is cleared. Takes are at least eight cycles apart, so a
read and a write never meet on one port.

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Storage
   * - rail sums ``sum_i`` and ``sum_q``, ``block_wbp``, ``block_count``,
       ``elapsed`` and ``window_ms``
     - 40 x 149 bits
     - block RAM
   * - ``acc_n`` and ``acc_d``
     - 40 x 135 bits
     - totals RAM
   * - filtered PLI
     - 40 x 16 bits
     - flops
   * - held C/N0
     - 40 x 8 bits
     - flops
   * - buffer: TLP results
     - 8 x 445 bits
     - flops
   * - buffer: settings and lock fields
     - 8 x 44 bits and 8 x 27 bits
     - flops

A core reset clears the flops at once. The RAM rows are written with zeros
one per cycle in the 40 cycles after the reset, and ``result_ready_o`` stays
low until the last row is cleared.

Lock behaviour at low C/N0
--------------------------

Both lock indicators are averaged over a set time, so one setting serves
the 1 ms dumps of pull-in and the 4 to 20 ms dumps of lock. The C/N0 is
reported on the whole-signal scale through the channel's ``CN0_OFFSET``, so
``cn0_thresh`` 30 sits 5 dB below the 35 dB-Hz that the loops must hold,
whatever the signal and replica. A 20 ms window spreads its estimate by
about 2.7 dB at 35 dB-Hz, so one value in a hundred falls below 30. A held
value keeps the code lock flag clear for one window, and ``LOSS_MS`` 40 is
two windows of 4 ms dumps, so a loss needs two low values in a row. The PLI
follows 16 ms and is four-quadrant while the overlay is wiped, so a loop
half a cycle off reads about -1 and ends lock within ``LOSS_MS``.

You can repeat the runs below with the loop model and its double-precision
twin (``make -f dv/model/Makefile.inc build/model/loop_model_selftest``).
``loop_model_selftest study 45 35 SEED`` runs 40 channels on eight Galileo
satellites with the settings of the top-level accuracy runs (4 ms track
dumps and the lock settings of the specification's table), drops the signal
from 45 to 35 dB-Hz once every channel is in lock, and follows each channel
for 50 ms beside its twin. The five channels of one satellite see the same
samples, so each seed gives eight independent loops.

.. list-table:: Channels in lock at 35 dB-Hz, ``study 45 35 SEED``
   :header-rows: 1

   * - Seeds
     - Channels lost
     - Lock dumps with the phase lock flag clear
     - Lowest mean C/N0 of a channel
   * - 1 to 3
     - 0 of 40 on each seed
     - 35 of 1,440
     - 30.0 dB-Hz
   * - 4 to 9
     - 0 of 40 on each seed
     - 35 of 2,880
     - 31.0 dB-Hz

No lock dump had the code lock flag clear. The top-level run
``tb/loops_accuracy_35_tracked`` (seed 1, other random satellites) held lock
on all 40 channels with the same settings, and its worst channel stayed
0.00118 chip and 0.00310 cycle RMS from the twin. With the dump-counted
indicators of the earlier design (windows of 4 dumps, 16 ms, on the
pilot's own scale, and a loss after 3 dumps) the same seeds 1 to 3 lost 15,
30 and 10 channels, every one through a single C/N0 value below the
threshold and with no slip of the loop or its twin.

``loop_model_selftest loss SIGNAL EVENT SEED`` tracks eight channels at
35 dB-Hz for 60 ms, then removes the signal (``removed``) or moves its
carrier phase by half a cycle (``slip``), and reports the dump that ends
lock on each channel.

.. list-table:: Loss of lock at 35 dB-Hz, seed 1, bound 100 ms
   :header-rows: 1

   * - Signal and track dumps
     - Event
     - Latest loss after the event
     - Flags at the loss
   * - Galileo E1, 4 ms
     - signal removed
     - 52 ms
     - both clear, C/N0 0 to 24 dB-Hz
   * - Galileo E1, 4 ms
     - half-cycle jump
     - 40 ms
     - phase lock clear, PLI about -0.9, C/N0 31 to 38 dB-Hz
   * - L1C, 10 ms
     - signal removed
     - 40 ms
     - both clear
   * - L1C, 10 ms
     - half-cycle jump
     - 40 ms
     - phase lock clear, PLI about -0.96

The half-cycle jump leaves the C/N0 high, so only the four-quadrant PLI
sees it.

A narrow track loop that pull-in hands a few Hz of frequency error shows a
phase excursion of 0.1 to 0.2 cycle for 40 to 100 ms, and the 16 ms PLI
clears the phase lock flag for that time although the loop does not slip.
``loop_model_selftest`` (5 Hz handoff error, 20 ms track dumps) left lock
in both 45 dB-Hz cases with ``LOSS_MS`` 40 and held with 100. A
``LOSS_MS`` of 100, however, let the half-cycle jump go undetected for up
to 308 ms, and 150 missed it on all eight channels for 800 ms. The
specification's settings therefore keep ``LOSS_MS`` 40 for the accuracy
runs, which hand off without a frequency error, and ``loop_model_selftest``
runs its single channels with ``LOSS_MS`` 100. The excursion comes from the
frequency error that pull-in leaves, and the indicators report it
correctly.

The split below was measured with the earlier, dump-counted lock settings,
which only change when a run enters lock. The model's 0.0054 cycle RMS from
the twin on 20 ms dumps at 35 dB-Hz comes
from the 3-bit carrier wipeoff. ``SPLIT_WIPE=1 SPLIT_CASE=4
loop_model_selftest split`` runs, beside the model, twins with the exact
wipeoff and with tables of 16, 32 and 64 phases whose amplitudes are
``round(3 cos)`` and ``round(3 sin)``, as in the slot table.

.. list-table:: Carrier RMS over 50 ms of lock, Galileo at 35 dB-Hz, seed 1
   :header-rows: 1

   * - Difference
     - 20 ms dumps
     - 4 ms dumps
   * - model from the exact twin
     - 0.00542 cycle
     - 0.00136 cycle
   * - model from the twin with the 16-phase table
     - 0.00006 cycle
     - 0.00003 cycle
   * - 16-phase table twin from the exact twin
     - 0.00546 cycle
     - 0.00135 cycle
   * - 32-phase table twin from the exact twin
     - 0.00026 cycle
     - 0.00054 cycle
   * - 64-phase table twin from the exact twin
     - 0.00031 cycle
     - 0.00025 cycle

The 16-phase table accounts for the whole difference, and a 32-phase
address with the same 3-bit amplitudes removes 95 % of it on 20 ms dumps.

Choices where the specification is open
---------------------------------------

* A result taken in the same cycle as a settings write uses the settings
  as they stood before the write, because ``cfg_i`` is sampled with the
  result.
* The TLP exponent is not checked in hardware. An exponent above 10 would
  overflow the 26-bit denormalized prompt, and an assertion reports it.

Assertions
----------

The unit checks in simulation that both streams hold their records until
taken, that every taken result has an exponent of at most 10 and a channel
below 40, that the buffer never overflows and every entry is finished once,
that a block's ``count * WBP - NBP`` is never negative, that both dividers see normalized mantissas
in range, and that the ratio's quotient is at least 2^15.
