Record writer
=============

``cg_rec_writer`` turns measurement epochs, event marks, copied dumps and
the results of the acquisition engine into records and writes them to the two memory rings through the AXI4
write master. It takes one record at a time. A record is first offered to
its ring, which either reserves its units or drops it, and its beats are
then assembled one per cycle while the burst engine splits the reserved
units into bursts and sends them. Several bursts, and several records, can
be in flight, and a ring's write pointer moves when the last response of
each record has returned. The behaviour at the ports and registers is given
in the interface specification under "Record rings", "PPS output" and
"Event marks". This document describes how the unit is built.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - register block ``0x00300``
   * - ``m_axi_req_o``, ``m_axi_rsp_i``
     - out, in
     - ``axi_req_t``, ``axi_rsp_t``
     - AXI4 write master (AW, W, B)
   * - ``dump_i``, ``dump_fire_i``
     - in
     - ``dump_t``, 1
     - the dump arbiter's output and its handshake (valid and ready)
   * - ``meas_full_i``, ``meas_sample_i``
     - in
     - 1, 64
     - the oldest bank is readable, and its epoch sample
   * - ``meas_release_o``, ``meas_release_ack_i``
     - out, in
     - 1, 1
     - request to free the oldest bank, held until the timebase takes it
   * - ``meas_owned_o``
     - out
     - 1
     - the writer owns the banks, so the timebase refuses ``MEAS_RELEASE``
   * - ``meas_rd_valid_o``, ``meas_rd_slot_o``, ``meas_rd_data_i``
     - out, out, in
     - 4, 4, 4 x ``cg_meas_t``
     - latch read port of each engine, data one cycle after valid
   * - ``mark_valid_i``, ``mark_i``
     - in
     - 2, 2 x ``cg_mark_t``
     - time-stamped event marks from the timebase
   * - ``acq_valid_i``, ``acq_i``, ``acq_taken_o``
     - in, in, out
     - 1, ``acq_record_t``, 1
     - the acquisition record that ``cg_acq`` offers, and a one-cycle
       pulse when the writer has taken it (reserved or dropped)
   * - ``written_evt_o``, ``threshold_evt_o``, ``error_evt_o``,
       ``drop_evt_o``
     - out
     - 2, 2, 1, 1
     - one-cycle pulses for ``IRQ_STATUS`` bits 9 to 14

The copy of a dump is taken when ``dump_fire_i`` is high, which is the
handshake at the arbiter's output, so it stays correct whichever unit drains
the dump stream.

Modules
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``cg_rec_writer``
     - dump copy, instances below
   * - ``cg_rec_dump_buf``
     - dump buffer of 40 records in a RAM, with a head register
   * - ``cg_rec_regs``
     - ring registers, reservation pointer, write pointer, free space, fill,
       drop counters and interrupt events
   * - ``cg_rec_build``
     - choice of the next record, the reserve or drop decision, sequence
       numbers, latch reads, waiting marks and beat assembly
   * - ``cg_rec_axi``
     - burst split, AW, W and B channels, record completion and errors
   * - ``cg_rec_fifo``
     - small flop FIFO used for beats and bursts
   * - ``cg_timebase_marks``
     - PPS schedule and pulse, event-mark time stamps, their registers
       inside the timebase block

Pipeline
--------

When no record is being assembled, ``cg_rec_build`` picks a source. Ring 1
has the dump buffer and ring 0 has the two waiting marks, the acquisition
record and the measurement bank. The rings alternate when both have a
record waiting. In ring 0 marks go first, then the acquisition record, then
the epoch. In the same cycle it compares the record's
length with the ring's registered free space. A record that fits is
reserved (``cg_rec_regs`` advances the reservation pointer) and handed to
``cg_rec_axi`` with its first unit, and a record that does not fit is
dropped at once. Either way the ring's sequence number advances.

The free space is computed from the reservation pointer, ``READ`` and
``SIZE`` in three registered stages. Every reserved record is at least
eight beats long and the next offer waits for its last beat, so an offer
never sees a reservation that is still in these stages. A ``READ`` write
reaches the free space three cycles after the register write.

Beats are assembled into a two-entry FIFO. A measurement record reads each
channel's latch through the engine's read port (one cycle to request, one
to capture) and then pushes its three beats, so it takes about 200 cycles.
The bank is freed when the last latch has been captured. A dump record is
taken from the head of the dump buffer and an event record from the mark that
was copied at the offer.

The acquisition record is also copied at the offer, into 359 flops, and
``acq_taken_o`` is raised in the same cycle. The engine clears
``ACQ_STATUS.busy`` on that pulse and may start its next search at once,
so its own result registers can change while the record's eight beats are
still being assembled. A dropped acquisition record is counted in
``RING0_DROPS`` and raises ``RECORD_DROP`` like any other record. The
engine holds its record until the writer takes it and refuses a start
meanwhile, so no acquisition record is lost before the ring.

``cg_rec_axi`` splits the record into one-unit and two-unit bursts with the
rule of the specification. A burst's start address is the ring base plus
the unit index, added once per record and then stepped, and it returns to
the base when the unit index wraps. Each burst is pushed into three queues
at once: the AW queue, the W length queue and the B queue.

Outstanding writes
------------------

The B queue holds a burst from its split until its response, and its depth
of eight bounds the outstanding bursts. The W channel presents the beats of
a burst once the burst is in the W length queue, without waiting for its AW
handshake, so a slave that holds ``awready`` until it sees ``wvalid`` does
not deadlock. AW can run up to eight bursts ahead. All bursts
use ID 0, so responses return in order. A response pops the B queue. An
error marks the record failed and stops its ring through ``cg_rec_regs``.
When the last burst of a record is answered, the record completes and moves
``WRITE`` if none of its responses failed and the ring has no error.
``bready`` comes from a flop that is set one cycle after reset.

Dump buffer
-----------

``cg_rec_dump_buf`` keeps the dump copies in one ``cg_ram_sp`` of 40 words
of 715 bits, which the wrapper places on three ``fakeram7_64x256`` macros
side by side (rows 0 to 39 in use). A whole record is one RAM word. The
write takes the port in the cycle the dump passes the arbiter's output, so
the copy needs no staging register and the dump stream is never held. The
head record is read into a 715-bit head register in a cycle without a
write, and ``cg_rec_build`` assembles the beats from that register while
the RAM takes further writes. A record keeps its RAM word until the build
pops it, after its last beat has entered the beat FIFO or after ring 1 has
dropped it, so the buffer holds exactly 40 records and a dump that meets 40
is lost and counted in ``SOURCE_DROPS``.

The single port is shared as follows. A write never waits. The one read per
record waits only while dumps pass on consecutive cycles, and that happens
at most five times in a row, because the dump queue in front of the TLP has
four entries and the TLP takes one dump every 64 cycles. After a pop the
next head is read in the following cycle and is valid one cycle later, so
with a memory that takes a beat every cycle a dump record leaves every 19
cycles (16 beats and three cycles of pop, read and offer). The 40 records
of one sample therefore drain in about 760 cycles, while the arbiter takes
39 frames of 64 cycles (2,496 cycles) to pass them. These
figures come from the cycle schedule of the RTL and have not been measured
by a test.

Three ``fakeram7_64x256`` macros hold 49,152 bits for the 28,600 that are
used. One ``fakeram7_256x256`` would take 2,793 um2 against 4,668 um2 for
the three, but a 715-bit record would then need three write cycles, a
staging register and a hold on the dump stream while it is written, and the
stream would no longer be independent of the record path.

FIFO sizes
----------

.. list-table::
   :header-rows: 1

   * - FIFO
     - Entries
     - Width
     - Bits
   * - beats
     - 2
     - 64
     - 128
   * - AW bursts
     - 2
     - 35
     - 70
   * - W burst lengths
     - 8
     - 1
     - 8
   * - B bursts
     - 8
     - 7
     - 56

Every FIFO is below 4,096 bits, so all are flops.

Latch read port
---------------

Each engine's latch banks have one read multiplexer, shared by the host's
``MEAS_*`` reads and the writer. The writer goes first: while
``meas_rd_valid_i`` is high the engine's register block holds back a
``MEAS_*`` access for that cycle, and the engine registers the latch into
``meas_rd_data_o``. Both read the bank that the timebase names as oldest,
which the writer owns until it frees it.

Timebase additions
------------------

``cg_timebase_marks`` compares the sample counter with ``PPS_NEXT`` in the
cycle a sample arrives, as the epoch compare does, so the start of a pulse
is known in the cycle its strobe leaves the timebase. A phase counter then
delays the rising edge and a 32-bit counter holds the width. For the event
marks it counts core cycles since the last strobe and keeps that count and
the strobe index for two cycles, which is the synchronizer's delay, so a
rising edge at the synchronizer output is stamped with the time two cycles
earlier. The timebase takes the writer's bank release only in a cycle
without a strobe, like a host access, so a release never meets an epoch.

Assertions
----------

The modules end with concurrent assertions on: AW and W held with a stable
payload until ready, W never ahead of its AW, ``wlast`` on exactly the last
beat (checked against an independent queue of ``awlen``), no two-unit burst
on the last unit of a 4 KB page or of the ring, at most eight outstanding
bursts, no response without an outstanding burst, pointers below ``SIZE``,
a reservation only on an enabled ring and within the free space, no ring
layout change while a record is in flight, ``WRITE`` equal to the
reservation pointer on an idle, error-free ring, latch reads only from an
owned, readable bank, a bank release only of a readable bank and never by
the host while the writer owns the banks, FIFOs never pushed full or popped
empty, and quiet AXI outputs in reset. The dump buffer checks that it is
never written full, that its count equals the records pushed less those
popped, and, against a reference copy kept in simulation only, that every
record is read back unchanged and leaves in arrival order.

Synthesis
---------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Measured by
   * - Cells of ``cg_rec_writer``
     - 28,154 (3,878.9 um2)
     - ``make synth-cg_rec_writer``
   * - Worst setup slack at 409.2 MHz, WC corner, before placement
     - +169.8 ps (``acq_valid_i`` to ``acq_taken_o``), +1,119.0 ps
       (register to register)
     - ``make synth-cg_rec_writer``

The worst path runs from ``acq_valid_i`` through the offer and the free
space test to ``acq_taken_o`` and keeps only what the port budgets leave.
In ``cg_top`` both ends are flops of ``cg_acq``. These figures were
measured with the four-entry dump FIFO, before the dump buffer and its three
macros replaced it, and have not been measured again. The worst register paths
end in the burst address of ``cg_rec_axi`` and in the write pointer, whose
addition and wrap at the ring end take one cycle.

Protocol models
---------------

Two Murphi models check the ownership rules of the record path, and
``make model`` runs them with Rumur outside CI. ``dv/murphi/rec_ring.m``
has a ring of four units, records of one or two units and two records in
flight. Units land in memory in any order, responses return in order and
any response can fail, and the writer checks the free space against a
``READ`` that may lag the host. It also covers disabling and re-enabling a
ring and a core reset with bursts in flight. It checks that the writer
never lands data in a unit the host owns, that every record the host reads
at ``READ`` is whole and from one write, that records arrive in order, and
that the reservations never pass ``READ``. ``dv/murphi/rec_banks.m`` has the
two measurement banks, epochs, the record enable, the writer and the host.
It checks that the bank the writer reads never changes under it, that banks
are taken in epoch order and that the writer only frees the bank it read.

Both pass (125,031 and 758 states). The ring model left two decisions to
the specification: the free space counts reserved records, not only written
ones, and after an error the units from ``WRITE`` on are reused while
sequence numbers are not. Two planted faults, a free-space check against
``WRITE`` and a commit that ignores a failed response, each give a
counterexample. The models leave out burst splitting, sequence-number wrap
(at most six records per reset), the event and dump sources, and a burst
that outlives a core reset, which the interconnect reset rules out.

Verification status
-------------------

``make lint`` and ``make elab`` pass with the dump buffer in ``cg_top``,
and the elaboration check also passes with ``cg_rec_writer`` as its top
(three ``fakeram7_64x256`` cells). With the top-level tests of the
verification side merged, ``tb/integrity_dump_burst`` passes: 40 channels
dump on one sample eight times and no record is lost, a ring of 41 units
drops exactly 20 records of every burst into ``RING1_DROPS``, and with
``wready`` held from an empty buffer over two bursts the buffer keeps 40
records and loses exactly 40 into ``SOURCE_DROPS``, as the model does. The
``tb/records_*`` tests of ``make test`` passed in the last full
``.ci/run``.

The unit bench ``rec_tb`` drives ``cg_rec_dump_buf`` alone and compares it
with a queue of its own. It fills the buffer with 45 records on
consecutive cycles and finds 40 kept and 5 lost, and over 240,000 cycles of
random rates every record leaves unchanged and in order, with ``full``
high exactly while 40 records are held. A copy of the buffer whose head
read can meet a write fails it at once. The drain time above is not
measured by any test.

The top-level test ``records_acq`` covers the acquisition input. It
preloads a snapshot, runs two searches of the shortest kind (``K``, ``M``
and ``N`` of 1) with ``ACQ_CTRL.record`` set, and compares the record in
ring 0 byte for byte with the reference model's acquisition record. The
second search runs with ring 0 disabled and checks that the record is
dropped and counted and that ``busy`` clears. A copy of the RTL with the peak bin
zero-extended instead of sign-extended fails it on byte 38 of the record,
which was tried once outside ``make mutants`` and is not part of it. The
top-level test ``acq_capture_gap`` checks the gap bit in byte 31 of three
acquisition records, clear after a capture with no reset and set after a
capture across an ADC reset and after a search of that snapshot.
