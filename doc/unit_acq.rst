Acquisition engine
==================

``cg_acq`` searches one PRN at a time on a snapshot of the decimated
front-end stream. One streaming 8,192-point FFT computes every transform of
a search (code spectra, signal spectra and the inverse transforms of the
product sums), so the engine is built around keeping that FFT busy. The
search rules, the fixed-point formats and the registers are given in the
interface specification. This document describes how the engine is built.

The engine top ``cg_acq`` answers the ``0x00500`` block in ``cg_top``. It
takes the front end's acquisition tap and reads the pilot codes through the
code memory's acquisition read port of the engine that holds the channel.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``cg_acq``
     - registers, start check, capture, result registers, ``ACQ_DONE`` and
       the record offer
   * - ``cg_acq_search``
     - energy pass, FFT input and output registers, spectrum store, row and
       candidate list, peak tests
   * - ``cg_acq_sum``
     - spectrum banks, partial-sum buffer and the product sum passes
   * - ``cg_acq_plan``
     - walks the search order and emits the FFT frames and product sum
       passes, with the phase correction of every lane
   * - ``cg_acq_queue``
     - small queue in flops between the planner and its consumers

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``cg_acq_decim``
     - 201-tap decimating filter on the 12-bit front-end tap, two taps per
       rail and cycle after folding the symmetric window, and the 4-bit
       requantization
   * - ``cg_acq_snap``
     - snapshot memory of 32,768 rows of four samples, written by the
       decimator and read by the mixer
   * - ``cg_acq_code``
     - BOC(1,1) code samples of one code block from the code memory's
       acquisition read port, zero on the chips that ``ACQ_BLANK`` names,
       followed by zeros to 8,192 samples
   * - ``cg_acq_mix``
     - reads one signal window from the snapshot, mixes it with the rotor
       of its fractional offset and finds the window exponent from its
       energy
   * - ``cg_acq_fft``
     - the streaming FFT, forward and inverse
   * - ``cg_acq_store``
     - rounds and saturates FFT outputs to 8-bit spectrum rails at an
       exponent
   * - ``cg_acq_corr``
     - product sum of up to four signal and code bins per cycle, turned by
       the window phase, shifted to the search exponent and added to a
       partial sum
   * - ``cg_acq_power``
     - squared magnitude of the inverse transform, the non-coherent row in
       a macro, the code phase of each cell and the noise sum
   * - ``cg_acq_cand``
     - candidate list of eight cells with the neighbour exclusion
   * - ``cg_acq_detect``
     - detection test of one peak against the noise sum, by multiplication

Datapath units
--------------

The decimator keeps 201 input samples in flops, reset to zero so that the
samples before index 0 count as zero. When the sample of an output arrives
the window is copied into a folded register pair (taps ``t`` and ``200 -
t`` side by side), and 51 steps of two coefficient pairs per rail form
the sum while the history takes the next samples. An output is due every
100 cycles and is ready about 60 cycles after its last sample. The
capture starts on the sample whose index equals ``S`` and then takes every
tenth sample, so a pause of the strobes only delays it.

The decimator is split into three parts for layout, and ``cg_acq_decim``
holds only their instances.

.. list-table::
   :header-rows: 1

   * - Part
     - Contents
   * - ``cg_acq_decim_front``
     - taps 0 to 100, the front half of the folded copy and the centre tap
   * - ``cg_acq_decim_back``
     - taps 101 to 200 and the back half of the folded copy
   * - ``cg_acq_decim_mac``
     - capture control, gap counts, step count, products, scaling and clamp

Each signal between the parts is driven by a flop, and no logic path
crosses two parts. The front passes tap 100 to the back, the control part
sends its load and shift flags to both halves, and each half sends the first
two entries of its copy to the pair sums of the product pipeline.

The decimator also watches the tap for gaps. It counts the cycles since the
last tap sample, stopping one past 32 as the pacer does, and a sample that
arrives after more than 32 idle cycles follows a gap. A second count holds
the number of history samples that arrived since the last gap, saturating
at 201 and starting at 201 after a reset, because the zeros before index 0
hold no gap. When the sample of an output arrives with that count below
201, its window reaches back across the gap and the capture's gap flag is
set. The flag is cleared by the next capture start. The engine top copies
it to the snapshot's flag at the end of the capture and to ``ACQ_STATUS``
bit 11 and the record with the next result, so a search of the held
snapshot reports the same flag. Preloading a snapshot clears it.

The code generator keeps two code words ahead of the sample it sends and
has one read in flight at a time, which is enough for one chip every four
cycles. The engine of a channel is found by comparison with the slot
boundaries, with no divider. The generator also counts each chip's position
in the 33-chip ``ACQ_BLANK`` mask and sends 0 for a chip whose bit is set.
The count restarts at every block, because a block starts at chip
``1,023 b`` and 1,023 is 31 times 33.

The mixer fetches snapshot rows into a two-row buffer, advances the phase
by the frequency word per sample from ``j0 F`` (found with two partial
products when the window starts) and looks the rotor up in a quarter-wave
table of 257 entries. Its pipeline holds whole while the FFT does not take
a sample. The exponent is valid in the cycle after the last sample, which
is about 50 cycles before the first bin leaves the FFT. Started with
``energy_only_i``, the mixer makes a pass for the exponent alone, taking a
whole row per cycle and sending nothing, which takes 2,051 cycles per
window (``signal_spectrum``). The search needs such a pass over its windows
for the search exponent before the first product sum.

The product sum takes four lanes per cycle. Each lane forms the signal bin
times the conjugate code bin, turns it by ``W(m)`` of its window, adds the
rounding bias of ``14 + h`` and shifts. The four lanes and the partial sum
from an earlier pass are added exactly in 21 bits, and the sum is also
given saturated to 16 bits for the inverse FFT. Inactive lanes add zero.
The unit has a latency of six cycles and takes one bin per cycle.

The non-coherent row squares each 24-bit rail from three 12-bit products.
Only lags 0 to 4,091 are kept, and these are the even output positions of
the inverse FFT, so a lag arrives at most every second cycle. The previous
row value is read when the lag arrives, and the new value is written back
through a queue of four entries in the cycles without a read. The last
block of a row gives the cells instead, with the code phase ``(4,092 k -
l) mod 4,092 K`` and the bin, and adds them to the noise sum.

The detection test forms ``16 V`` times the cell count and ``ACQ_CFAR``
times the noise sum from half-width products, adds them up in the next
cycle and compares them in the third. It runs once per peak at the end of a
search.

The candidate list compares a cell with all eight entries in one cycle and
rebuilds the list in the next, so it takes a cell every second cycle. The
entries at least as large as the cell form a prefix of the sorted list, so
the new place of every kept entry is the number of kept entries before it,
plus one after the cell.

Engine top
----------

A start is checked in a fixed number of cycles before it is answered, and
the register port is held meanwhile. The checker finds ``P = floor(K / M)``
by comparing ``K`` with every multiple of ``M`` up to ten, and the period
of the last block by comparing ``N - 1`` with every multiple of ``P`` up to
30, so no divider is needed. The answer comes seven cycles after the write
for every setting. The lead ``S - m`` is counted from the last strobe of the
timebase (``strobe_i``), not from the acquisition tap, because the tap of a
sample leaves the front end a few cycles before its strobe. The index is
taken in the cycle of the write, so strobes that arrive during the check do
not change the lead.

Every setting of a search is copied when the start is accepted.
``ACQ_CTRL.record`` is copied with the others, so a write during a search
decides only whether the next search gives a record. When a search with
``record`` ends, the record is offered to the record writer
(``record_valid_o``) and ``busy`` stays set until the writer takes it
(``record_ready_i``), which happens when ring 0 reserves or drops it.

The planner walks the search order of the specification and emits items
into four queues: the FFT frames in the order the FFT takes them, the product
sum passes, the windows for the mixer and the blocks for the code generator.
The code spectra come first, then for each fractional offset the first
``span`` windows. The window ``s + span`` is placed after the first row of
step ``s``, which leaves at least 19 inverse frames before step ``s + 1``
needs it. Window ``w`` is kept in bank ``w mod 21``, and the code block ``c``
in code bank ``c``.

Each pass carries the number of forward frames that must be stored before
it may read. The FFT output side counts the stored frames, so a pass waits
for its windows but never for the window that is placed during its own
step. The first pass of every fractional offset therefore waits for about
one FFT latency while its first windows pass through, which costs four
flush frames per search.

The planner builds each pass one lane per two cycles. It forms ``u = (1,023
d w) mod 2,048`` from a 5-bit product and reads ``C(4u)`` and ``S(4u)``
from the twiddle octant at stride four, split into chunks of 128 entries
like the FFT's own tables.

The FFT's input and output handshakes sit in flops at the engine top. The
input register is loaded from the code generator, the mixer or the product
sum queue, as the head of the frame queue says, and a frame descriptor is
queued with its first sample. The output register gives each bin to the
spectrum store or to the row, as the descriptor at the head says.

Product sum reads are issued at one bin per cycle. A pass that feeds the
inverse FFT is throttled by credits, so that the 16-entry queue in front of
the FFT never overflows while the FFT stalls. An intermediate pass (``M``
above 4) writes the partial-sum buffer and is never throttled. Its row
writes wait in a two-entry queue for the cycles without a read, because the
buffer is a single-port macro and reads take every second cycle.

A core reset clears every flop of the engine. The snapshot and the banks
keep their contents, but ``held`` is clear, so they are never read before
they are written again.

Memory plan
-----------

Every array over 4,096 bits is placed behind ``cg_ram_sp``, which tiles
``fakeram7_2048x39`` macros, or the wide ``fakeram7_256x256`` and
``fakeram7_64x256`` macros for the short FFT delay lines. The macros are
single-port with no write mask, so every array is laid out to need at most
one access per cycle, and a row is always written whole.

.. list-table::
   :header-rows: 1

   * - Array
     - Contents
     - Size
     - Row layout
     - Accesses per cycle
     - Macros
   * - Snapshot
     - 32 ms of 4-bit I/Q samples at 4.092 Msps (130,944 samples)
     - 1,047,552 bits
     - four samples per row, 32,736 rows
     - one row write per four samples while capturing, one row read per
       four samples while a signal window is transformed
     - 16
   * - Signal spectra
     - ring of 21 banks, 8,192 bins of 8-bit I and Q each
     - 2,752,512 bits
     - bins ``k`` and ``k + 4096`` in one row, 4,096 rows per bank
     - per bank, one read (correlator) or one write every second cycle
       (FFT)
     - 42
   * - Code spectra
     - up to 10 banks, 8,192 bins of 8-bit I and Q each
     - 1,310,720 bits
     - as the signal spectra
     - as the signal spectra
     - 20
   * - Partial sums
     - product sum of one pass, 8,192 bins
     - 8,192 × 48 bits
     - two bins per row, 4,096 rows of 96 bits
     - a read of one row and a write of one row in alternate cycles
     - 6
   * - Non-coherent row
     - squared magnitudes of the 4,092 lags in use
     - 4,096 × 36 bits
     - one lag per row
     - a read and a write in alternate cycles, because only every second
       IFFT output is a lag in use
     - 2
   * - FFT delay lines
     - delays of 4,096 to 128 samples (stages 1 to 6)
     - one complex sample of 17 to 22 bits per rail per entry
     - two samples per row, so that one access per cycle serves a write
       and a read in alternate cycles
     - one
     - 9
   * - FFT delay lines
     - delays of 64 samples and below
     - at most 4,096 bits each
     - flops
     - one shift per step
     - 0
   * - Decimator history
     - 201 input samples of the cleaned stream
     - under 4,096 bits
     - flops
     - one shift per input sample
     - 0
   * - Candidate list
     - eight cells with value, code phase and bin
     - under 512 bits
     - flops
     -
     - 0

The engine therefore holds 95 macros. The FFT delay lines of stages 1 to
3 take two ``fakeram7_2048x39`` side by side. Stages 4 to 6 have rails of
20 to 22 bits and only 256, 128 and 64 rows, so each takes one wide macro
(``fakeram7_256x256`` for stages 4 and 5, ``fakeram7_64x256`` for stage 6)
in place of a column of three deep ones, which they would leave mostly
empty.

The two bins of a spectrum row are the two outputs that leave the FFT in
consecutive cycles. Because the output order is bit-reversed, those are
bins ``k`` and ``k + 4096``, and the row is written once both are there.
A correlator stream that reads bins in natural order reads each row twice,
4,096 cycles apart, which is one access per cycle on a bank that no other
stream uses at that time.

FFT
---

The FFT (``cg_acq_fft``) is a radix-2² single-path delay-feedback
pipeline of 13 butterfly stages with delays of 4,096 down to 1 sample.
Stages pair up as BF2I and BF2II, the second stage of a pair applies the
trivial rotation by −j (+j in an inverse frame), and a twiddle multiplier
(``cg_acq_fft_twiddle``) follows every pair. The last stage, with a delay of
one sample, is a single radix-2 stage.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``cg_acq_fft``
     - stage chain, flow control and output bin numbering
   * - ``cg_acq_fft_bf``
     - one butterfly stage with its delay line, rounding and rotation
   * - ``cg_acq_fft_delay``
     - delay line, in flops up to 4,096 bits and in a macro above
   * - ``cg_acq_fft_twiddle``
     - twiddle address, table and complex multiplier
   * - ``cg_acq_twiddle_pkg``
     - the first octant of the twiddle table, written by
       ``gen_cg_acq_twiddle_pkg.py``

The pipeline moves one step for each accepted input sample. Every stage
counts its own frame position from a reset value that equals minus the
number of steps between the FFT input and that stage, so no control signal
travels along the chain. The direction of a frame (forward or inverse) is
taken by each stage on the first sample of the frame and passed on.

The last sample of a frame reaches the output about one frame after it
enters. When the input stops on a frame boundary and samples are still
inside, the FFT feeds zeros to itself until the last real output has
left, and ``ready_o`` is low during such a flush. As soon as no real
sample is left inside, every position counter returns to its reset value,
so the next frame can start at once. The input may also stop in the middle
of a frame, in which case the whole pipeline waits.

A delay line above 4,096 bits uses a macro of half its depth and twice the
sample width, and the shallowest macro that holds its rows. Pairs of samples are written on even steps and read on odd
steps. The word read is held in a register, because the write in the next
step leaves the macro output undefined.

The twiddle table holds the first octant of ``cos`` and ``sin``
(1,025 entries each), taken from the quarter-wave sine table of the
interface specification. The address is folded into the octant, the table
is read, and the result is unfolded by swapping and negating. Each
multiplier keeps only the entries its stage pair uses, in chunks of 128
entries, because the flow refuses a memory over 4,096 bits and would infer
one from a larger constant table. The
multiplier is pipelined over seven steps: exponent, fold, table, unfold,
products, sum with the rounding bias, and shift with saturation.

The inverse transform uses the conjugate twiddles and the rotation by +j,
as the specification defines it, and the direction can change from one
frame to the next.

A flush starts only after the input has waited eight cycles at a frame
boundary, so a source that is a few cycles late with its next frame does
not cost a whole flush frame.

Testbench
---------

The acquisition testbench (``dv/acq_tb``) wraps the datapath units side by
side in ``tb_acq`` and drives them from C++. Expected values come from the
reference model, or where the model has no step function for a unit, from
the formulas of the interface specification written out in the test. You
build and run it with ``make -f dv/acq_tb/build.mk acq_tb_run``, and
``make test`` runs it as the ``acq_tb`` suite.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked against
   * - ``fft_impulse``
     - full-scale impulses at positions 0, 1, 4,097 and 8,191, forward and
       inverse, back to back
     - model FFT, bit for bit, and the latency
   * - ``fft_random``
     - random frames of 4 to 16 bits, alternating direction
     - model FFT
   * - ``fft_full_scale``
     - rails at full scale, which saturate twiddle outputs
     - model FFT
   * - ``fft_stall``
     - random input stalls inside frames
     - model FFT
   * - ``fft_flush``
     - single frames, and frames that arrive 1, 100 and 8,190 cycles
       after the previous one, while a flush is under way
     - model FFT and the latency
   * - ``capture``
     - three captures from a Gaussian 12-bit stream, the first before 200
       samples have arrived, at scales 128, 200 and 255
     - model capture, every snapshot row
   * - ``code_blocks``
     - every code block of a Galileo (``K`` = 4) and an L1C (``K`` = 10)
       channel, with random read stalls and latency, then of an L1C channel
       with the TMBOC chips blanked and of a Galileo channel with a random
       33-bit blanking mask
     - model code samples
   * - ``signal_spectrum``
     - noise with an in-band CW, captured at scale 16, an energy pass over
       two windows, then three windows mixed at different fractional
       offsets, transformed and scaled
     - model exponent, mixer, FFT and spectrum store
   * - ``product_sum``
     - 4,000 random product sums of one to four lanes with random ``m``,
       ``h`` and partial sums, some at full scale
     - the product sum formula
   * - ``noncoherent_row``
     - rows of one to three blocks with random stalls, some rails at full
       scale
     - the power and row formulas, the cell phases and the noise sum
   * - ``candidates``
     - 6,000 cells with clustered peaks, ties and neighbours across the
       code period boundary, for ``K`` = 4 and 10
     - model candidate list after every cell
   * - ``detection``
     - 3,000 peaks with the noise sum within two of the threshold, zero
       peaks and the largest factor
     - the detection formula
   * - ``candidate_merges``
     - cells that outrank two or three listed entries on either side of
       them, in one bin, in two bins, across the end of the code period and
       in a full list, then 600 cells in dense clusters of rising value
     - model candidate list after every cell, and at least one kept cell
       that removed two entries

Every test above passes. The planted faults M45 to M48 fall on these
units. M45 to M47 are killed by ``capture`` and ``fft_random``, and M48 is
waived because a delay line keeps its delay from either pair phase.

The engine testbench (``dv/acq_top_tb``) drives ``cg_acq`` through its
register port and its tap, captures a synthesized signal and searches it.
Every result register is compared with the reference model, and the search
time is measured from the end of the capture to ``ACQ_DONE``. The test then
searches the held snapshot again and measures the time from the
``ACQ_START`` response to ``ACQ_DONE``, which is the figure the 20 ms target
applies to. You build it
with ``make -f dv/acq_top_tb/build.mk acq_top_tb`` and run one test with
its name and a seed. ``make test`` runs ``refusals``, ``reset``,
``preload``, ``gap_edges``, ``blank_regs``, ``galileo`` and ``l1c`` with
seed 1. No make target runs ``galileo_m1``, ``galileo_n2``, ``l1c_n2`` or
``l1c_m10``.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked against
   * - ``refusals``
     - 200 starts with random settings, lengths and leads around 64, each
       accepted capture stopped by a core reset, and a search of the held
       snapshot after a reset
     - model start check
   * - ``reset``
     - a core reset during a search, then a start in the first cycle after
       it
     - refusal, cleared status and snapshot length, no ``ACQ_DONE``
   * - ``preload``
     - the capture of the Galileo trial written through the preload hook,
       a search of it with ``ACQ_CTRL.record`` set 100,000 cycles after
       the start
     - model result registers, bit for bit, and no record
   * - ``gap_edges``
     - three captures of random samples with ``K``, ``M`` and ``N`` of 1,
       with four strobe slots left out before chosen samples: before
       ``S - 200`` and after the last sample together, before ``S - 199``,
       and before the last sample
     - the window rule of the specification: the snapshot's gap flag is
       clear in the first capture and set in the other two
   * - ``galileo``, ``l1c``
     - the pilot alone at 42 dB-Hz with the data at its split, ``M`` = 4,
       ``N`` = 1, seeded like the model trials
     - model result registers, bit for bit, and the 20 ms target
   * - ``blank_regs``
     - 40 writes to ``ACQ_BLANK_LO`` and ``ACQ_BLANK_HI``, five fixed words
       to the high half and then random words to either half, each followed
       by a read of both halves, then a core reset
     - the register rule of the specification, in which the high half keeps
       bit 0 alone, and a cleared mask after the reset
   * - ``galileo_m1``, ``galileo_n2``, ``l1c_n2``, ``l1c_m10``
     - other coherent lengths and block counts
     - model result registers, bit for bit

A copy of the decimator that compares the gap count from before the
window's last sample fails ``gap_edges`` in its first and third captures.
It was tried once outside ``make mutants`` and is not part of it.

Every trial of this testbench sets the pilot alone to 42 dB-Hz and adds the
data at its signal's power split. Seeds 1 to 10 of ``galileo`` and ``l1c``
were run one seed at a time, and every result word of both searches in each
trial is bit-exact with the model. The Galileo pilot is found on 10 of 10
seeds and the L1C pilot on 9 of 10 (seed 1 missed, as in the model). The
trials of the review findings and the top-level trials from the ADC port
are not run in this testbench.

Snapshot preload
~~~~~~~~~~~~~~~~

A unit testbench can skip the capture, which takes 100 core cycles per
snapshot sample, by writing the snapshot memory directly and then marking
it as held. ``cg_acq`` has two simulation-only tasks for this. They are
compiled only when ``SYNTHESIS`` is not defined, so they are absent from
every synthesized netlist and have no register or port.

.. list-table::
   :header-rows: 1

   * - Task
     - Arguments
     - Effect
   * - ``preload_snapshot_row(row, word)``
     - ``row``, 15 bits (0 to 32,735); ``word``, 32 bits
     - writes ``word`` into the macro that holds ``row`` at once, with
       bits 32 to 38 set to 0
   * - ``hold_preloaded_snapshot(snapshot_date, snapshot_length)``
     - ``snapshot_date``, 64 bits; ``snapshot_length``, 18 bits
     - at the next rising clock edge, if ``ACQ_STATUS.busy`` is clear,
       sets ``held``, ``ACQ_SNAP_LO`` and ``ACQ_SNAP_HI`` to the date and
       ``ACQ_SNAP_LENGTH`` to the length; while ``busy`` is set the request
       is dropped

You call them by hierarchical reference on the engine instance, which is
``u_acq`` in ``cg_top``. Call them between clock edges (on the falling edge
or from an exported DPI task) while the engine is idle and out of reset.
The row writes bypass the RAM port, so a write during a capture or a
search corrupts that operation without any warning. A later core reset
clears ``held`` as usual and leaves the preloaded rows in place.

The snapshot is held in 16 macros of 2,048 rows. Macro ``r`` (0 to 15) is
``u_snap.u_ram.gen_row[r].gen_col[0].gen_deep.u_macro`` below the engine,
its array is ``mem`` (2,048 words of 39 bits), and it holds snapshot rows
``2,048 r`` to ``2,048 r + 2,047``. Snapshot sample ``j`` is placed in row
``j >> 2`` and in byte lane ``j & 3`` of that row, as the table shows. Each
rail is the 4-bit two's complement ``z`` of the decimator.

.. list-table::
   :header-rows: 1

   * - Bits of a row
     - Content
   * - 7 to 0
     - sample ``4 row``, I in bits 3 to 0, Q in bits 7 to 4
   * - 15 to 8
     - sample ``4 row + 1``, same layout
   * - 23 to 16
     - sample ``4 row + 2``, same layout
   * - 31 to 24
     - sample ``4 row + 3``, same layout
   * - 38 to 32
     - 0

The reference model gives the same word with ``snapshot_row(snapshot,
row >> 11, row & 2047)``. Only the rows below ``snapshot_length / 4`` need
to be written, because a search never reads past the held length.

The date must be that of snapshot sample 0 in receiver time, which is
``S - 100`` for a capture from ``S``. The length must be a multiple of four
from 4 to 130,944, since the start check and the search use it exactly as
they would use a captured length. Neither is checked by the task.

The engine testbench test ``preload`` uses the hook. ``tb_acq_top`` calls
both tasks on the falling clock edge from its ``preload_*`` and ``hold_*``
inputs, the test writes the model's capture of the Galileo trial of the
given seed, starts a search of the held snapshot and compares every result
register with the model.

Whole-search tests
~~~~~~~~~~~~~~~~~~

The whole-search tests drive ``cg_acq`` through its ports, wrapped in
``tb_acq_search``: the register block, the acquisition tap, the code
memory's acquisition read port, the ``ACQ_DONE`` pulse and the record
fields, which the bench lays out as bytes 4 to 63 of the acquisition
record. The code memory answers each read after one to four cycles, the
record output sees random backpressure, and the tap keeps running through
every search and reset.

A trial writes the model's capture of the synthesized stream into the
snapshot memory through the preload hook and then starts a search of the
held snapshot, which takes one cycle per snapshot row instead of 100 cycles
per sample. ``search_strong`` captures its two trials through the tap
instead, and so do the tests of the capture, the start checks, the record
hold-off and the resets, because they test the capture itself. Every result
register, the snapshot registers and bytes 4 to 63 of the acquisition record
are compared with ``search`` and ``result_words`` of the model on the same
snapshot. Peak 0 is also compared with the synthesizer's truth, drawn as
the model's trials draw it, so the RTL must find the trials that the model
finds.

You build and run the tests with ``make -f dv/acq_tb/build.mk
acq_search_run`` and pick tests with ``ACQ_SEARCH_TESTS``. The seeded tests
take a slice of their seeds when ``ACQ_SEARCH_FIRST`` (first seed) or
``ACQ_SEARCH_SEEDS`` (number of seeds) is set, and then fail, so a slice is
only a quick look or one part of a run split across processes. The target
``acq_search_model_run`` runs the same tests on a stand-in that follows the
register rules of the specification with the model's search and takes no
time.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``search_strong``
     - Galileo pilot at 55 dB-Hz on a bin centre, at 0 Hz and at +2 kHz,
       captured through the tap
     - bit-exact and found
   * - ``search_trials_galileo_42``, ``search_trials_l1c_42``
     - seeds 1 to 10 of the detection target (the pilot alone at
       42 dB-Hz, the data at its split), ``M`` = 4, ``N`` = 1, channel
       ``7 seed mod 40``, and for L1C ``ACQ_BLANK`` on the TMBOC chips
     - bit-exact, peak 0 within one sample and one bin of the truth on at
       least 9 of 10, and every trial found also detected at the reset
       ``ACQ_CFAR``
   * - ``search_review_a1``
     - Galileo pilot at 45 and 48 dB-Hz, 62.5 Hz from a bin and within
       2.5 samples of a ``k`` boundary, seeds 1 to 4
     - bit-exact, found, peaks 1 and 2 apart from peak 0 and not detected
   * - ``search_review_a2``
     - L1C pilot with a CW at +1 MHz, 10 dB above the noise, seeds 1 to 10
       at scales 128 and 64
     - bit-exact, at least 7 of 10 found at scale 64
   * - ``search_review_a2_notch``
     - the same CW at scale 128, the tap taken from the front-end model
       with notch 1 on the CW, as ``model/acq_trials_review_a2_notch`` sets
       it
     - bit-exact, at least 7 of 10 found
   * - ``search_review_a4``
     - L1C, ``M`` = 1, ``N`` = 21 and then 20, on a capture long enough
       for both
     - span 21 refused with nothing changed, span 20 accepted, a second
       start refused while it runs, then stopped by a core reset
   * - ``search_epoch_in_span``
     - Galileo pilot at 45 dB-Hz, overlay flipping at every epoch, the
       epoch in each of the four milliseconds at three offsets, and again
       at mid-millisecond with ``M`` = 2, ``N`` = 2 and ``M`` = 1, ``N`` = 4
     - bit-exact and found
   * - ``search_peak_wrap``
     - Galileo pilot at 45 dB-Hz with the truth 1.75 samples below the end
       of the code period and 1.25 samples above its start
     - bit-exact and found, no neighbour of peak 0 across the wrap among
       the peaks
   * - ``search_l1c_m10``, ``search_l1c_n2``
     - L1C seeds 1 to 10 with ``M`` = 10, and with ``M`` = 4 and ``N`` = 2
     - bit-exact, at least 9 of 10 found
   * - ``search_record_hold``
     - record output held off after a search, then a start in the cycle
       after the record is taken, with new settings written while that
       search runs
     - busy kept and a start refused until the record is taken, the old
       result readable during the next search, which runs on the settings
       of its start
   * - ``search_start_checks``
     - lead of 63 and 64 samples, no snapshot held, ``ACQ_LENGTH`` of 0
       and above 130,944, settings out of range, a start while busy
     - SLVERR and nothing changed, except the lead of 64, which is
       searched bit-exact
   * - ``search_snapshot_length``
     - a capture 4 samples short of the search, a preloaded snapshot 4
       samples short, then one of exactly the length
     - the short ones refused with nothing changed, the exact one accepted
   * - ``search_silent``
     - an all-zero tap
     - the peaks of the model self-test's silent case, ``e_max`` of 1 and a
       noise sum of 0
   * - ``search_reset_mid_capture``, ``search_reset_mid_search``
     - core reset halfway through a capture, and 500,000 cycles into a
       search, then ``ACQ_START`` in the first cycle after the reset
     - start refused, registers at reset, no interrupt or record, and a
       later capture and search bit-exact
   * - ``search_time``
     - Galileo and L1C trial of seed 1 on a preloaded snapshot
     - at most 8,184,000 cycles from the ``ACQ_START`` write to
       ``ACQ_DONE``, printed
   * - ``search_window_exponents``
     - a preloaded snapshot of random samples whose size changes from one
       millisecond to the next, with a silent millisecond, ``K`` = 4,
       ``M`` = 1, ``N`` = 1
     - window exponents from the model that differ across the search,
       every result register and bytes 4 to 63 of the record bit-exact

``make test`` runs the suite as ``acq_search``. To stay within its budget
it leaves ``search_strong``, ``search_review_a1``, ``search_review_a2``,
``search_review_a2_notch``, ``search_epoch_in_span``, ``search_l1c_m10``
and ``search_l1c_n2`` to ``make regress``.

The table gives the results on the engine with the preload hook. The tests
in ``make test`` were run again after the start check was fixed at seven
cycles and ``ACQ_CTRL.record`` was taken at the start, and the seeded tests
outside ``make test`` were run on the engine before that change, which
affects neither the search nor its result. ``search_trials_galileo_42``,
``search_trials_l1c_42`` and ``search_time`` were run again on the detection
target's definition, with the reset ``ACQ_CFAR`` of 314 and the found test
of the specification, and so were ``search_review_a1`` and
``search_strong``, which still pass. The other tests outside ``make test``
were not run again since those changes. After ``ACQ_BLANK`` was added, the
tests in ``make test`` and ``search_review_a2_notch`` were run again, and
``search_trials_l1c_42`` now blanks the TMBOC chips. A mask of 0, which
every other test keeps, leaves the search unchanged. Every result word and every record byte matches the
model except where the table says otherwise. The long seeded tests were run
in slices of seeds with ``ACQ_SEARCH_FIRST`` and ``ACQ_SEARCH_SEEDS`` and
the counts added up.

.. list-table::
   :header-rows: 1

   * - Test
     - Result on the RTL
   * - ``search_strong``, ``search_review_a1``, ``search_review_a4``,
       ``search_start_checks``, ``search_snapshot_length``,
       ``search_silent``, ``search_reset_mid_capture``,
       ``search_reset_mid_search``
     - pass, with 8 of 8 trials found in ``search_review_a1``
   * - ``search_trials_galileo_42``
     - pass, 10 of 10 found and detected, as in the model
   * - ``search_trials_l1c_42``
     - pass, 9 of 10 found and detected (seed 1 missed, as in the model),
       run again with ``ACQ_BLANK`` on the TMBOC chips
   * - ``search_review_a2``
     - fails, 0 of 10 found at scale 128 and 5 of 10 at scale 64, as in the
       model, against the 7 the test asks for
   * - ``search_review_a2_notch``
     - pass, 8 of 10 found and detected at scale 128, as in the model
   * - ``search_l1c_m10``
     - 9 of 10 found (seed 1 missed, as in the model)
   * - ``search_l1c_n2``
     - 10 of 10 found
   * - ``search_epoch_in_span``, ``search_peak_wrap``
     - pass. Before the candidate list took the code period of the new
       search in its start cycle, both failed with the truth 2 samples below
       the end of the code period and 1.25 samples above it, where peak 1
       was a cell in the bin of peak 0 two samples away across the wrap.
   * - ``search_record_hold``
     - pass. Before ``ACQ_CTRL.record`` was taken at the start, a record
       was given for a search whose start had the bit clear.
   * - ``search_time``
     - pass, 3,056,401 cycles (7.47 ms) for the Galileo pilot and 7,242,835
       cycles (17.70 ms) for the L1C pilot

The bench simulates about 210,000 core cycles per processor second on a
loaded machine, or 170,000 when the model's search of each trial is
counted (``search_trials_galileo_42``, 30.8 million cycles in 183
processor seconds). During a search the Verilated engine takes 97 % of the
time and the C++ bench about 2 %. Before its search, each trial spends
about 4 processor seconds (Galileo) or 10 (L1C) in the model's search. A
Galileo trial therefore takes about 18 processor seconds with the preload
and 29 with the capture, and an L1C trial about 38 and 60. The suite in
``make test`` takes about 15 processor minutes, from the weights in
``dv/test_weights.tsv``.

Results
-------

Synthesis figures are before placement, at the WC corner. The worst slack
includes the port budgets, and the register column gives the worst path
between registers.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (µm²)
     - Worst setup slack (ps)
     - Worst register path slack (ps)
     - Measured by
   * - ``cg_acq_fft``
     - 105,193
     - 15
     - 64,910.7
     - 28.0
     - 645.0
     - ``make synth-cg_acq_fft``
   * - ``cg_acq_corr``
     - 42,583
     - 0
     - 5,353.0
     - 382.5
     - 814.3
     - ``make synth-cg_acq_corr``
   * - ``cg_acq_cand``
     - 9,695
     - 0
     - 1,120.8
     - 680.6
     - 1,547.9
     - ``make synth-cg_acq_cand``
   * - ``cg_acq_power``
     - 7,761
     - 2
     - 7,765.8
     - 605.8
     - 1,108.7
     - ``make synth-cg_acq_power``
   * - ``cg_acq``
     - 287,504
     - 95
     - 356,498.9
     - 631.2
     - 764.1
     - ``make synth-cg_acq``

The units are read from ``rtl/acq/acq_unit.f``. The FFT row predates the
wide macros of stages 4 to 6 and counts their old deep macros. Synthesized
alone, the FFT's worst path runs from ``valid_i`` through the step enable to
``valid_o`` and keeps only the part of the period that the port budgets
leave, so the engine top registers the FFT's input and output handshakes.

Engine synthesis
~~~~~~~~~~~~~~~~

The figures below predate ``ACQ_BLANK``, which adds its register, the copies
of the mask in the search settings and a 33-to-1 select in the code
generator. The engine has not been synthesized again since.

``make synth-cg_acq`` synthesizes the whole engine hierarchically, as
``cg_top`` does, with the macros as black boxes from the fakeram Liberty
files, and times it at 409.2 MHz at the WC corner. No path fails. The
engine holds 287,504 cells, of which 29,961 are flops, and 95 macros (92
``fakeram7_2048x39``, two ``fakeram7_256x256`` and one
``fakeram7_64x256``). Of the 356,498.9 µm² of cell area, 318,744.1 µm² is
macros. Yosys took 44 minutes on one core of a heavily loaded machine.

The engine has the 95 macros of the memory plan, which is the
architecture's estimate. A spectrum row or a snapshot row still holds only
32 bits of a 39-bit macro word. The FFT delay lines of stages 4 to 6 used to
take three deep macros each, for 101 macros in all.

.. list-table:: Memory in macros, from ``make synth-cg_acq``
   :header-rows: 1

   * - Array
     - Macros
     - Bits stored
     - Bits in the macros
     - Fill
   * - Snapshot
     - 16
     - 1,047,552
     - 1,277,952
     - 82 %
   * - Signal spectra
     - 42
     - 2,752,512
     - 3,354,624
     - 82 %
   * - Code spectra
     - 20
     - 1,310,720
     - 1,597,440
     - 82 %
   * - Partial sums
     - 6
     - 393,216
     - 479,232
     - 82 %
   * - Non-coherent row
     - 2
     - 147,456
     - 159,744
     - 92 %
   * - FFT delay lines
     - 9
     - 288,768
     - 626,688
     - 46 %
   * - Total
     - 95
     - 5,940,224
     - 7,495,680
     - 79 %

The macro counts per block come from the report, and the stored bits
from the array sizes of the memory plan.

.. list-table:: Cells by block, from ``make synth-cg_acq``
   :header-rows: 1

   * - Block
     - Instances
     - Cells
     - Flops
   * - FFT
     - ``u_search/u_fft``
     - 117,606
     - 11,106
   * - product sums and spectrum banks
     - ``u_search/u_sum`` with ``u_corr``
     - 61,028
     - 3,691
   * - decimator
     - ``u_decim``
     - 52,878
     - 10,058
   * - detection test
     - ``u_search/u_detect``
     - 9,793
     - 287
   * - candidate list
     - ``u_search/u_cand``
     - 9,803
     - 537
   * - search glue and queues
     - ``u_search`` with its frame, descriptor, pass, mixer and code
       queues
     - 8,237
     - 1,790
   * - non-coherent row
     - ``u_search/u_power``
     - 7,670
     - 556
   * - mixer
     - ``u_search/u_mix``
     - 6,183
     - 344
   * - planner
     - ``u_search/u_plan``
     - 5,744
     - 591
   * - registers and start check
     - ``cg_acq``
     - 5,702
     - 752
   * - spectrum store, code generator, snapshot
     - ``u_search/u_store``, ``u_search/u_code``, ``u_snap``
     - 2,860
     - 249

The FFT maps to 117,606 cells inside the engine and mapped to 105,193 when
it was synthesized alone and flattened with all its delay lines in deep
macros. The difference was not analysed further.
The decimator is the second largest block because its 201-sample history
and the folded copy of it are flops (10,058 of them). The detection test
runs three times per search, yet its half-width products take almost
10,000 cells.

The timing report also names the paths that were expected to be the
tightest. Every one of them has over a third of the period to spare.

.. list-table:: Named path groups, WC setup, from ``make synth-cg_acq``
   :header-rows: 1

   * - Group
     - Slack (ps)
     - Logic depth
     - Worst path
   * - spectrum bank read
     - 1,885.0
     - 8
     - signal bank 14 through the 21:1 bank select to the correlator input
       register
   * - spectrum bank inputs
     - 1,758.3
     - 9
     - store output valid through the bank decode to a bank address
   * - planner lanes
     - 1,499.1
     - 16
     - phase through the twiddle octant lookup to a lane's cosine
   * - FFT ready to load
     - 988.4
     - 18
     - FFT flush flag through ``ready_o``, the load and the step enable to
       the position counter of stage 6
   * - FFT step
     - 990.9
     - 19
     - input register ``in_valid_q`` through the step enable to the same
       counter

The worst path of the engine is a port path from the register bus
(``reg_req_i``) into the accept flag against the 40 % input budget
(631.2 ps), and the worst register path runs from the search settings
(``cfg_q``) through the detection test's products to its peak register
(764.1 ps, 35 cells). No path was pipelined.
The slack is measured before placement, without wires, and the step enable
of the FFT and the spectrum banks, with 62 macros behind one read select
and one write bus, are where wires will take the most. The engine has not
been laid out. Its 287,504 cells are about five times what the machine
can route (60,000 cells take 18 GB), so it would have to be laid out in
parts, as the correlator engine is.

.. list-table:: Timing in the testbench
   :header-rows: 1

   * - Figure
     - Value
     - Measured by
   * - FFT, first output after first input, back to back
     - 8,246 cycles
     - ``fft_impulse``
   * - FFT, first output after first input, single frame
     - 8,253 cycles
     - ``fft_flush``
   * - energy pass of one window
     - 2,051 cycles
     - ``signal_spectrum``
   * - detection test
     - 3 cycles
     - ``detection``
   * - ``ACQ_START`` write to its response, every setting
     - 7 cycles
     - ``acq_top_tb preload``
   * - Galileo search of the held snapshot, ``M`` = 4, ``N`` = 1, seed 1,
       ``ACQ_START`` response to ``ACQ_DONE``
     - 3,072,779 cycles (7.51 ms)
     - ``acq_top_tb galileo``
   * - L1C search of the held snapshot, ``M`` = 4, ``N`` = 1, seed 1,
       ``ACQ_START`` response to ``ACQ_DONE``
     - 7,242,826 cycles (17.70 ms)
     - ``acq_top_tb l1c``
   * - Galileo search of the held snapshot, seeds 1 to 10, pilot alone at
       42 dB-Hz
     - 3,056,395 to 3,080,973 cycles (7.47 to 7.53 ms)
     - ``acq_top_tb galileo``
   * - L1C search of the held snapshot, seeds 1 to 10, pilot alone at
       42 dB-Hz
     - 7,242,824 to 7,259,211 cycles (17.70 to 17.74 ms)
     - ``acq_top_tb l1c``
