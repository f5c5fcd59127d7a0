Acquisition engine
==================

``cg_acq`` searches one PRN at a time on a snapshot of the decimated
front-end stream. One streaming 8,192-point FFT computes every transform of
a search (code spectra, signal spectra and the inverse transforms of the
product sums), so the engine is built around keeping that FFT busy. The
search rules, the fixed-point formats and the registers are given in the
interface specification. This document describes how the engine is built.

Memory plan
-----------

Every array over 4,096 bits is placed behind ``cg_ram_sp``, which tiles
``fakeram7_2048x39`` macros. The macro is single-port with no write mask,
so every array is laid out to need at most one access per cycle, and a
row is always written whole.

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
     - 15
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

The engine therefore holds 101 macros. The FFT delay lines of stages 1 to
3 fit two macros side by side and those of stages 4 to 6, with rails of 20
to 22 bits, need three. Only the first of them fills its macros, because
every delay line takes a whole macro column however short it is.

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
sample width. Pairs of samples are written on even steps and read on odd
steps. The word read is held in a register, because the write in the next
step leaves the macro output undefined.

The twiddle table holds the first octant of ``cos`` and ``sin``
(1,025 entries each), taken from the quarter-wave sine table of the
interface specification. The address is folded into the octant, the table
is read, and the result is unfolded by swapping and negating. The
multiplier is pipelined over seven steps: exponent, fold, table, unfold,
products, sum with the rounding bias, and shift with saturation.

The inverse transform uses the conjugate twiddles and the rotation by +j,
as the specification defines it, and the direction can change from one
frame to the next.

.. list-table:: FFT timing
   :header-rows: 1

   * - Figure
     - Value
     - Measured by
   * - first output after first input, back to back
     - 8,246 cycles
     - ``fft_impulse`` in the acquisition testbench
   * - first output after first input, single frame
     - 8,253 cycles
     - ``fft_flush`` in the acquisition testbench
   * - idle cycles before a flush starts
     - 8
     -

A flush starts only after the input has waited eight cycles at a frame
boundary, so a source that is a few cycles late with its next frame does
not cost a whole flush frame.
