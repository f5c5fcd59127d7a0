Host interface
==============

``cg_host_if`` is the AXI4-Lite slave of Chlef-GNSS. It turns every host
access into one request on the internal register bus, sends that request to
the unit that owns the address, and returns the unit's answer as the AXI
response. The global registers and the interrupt live inside it, in
``cg_host_global``. The register map itself, with every field and reset
value, is given in the interface specification, section "Register map", and
the C view of it is ``sw/cg_regs.h``.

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
     - 1 each
     - core clock and synchronized core reset
   * - ``s_axil_req_i``, ``s_axil_rsp_o``
     - in, out
     - ``axil_req_t``, ``axil_rsp_t``
     - AXI4-Lite slave
   * - ``tb_req_o``, ``tb_rsp_i``
     - out, in
     - ``reg_req_t``, ``reg_rsp_t``
     - timebase block
   * - ``fe_req_o``, ``fe_rsp_i``
     - out, in
     - ``reg_req_t``, ``reg_rsp_t``
     - front-end block
   * - ``eng_req_o[e]``, ``eng_rsp_i[e]``
     - out, in
     - ``reg_req_t``, ``reg_rsp_t``
     - channel blocks of engine ``e``
   * - ``cm_req_o[e]``, ``cm_rsp_i[e]``
     - out, in
     - ``reg_req_t``, ``reg_rsp_t``
     - code memory of engine ``e``
   * - ``irq_evt_i``
     - in
     - 7
     - one-cycle event pulses in ``IRQ_STATUS`` bit order
   * - ``irq_o``
     - out
     - 1
     - registered interrupt

Access flow
-----------

Each AXI channel (AW, W and AR) has its own holding register. A channel's
ready is high while its holding register is empty, so AW and W can arrive in
either order and in different cycles, and the address and data of the next
access can be taken while the current one is still running. Every ready is a
flop output and never depends on a valid in the same cycle.

An access starts when the slave is idle and a complete write (AW and W) or a
read is held. When both are held, the slave alternates: it starts the kind
that did not start last, beginning with the write after reset. Neither kind
can therefore hold off the other for more than one access. Software must not
rely on this order, because the specification leaves it free.

At the start the address is decoded and the request is raised towards
exactly one unit. The request stays stable until the unit's ``ready`` cycle
and drops on the next cycle. The unit's ``error`` and ``rdata`` are taken in
the ``ready`` cycle, and the B or R response is raised on the cycle after
it. The response is held until the master takes it, and only then can the
next access start.

.. list-table:: Cycles from the last AW, W or AR handshake to ``bvalid`` or ``rvalid``
   :header-rows: 1

   * - Case
     - Cycles
   * - refused by the host interface
     - 1
   * - global register
     - 3
   * - other unit answering ``k`` cycles after ``valid``
     - ``2 + k``

Address decode
--------------

The host interface compares the upper address bits only. Offsets within a
block are decoded by the unit that owns the block, and that unit answers
``error`` for an offset it does not define.

.. list-table::
   :header-rows: 1

   * - Address range
     - Target
   * - ``0x00000`` to ``0x000FF``
     - global registers (``cg_host_global``)
   * - ``0x00100`` to ``0x001FF``
     - ``tb_req_o``
   * - ``0x00200`` to ``0x002FF``
     - ``fe_req_o``
   * - ``0x10000 + 0x1000 * e`` to ``0x109FF + 0x1000 * e``
     - ``eng_req_o[e]``, slots 0 to 9
   * - ``0x80000 + 0x10000 * e`` to ``0x89FFF + 0x10000 * e``
     - ``cm_req_o[e]``, slots 0 to 9

The host interface answers SLVERR by itself, without a request to any unit,
in the cases below. A refused write changes nothing, and a refused read
returns 0.

* The address lies outside every range in the table. This includes slots 10
  to 15 of an engine's channel or code-memory range.
* The address is not word aligned (``addr[1:0]`` is not 0).
* A write has a ``wstrb`` other than ``4'b1111``.

A read that a unit answers with ``error`` also returns 0, whatever the unit
drives on ``rdata``. ``awprot`` and ``arprot`` are ignored.

Global registers and interrupt
------------------------------

``ID``, ``VERSION`` and ``CONFIG`` are constants. A write to them is
answered OKAY and ignored. Offsets of the global block that hold no register
answer SLVERR.

``IRQ_STATUS`` collects the event pulses on ``irq_evt_i``. A write clears
the bits that are 1 in ``wdata`` at the end of the cycle in which the global
block takes the request, one cycle before its ``ready``, so the cleared
bits already read 0 in the ``ready`` cycle. An event in the cycle in which
the write is taken sets its bit again, so no event is lost to a clear.
``IRQ_ENABLE`` is a plain read-write mask.

``irq_o`` is a flop loaded with ``|(IRQ_STATUS & IRQ_ENABLE)``, so it
follows a change of either register one cycle later. The top level drives
``irq_evt_i`` as follows.

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
   * - 0
     - ``gap_evt_o`` of the front end
   * - 1
     - ``overflow_evt_o`` of the front end
   * - 2
     - OR of ``dump_overrun_o`` of the four engines
   * - 3
     - OR of ``late_update_o`` of the four engines
   * - 4
     - OR of ``update_overrun_o`` of the four engines
   * - 5
     - ``meas_ready_evt_o`` of the timebase
   * - 6
     - ``epoch_drop_evt_o`` of the timebase

Reset
-----

While ``rst_n`` is low, ``awready``, ``wready``, ``arready``, ``bvalid`` and
``rvalid`` are low, the holding registers are empty and ``IRQ_STATUS``,
``IRQ_ENABLE`` and ``irq_o`` are 0. The readies rise on the second cycle
after ``rst_n`` rises. An access presented on the first cycle waits for them
and then completes normally.

Dump arbiter
------------

``cg_dump_arb`` merges the dump streams of the four engines into one. It
grants the first waiting engine after the one granted last, so a waiting
engine is served before any other engine is served twice, and it takes each
engine's dumps in the order the engine offers them. The chosen record is
loaded into an output register, which is refilled on the cycle it drains, so
the arbiter passes one record per cycle. The ready to an engine depends on
``out_ready_i`` through a few gates only, and the record itself crosses one
multiplexer before the register.

Assertions
----------

The modules carry concurrent assertions that check the rules below in every
simulation with ``--assert``.

* The AXI4-Lite master holds each valid and payload until ready, and the
  slave holds each response until ready.
* Nothing is accepted or answered in reset, and B and R are never valid
  together.
* At most one register request is outstanding, it is stable until
  ``ready``, it drops after ``ready``, and no unit answers without a request.
* No interrupt event is lost to a clear, and ``irq_o`` equals the previous
  cycle's ``|(IRQ_STATUS & IRQ_ENABLE)``.
* The dump arbiter grants one waiting input at a time, serves a waiting
  input within one round, and holds its output until ready.
