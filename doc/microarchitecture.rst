Chlef-GNSS microarchitecture
============================

This document lists the units of the design and the ports between them. The
behaviour seen at the top-level ports and registers is given in the
interface specification, and this document adds only what passes inside the
block. Every record type named here is defined in the package ``cg_pkg``.

Unit ports
----------

Every unit has ``clk`` and an active-low asynchronous ``rst_n`` from the
reset synchronizer of its domain. Bus and record types are passed as type
parameters with the package types as defaults.

Register bus
~~~~~~~~~~~~

The host interface turns each AXI4-Lite access into one request on the
internal register bus (``cg_reg_req_t`` and ``cg_reg_rsp_t``). The request
(``valid``, ``write``, ``addr``, ``wdata``) is held stable until the unit
returns ``ready`` for one cycle, with ``error`` and ``rdata`` valid in that
cycle. A unit asserts ``ready`` exactly once per request. ``addr`` is the
full 20-bit host address. The host interface decodes the block and raises
``valid`` only towards the unit that owns it, and the unit answers
``error`` for an offset that is undefined within its block. A write takes
effect no later than the cycle of its ``ready``.

Front end
~~~~~~~~~

``cg_frontend``: ``clk_adc``, ``rst_adc_n``, ``adc_i[7:0]``, ``adc_q[7:0]``,
``agc_gain_o[5:0]`` in the ADC domain; ``clk_core``, ``rst_core_n``,
``sample_o`` (``cg_sample_t``, a one-cycle valid at most once per ten core
cycles), ``reg_req_i``, ``reg_rsp_o`` (block ``0x00200``), ``gap_evt_o`` and
``overflow_evt_o`` (one-cycle event pulses) in the core domain.

Timebase
~~~~~~~~

``cg_timebase``: ``sample_i`` (``cg_sample_t``), ``strobe_o``
(``cg_strobe_t``, registered), ``reg_req_i``, ``reg_rsp_o`` (block
``0x00100``), ``meas_bank_o`` (oldest full measurement bank),
``meas_full_o`` (the oldest bank is readable), ``meas_sample_o`` (its epoch
sample), ``meas_release_i`` and ``meas_release_ack_o`` (bank release by the
record writer), ``meas_owned_i`` (the writer owns the banks),
``meas_ready_evt_o``, ``epoch_drop_evt_o``, ``pps_o``, ``event_i[1:0]``
(synchronized event marks), ``mark_valid_o`` and ``mark_o`` (``cg_mark_t``
time stamps) and ``mark_evt_o``.

Correlator engine
~~~~~~~~~~~~~~~~~

``cg_corr_engine #(EngineIndex)``: ``strobe_i``; ``reg_req_i``,
``reg_rsp_o`` (channel blocks of the engine); ``update_i``,
``update_valid_i``, ``update_ready_o``; ``dump_o``, ``dump_valid_o``,
``dump_ready_i``; ``refill_req_o``, ``refill_rsp_i`` (to the code memory);
``meas_bank_i``, ``meas_full_i``; ``meas_rd_valid_i``, ``meas_rd_slot_i``,
``meas_rd_data_o`` (latch read port of the record writer, data one cycle
after valid); ``dump_overrun_o``, ``late_update_o`` and
``update_overrun_o`` (event pulses); ``coef_use_o`` (``cg_coef_use_t``, the
channel and coefficient bank of each dump the engine keeps, valid for one
cycle) and ``coef_hold_o`` (per slot, the active coefficient bank while the
slot is active or arming), which the TLP's coefficient block uses to refuse
writes to a busy bank.

Dumps leave on a valid and ready stream whose record is stable while valid
is high. Updates enter on a valid and ready stream.

Record writer
~~~~~~~~~~~~~

``cg_rec_writer``: ``reg_req_i``, ``reg_rsp_o`` (block ``0x00300``);
``m_axi_req_o``, ``m_axi_rsp_i``; ``dump_i`` and ``dump_fire_i`` (the dump
arbiter's output and its handshake); the bank and latch ports that match
the timebase and the engines; ``mark_valid_i``, ``mark_i``; and the event
pulses of ``IRQ_STATUS`` bits 9 to 14. The unit document of the record
writer describes its pipeline.

Replica generator
~~~~~~~~~~~~~~~~~

``cg_replica``, inside each engine: ``req_i`` (``cg_rep_req_t``),
``rsp_o`` (``cg_rep_rsp_t``), ``refill_req_o`` (``cg_refill_req_t``),
``refill_rsp_i`` (``cg_refill_rsp_t``).

The engine sends one request per slot and sample, with the prompt position
after the phase steps of the sample, the active settings and the overlay
wipe. ``hold`` marks a slot that does not correlate on this sample (idle or
arming), and its response is ignored. ``load`` marks the arming sample of a
handoff, whose position fields carry the new code phase and whose settings
are the set that will be active, and the replica refills the whole window of
the slot. The response follows the request by exactly ``RepLatency`` cycles
and carries the nine tap values in ``cg_tap_e`` order.

The replica watches the prompt word and overlay index of each slot from one
sample to the next. A move forward by one shifts the window forward and
fetches the new next word or bit. A move back by one, after a code phase
step, shifts it back and fetches the new previous one.

Code memory
~~~~~~~~~~~

``cg_code_mem``: ``refill_req_i``, ``refill_rsp_o`` (``ready`` for the
request, then ``valid`` with slot, tag and data, in request order);
``acq_req_i``, ``acq_rsp_o`` (acquisition read port); ``reg_req_i``,
``reg_rsp_o`` (code-memory aperture of the engine).

Dump arbiter
~~~~~~~~~~~~

``cg_dump_arb``: four input streams of ``cg_dump_t`` with valid and ready,
one output stream. It grants round-robin and keeps the order of each input.

Channel controller
~~~~~~~~~~~~~~~~~~

``cg_chan_ctrl``: ``lock_i``, ``lock_valid_i``, ``lock_ready_o``
(``cg_lock_result_t`` from the lock estimators); ``update_o``,
``update_valid_o``, ``update_ready_i`` (``cg_update_t``, routed to engine
``channel / 10``); ``reg_req_i``, ``reg_rsp_o`` (blocks ``0x00400`` and
``0x40000``); ``lock_cfg_o`` (``cg_lock_cfg_t`` to the lock estimators);
``state_change_evt_o`` and ``lost_evt_o`` (event pulses). The unit
document of the channel controller gives its pass and storage.

Host interface
~~~~~~~~~~~~~~

``cg_host_if``: ``s_axil_req_i``, ``s_axil_rsp_o``; ``tb_req_o``,
``tb_rsp_i``; ``fe_req_o``, ``fe_rsp_i``; ``eng_req_o[4]``,
``eng_rsp_i[4]``; ``cm_req_o[4]``, ``cm_rsp_i[4]``; ``irq_evt_i[6:0]``
(event pulses in ``IRQ_STATUS`` bit order); ``irq_o``. The global registers
live in the host interface.
