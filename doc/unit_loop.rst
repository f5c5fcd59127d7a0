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

The causes below were measured with the loop model and the double-precision
twin on the same samples (``make -f dv/model/Makefile.inc
build/model/loop_model_selftest``). ``loop_model_selftest study 45 35 SEED``
runs 40 channels on eight Galileo satellites with the settings of the
top-level accuracy runs (4 ms track dumps, ``cn0_dumps`` 4, ``LOSS_COUNT``
3, ``cn0_thresh`` 30, ``pli_thresh`` 0.5, ``pli_shift`` 2), drops the
signal from 45 to 35 dB-Hz once every channel is in lock, and follows each
channel for 50 ms beside its twin. The five channels of one satellite see
the same samples, so each seed gives eight independent loops.

.. list-table:: Channels that left lock after the drop to 35 dB-Hz
   :header-rows: 1

   * - Seed
     - Channels lost
     - Flag low in the dumps before the loss
     - Carrier and code moved from lock to loss
   * - 1
     - 15 of 40
     - code lock only (C/N0 of 28 or 29 dB-Hz)
     - at most 0.008 cycle and 0.010 chip
   * - 2
     - 30 of 40
     - code lock, once with the phase lock flag on the last dump
       (C/N0 of 26 to 29 dB-Hz)
     - at most 0.028 cycle and 0.008 chip
   * - 3
     - 10 of 40
     - code lock only
     - at most 0.020 cycle and 0.007 chip

No loop slipped. Every lost channel left lock because one C/N0 value fell
below ``cn0_thresh``, and the held value kept the code lock flag clear for
the three dumps of ``LOSS_COUNT``. A window of ``cn0_dumps`` 4 spans only
16 ms on 4 ms dumps, and its estimate spreads by several dB. The estimator
measures the tracked pilot, which at a whole-signal 35 dB-Hz is about
31.6 dB-Hz on E1 with the BOC(1,1) replica, so a threshold of 30 dB-Hz is
only 1.6 dB below the mean. The phase lock flag held on every channel (mean
PLI 0.67 to 0.90). The twin, which has no lock flags and goes on tracking,
stayed within 0.03 cycle and 0.008 chip of its phase at lock for the whole
50 ms on every channel, so the same loops would have tracked on. The
top-level run ``tb/loops_accuracy_35_tracked`` (20 of 40 lost on seed 1)
uses other random satellites and was not repeated, but its lost channels
left lock in the same way: one channel that left lock was still 0.024
cycle from its twin.

Two single-channel model runs leave lock for another reason. With a 5 Hz
handoff error and 4 ms track dumps (``LOOP_TRACK_MS=4 LOOP_ONLY=0
loop_model_selftest 1``) the usual pull-in set qualifies after 23 ms with
the carrier still 4 Hz off, because its 10 Hz PLL is designed for one code
period and removes a frequency error over about 75 ms. The 5 Hz track loop
then inherits 3.6 Hz. Its phase error grows from 0.08 to 0.12 cycle over
28 ms, the PLI falls to 0.29, and the phase lock flag ends lock 28 ms after
it began. The loop had not slipped, and the twin on the same samples
drifted the same way (0.0004 cycle from the model). The acquisition
pull-in set on seed 3 with -0.125 chip and 62.5 Hz (``LOOP_ACQ_PLAN=1
LOOP_TRACK_MS=4 loop_model_selftest handoff -0.125 62.5 3``) enters lock
with 1.8 Hz left from the FLL's frequency noise. The first lock dump is
still integrated without the overlay wipe, and its overlay bit of 1 puts
the four-quadrant PLL 0.43 cycle off, which kicks the carrier by 0.027
cycle and 0.15 Hz. The phase error then grows to 0.17 cycle, the PLI falls
to 0.22, and the phase lock flag ends lock 24 ms after it began, again with
no slip and with the twin within 0.001 cycle of the model. In both runs the
flag reported a real loss of phase tracking, caused by a frequency error
handed from pull-in to a narrow track loop.

The model's 0.0054 cycle RMS from the twin on 20 ms dumps at 35 dB-Hz comes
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
