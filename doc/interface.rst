Chlef-GNSS interface specification
===================================

Chlef-GNSS takes 8-bit complex samples at 40.92 Msps on its ADC port and
correlates them in four engines of ten channel slots each. This document
gives everything that is seen at the ports and registers: the signals, the
register map, the arithmetic of every channel slot to the bit, the records
that pass between the units, and the sample on which each request takes
effect. You can write a reference model and tests from it without reading
the RTL.

Channel ``c`` lives in engine ``c / 10``, slot ``c % 10``. All numbers are
two's complement unless a field is marked unsigned. Bit 0 is the least
significant bit.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Contents
   * - ADC
     - ``clk_adc``, 40.92 MHz
     - ``rst_adc_n``
     - ADC input register, write side of the sample FIFO, ``agc_gain``
       output register
   * - Core
     - ``clk_core``, 409.2 MHz
     - ``rst_core_n``
     - everything else, both AXI ports included

The clocks are frequency-locked at 10:1 with no known phase, so every
crossing is asynchronous. Both resets are active low, asserted
asynchronously and released through synchronizers, so the logic of a domain
leaves reset two to three of its own clock cycles after its reset input
rises.

A reset of the ADC domain alone empties the sample FIFO. The core sees no
samples while the ADC domain is in reset, so the engines and the sample
counter stop, and the core raises the sticky ``SAMPLE_GAP`` flag when no
sample has arrived for more than 32 core cycles. Samples that were in the
FIFO when the reset was asserted are lost. The sample index carries on from
where it stopped, so no slot ever skips or repeats a sample index. PPS pulses
and event marks that name a sample lost in this way are flagged invalid, as
`PPS output`_ and `Event marks`_ describe. ``agc_gain`` returns to its reset
value 32 and is updated again from the core register.

A reset of the core domain alone clears every register and slot, empties
the sample FIFO from both sides and discards ADC samples until the core
leaves reset. ``agc_gain`` holds its last value. While the core is in reset
both AXI ports accept nothing: ``awready``, ``wready``, ``arready``,
``bvalid``, ``rvalid`` and every ``m_axi`` valid are low. ``rst_core_n`` is
the ARESETn of both AXI ports, so the interconnect on each port must be reset
with the core. A transfer that is presented during or right after the reset
waits for ``ready`` as AXI requires and completes normally once the core has
left reset. The sample counter restarts at 0.

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Domain
     - Description
   * - ``clk_adc``
     - in
     - 1
     -
     - sample clock
   * - ``rst_adc_n``
     - in
     - 1
     - async
     - ADC domain reset, active low
   * - ``clk_core``
     - in
     - 1
     -
     - core clock, ten times ``clk_adc``
   * - ``rst_core_n``
     - in
     - 1
     - async
     - core domain reset and ARESETn of both AXI ports, active low
   * - ``adc_i``, ``adc_q``
     - in
     - 8 each
     - ADC
     - one signed sample on every rising edge of ``clk_adc``
   * - ``agc_gain``
     - out
     - 6
     - ADC
     - RF gain word, unsigned, from the ``FE_GAIN`` register
   * - ``pps_out``
     - out
     - 1
     - core
     - pulse per second, see `PPS output`_
   * - ``event_in``
     - in
     - 2
     - async
     - event-mark inputs, synchronized into the core
   * - ``s_axil_req``
     - in
     - ``cg_axil_req_t``
     - core
     - AXI4-Lite slave request: AW, W and AR channels and ``bready``,
       ``rready``; 20-bit address, 32-bit data
   * - ``s_axil_rsp``
     - out
     - ``cg_axil_rsp_t``
     - core
     - AXI4-Lite slave response
   * - ``m_axi_req``
     - out
     - ``cg_axi_wr_req_t``
     - core
     - AXI4 write master request: AW and W channels and ``bready``; 40-bit
       address, 64-bit data, 4-bit ID
   * - ``m_axi_rsp``
     - in
     - ``cg_axi_wr_rsp_t``
     - core
     - AXI4 write master response
   * - ``irq``
     - out
     - 1
     - core
     - level interrupt, active high

The bus structs and every record below are defined in the package
``cg_pkg``. The memory master issues no reads and has no AR or R channel.
The master writes the record rings described in `Record rings`_, with the
bursts given in `Bursts`_. It keeps ``bready`` high from one cycle after the
core leaves reset.

Sample path
-----------

The ADC input register takes ``adc_i`` and ``adc_q`` on every rising edge
of ``clk_adc`` and writes them into a 16-entry asynchronous FIFO on the next
edge. A sample that finds the FIFO full is dropped and raises the sticky
``FIFO_OVERFLOW`` flag. The 10:1 clock ratio never fills the FIFO in normal
operation.

The pacer in the core takes samples from the FIFO in runs. A run starts in
the first cycle in which the read side of the FIFO shows two samples (the
fill), and from then on the pacer takes one sample every ten core cycles.
When a sample is due and the FIFO shows none, the run ends and the pacer
waits for the fill again. A core reset also puts the pacer into this wait,
and an ADC reset empties the FIFO, so the run ends at the next sample due. At
the 10:1 clock ratio a run ends in no other way, and every sample of a run
spends the same time in the FIFO. The engines see at most one sample per ten
cycles.

Each sample the pacer takes becomes one strobe, numbered by the 64-bit sample
counter, which counts strobes from 0 after a core reset. This number is the
sample index ``n`` used everywhere below. If more than 32 core cycles pass
without a strobe after at least one strobe since the core reset, the sticky
``SAMPLE_GAP`` flag is raised.

Sample time at the ADC port
~~~~~~~~~~~~~~~~~~~~~~~~~~~

PPS edges and event marks refer to the time at which a sample was at the ADC
port, not to its strobe. Times here are counted in core cycles: rising edge
``c`` of ``clk_core`` lies at time ``c``, and the strobe of sample ``n`` is on
the strobe observation point in cycle ``S(n)``. The reference time of sample
``n`` is

.. code-block:: text

   R(n) = S(n) - L        L = 51 core cycles

``L`` is made up of one ``clk_adc`` period in the input register, one more
until the second sample of the run is written into the FIFO, three core
cycles until the read side shows that write, and 28 cycles from the pop to
the strobe.

While the clocks run at 10:1, the rising edge of ``clk_adc`` on which the
input register takes sample ``n`` lies at a time ``T(n)`` with

.. code-block:: text

   R(n) - 1 <= T(n) < R(n) + 1

after any reset of either domain. The residual of one core cycle either way
comes from the phase between the clocks and from the synchronizer of the
write pointer, which takes two or three cycles. In a simulation without
delays, where the core sees an ADC edge that coincides with a core edge only
on its next edge and the synchronizer always takes two cycles,
``R(n) <= T(n) < R(n) + 1``. At other clock ratios ``R(n)`` is still
``S(n) - L`` and the rules below still use it, but it need not lie near
``T(n)``.

Sample front end
~~~~~~~~~~~~~~~~

Every sample that the pacer takes from the FIFO passes a chain of six stages
before it becomes a strobe. The stages run in this order on the rails of one
sample, and every stage takes exactly one sample and gives exactly one, so
the chain keeps the sample index ``n``:

#. DC removal
#. pulse blanker
#. notch filter 1
#. notch filter 2
#. acquisition tap and AGC statistics
#. requantizer

Each rail enters the chain as the 12-bit signed word ``x = 16 * adc`` (four
fraction bits below the ADC LSB). Every stage gives a 12-bit signed word per
rail to the next one. In the formulas below ``>>>`` is an arithmetic shift
(floor), ``sat(v, b)`` clamps ``v`` to the ``b``-bit signed range and
``rnd(v, s) = (v + 2^(s-1)) >>> s``. A stage that is off passes its input
unchanged and holds its state, except where a rule below says otherwise.
After a core reset every stage is off and the requantizer rounds halves up,
so each strobe carries ``clamp((adc * s + 128) >>> 8, -7, 7)`` per rail.

DC removal
^^^^^^^^^^

Each rail keeps a 20-bit signed estimate ``d`` in units of ``2^-8`` of the
input LSB, reset 0. With the shift ``k`` from ``DC_CTRL`` (1 to 15, where 0
acts as 1) one sample does:

.. code-block:: text

   y = sat(x - rnd(d, 8), 12)
   d = sat(d + rnd((x << 8) - d, k), 20)

The output uses the estimate from before the sample. Both steps round, so
that the estimate settles on the mean of the input and not a fraction of an
ADC LSB below it. ``DC_I`` and ``DC_Q`` read ``d``.

Pulse blanker
^^^^^^^^^^^^^

The magnitude of a sample is ``m = max(|i|, |q|)`` of the blanker input
(0 to 2,048). With the threshold ``t`` in force and the hold ``h`` from
``BLANK_CTRL``:

.. code-block:: text

   if m > t:         blank = 1, hold = h
   elif hold > 0:    blank = 1, hold = hold - 1
   else:             blank = 0
   out = blank ? (0, 0) : in

``BLANK_COUNT`` counts blanked samples and saturates at ``2^32 - 1``. Any
write to it clears it (see `Register timing of the front end`_ for the
sample that the write belongs to). ``REQ_CLIPS`` behaves the same way. The
hold counter is cleared while the blanker is off.

With ``FE_STAGE.blank_auto`` set, ``t`` follows the samples that the blanker
passes. Over each window of the AGC statistics (see
`AGC statistics and gain loop`_) the blanker adds the magnitudes ``m`` of the
samples it passes (not blanked) into ``s``, counts those samples in ``c`` and
those of them with ``m > 0`` in ``z``. While ``FE_STAGE.blank`` is clear,
every sample counts as passed. At the end of the window of ``n = 2^W``
samples it forms the new threshold:

.. code-block:: text

   if 2 * c >= n and z > 0:   t = min(4095, ((s / z) * BLANK_AUTO.factor) >>> 2)
   else:                      t = min(4095, 2 * t + 1)

Here ``s / z`` is the integer quotient, rounded toward zero, and ``t`` on the
right is the threshold in force on the last sample of the window. The new
threshold is in force from the first sample of the next window.

The mean of the passed samples measures the noise only when the threshold lies
above most of it. A window that blanks more than half of its samples says that
the threshold lies inside the noise, so the threshold is raised instead.
Samples of magnitude 0 are left out of the mean, because a run of them (an ADC
dropout, or noise below one ADC step) would pull the mean to 0, and a
threshold of 0 blanks every other sample. A window that passes only such
samples raises the threshold as well. A window in which every sample is
blanked therefore doubles the threshold, and the +1 lets a threshold of 0
rise, so a threshold below the noise climbs back within a few windows. It
takes one window per doubling until the threshold passes most of the noise,
and the mean rule then brings it to its value. While windows blank more than
half of their samples the threshold keeps rising, so on noise whose level
holds from window to window it cannot stay at a value that blanks most of the
noise, whatever the hold.

The rule measures whatever passes. A stream in which more than half of the
samples carry one small magnitude other than 0 (a dropout that reads
(-1, -1), for example), or whose level changes from one window to the next,
can hold the threshold below its louder samples.

The reset factor of 16 puts the threshold at four times the mean magnitude of
the passed samples above 0. Noise of a few ADC LSB or more seldom crosses it.
With DC removal off, weaker noise leaves it at 64, four times the smallest
magnitude above 0. A lower factor puts the threshold inside the noise, where
every crossing starts a hold. A factor below 8 blanks part of the noise even
with no hold, and with a long hold a factor below 16 can blank much of it.

A pulse that blanks more than half of a window also raises the threshold, in
every window that it fills that far, so the rest of a long pulse passes once
the threshold has risen above it. The window should therefore be long
against the pulses. At the reset ``W`` of 16 it lasts 1.6 ms.

Every commit restarts the automatic threshold, so ``t`` is
``BLANK_CTRL.threshold`` from the committed sample until the first window
after the commit ends. It is also ``BLANK_CTRL.threshold`` whenever
``blank_auto`` is clear. ``BLANK_THRESH`` reads the threshold in force.

At the end of every window, when the number of samples blanked in that
window is larger than ``BLANK_AUTO.rate_limit``, ``BLANK_RATE`` is raised.

Notch filters
^^^^^^^^^^^^^

Each notch is a complex adaptive notch filter with the zero ``z`` on or near
the unit circle and the pole ``a * z``. The zero is kept as two 26-bit signed
words in units of ``2^-24`` (``zr``, ``zi``), and the filter uses
``zs = z >>> 10`` (16 bits, ``2^-14``). Per notch the state is ``z``, the
last two values ``f1``, ``f2`` of the resonator, the last error ``e1``
(each a pair of 16-bit words), the band power ``pow`` (32 bits, unsigned) and
the ``locked`` flag. The pole radius ``a`` (8 bits, units of ``2^-8``), the
step shift ``mu`` (0 to 31) and the power shift ``ps`` (0 to 15) come from
``NOTCHn_CTRL``. One sample ``x`` does, in this order:

.. code-block:: text

   pr = sat(rnd(zsr*f1r - zsi*f1i, 14), 17)
   pi = sat(rnd(zsr*f1i + zsi*f1r, 14), 17)
   fr = sat(xr + ((a*pr + 128) >>> 8), 16)
   fi = sat(xi + ((a*pi + 128) >>> 8), 16)
   er = sat(fr - pr, 16)
   ei = sat(fi - pi, 16)
   gr = e1r*f2r + e1i*f2i
   gi = e1i*f2r - e1r*f2i
   zr = sat(zr + (gr >>> mu), 26)
   zi = sat(zi + (gi >>> mu), 26)
   q  = f1r*f1r + f1i*f1i
   pow = pow + ((q - pow) >>> ps)
   f2 = f1, f1 = f, e1 = e
   out = applied ? (sat(er, 12), sat(ei, 12)) : x

The products are exact and the sums are formed in full width before the
shift. The LMS step and the band power use the error and resonator values
of earlier samples, so a new ``z`` is used from the second sample after the
one whose error produced it. ``q - pow`` is signed and ``pow`` never leaves
0 to ``2^31``. Whether the notch is applied to a sample is decided by its
mode and by the locked flag from before the sample.

The locked flag follows ``pow`` with a factor of two of hysteresis against
the threshold ``T`` of ``NOTCHn_DET``. It is set when ``pow > T`` and it is
cleared when ``pow < T >>> 1``, both tested after the sample's update. Each
change of a locked flag raises ``NOTCH_LOCK``.

``NOTCHn_CTRL.mode`` chooses what the notch does:

.. list-table::
   :header-rows: 1

   * - Mode
     - Adapts
     - Applied to the stream
   * - 0, off
     - no, state held
     - no
   * - 1, on
     - yes
     - always
   * - 2, auto
     - yes
     - while locked
   * - 3, watch
     - yes
     - never

A notch starts when its mode changes from 0 to another value. Its ``z`` is
then loaded from ``NOTCHn_INIT`` (16-bit words in units of ``2^-14``,
shifted left by 10), and ``f1``, ``f2``, ``e1``, ``pow`` and ``locked`` are
cleared before the first sample of the new mode.

Notch 2 filters the output of notch 1, so an interferer that notch 1 removes
is no longer in the input of notch 2. To keep the two notches off one
interferer while notch 1 is not applied, the notches are also compared after
every sample. When both are adapting and locked and
``|zs1r - zs2r| < SEP`` and ``|zs1i - zs2i| < SEP`` with ``SEP`` from
``NOTCH_SEP``, notch 2 restarts as described above (and its locked flag
falls, which raises ``NOTCH_LOCK``). You should set the two ``NOTCHn_INIT``
values near the two interferers you expect, for example the upper and lower
BOC(6,1) lobes.

Notch 1 sees the interferer of notch 2 as well, which would pull its LMS
minimum off its own interferer. It therefore adapts on the error at the
output of notch 2 (the cascade error) whenever notch 2 has removed the other
interferer from it. For this notch 1 keeps three more values, each cleared
when notch 1 starts: its resonator value ``f3`` from three samples back and
two cascade errors ``c1`` and ``c2`` with their flags ``v1`` and ``v2``
(each error a pair of 16-bit words). Its gradient takes ``c2`` and ``f3`` in
place of ``e1`` and ``f2`` while ``v2`` is set:

.. code-block:: text

   if v2:  gr = c2r*f3r + c2i*f3i
           gi = c2i*f3r - c2r*f3i
   else:   gr = e1r*f2r + e1i*f2i
           gi = e1i*f2r - e1r*f2i

The end of its sample also does ``f3 = f2``, ``c2 = c1`` and ``v2 = v1``,
before ``f2 = f1``.

Once notch 2 has taken the same sample, ``c1`` takes the ``er`` and ``ei``
of notch 2 for it (16 bits, before the 12-bit saturation), and ``v1`` is set
when notch 1 was applied to that sample and notch 2 was adapting (mode 1, 2
or 3). The value of ``c1`` is not used while ``v1`` is clear. The LMS step of
notch 1 on sample ``n`` therefore uses the cascade error of sample ``n - 2``,
one sample older than its own error would be, because the error of notch 2
on ``n - 1`` is formed only after notch 1 has issued the gradient of ``n``. Notch 1 adapts
on its own error while it is not applied (auto mode before it locks, or
watch mode) and while notch 2 is off, and notch 2 always adapts on its own
error. Like the rest of its state, these values hold while notch 1 is off.

The regressor ``f3`` is not filtered by notch 2, so the cascade step is
right only while notch 2 lies well away from the interferer of notch 1. The
start values and the separation rule keep it there.

``NOTCHn_Z`` reads ``zs``, and the tracked frequency is
``atan2(zsi, zsr) / (2 pi) * 40.92 MHz``. ``NOTCHn_POWER`` reads ``pow`` and
``NOTCHn_STATUS`` the locked and applied flags.

The notch is designed for the following performance, which the top-level
tests measure with the double-precision twin and report. The figures hold
for one CW with an amplitude of 1,000 input LSB (about 62 ADC LSB) 40 dB
above the noise in the 40.92 MHz band, with ``a = 230`` and ``mu = 8``,
measured over the samples 20,000 to 40,000 after the notch starts.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - tracked frequency error
     - at most 5 kHz
   * - interferer suppression (CW power in over CW power out)
     - at least 40 dB
   * - noise power at the output over noise power at the input
     - at most 1 dB
   * - tracking range of the start value
     - any CW from -18 to +18 MHz from a start value of 0
   * - frequency sweep that is tracked with 40 dB suppression
     - 1 MHz/ms

The figures also hold for two such CWs, one near each BOC(6,1) lobe, with
both notches in auto mode from start values near their own CWs. Each notch
is then measured on its own CW.

The step shift must follow the interferer level because the LMS update is
not normalized. A change of the CW amplitude by a factor of two needs a
change of ``mu`` by 2 for the same behaviour, and ``mu`` more than 2 below
``2 log2(A) - 12`` (``A`` the CW amplitude in input LSB) can make the loop
unstable.

AGC statistics and gain loop
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The statistics look at the requantizer input after its scale, so their
thresholds and the AGC target are in requantizer steps and the loop sets the
loading of the 4-bit requantizer whatever the scale. For the rail values
``u = x * s`` (``s`` the scale of ``FE_CTRL``, or 16 while the requantizer is
bypassed, see below) one sample has the
level ``l = max(|ui|, |qi|) >>> 8`` in sixteenths of a requantizer step.
A sample is high when ``l > AGC_CTRL.high`` and low when
``l < AGC_CTRL.low``.

The statistics run on every sample whether the gain loop is on or not, over
windows of ``2^W`` samples (``W = AGC_CTRL.window``, 8 to 24, where a
value outside that range acts as the nearer limit). A window starts at the first sample after a core
reset and at the sample on which a commit takes effect (see
`Register timing of the front end`_), and the next window starts right after
the last sample of the previous one. At the end of a window ``AGC_HIGH``,
``AGC_LOW`` and ``BLANK_WINDOW`` take the window's high, low and blanked
counts, ``AGC_WINDOWS`` counts up by one, and with ``FE_STAGE.agc`` set and
``FE_STAGE.agc_freeze`` clear the gain word steps once:

.. code-block:: text

   if high > (AGC_TARGET.high << (W - 8)):   gain = max(gain - 1, 0)
   elif low > (AGC_TARGET.low << (W - 8)):   gain = min(gain + 1, 63)

The targets are fractions in units of ``1/256`` of the window. A larger
gain word means more RF gain. Each change of the gain word is sent to
``agc_gain`` as a ``FE_GAIN`` write is. A ``FE_GAIN`` write replaces the gain
word at once, and the loop steps from the written value at the next window
end. The loop is off while ``FE_STAGE.agc`` is clear, which leaves the gain
word to the host.

Acquisition tap
^^^^^^^^^^^^^^^

The output of notch 2 goes to the acquisition engine as ``cg_fe_tap_t``:
the sample index ``n`` (64 bits, equal to the index of the sample's strobe)
and the two 12-bit rails, valid for one cycle per sample. The tap is taken
before the requantizer and is not affected by ``FE_CTRL``.

Requantizer
^^^^^^^^^^^

Each 12-bit rail ``x`` is mapped to a 4-bit value ``y`` in the range -7 to 7
with the unsigned scale ``s`` from ``FE_CTRL``:

.. code-block:: text

   u = x * s                                          (20 bits, exact)
   rounding 0:  v = (u + 2048) >>> 12
   rounding 1:  v = sign(u) * ((|u| + 2048) >> 12)
   y = clamp(v, -7, 7)

Rounding 1 (``FE_STAGE.round_sym``) is exactly symmetric around zero, as
the wipeoff tables are, and you should use it with a cleaned stream. Rounding
0 is the reset and rounds halves up. The reset scale 16 maps the full ADC
range onto -7 to 7. A sample is clipped when ``v`` of either rail is outside
-7 to 7, and ``REQ_CLIPS`` counts clipped samples (saturating at
``2^32 - 1``, cleared by any write).

With ``FE_STAGE.req_bypass`` set the requantizer ignores ``FE_CTRL`` and
``round_sym`` and works at the unit scale 16 with symmetric rounding, which
maps the full ADC range onto -7 to 7:

.. code-block:: text

   y = clamp(sign(x) * ((|x| + 128) >> 8), -7, 7)

The AGC statistics of a bypassed sample use ``s = 16`` as well, and
``REQ_CLIPS`` holds its value. Because the engines need 4-bit samples, the
bypass keeps a fixed mapping rather than passing the 12-bit word through.

Resets of the front end
^^^^^^^^^^^^^^^^^^^^^^^

A core reset clears every setting and state of the chain to its reset value.
An ADC reset alone only stops the samples. The chain keeps its settings and
state and goes on with the next sample that arrives, so a notch that tracks
an interferer before the reset still tracks it afterwards, and an AGC window
simply spans the gap. A reset of either domain never raises
``FIFO_OVERFLOW``.

Register timing of the front end
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``FE_CTRL`` and ``FE_GAIN`` act as soon as they are written. A ``FE_CTRL``
write is held until no sample lies between the requantizer multiply and the
front end output, so the new scale applies to every strobe that leaves the
timebase after the write's response, and the AGC statistics of a sample use
the scale of its requantization.

The stage settings (``FE_STAGE``, ``DC_CTRL``, ``BLANK_CTRL``,
``BLANK_AUTO``, ``AGC_CTRL``, ``AGC_TARGET``, ``NOTCHn_CTRL``,
``NOTCHn_INIT``, ``NOTCHn_DET`` and ``NOTCH_SEP``) are staged. A write
changes only the staged copy, which reads back. A write to ``FE_COMMIT``
makes all staged settings take effect together on one sample:

* with ``FE_COMMIT[0]`` clear, on the first sample that the pacer takes from
  the FIFO after the write's response
* with ``FE_COMMIT[0]`` set, on the sample whose index has the low 32 bits
  ``FE_APPLY``

Every stage then uses the new settings from that sample on, and the sample
with index ``FE_APPLIED`` is the first one. The commit also restarts the AGC
window and the automatic blanker threshold on that sample (see
`Pulse blanker`_). A commit is pending from the
write until its sample has left the chain, and ``FE_STATUS[3]`` reads 1
meanwhile. A write of ``FE_COMMIT[1]`` cancels a pending commit. While a
commit is pending, writes to staged registers, to ``FE_APPLY`` and a second
``FE_COMMIT`` without ``[1]`` answer SLVERR and change nothing.

The state registers (``DC_*``, ``BLANK_COUNT``, ``BLANK_THRESH``,
``NOTCHn_Z``, ``NOTCHn_POWER``, ``NOTCHn_STATUS``, ``REQ_CLIPS`` and the AGC
counts) change only when a sample passes their stage. When no samples
arrive, for example while the ADC domain is in reset, they hold the values
after the last sample.

A read of a state register returns the values that one sample left in it,
and every field of the register belongs to that sample (both words of
``NOTCHn_Z``, for example). The stages run ahead of the strobes, so this
sample lies between one sample before and three samples after the last
strobe issued before the read's response. Registers of different stages,
and the notch bits of ``FE_STATUS``, can belong to different samples.

A write that clears a counter (``BLANK_COUNT`` or ``REQ_CLIPS``) belongs to
one sample ``j`` of the same span as a read, from one sample before to three
samples after the last strobe issued before the write's response. The
counter then counts the samples after ``j`` that reach its stage, so sample
``j`` and every earlier sample are left out. Which sample of the span is
``j`` depends on the clock timing, and you should not rely on it. If you
need an exact count, clear the counter while its stage is off or no samples
arrive, or read it before and after an interval and take the difference.
No other front-end counter can be cleared by a write. The AGC counts,
``BLANK_WINDOW`` and ``AGC_WINDOWS`` are read-only.

A ``FE_GAIN`` write belongs to a sample of the same span. A window that
ends on or before that sample steps the old gain word, and the write then
replaces the result. A window that ends after it steps the written word.

Channel slot arithmetic
-----------------------

Every slot keeps the state below. The engine processes every slot once for
every strobe, in slot order, and the result equals the algorithm in
`Processing of one sample`_ run for each slot on every sample in order.

.. list-table:: Slot state
   :header-rows: 1

   * - Name
     - Width
     - Meaning
   * - ``active``
     - 1
     - the slot runs; after reset every slot is idle
   * - ``arming``
     - 1
     - a handoff is about to start (see `Host commands`_)
   * - ``carr_phase``
     - 32, unsigned
     - carrier phase in 2^-32 cycle
   * - ``carr_cycles``
     - 32
     - carrier cycle count; ``{carr_cycles, carr_phase}`` is the 64-bit
       accumulated carrier phase
   * - ``carr_freq``
     - 32
     - carrier phase increment per sample in 2^-32 cycle
   * - ``code_frac``
     - 32, unsigned
     - prompt code phase within the chip in 2^-32 chip
   * - ``code_freq``
     - 32, unsigned
     - code phase increment per sample in 2^-32 chip
   * - ``chip``
     - 14, unsigned
     - prompt chip index in the code, 0 to ``L - 1``
   * - ``chip_in_ms``
     - 10, unsigned
     - prompt chip within the millisecond, 0 to 1,022
   * - ``ms_in_code``
     - 4, unsigned
     - millisecond within the code period, 0 to ``code_ms - 1``
   * - ``mod33``
     - 6, unsigned
     - ``chip_in_ms`` modulo 33, the TMBOC mask index
   * - ``period_count``
     - 32, unsigned
     - code period count, counts code epochs
   * - ``overlay_index``
     - 11, unsigned
     - overlay bit of the current code period, 0 to ``overlay_len - 1``
   * - ``ms_count``
     - 5, unsigned
     - milliseconds completed since the last dump
   * - ``dump_due``
     - 1
     - the next sample is a dump sample
   * - ``rewound``
     - 1
     - a code step has moved the prompt back across a millisecond boundary
       that was already counted, and the prompt has not crossed it again
   * - ``dump_ms``, ``overlay_wipe``
     - 5, 1
     - dump period in ms and overlay wipe of the running integration
   * - ``next_dump_ms``, ``next_wipe``, ``next_valid``
     - 5, 1, 1
     - staged dump period and overlay wipe for the next integration
   * - ``acc[9]``
     - 2 x 26 each
     - complex accumulators
   * - ``saturated``
     - 1
     - an accumulator saturated during the running integration
   * - ``restart``
     - 1
     - a host command was applied during the running integration
   * - ``cmd_seq``
     - 4, unsigned
     - count of applied host commands, modulo 16
   * - ``state``, ``lock``, ``cn0``
     - 4, 2, 8
     - channel state, lock flags and C/N0 as last delivered
   * - ``prompt_overlay``
     - 1
     - overlay bit ``overlay_index`` of the prompt on the last correlated
       sample, whatever ``overlay_wipe`` is
   * - ``active_set``, ``shadow_set``, ``committed``
     - see `Channel settings`_
     - settings in use, settings written by the host, commit flag

The code length is ``L = 1023 * code_ms`` chips, so a code period is
``code_ms`` milliseconds (4,092 chips and 4 ms for the Galileo E1 codes,
10,230 chips and 10 ms for L1C). Every code length is a multiple of 33, so
the mask index restarts on every code epoch.

Carrier wipeoff
~~~~~~~~~~~~~~~

The carrier table is indexed by ``k = carr_phase[31:28]``:

.. list-table::
   :header-rows: 1

   * - ``k``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - ``cos``
     - 3
     - 2
     - 2
     - 1
     - -1
     - -2
     - -2
     - -3
     - -3
     - -2
     - -2
     - -1
     - 1
     - 2
     - 2
     - 3
   * - ``sin``
     - 1
     - 2
     - 2
     - 3
     - 3
     - 2
     - 2
     - 1
     - -1
     - -2
     - -2
     - -3
     - -3
     - -2
     - -2
     - -1

The values are ``round(3 cos(2 pi (k + 1/2) / 16))`` and the same for
``sin``. For a 4-bit sample ``(i, q)`` the wiped-off sample is

.. code-block:: text

   wi = i * cos[k] + q * sin[k]
   wq = q * cos[k] - i * sin[k]

which multiplies the sample by ``exp(-j theta)``. Both lie in -28 to 28.

Tap positions
~~~~~~~~~~~~~

The prompt position is ``(chip, code_frac)``. A tap with signed offset ``o``
in 1/64 chip has the position

.. code-block:: text

   t        = code_frac[31:26] + o            (signed, -96 to 159)
   dc       = t >>> 6                          (-2 to 2 chips)
   tap_frac = {t[5:0], code_frac[25:0]}
   tap_chip = chip + dc, wrapped into 0 .. L-1
   tap_mod  = mod33 + dc, wrapped into 0 .. 32
   epoch    = +1 if chip + dc >= L, -1 if chip + dc < 0, else 0

The pilot prompt, BOC(6,1) prompt and data prompt use offset 0. The other
taps use the offsets of the active set: VE, E, L and VL for the pilot taps
and E6 and L6 for the BOC(6,1) early and late taps. Offsets are limited to
-96 to 96 (1.5 chips).

Replica signs
~~~~~~~~~~~~~

Every sign below is +1 for a 0 bit and -1 for a 1 bit.

.. code-block:: text

   code  = pilot code bit tap_chip           (data code bit for the data tap)
   b11   = tap_frac[31]
   v     = (12 * tap_frac[31:16]) >> 16      (0 to 11)
   b61   = v[0] XOR b6_invert
   ovl   = overlay bit (overlay_index + epoch) mod overlay_len, if overlay_wipe, else 0
   mask  = mask bit tap_mod

The replica value ``r`` of each tap is -1, 0 or +1:

.. list-table::
   :header-rows: 1

   * - Taps
     - Setting
     - ``r``
   * - pilot VE, E, P, L, VL
     - ``pilot_sel`` 0, BOC(1,1)
     - ``code * b11 * ovl``
   * -
     - ``pilot_sel`` 1, BOC(6,1)
     - ``code * b61 * ovl``
   * -
     - ``pilot_sel`` 2, BOC(1,1) blanked on mask chips
     - 0 where ``mask`` is 1, else ``code * b11 * ovl``
   * -
     - ``pilot_sel`` 3, BOC(6,1) blanked off mask chips
     - ``code * b61 * ovl`` where ``mask`` is 1, else 0
   * - BOC(6,1) E6, P6, L6
     - ``b6_blank`` 0
     - ``code * b61 * ovl``
   * -
     - ``b6_blank`` 1
     - ``code * b61 * ovl`` where ``mask`` is 1, else 0
   * - data prompt
     - always
     - ``data code * b11`` at the prompt, no overlay and no blanking

Accumulation
~~~~~~~~~~~~

Each tap adds ``r * wi`` and ``r * wq`` to its accumulator, in that order of
rails, and the sum saturates to the 26-bit range -33,554,432 to 33,554,431.
A sum that is clamped sets ``saturated``.

Processing of one sample
~~~~~~~~~~~~~~~~~~~~~~~~

For sample ``n`` a slot performs the steps below in order. Each step sees the
results of the steps before it.

1. Dump. If ``dump_due`` is set, the slot emits a dump record (see
   `Dump record`_) with the accumulators as they stand, then clears the
   accumulators, ``saturated``, ``restart`` and ``ms_count``. If
   ``committed`` is set, ``active_set`` takes ``shadow_set`` and
   ``committed`` is cleared. If ``next_valid`` is set, ``dump_ms`` and
   ``overlay_wipe`` take ``next_dump_ms`` and ``next_wipe`` and
   ``next_valid`` is cleared. ``dump_due`` is cleared.
2. Loop update. A pending loop update whose apply sample is ``n`` is taken
   from the pending register and applied, its phase steps and overlay step
   included (see `Loop updates`_).
3. Host command. A pending host command whose apply sample is ``n`` is
   executed and leaves the pending register. A pending handoff whose apply
   sample is ``n + 32`` starts arming instead and stays pending.
4. Step boundary. If ``active`` is set and ``arming`` is clear, the slot
   checks whether the code steps of steps 2 and 3 carried the prompt across
   a millisecond boundary, and may emit a step dump (see `Step boundaries`_).
5. Measurement. If the strobe carries the epoch flag, the slot writes its
   measurement latch (see `Measurements`_).
6. Correlation. If ``active`` is set and ``arming`` is clear, the nine
   replica values are formed from the current position and each
   accumulator adds its product with the wiped-off sample. The overlay bit
   ``overlay_index`` is copied into ``prompt_overlay``.
7. Advance. If ``active`` is set and ``arming`` is clear, the NCOs advance:

   .. code-block:: text

      {carr_cycles, carr_phase} += sign_extend(carr_freq)
      {carry, code_frac}         = code_frac + code_freq
      if carry:
          chip += 1, mod33 += 1 (wrap at 33), chip_in_ms += 1
          if chip_in_ms == 1023:                       (millisecond boundary)
              chip_in_ms = 0, mod33 = 0, ms_in_code += 1
              epoch = (ms_in_code == code_ms)
              if epoch:
                  ms_in_code = 0, chip = 0, period_count += 1
                  overlay_index += 1 (wrap at overlay_len)
              if rewound:
                  rewound = 0
              else:
                  ms_count += 1
                  dump_due = (ms_count >= dump_ms) or (epoch and dump_ms <= code_ms)

``ms_count`` saturates at 31. A dump is therefore on the first sample of a
millisecond, the sample on which the prompt has just crossed the boundary,
and it ends the integration on the sample before it. The accumulators
restart with the dump sample itself. When the dump period does not exceed the
code period, every code epoch also ends an integration, so integrations stay
aligned to the code epoch. A longer dump period is aligned to the code
epoch when the integration before it ended on a code epoch and the period is
a multiple of the code period. The channel controller changes the period
only at such a dump.

Phase steps
~~~~~~~~~~~

A carrier phase step ``d`` (32 bits, signed) adds ``sign_extend(d)`` to
``{carr_cycles, carr_phase}``. A code phase step ``s`` (8 bits, signed, in
1/64 chip, -2 to +1.98 chips) moves the prompt by ``s`` sixty-fourths of a
chip: ``code_frac[31:26]`` takes the low six bits of
``code_frac[31:26] + s`` and the chip counters move by the carry, which is
-2 to 2 chips. ``chip``, ``chip_in_ms``, ``mod33``, ``ms_in_code``,
``period_count`` and ``overlay_index`` all wrap in both directions as they
do when the NCO advances. A step never sets ``dump_due``. Whether it
counts a millisecond or ends an integration is decided in step 4, as
`Step boundaries`_ describes.

An overlay step ``v`` (11 bits, unsigned, below ``overlay_len``) sets
``overlay_index = (overlay_index + v) mod overlay_len``. It is applied
before the code phase step of the same sample, and because both are
additions modulo ``overlay_len`` the order does not change the result. A
step of ``overlay_len`` or more gives an undefined overlay index.

After a non-zero overlay step the slot refetches its overlay bits from the
code memory. For 32 samples after the step, a correlation with
``overlay_wipe`` set and the ``prompt_overlay`` bit are undefined for that
channel. The code bits are not refetched, so the correlations stay exact
while ``overlay_wipe`` is clear. The channel controller issues a non-zero
step only while ``overlay_wipe`` is clear, together with a staged
``next_wipe`` of 1, so the wipe starts at the next dump, at least 1 ms
later.

Step boundaries
~~~~~~~~~~~~~~~

A slot counts every millisecond boundary of its code phase once and dumps
at most once for it. The NCO crosses a boundary in step 7, and a code step
can cross one in step 4.

Step 4 runs when ``active`` is set and ``arming`` is clear after step 3,
and a sample on which a handoff executes is skipped. It takes the code steps
that steps 2 and 3 applied on the sample as one move. A discarded update
and a command other than an NCO command contribute no step. Let ``f`` be
``code_frac[31:26]`` and ``u`` be ``chip_in_ms``, both as they stood before
step 2, and ``s2`` and ``s3`` the two steps in 1/64 chip (0 when absent).
The move in chips and its crossing are:

.. code-block:: text

   c = (f + s2 + s3) >>> 6                   (-4 to 4)
   forward = (u + c >= 1023)
   back    = (u + c < 0)

Step 4 then acts as follows. At most one of the two crossings occurs,
because a millisecond is 1,023 chips long.

* ``back``: ``rewound`` is set. ``ms_count`` and ``dump_due`` do not change,
  and the samples up to the second crossing of the boundary go into the
  running integration.
* ``forward`` with ``rewound`` set: ``rewound`` is cleared and nothing else
  changes, because the boundary was counted before.
* ``forward`` with ``rewound`` clear: the boundary is counted.
  ``ms_count`` is incremented (saturating at 31). The crossing is an epoch
  when ``ms_in_code`` before step 2 was ``code_ms - 1``. If ``ms_count >=
  dump_ms``, or the crossing is an epoch and ``dump_ms <= code_ms``, the slot
  emits a step dump on sample ``n``. ``ms_count``, ``dump_ms`` and
  ``code_ms`` are taken as they stood before step 2.

A step dump ends the integration on sample ``n - 1``, so it holds only
samples correlated before the steps of sample ``n``, and sample ``n`` is the
first sample of the next integration. Its record takes every field as a dump
of step 1 on sample ``n`` would (as the slot stood after step 1 and before
step 2), except ``period_count``, ``ms_in_code`` and ``overlay_index``,
which are taken after step 3. In particular it carries the ``cmd_seq`` and
``restart`` from before the host command of sample ``n``. After the record
is emitted:

.. code-block:: text

   acc = 0, saturated = 0, ms_count = 0
   restart = 1 if a host command was executed in step 3 of sample n, else 0
   if committed:  active_set = shadow_set, committed = 0
   if next_valid: dump_ms = next_dump_ms, overlay_wipe = next_wipe, next_valid = 0

The copy and the staged period therefore take effect after the steps of the
sample. The steps wrap their counters with the set in force before the
copy, and a period staged by the update or the command of sample ``n``
applies from the step dump on.

A dump of step 1 and a step dump never fall on one sample. On a dump sample
the prompt is in chip 0 of its millisecond, and a forward crossing needs
``u`` of at least 1,019. The dump of step 1 is decided on the phase before
the steps. A step back on the same sample crosses the boundary that has just
dumped and sets ``rewound``, so the NCO's next crossing of that boundary
does not dump again.

``rewound`` is one bit. A back crossing while it is set leaves it set, so
after two back crossings the first forward crossing is not counted and the
second is. Reaching a second boundary back takes more than 1,019 chips of
steps with the code NCO nearly stopped. A handoff clears ``rewound``, so a
step back from the handoff position treats the boundary behind it as
counted. A stop leaves ``rewound`` as it is.

A step therefore never makes two dumps of one slot within a millisecond.

Channel settings
----------------

The settings in the table below are written to a shadow set and used from
the active set. A write to ``SET_COMMIT`` marks the shadow set as
committed. The next dump or handoff arming of the slot copies the whole
committed shadow set into the active set and clears the commit. A setting
written but never committed is never used. While a commit is outstanding,
every write to a setting register or to ``SET_COMMIT`` answers SLVERR and
changes nothing, so one integration never mixes two sets and the TLP always
processes a dump with the settings that match its replica.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``pilot_sel``
     - 2
     - pilot tap replica, see `Replica signs`_
   * - ``b6_blank``
     - 1
     - blank the BOC(6,1) taps off the mask chips
   * - ``b6_invert``
     - 1
     - invert the BOC(6,1) subcarrier (CBOC('-') pilots)
   * - ``code_ms``
     - 4
     - code period in ms, 1 to 10
   * - ``overlay_len``
     - 12
     - overlay length in bits, 1 to 2,048
   * - ``mask``
     - 33
     - TMBOC mask, bit ``j`` set where chips with ``chip mod 33 = j`` carry
       BOC(6,1)
   * - ``off_ve``, ``off_e``, ``off_l``, ``off_vl``, ``off_e6``, ``off_l6``
     - 8 each
     - tap offsets in 1/64 chip, -96 to 96
   * - ``rho``, ``beta``
     - 16 each
     - dual-correlator weights used by the TLP
   * - ``tlp_mode``
     - 8
     - discriminator and loop mode used by the TLP
   * - ``coef_bank``
     - 1
     - coefficient bank used by the TLP, which refuses writes to it while
       it is busy (see `Loop coefficients`_)

The reset value of both sets is all zeros except ``code_ms`` = 4 and
``overlay_len`` = 25.

A new ``code_ms`` or ``overlay_len`` must reach a running channel through a
handoff, which refills the code window for it. If a commit changes either
on a running channel at a dump, that channel gives undefined correlations
until its next handoff, and no other channel is affected.

Host commands
-------------

The host programs a command in the ``CMD_*`` registers of a channel and
issues it by writing its kind to ``CMD_ISSUE``. The write copies the
parameters into the slot's pending command register together with the apply
sample ``a`` from ``CMD_APPLY``. The write is refused with SLVERR, and
nothing changes, when a command is already pending, when the kind is 0, or
when the apply sample is not far enough ahead. With ``m`` the index of the
last strobe the engine processed before the write, the distance
``(a - m) mod 2^32`` must lie from 64 to 2^31 - 1. Before the first strobe
after a core reset, ``m`` is taken as -1. A command is therefore
never applied late, and a command whose time has passed is refused rather
than blocking the channel.

A pending command is executed on the sample whose index has the low 32 bits
``a``, in step 3, after the loop update of that sample. Every executed
command increments ``cmd_seq`` and sets ``restart``.

.. list-table::
   :header-rows: 1

   * - Kind
     - Name
     - Effect at the apply sample
   * - 1
     - handoff
     - Starts the channel at a new code phase. See below.
   * - 2
     - NCO
     - ``carr_freq`` and ``code_freq`` take ``CMD_CARR_FREQ`` and
       ``CMD_CODE_FREQ``. The carrier step ``CMD_CARR_PHASE`` and the code
       step ``CMD_CODE_STEP`` are added as phase steps, and a code step
       across a millisecond boundary is handled in step 4. If
       ``CMD_DUMP.stage`` is set, ``next_dump_ms`` and ``next_wipe`` take
       ``CMD_DUMP`` and ``next_valid`` is set.
   * - 3
     - stop
     - ``active`` and ``arming`` are cleared, ``state`` becomes 0 (idle),
       ``lock`` and ``cn0`` become 0, ``dump_due`` is cleared and a pending
       loop update is dropped. No dump is emitted, and the accumulators
       keep their values until the next handoff clears them.

A handoff refills the channel's code window before its start sample. On the
sample ``a - 32`` the slot sets ``arming``, which stops its accumulation, its
NCOs and its dumps, and drops a pending loop update. A dump that is due on
that sample is still emitted in step 1. If
``committed`` is set, the shadow set is copied into the active set. The window
is then refilled with the new code length for the new code phase. On the
sample ``a`` the handoff sets:

.. code-block:: text

   active = 1, arming = 0
   carr_phase = CMD_CARR_PHASE, carr_cycles = 0
   carr_freq = CMD_CARR_FREQ, code_freq = CMD_CODE_FREQ
   code_frac = CMD_CODE_FRAC
   chip_in_ms, ms_in_code = CMD_CODE_POS
   chip = 1023 * ms_in_code + chip_in_ms, mod33 = chip_in_ms mod 33
   period_count = CMD_PERIOD, overlay_index = CMD_OVERLAY
   dump_ms, overlay_wipe = CMD_DUMP, next_valid = 0
   ms_count = 0, dump_due = 0, rewound = 0
   acc = 0, saturated = 0, restart = 1
   state = 2 (pull-in), lock = 0, cn0 = 0

The partial integration of the channel's previous use is discarded without a
dump. A handoff with ``chip_in_ms`` above 1,022, ``ms_in_code`` not below
the active ``code_ms``, ``overlay_index`` not below ``overlay_len`` or a
dump period outside 1 to 20 gives undefined correlations on that channel
only.

Loop updates
------------

Each slot has one pending loop update register, separate from the pending
command register. An update record (see `Update record`_) names its apply
sample, which the tracking loops set to the dump sample plus 512. In step 2
of the apply sample the slot takes the update out of the register and
applies it as follows:

* If the update's ``cmd_seq`` differs from the slot's ``cmd_seq``, a host
  command was applied after the dump it was computed from. The update is
  dropped whole and ``UPDATE_DISCARD`` is set in ``CH_FLAGS``. The loops
  have seen no dump of the new setting yet, so their frequencies and steps
  belong to the old one.
* Otherwise ``carr_freq`` and ``code_freq`` take the update's words, the
  carrier, code and overlay steps are added (see `Phase steps`_),
  ``next_dump_ms`` and ``next_wipe`` take
  the update's fields and ``next_valid`` is set, and ``state``, ``lock`` and
  ``cn0`` take the update's fields.

Steps 2 and 3 also run on idle and arming slots, so an update or an NCO
command changes the words of an idle slot, and a stop of an idle slot still
increments ``cmd_seq``.

An update that reaches the slot after the slot has processed its apply
sample is applied on the next sample the slot processes and raises the
sticky ``LATE_UPDATE`` flag of the channel and of ``IRQ_STATUS``. An update
that arrives while another is pending replaces it and raises
``UPDATE_OVERRUN``. When an update and a host command fall on one sample the
update is applied first, so frequencies from the host replace the loop's and
phase steps add. Their code steps make one move, and step 4 makes at most one
step dump for it.

A host command whose code step carries the prompt forward across a boundary
that ends the integration makes a step dump on its apply sample ``a``. That
dump holds only samples from before the command and carries the
``cmd_seq`` from before it, which is one less (modulo 16) than the slot's
``cmd_seq`` from step 3 of sample ``a`` on. The update computed from it
names the apply sample ``a + 512`` and is dropped there with
``UPDATE_DISCARD``, so it never replaces the words of the command. The dump
after it carries the new ``cmd_seq`` and ``restart`` set, and its update is
applied. A forward step of a loop update makes the same step dump, and its
update is applied as usual unless a host command came in between.

Records
-------

Dump record
~~~~~~~~~~~

``cg_dump_t`` carries one dump of one slot. The dump arbiter takes dumps
round-robin from the four engines and passes them on in the order each
engine emitted them.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Content
   * - ``channel``
     - 6
     - channel number ``10 * engine + slot``
   * - ``sample``
     - 64
     - the dump sample ``n``, the first sample of the next integration
   * - ``period_count``, ``ms_in_code``, ``overlay_index``
     - 32, 4, 11
     - prompt counters at the start of sample ``n``, or after step 3 for a
       step dump
   * - ``carr_freq``, ``code_freq``
     - 32 each
     - NCO words in force on sample ``n - 1``
   * - ``settings``
     - ``cg_settings_t``
     - the active set of the finished integration
   * - ``dump_ms``, ``overlay_wipe``
     - 5, 1
     - of the finished integration
   * - ``saturated``, ``restart``
     - 1 each
     - of the finished integration
   * - ``cmd_seq``
     - 4
     - the slot's ``cmd_seq`` at the start of sample ``n``
   * - ``state``
     - 4
     - the slot's ``state`` at the start of sample ``n``, before the loop
       update of step 2; the first dump after a handoff carries 2
   * - ``overlay_bit``
     - 1
     - ``prompt_overlay`` at the start of sample ``n``, which is the raw
       overlay bit of the prompt's code period on sample ``n - 1``, the
       last sample of the finished integration
   * - ``acc[0..8]``
     - 2 x 26 each
     - VE, E, P, L, VL, E6, P6, L6 and data prompt, ``i`` then ``q``

Every field above is the same for a dump of step 1 and a step dump, except
where the table says otherwise (see `Step boundaries`_).

An engine holds one dump per slot. A slot that dumps while its previous
dump has not been taken drops the new dump and raises the sticky
``DUMP_OVERRUN`` flag of the channel and of ``IRQ_STATUS``.

The arbiter passes the dumps into a queue of four dumps in front of the
TLP, so a dump leaves its engine within a few cycles while the queue has
room. The TLP takes at most one dump every 64 cycles and holds a second dump
of a channel until the first has left its pipeline. A dump is therefore
dropped only when the queue stays full from one dump of a slot to the next.
Forty dumps on one sample leave the queue within 40 x 64 cycles (256
samples). Two dumps of one slot are more than 900 samples apart, because
they are at least 1,019 chips of prompt movement apart, the code NCO moves
the prompt by less than a chip per sample, and host commands add at most
1.98 chips per 64 samples. ``DUMP_OVERRUN`` therefore never occurs.

Update record
~~~~~~~~~~~~~

``cg_update_t`` carries one loop update to one slot.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Content
   * - ``channel``
     - 6
     - target channel
   * - ``apply``
     - 32
     - low 32 bits of the apply sample
   * - ``cmd_seq``
     - 4
     - copied from the dump the update was computed from
   * - ``carr_freq``, ``code_freq``
     - 32 each
     - new NCO words
   * - ``code_step``
     - 8
     - code phase step in 1/64 chip
   * - ``carr_step``
     - 32
     - carrier phase step in 2^-32 cycle
   * - ``overlay_step``
     - 11
     - overlay step, unsigned, below ``overlay_len``
   * - ``dump_ms``, ``overlay_wipe``
     - 5, 1
     - for the next integration
   * - ``state``, ``lock``, ``cn0``
     - 4, 2, 8
     - channel state, lock flags (bit 0 phase lock, bit 1 code lock) and
       C/N0 in dB-Hz

Measurements
~~~~~~~~~~~~

The timebase raises the epoch flag on one strobe. Every slot, idle or
active, then writes its measurement latch in step 5 with ``active``,
``state``, ``lock``, ``cn0``, ``period_count``, ``chip``, ``code_frac``,
``carr_cycles`` and ``carr_phase`` as they stand after steps 1 to 4. The
latches have two banks. An epoch fills a free bank for all 40 channels at
once and marks it full. An epoch that finds both banks full is dropped
whole, increments ``EPOCH_DROPS`` and raises ``EPOCH_DROP``. The host reads
the oldest full bank through the ``MEAS_*`` registers and frees it with
``MEAS_RELEASE``. With measurement records enabled the record writer reads
and frees the banks instead, as `Measurement records`_ describes.

Tracking-loop processor
-----------------------

The tracking-loop processor (TLP) turns each dump into the frequency words and
phase steps of a loop update. It is one time-shared datapath for all 40
channels, and every dump takes the same steps, so the results below are
exact and depend only on the dump record, the channel's coefficients and the
channel's loop state. The TLP takes the dumps from the dump arbiter, and
its results pass through the lock estimators (see `Lock estimators`_) and
the channel controller, which sends the loop update of each dump to the
engine of its channel. Every link of this chain is a valid and ready stream
that drops nothing, and every unit passes its results on in the order of
the dumps.

The TLP reads the mode from ``tlp_mode`` of the dump's settings:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Values
   * - [1:0]
     - code discriminator
     - 0 dot product, 1 early-minus-late power, 2 double delta, 3 TM61
   * - [2]
     - combine
     - 1 forms E, P and L by the dual-correlator combination
   * - [4:3]
     - carrier discriminator
     - 0 Costas (two-quadrant), 1 pilot PLL (four-quadrant), 2 FLL only
   * - [5]
     - FLL assist
     - 1 adds the FLL terms to the carrier filter
   * - [6]
     - coefficient set
     - 0 pull-in, 1 track
   * - [7]
     - closed loop
     - 1 produces an update for the dump, 0 drops the dump after the loop
       state is written

The channel state carried by the dump (``state``) overrides part of the
mode. When it is pull-in (2), overlay sync (3) or reacquisition (5), the
TLP uses the Costas discriminator, FLL assist on and coefficient set 0,
which is ``tlp_mode[6:3] = 4'b0100``, whatever those bits hold. The code
discriminator, combine and closed loop bits are always taken from
``tlp_mode``. In every other state ``tlp_mode`` is used as written.

Normalization
~~~~~~~~~~~~~

The eighteen 26-bit rails ``v`` of the nine taps share one exponent. With
``mag(v) = v`` for ``v >= 0`` and ``-v - 1`` otherwise, ``M`` the OR of all
eighteen ``mag(v)`` and ``bits(M)`` its bit length, the shift is
``s = max(0, bits(M) - 15)`` and every rail becomes ``x = v >>> s``, a
16-bit value. ``x_VE`` to ``x_DP`` below name the normalized taps.

Combination
~~~~~~~~~~~

With combine set, each rail of E, P and L is

.. code-block:: text

   y_t = clamp((rho * x_t + beta * x_t6 + 8192) >>> 14, -32768, 32767)

where ``t6`` is the BOC(6,1) tap at the same offset (E6, P6 and L6) and
``rho`` and ``beta`` come from the dump's settings (two's complement, 2^14 is
1.0). Without combine, ``y_t = x_t``.

Code discriminators
~~~~~~~~~~~~~~~~~~~

Each discriminator forms a numerator ``N`` and a denominator ``D`` from
exact integer products. A positive result means that the incoming code is
ahead of the prompt.

.. list-table::
   :header-rows: 1

   * - Mode
     - ``N``
     - ``D``
   * - dot product
     - ``(y_L - y_E) . y_P``
     - ``y_P . y_P``
   * - early-minus-late power
     - ``y_L . y_L - y_E . y_E``
     - ``y_L . y_L + y_E . y_E``
   * - double delta
     - ``((y_L - y_E) - ((x_VL - x_VE) >>> 1)) . y_P``
     - ``y_P . y_P``
   * - TM61
     - ``(x_L6 - x_E6) . x_P``
     - ``x_P . x_P``

Here ``a . b`` is ``a_i * b_i + a_q * b_q`` and differences and shifts are
taken rail by rail. The code error is
``e_c = clamp(trunc(N * 2^16 / D), -2^17, 2^17 - 1)``, truncated toward
zero, and 0 when ``D`` is 0.

The very early and very late taps have no BOC(6,1) partners, so the double
delta always takes ``x_VE`` and ``x_VL`` uncombined. With combine set, its
wide pair then correlates a different waveform than ``y_E`` and ``y_L`` and
no longer cancels their far lobes, which biases the code error under
multipath. Use the double delta with combine 0, where all five pilot taps
carry the replica that ``pilot_sel`` selects.

Carrier discriminators
~~~~~~~~~~~~~~~~~~~~~~

Angles are 32-bit two's complement values in 2^-32 cycle. The CORDIC in
vectoring mode takes a 16-bit pair ``(a, b)`` and returns the angle of
``a + jb``:

.. code-block:: text

   if a < 0:  x = -a, y = -b, z = (four-quadrant ? 2^31 : 0)
   else:      x = a,  y = b,  z = 0
   x = x << 6, y = y << 6                        (26-bit signed)
   for k = 0 .. 23:
       if y >= 0: x, y, z = x + (y >>> k), y - (x >>> k), z + A[k]
       else:      x, y, z = x - (y >>> k), y + (x >>> k), z - A[k]
   angle = z  (modulo 2^32)

with ``A[k] = round(2^32 * atan(2^-k) / (2 pi))``. The four-quadrant form
returns the full angle, and the two-quadrant form the angle of ``a + jb``
or of ``-a - jb``, whichever lies in the right half-plane.

* The phase error ``e_p`` is the angle of ``y_P``: two-quadrant for Costas,
  four-quadrant for the pilot PLL, and 0 in FLL-only mode.
* The FLL uses the previous prompt ``p`` of the channel, kept in the loop
  state: ``dot = p_i * y_P,i + p_q * y_P,q`` and
  ``cross = p_i * y_P,q - p_q * y_P,i``. The pair is normalized to 16 bits
  with the shift rule of `Normalization`_, and ``e_f`` is the two-quadrant
  angle of ``dot + j cross``. ``e_f`` is 0 when no previous prompt is kept, and when the FLL is
  neither assisting nor the carrier discriminator.

Loop filters
~~~~~~~~~~~~

Every gain is a coefficient word with a signed 16-bit mantissa ``m`` and a
6-bit shift ``h``, and it scales an error ``e`` exactly as

.. code-block:: text

   term(e, m, h) = (e * m + (h > 0 ? 2^(h-1) : 0)) >>> h

The coefficients come from the channel's coefficient bank ``coef_bank`` and
the set named by ``tlp_mode``. The loop state of the channel is the rate
integrator ``R`` (48 bits), the proportional code term ``K`` (32 bits) and
the previous prompt. A dump flagged as a restart first clears all three, so
the frequency words of the dump, which are the loop's frequency integrators,
seed the loops after a handoff. A dump whose ``state`` is 5
(reacquisition) that is not a restart reads ``R`` and ``K`` as 0 and keeps the
previous prompt. The controller replaces the words of such a dump's update by
its own coasting words, so the integrators must not carry into the update
that ends the reacquisition. With ``Fd`` and ``Cd`` the dump's carrier and
code words:

.. code-block:: text

   R'   = clamp48(R + term(e_p, k_r) + term(e_f, k_fr))
   F'   = clamp32(Fd + (R' >>> 16) + term(e_p, k_f) + term(e_f, k_ff))
   step = clamp32(term(e_p, k_p))
   aid  = ((F' - Fd) * 2788952) >>> 32
   C'   = (Cd - K) + aid + term(e_c, k_ci)
   K'   = term(e_c, k_cp)
   code = clamp(C' + K', 0, 2^32 - 1)

The third-order PLL is the rate integrator, the carrier word and the
proportional phase step. ``K'`` enters ``code`` whole and is clamped to
the signed 32-bit range when it is kept in the loop state. A carrier
discriminator value of 3 acts as 2. The second-order DLL keeps its integrator in the
code word less the last proportional term, and carrier aiding adds the
change of the carrier word divided by 1,540, the ratio of the L1 carrier to
the chip rate. The loop state then takes ``R'``, ``K'`` and ``y_P``.

The update for the dump carries ``carr_freq = F'``, ``code_freq = code``,
``carr_step = step``, no code step, and the apply sample
``sample + 512``. The double-precision twin runs the same equations on real
numbers with no shift, rounding or clamping, an exact arctangent and an
exact quotient.

Loop information
~~~~~~~~~~~~~~~~

Every TLP result carries ``info`` (``cg_loop_info_t``) for the lock
estimators and the channel controller. The TLP copies it from the dump
unchanged, except for the rails, which are the normalized taps before any
combination.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Source
   * - ``state``
     - 4
     - ``state`` of the dump, as received (before the mode override)
   * - ``ms_in_code``, ``overlay_index``, ``overlay_bit``
     - 4, 11, 1
     - the dump fields of the same names
   * - ``code_ms``, ``overlay_len``, ``off_ve``, ``off_vl``
     - 4, 12, 8, 8
     - the dump's settings
   * - ``saturated``
     - 1
     - ``saturated`` of the dump
   * - ``ve_i``, ``ve_q``, ``p_i``, ``p_q``, ``vl_i``, ``vl_q``
     - 16 each
     - ``x_VE``, ``x_P`` and ``x_VL`` of `Normalization`_, never combined

Channel controller
------------------

The channel controller takes every lock estimator result, which is the TLP
result of one dump together with its lock flags, C/N0 and PLI, in dump
order. It runs the channel's state rules on it and issues at most one loop
update per dump. The controller does not store the channel state. It uses
the ``state`` field of the dump, which the slot took from the last applied
update or from a handoff, and it keeps only its own counters per channel.
Below, ``r`` is the TLP result, ``i = r.info``, ``lock``, ``cn0_valid``,
``cn0`` and ``pli`` are the lock estimator's fields, and names in capitals
are the register fields of `Lock estimators and channel controller`_ and
`Channel loop registers`_.

.. list-table:: Channel states
   :header-rows: 1

   * - State
     - Name
     - Integration staged by the controller
     - Updates
   * - 0
     - idle
     - none
     - none
   * - 1
     - waiting for the handoff start
     - none
     - none
   * - 2
     - pull-in
     - 1 ms, overlay wipe off
     - every processed dump
   * - 3
     - overlay sync
     - ``i.code_ms``, overlay wipe off
     - every processed dump
   * - 4
     - lock
     - ``TRACK_MS`` (``i.code_ms`` when ``TRACK_MS`` is not a multiple of
       it), overlay wipe on
     - every processed dump
   * - 5
     - reacquisition
     - 1 ms, overlay wipe off
     - every processed dump
   * - 6
     - lost
     - 1 ms, overlay wipe off
     - only the update that enters it

A handoff puts the channel in pull-in. You should issue it with a dump
period of 1 ms and overlay wipe off in ``CMD_DUMP``, and with the overlay
index in ``CMD_OVERLAY`` when you know it. States 7 to 15 behave as idle.

Dumps that are processed
~~~~~~~~~~~~~~~~~~~~~~~~

Every result, in any state, writes ``lock``, ``cn0`` and ``pli`` to the
channel's ``LOCK_STATUS``. A result is processed only when ``i.state`` is 2
to 5 and ``r.closed_loop`` is 1. A result that is not processed changes
nothing else and gives no update, even when it is a restart. Channels in
idle, waiting and lost therefore keep their counters and the words of the
last update until the next handoff, and a closed-loop bit of 0 freezes the
controller for that channel.

The controller keeps the fields below for every channel. A core reset
clears all of them, and so does a processed result with ``r.restart`` set,
before anything else is done with it.

.. list-table:: Controller state of one channel
   :header-rows: 1

   * - Field
     - Width
     - Content
   * - ``pull_count``
     - 16
     - dumps in pull-in and overlay sync, saturating
   * - ``qual``
     - 8
     - consecutive pull-in dumps with ``lock`` = 3, saturating
   * - ``loss``
     - 8
     - ms of consecutive lock dumps with ``lock`` not 3, saturating
   * - ``early``, ``late``
     - 8 each
     - bump-jump counters, 0 to 255
   * - ``ovl_count``, ``ovl_agree``
     - 8 each
     - overlay periods collected and, in confirmation, sign agreements
   * - ``ovl_signs``, ``ovl_bits``
     - 32 each
     - collected prompt signs and overlay bits, bit ``k`` from period ``k``
   * - ``next_entry``, ``dwell``
     - 4, 8
     - next reacquisition pattern entry and dumps spent on the current one
   * - ``good_carr``, ``good_code``
     - 32 each
     - last good frequency words
   * - ``last_state``
     - 4
     - state of the last update issued
   * - statistics
     - see `Channel loop registers`_
     - ``STATE_ENTRIES``, jump counts and the last overlay decision

A state change clears ``qual``, ``loss``, ``early``, ``late`` and the four
overlay fields. It also clears ``pull_count``, except between pull-in and
overlay sync, so the pull-in time limit covers failed overlay attempts.
``next_entry`` is cleared on entry to lock.

Every processed result is handled in this order:

.. code-block:: text

   if r.restart: clear the channel's controller state
   if r.restart or (i.state in 2..4 and lock == 3):
       good_carr = r.carr_freq, good_code = r.code_freq
   u = base update
   run the rules of state i.state, which set the new state and may change u
   u.state = new state
   u.dump_ms, u.overlay_wipe = the integration of the new state (table above)

The base update is:

.. code-block:: text

   channel = r.channel            apply = r.sample[31:0] + 512 (modulo 2^32)
   cmd_seq = r.cmd_seq            lock = lock, cn0 = cn0
   carr_freq = r.carr_freq        code_freq = r.code_freq
   carr_step = r.carr_step        code_step = 0, overlay_step = 0

Sums and comparisons below are exact integers unless they are marked
modulo 2^32. Counters named saturating stop at their largest value.

Pull-in
~~~~~~~

Pull-in waits for both lock flags and then aligns the dumps to the code
epoch before the dump period grows. This alignment is the bit sync, because
E1 and L1C symbols start on the primary code epoch.

.. code-block:: text

   pull_count += 1 (saturating), qual = (lock == 3) ? qual + 1 (saturating) : 0
   if qual >= PULL_QUAL and i.ms_in_code == i.code_ms - 1:
       new state 3
   else if pull_count >= PULL_TIMEOUT:
       enter reacquisition
   else:
       stay in 2

The condition on ``i.ms_in_code`` makes the next dump fall on a code epoch,
which is where the staged period of one code period starts.

Overlay sync
~~~~~~~~~~~~

The first overlay sync dump still holds a 1 ms integration. The controller
uses only dumps of exactly one code period without overlay wipe, so a dump
with ``r.dump_ms != i.code_ms`` or ``r.overlay_wipe = 1`` counts in
``pull_count`` and otherwise only repeats the update of state 3. For a used
dump, the sign ``s = (r.prompt_i < 0)`` of the prompt's in-phase rail is
compared with ``b = i.overlay_bit``, the overlay bit the slot used for the
period. An overlay bit of 1 is the chip value -1, so ``s == b`` is an
agreement.

.. code-block:: text

   pull_count += 1 (saturating)
   if r.dump_ms != i.code_ms or r.overlay_wipe: stay in 3
   else if OVERLAY_SEARCH and i.overlay_len <= 32:        (search)
       ovl_signs[ovl_count] = s, ovl_bits[ovl_count] = b, ovl_count += 1
       if ovl_count >= i.overlay_len: decide over rotations 0 .. overlay_len - 1
       else stay in 3
   else:                                                   (confirmation)
       ovl_count += 1, ovl_agree += (s == b)
       if ovl_count >= OVL_CONFIRM: decide over rotation 0
       else stay in 3

A search collects ``n = overlay_len`` periods and a confirmation
``n = ovl_count`` periods. A sign or bit at ``ovl_count`` 32 or above is
not stored, which only happens when ``OVERLAY_SEARCH`` is changed during a
collection. An overlay longer than 32 bits is always
confirmed, whatever ``OVERLAY_SEARCH`` says. For rotation ``d`` the
agreement count is

.. code-block:: text

   search:        a_d = #{ k < n : ovl_signs[k] == ovl_bits[(k + d) mod n] }
   confirmation:  a_0 = ovl_agree

Every rotation gives two candidates: in phase with ``n - a_d`` errors and
inverted with ``a_d`` errors. The winner is the candidate with the fewest
errors. On equal errors an in-phase candidate wins over an inverted one,
and then the smaller rotation wins. The decision succeeds when the winner
has at most ``OVL_ERRORS`` errors.

On success the new state is 4, ``u.overlay_step = d`` of the winner (0 in
confirmation) and, for an inverted winner, ``u.carr_step = r.carr_step +
2^31`` modulo 2^32. The step moves the slot's overlay index to the incoming
overlay, and the half-cycle step moves the carrier out of the Costas
ambiguity before the four-quadrant PLL of the lock state starts. The slot
applies both 512 samples after the dump, and the overlay wipe only starts
at the next dump, one code period later. ``LOCK_ENTRIES`` is incremented.

On failure the new state is 2 and ``OVL_FAILS`` is incremented. Both
outcomes write the winner, its errors, ``n`` and the outcome to
``OVERLAY_STATUS``.

Lock
~~~~

.. code-block:: text

   if lock != 3: loss += r.dump_ms (saturating at 255) else: loss = 0
   if lock != 3 and loss >= LOSS_MS:
       enter reacquisition
   else:
       stay in 4, then run the bump-jump test

``loss`` is thus the time in ms since the last lock dump with both flags
set, counted in whole dumps, and a ``LOSS_MS`` of 0 ends lock on the first
dump without both flags.

The bump-jump test compares the powers of the normalized pilot taps
``pE = i.ve_i^2 + i.ve_q^2``, ``pP = i.p_i^2 + i.p_q^2`` and
``pL = i.vl_i^2 + i.vl_q^2`` (exact, unsigned):

.. code-block:: text

   if pE > pP and pE > pL:   early += 1 (saturating), late = max(late - 1, 0)
   elif pL > pP and pL > pE: late += 1 (saturating), early = max(early - 1, 0)
   else:                     early = max(early - 1, 0), late = max(late - 1, 0)
   if BUMP_THRESH != 0 and early >= BUMP_THRESH:
       u.code_step = i.off_ve, early = 0, late = 0, EARLY_JUMPS += 1
   elif BUMP_THRESH != 0 and late >= BUMP_THRESH:
       u.code_step = i.off_vl, early = 0, late = 0, LATE_JUMPS += 1

The step moves the prompt onto the position of the winning tap, so a
channel that locked on a side peak moves to the main peak. A
``BUMP_THRESH`` of 0 turns the test off, and the counters then still count.

Reacquisition
~~~~~~~~~~~~~

Reacquisition coasts on the last good words and tries the entries of the
pattern ``REACQ_PAT`` in order, each for ``REACQ_DWELL`` dumps. Each entry
has a code step, issued once when the entry starts, and a carrier offset
added to ``good_carr`` for as long as the entry lasts. The controller
enters reacquisition from pull-in or lock, and from a result in state 5
whose ``next_entry`` is 0, by starting an entry:

.. code-block:: text

   start an entry:
       if next_entry >= REACQ_LEN:
           new state 6, CHANNEL_LOST
           u.carr_freq = good_carr, u.code_freq = good_code, u.carr_step = 0
       else:
           new state 5, dwell = 0
           u.code_step = step[next_entry]
           u.carr_freq = good_carr + offset[next_entry] (modulo 2^32)
           u.code_freq = good_code, u.carr_step = 0
           next_entry += 1

   enter reacquisition (from 2 or 4):
       REACQ_ENTRIES += 1, start an entry

   state 5:
       if cn0_valid and lock[1]:
           new state 2, RECOVERIES += 1                (the base update is kept)
       else:
           dwell += 1 (saturating)
           if dwell >= REACQ_DWELL or next_entry == 0: start an entry
           else:
               stay in 5, u.code_step = 0
               u.carr_freq = good_carr + offset[next_entry - 1] (modulo 2^32)
               u.code_freq = good_code, u.carr_step = 0

A C/N0 computed in reacquisition that reaches ``cn0_thresh`` ends it, and
the channel pulls in again from the TLP's words. ``next_entry`` is kept
through such a recovery, so a channel that fails pull-in again goes on with
the next entry, and every path ends in lock or lost after at most
``REACQ_LEN`` entries. ``REACQ_DWELL`` is never below ``cn0_ms``, and
reacquisition dumps last 1 ms, so with a ``cn0_ms`` of 2 or more every
entry gets a C/N0 of its own (see the register table). The code steps are relative moves and
add up, so an entry that searches both sides of the last position steps back
past it. Note that the TLP keeps its own loop state through reacquisition.

Lost and interrupts
~~~~~~~~~~~~~~~~~~~

A lost channel runs on at ``good_carr`` and ``good_code`` and gets no
update until you hand it off again.

Every update whose state differs from ``i.state`` sets the channel's bit in
``STATE_CHANGE`` and raises ``IRQ_STATUS.STATE_CHANGE``. An update with
state 6 also sets the channel's bit in ``CHANNEL_LOST`` and raises
``IRQ_STATUS.CHANNEL_LOST``. Both are raised when the update is handed on,
and both bits are set on the same handshake. The controller counts ``REACQ_ENTRIES`` and
advances its own state at the same handshake. A slot that later drops the
update with ``UPDATE_DISCARD`` takes none of it back, so after a host
command between a dump and its apply sample the channel's ``CHANNEL_LOST``
bit can be set while the slot stays in state 5.

The slot's state decides what follows. The command sets ``restart``, so the
next dump that the controller processes clears the channel's controller
state before its rules run, as every restart does, and the rules then start
from the state in that dump. A channel left in reacquisition in this way
begins the pattern again at entry 0, with the code step and carrier offset
of entry 0, and it is declared lost only after ``REACQ_LEN`` further
entries. After a command to a channel in reacquisition you should therefore
read ``CH_STATUS`` instead of relying on ``CHANNEL_LOST`` alone.

Lock estimators
---------------

The lock estimators take every TLP result in the order of the dumps and add
the channel's phase lock indicator (PLI), its C/N0 and its two lock flags
before the result goes on to the channel controller. Every result is
processed in the same way, whatever the channel's state and ``tlp_mode``
are, and the arithmetic below is exact. Both indicators are averaged over a
set time, not a set number of dumps, so one setting serves every dump
period.

The settings are held in the register block of the lock estimators and the
channel controller. ``cn0_offset`` is a per-channel field of ``CTRL_CFG``,
and the other fields are common to every channel.

.. list-table:: Lock estimator settings (``cg_lock_cfg_t``)
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``cn0_ms``
     - 8, unsigned
     - length of a C/N0 window in ms (``W``)
   * - ``pli_shift``
     - 4, unsigned
     - PLI filter time constant of ``2^pli_shift`` ms
   * - ``pli_thresh``
     - 16, Q15
     - phase lock threshold
   * - ``cn0_thresh``
     - 8, unsigned
     - code lock threshold in dB-Hz, on the reported scale
   * - ``cn0_offset``
     - 8 per channel, unsigned
     - added to the channel's C/N0, in 1/32 dB (see `C/N0 scale`_)

A result uses the settings as they stand in the cycle in which the lock
estimators take it, including the ``cn0_offset`` of its own channel. A
settings write that meets a result in that cycle may be seen by it or not.

Every channel keeps the state below. A core reset clears it.

.. list-table:: Lock estimator state of one channel
   :header-rows: 1

   * - Name
     - Width
     - Meaning
   * - ``sum_i``, ``sum_q``
     - 34 each
     - sums of the prompt rails over the open block
   * - ``block_wbp``
     - 59, unsigned
     - wideband power of the open block, the sum of its prompt powers
   * - ``block_count``
     - 8, unsigned
     - dumps in the open block
   * - ``acc_n``
     - 68
     - sum of ``NBP - WBP`` over the closed blocks of the window
   * - ``acc_d``
     - 67, unsigned
     - sum of ``count * WBP - NBP`` over the closed blocks of the window
   * - ``elapsed``
     - 9, unsigned
     - ms of dumps in the window
   * - ``window_ms``
     - 5, unsigned
     - dump period of the dumps in the window
   * - ``pli``
     - 16, Q15
     - filtered PLI
   * - ``cn0``
     - 8, unsigned
     - last C/N0 in dB-Hz

Processing of one result
~~~~~~~~~~~~~~~~~~~~~~~~

The C/N0 is measured over a window that closes on the first dump that
brings its time to ``cn0_ms`` or more, and never before its second dump.
While the overlay wipe is off, the prompt changes sign with the overlay bit
at the code epochs, so the rails are summed coherently only within a block
of one code period, and the blocks of a window are combined in power. While
the wipe is on, one block spans the whole window, and the ratio is the
plain ``(NBP - WBP) / (K * WBP - NBP)`` over the ``K`` dumps of the window.
Each block adds its own ``NBP - WBP`` and ``count * WBP - NBP``, so a block
of one dump adds nothing, and blocks of unequal length are weighted
correctly.

The prompt is taken from the result's ``prompt_i`` and ``prompt_q``
(``y_i``, ``y_q``) and ``exponent`` (``e``). The exponent never exceeds 10,
because the accumulators have 26 bits, so the denormalized prompt
``I = y_i << e``, ``Q = y_q << e`` fits 26 bits. With ``restart``,
``dump_ms``, ``overlay_wipe``, ``channel`` and ``info.ms_in_code`` from the
result, the channel's state changes as follows:

.. code-block:: text

   if restart:
       clear the window, pli = 0, cn0 = 0
   else if elapsed != 0 and dump_ms != window_ms:
       clear the window
   (clearing the window sets sum_i, sum_q, block_wbp, block_count,
    acc_n, acc_d and elapsed to 0)

   second = (elapsed != 0)
   p_i = y_i * y_i, p_q = y_q * y_q                  (31 bits, unsigned)
   sum_i += y_i << e, sum_q += y_q << e
   block_wbp += (p_i + p_q) << 2e
   block_count += 1, elapsed += dump_ms, window_ms = dump_ms

   b = p_i + p_q                                     (32 bits)
   a = -b if overlay_wipe == 1 and y_i < 0, else p_i - p_q
   inst = 0 if b == 0
          -floor(-a * 2^15 / b) if a < 0
          min(floor(a * 2^15 / b), 32767) otherwise
   w    = min(dump_ms, 2^pli_shift)
   pli  = pli + (((inst - pli) * w) >>> pli_shift)   (23-bit product)

   window_end = second and elapsed >= cn0_ms
   block_end  = window_end or (overlay_wipe == 0 and ms_in_code == 0)
   if block_end:
       NBP    = sum_i^2 + sum_q^2                    (67 bits, unsigned)
       acc_n += NBP - block_wbp                      (68 bits)
       acc_d += block_count * block_wbp - NBP        (67 bits, never negative)
       sum_i = sum_q = block_wbp = block_count = 0

   cn0_valid = window_end and (acc_n != 0 or acc_d != 0)
   if cn0_valid:
       cn0 = 0 if acc_n <= 0, else 255 if acc_d == 0,
             else ratio_db(acc_n, acc_d, window_ms, cn0_offset[channel])
   if window_end:
       acc_n = acc_d = elapsed = 0

   lock[0] = (pli > pli_thresh)
   lock[1] = (cn0 >= cn0_thresh)

A dump with ``ms_in_code`` 0 ends on a code epoch. ``>>>`` is an
arithmetic shift, so it rounds toward minus infinity, and the filtered
``pli`` always lies between its old value and ``inst``. The filter moves
``pli`` by ``dump_ms / 2^pli_shift`` of the way to ``inst`` on every dump,
so its time constant is ``2^pli_shift`` ms whatever the dump period, and a
dump period of ``2^pli_shift`` ms or more sets ``pli`` to ``inst``.
``acc_n`` and ``acc_d`` never leave their widths, because the sum of the
block powers ``NBP`` never exceeds ``count`` times the window's wideband
power. A change of the dump period starts a new window without a C/N0
value and keeps ``pli`` and ``cn0``. A ``cn0_ms`` lowered below
``elapsed`` ends the window on the next dump.

While the overlay is wiped, the pilot prompt must have a positive in-phase
rail, so a dump with ``y_i < 0`` gives ``inst = -32768`` (-1.0). The PLI is
then four-quadrant: it is ``cos 2 phi`` for a phase error ``phi`` within a
quarter cycle and -1 beyond it, and a loop that settles or slips half a
cycle off reads -1 instead of +1. While the wipe is off, the overlay bit
sets the sign and the PLI is the usual two-quadrant ``cos 2 phi``.

A window of at least two dumps is needed, because a block of one dump adds
nothing. The window therefore lasts ``max(cn0_ms, 2 * dump_ms)``, rounded
up to whole dumps. A window whose blocks each hold one dump still gives no
C/N0 value, and ``cn0`` is held. This is the case for dumps of one code
period with the overlay wipe off, as in overlay sync.

With ``N = acc_n`` and ``D = acc_d``, the ratio ``N / D`` is converted to
dB with a leading-zero normalization, one division and a logarithm table:

.. code-block:: text

   bN, bD = bit lengths of N and D
   mN = N << (32 - bN) if bN <= 32, else N >> (bN - 32)    (2^31 <= mN < 2^32)
   mD = D << (32 - bD) if bD <= 32, else D >> (bD - 32)
   q  = floor(mN * 2^16 / mD)                              (2^15 <= q < 2^17)
   if q >= 2^16:  E = bN - bD,      f = q - 2^16
   else:          E = bN - bD - 1,  f = 2 q - 2^16
   x  = 3083 * E + LOG[f >> 8] + OFFSET[window_ms] + 32 * cn0_offset
                                                           (2^-10 dB)
   ratio_db = clamp((x + 512) >>> 10, 0, 255)

The right shifts of ``mN`` and ``mD`` truncate. The tables are

.. code-block:: text

   LOG[j]    = round(10240 * log10(1 + (2 j + 1) / 512))   for j = 0 .. 255
   OFFSET[m] = round(10240 * log10(1000 / m))              for m = 1 .. 20
   OFFSET[m] = 0                                           for m = 0 and 21 .. 31

and 3083 is ``round(1024 * 10 log10(2))``. ``x`` is thus
``10 log10(N / D) + 10 log10(1000 / window_ms) + cn0_offset / 32`` in units
of 2^-10 dB, and ``ratio_db`` is ``x`` rounded to whole dB-Hz, halves
rounded up. Every exact table value lies at least 0.0008 from a rounding
tie, so double precision gives the tables.

C/N0 scale
~~~~~~~~~~

The estimator sees only the prompt of the tracked pilot, so without an
offset it reports the pilot's post-correlation C/N0. This is below the
C/N0 of the whole signal by the pilot's share of the power and by the
correlation loss of the prompt replica against the composite pilot. You
choose the scale with the channel's ``CN0_OFFSET``:

* With ``CN0_OFFSET`` 0 (the reset value), ``cn0`` is the pilot's
  post-correlation C/N0.
* With the offset of the table below, ``cn0`` is the C/N0 of the whole
  signal, pilot and data together, which is the C/N0 that the
  specification's tracking figures name.

``cn0_thresh`` applies to ``cn0`` as reported, so it is on the scale that
the offsets set. A channel that uses other settings than its neighbours
can therefore be given its own scale, and one threshold still means the
same signal level on every channel.

.. list-table:: ``CN0_OFFSET`` for the whole-signal scale
   :header-rows: 1

   * - Signal
     - Prompt replica
     - Pilot share
     - Replica loss
     - ``CN0_OFFSET``
   * - Galileo E1
     - BOC(1,1), also as the prompt of TM61
     - 3.01 dB
     - 0.41 dB (``10/11`` of the CBOC pilot)
     - 110 (3.44 dB)
   * - Galileo E1
     - dual combination with ``rho : beta = sqrt(10) : 1``
     - 3.01 dB
     - 0
     - 96 (3.00 dB)
   * - GPS L1C
     - BOC(1,1), also as the prompt of TM61
     - 1.25 dB
     - 1.12 dB (29 of 33 chips)
     - 76 (2.38 dB)
   * - GPS L1C
     - dual combination with ``rho : beta = 29 : 4``, no blanking
     - 1.25 dB
     - 1.04 dB (``857/1089`` of the TMBOC pilot)
     - 73 (2.28 dB)

The offset is ``round(32 * (share + loss))``. A replica's loss is
``-10 log10(c^2)``, where ``c`` is its correlation with the unit-power
composite pilot. The combination of the BOC(1,1) and BOC(6,1) replicas,
whose noise is uncorrelated, keeps ``c11^2 + c61^2`` when its weights are in
proportion to the incoming components. A pure BOC(6,1) prompt needs more
than the 7.97 dB that ``CN0_OFFSET`` can hold.

The table leaves out the losses of the front end's quantization, the
carrier wipeoff and the code error of the narrow track DLL, so the
whole-signal C/N0 reads low. Averaged over the windows of several channels
at a whole-signal 35 dB-Hz, with the settings of the table below, the
reported value must lie within 2 dB of the set C/N0 for every signal and
replica of the table. At high C/N0 the noise term of a window becomes small
against the loss of its coherent sum to phase and amplitude wander, and the
reading drops further below the set value.

Result
~~~~~~

The lock estimators pass ``cg_lock_result_t`` to the channel controller.
Its ``tlp`` field is the TLP result unchanged.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Content
   * - ``lock``
     - 2
     - bit 0 phase lock, bit 1 code lock, as computed above
   * - ``cn0_valid``
     - 1
     - a new C/N0 value was computed on this dump
   * - ``cn0``
     - 8
     - the channel's ``cn0`` after this dump: the new value when
       ``cn0_valid`` is set, otherwise the value held since the last
       computation, or 0 after a restart or a reset
   * - ``pli``
     - 16
     - the channel's filtered ``pli`` after this dump, Q15

Between two C/N0 values the code lock flag follows the held ``cn0`` and the
current ``cn0_thresh``. After a restart it is clear until the first C/N0
value unless ``cn0_thresh`` is 0.

Lock at low C/N0 and loss of lock
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loss rule of the lock state counts time: the controller adds the dump
period of every lock dump whose flags are not both set, and it declares the
loss when that time reaches ``LOSS_MS`` (see `Lock`_). A held C/N0 value
below ``cn0_thresh`` keeps the code lock flag clear for one window, so a
``LOSS_MS`` above the window length needs two low values in a row, and a
single low estimate never ends lock.

The settings below hold lock on every channel at a whole-signal 35 dB-Hz
and declare a real loss within 100 ms. They are the reset values, except
``CN0_OFFSET``, which you write per channel from the table above.

.. list-table:: Lock settings for tracking down to 35 dB-Hz
   :header-rows: 1

   * - Setting
     - Value
   * - ``cn0_ms``
     - 20 (5 dumps of 4 ms, 2 dumps of 10 or 20 ms)
   * - ``pli_shift``
     - 4 (16 ms)
   * - ``pli_thresh``
     - 0.5 (``0x4000``)
   * - ``cn0_thresh``
     - 30 dB-Hz on the whole-signal scale
   * - ``LOSS_MS``
     - 40 ms
   * - ``CN0_OFFSET``
     - from the table of `C/N0 scale`_

With these settings a channel that tracks at 35 dB-Hz, on 4 ms or 10 ms
track dumps, must leave lock within 100 ms of the dump in which its signal
is removed or its carrier phase jumps by half a cycle. The model's loss
tests check this bound. The half-cycle jump is seen by the four-quadrant
PLI, which reads about -0.9 until the loop has pulled the phase back, while
the C/N0 stays high.

Acquisition engine
------------------

The acquisition engine searches one PRN at a time on a snapshot of the
signal. A decimating filter turns the cleaned front-end stream into
4.092 Msps, and the snapshot of up to 32 ms is captured into RAM from a
sample that you set. The search correlates the snapshot with the PRN's pilot
code by overlap-save over 1 ms sub-blocks, with one 8,192-point FFT that
serves every forward and inverse transform. It sums coherently up to the code
period and non-coherently beyond, applies a CFAR test and reports the three
best peaks in registers and in an acquisition record. Every number and rule
below is needed to reproduce a search bit for bit, and the reference model
(``dv/model/cg_acq_*``) follows it.

FFT
~~~

The FFT takes 8,192 complex samples in natural order, one per cycle, and
emits 8,192 bins in bit-reversed order, one per cycle. Output position
``p`` (0 to 8,191) holds bin ``k = rev(p)``, where ``rev`` reverses the 13
bits of its argument. The transform is a radix-2² decimation-in-frequency
decomposition of 13 butterfly stages: six pairs of stages and one last
radix-2 stage. It is defined below on an array ``x`` of 8,192 elements, which
the stages update in place. A single-path delay-feedback pipeline computes
exactly these values, with the delay line of stage ``s`` holding
``2^(13 - s)`` elements.

Every element has an I and a Q rail, each a signed integer. The input rails
are 16 bits wide. Narrower inputs are sign-extended. After stage ``s`` the
rails are ``w(s)`` bits wide:

.. list-table::
   :header-rows: 1

   * - Stages
     - Rail width ``w(s)``
     - Butterfly output
   * - input
     - 16
     -
   * - 1 to 8
     - ``16 + s`` (17 to 24)
     - ``a + b`` and ``a - b``, exact
   * - 9 to 13
     - 24
     - ``(a + b + 1) >> 1`` and ``(a - b + 1) >> 1``, per rail

The shift ``>>`` is arithmetic, so the shifting stages round half up. A
butterfly never overflows its width. The FFT output is therefore the DFT
divided by 32, with 24-bit rails.

Stage pair ``t`` (0 to 5) covers stages ``2t + 1`` and ``2t + 2`` and works
on every block of ``L = 8,192 / 4^t`` consecutive elements (8,192, 2,048,
512, 128, 32 and 8), with ``H = L / 2`` and ``Q = L / 4``. Indices below are
relative to the block start, and ``i`` runs from 0 to ``Q - 1`` or
``H - 1`` as given.

1. Stage ``2t + 1``: for ``i`` from 0 to ``H - 1``, with ``a = x[i]`` and
   ``b = x[i + H]``, the stage writes the first butterfly output to ``x[i]``
   and the second to ``x[i + H]``.
2. Stage ``2t + 2``: in the first half, for ``i`` from 0 to ``Q - 1``, with
   ``a = x[i]`` and ``b = x[i + Q]``, the stage writes the two outputs to
   ``x[i]`` and ``x[i + Q]``. In the second half, ``a = x[H + i]`` and ``b``
   is ``x[H + Q + i]`` multiplied by ``-j``, that is
   ``b = (x[H + Q + i].q, -x[H + Q + i].i)``. The negation is part of the
   exact sum, so it cannot overflow. The outputs go to ``x[H + i]`` and
   ``x[H + Q + i]``.
3. Twiddle: element ``x[u Q + i]`` of quarter ``u`` (0 to 3), ``i`` from 0 to
   ``Q - 1``, is multiplied by ``W(m)`` with
   ``m = e(u) × i × 4^t`` and ``e`` = (0, 2, 1, 3) for ``u`` = 0, 1, 2, 3.
   ``m`` never exceeds 6,141.

Stage 13 then works on blocks of two: ``a = x[2i]``, ``b = x[2i + 1]``, with
the first output to ``x[2i]`` and the second to ``x[2i + 1]``. The array after
stage 13 is the output, ``x[p]`` at output position ``p``.

The twiddle factors come from one table of 2,049 signed 16-bit values,
``T(r) = round(16,384 × sin(2π r / 8,192))`` for ``r`` from 0 to 2,048,
computed in double precision and rounded to the nearest integer
(``T(0) = 0`` and ``T(2,048) = 16,384``). For ``m = 2,048 g + r`` (0 to
8,191) with ``r`` from 0 to 2,047, the cosine ``C(m)`` and sine ``S(m)`` are

.. list-table::
   :header-rows: 1

   * - ``g``
     - ``C(m)``
     - ``S(m)``
   * - 0
     - ``T(2,048 - r)``
     - ``T(r)``
   * - 1
     - ``-T(r)``
     - ``T(2,048 - r)``
   * - 2
     - ``-T(2,048 - r)``
     - ``-T(r)``
   * - 3
     - ``T(r)``
     - ``-T(2,048 - r)``

so ``W(m) = C(m) - j S(m)`` approximates ``exp(-2πjm / 8,192)`` with 1.0 as
16,384. An element ``(a, b)`` multiplied by ``W(m)`` becomes
``((a C + b S + 8,192) >> 14, (b C - a S + 8,192) >> 14)``. The products and
sums are exact, the shift rounds half up, and each rail then saturates to
the width ``w(2t + 2)`` it had before the multiplication. A multiplication by
``W(0)`` leaves the element unchanged, so it can be skipped. Saturation can
only occur when an input rail is near full scale.

The inverse transform uses ``C(m) + j S(m)`` in place of every twiddle and
``+j`` in place of the ``-j`` of step 2, that is
``b = (-x[H + Q + i].q, x[H + Q + i].i)``. Every rounding is the same. This
is bit for bit the forward transform with the I and Q rails swapped at its
input and again at its output, and the RTL can build it either way. The
inverse output is the inverse DFT without its 1/8,192 factor, divided by 32,
and it is also in bit-reversed order.

Transforms follow each other with no idle cycle, and each direction is chosen
per transform. The first output of a transform leaves the FFT at most 8,255
cycles after its first input. The exact latency is a constant of the unit and
is given in the acquisition unit document, because the search timing depends
on it but no result does.

Decimator
~~~~~~~~~

The decimator takes the front end's acquisition tap, which is the cleaned
stream before the requantizer, as signed 12-bit I and Q rails at 16 times
the scale of ``adc_i`` and ``adc_q``, one sample per strobe with the
strobe's index ``n``. It is a symmetric FIR
low-pass of 201 taps whose output is kept on every tenth sample. For
capture start ``S`` the snapshot sample ``j`` is, per rail,

.. code-block:: text

   y[j] = sum over t = 0 .. 200 of h[t] * x[S + 10 j - t]   (exact)
   z[j] = clamp((y[j] * scale + 2^27) >>> 28, -7, 7)

where ``scale`` is ``ACQ_SCALE`` (unsigned 8 bits, reset 128) and ``>>>`` is
an arithmetic shift. Inputs with an index below 0 count as 0, and the filter
keeps its input history across captures, so a capture can start at any
sample that has not arrived yet. The group delay is ``D`` = 100 input
samples, so snapshot sample ``j`` is dated ``S - 100 + 10 j`` in receiver
time. ``y`` needs at most 29 bits because the absolute coefficients add to
114,538.

The coefficients are symmetric, ``h[200 - t] = h[t]``, and sum to 65,638.
They are a Hamming-windowed sinc with its -6 dB point at 1.8 MHz, rounded to
the nearest integer:

.. code-block:: text

   a    = 3.6 / 40.92
   h[t] = round(65,536 * a * sinc(a (t - 100)) * (0.54 - 0.46 cos(2 pi t / 200)))

with ``sinc(u) = sin(pi u) / (pi u)`` and ``sinc(0) = 1``. No value lies
within 10^-4 of a rounding tie. The values ``h[0]`` to ``h[100]`` are

.. code-block:: text

   10, 13, 16, 18, 18, 17, 15, 11, 6, 0,
   -6, -13, -19, -25, -29, -32, -32, -29, -24, -16,
   -5, 7, 21, 34, 47, 57, 63, 65, 62, 53,
   38, 19, -5, -31, -57, -82, -103, -117, -123, -120,
   -106, -82, -49, -7, 39, 86, 131, 171, 199, 215,
   214, 196, 159, 106, 40, -36, -117, -196, -266, -321,
   -355, -363, -343, -293, -214, -110, 13, 147, 281, 406,
   510, 584, 617, 603, 539, 423, 261, 59, -171, -414,
   -652, -867, -1039, -1148, -1178, -1115, -948, -674, -293, 187,
   752, 1385, 2061, 2754, 3435, 4075, 4644, 5117, 5471, 5691,
   5766

The response is flat within 0.02 dB up to 1.4 MHz and falls to -0.1 dB at
1.5 MHz, -6 dB at 1.8 MHz and -28 dB at 2.046 MHz. It stays below -52 dB
from 2.2 MHz and below -58 dB from 2.5 MHz up to 20.46 MHz. With white noise of
``sigma`` ADC LSB per rail, ``y`` has about ``0.29 sigma`` times 2^20 per
rail, so the reset scale gives ``z`` an rms of about ``0.145 sigma``.

Snapshot
~~~~~~~~

A capture writes ``ACQ_LENGTH`` snapshot samples (a multiple of four, at most
130,944, which is 32 ms) from ``j`` = 0 on. It ends when sample
``S + 10 (ACQ_LENGTH - 1)`` has arrived and ``z`` of the last snapshot sample
is written. The snapshot is then held, with its date ``S - 100`` in
``ACQ_SNAP_LO`` and ``ACQ_SNAP_HI`` and its length in ``ACQ_SNAP_LENGTH``,
until the next capture starts or the core is reset. A capture does not skip
samples, so a pause of the sample stream (an ADC reset) only delays it.

Because the sample index carries on across an ADC reset, a snapshot can
join samples that were not adjacent at the ADC port. Snapshot sample ``j``
is filtered from input samples ``S + 10 j - 200`` to ``S + 10 j``, so the
snapshot uses every input sample from ``S - 200`` to
``S + 10 (ACQ_LENGTH - 1)``. The snapshot spans a gap when more than 32
core cycles without a strobe, the condition that raises ``SAMPLE_GAP``, lie
between two consecutive samples of that range. An ADC reset while these
samples arrive always does this, but one between the accepted start and
sample ``S - 200`` does not. The capture and the search run as usual, and the snapshot keeps a gap flag until
the next capture starts or the core is reset. Every search reports the gap
flag of the snapshot it searched in ``ACQ_STATUS.gap`` and in the
acquisition record, together with its peaks. The peaks of such a search are
not reliable, and you should capture again. A preloaded snapshot of a unit
testbench has the flag clear.

The snapshot RAM has 16 macros of 2,048 rows. Sample ``j`` lies in row
``j >> 2``, which is address ``(j >> 2) & 2,047`` of macro ``j >> 13``, in
byte lane ``j & 3`` (bits ``8 (j & 3) + 7`` to ``8 (j & 3)``). The low
nibble of the byte is ``z`` of the I rail and the high nibble that of the Q
rail, each as a 4-bit two's complement value. Bits 32 to 38 of a row are
written 0. A unit testbench that preloads a snapshot writes this layout.

Code samples
~~~~~~~~~~~~

A search reads the pilot code of channel ``ACQ_SEARCH.channel`` through the
acquisition read port of the code memory, as 32-bit pilot words of that slot
(bit ``b`` of word ``w`` is chip ``32 w + b``, and a bit of 1 is the chip
value -1). The code period is ``K`` ms, so ``1,023 K`` chips are used: 4,092
for the Galileo pilot (``K`` = 4) and 10,230 for the L1C pilot (``K`` = 10).
The code is turned into BOC(1,1) at four samples per chip, so code sample
``t`` (0 to ``4,092 K - 1``) is

.. code-block:: text

   chip  = t >> 2
   sub   = +1 when t & 2 is 0, else -1
   c[t]  = sub * (+1 for a code bit of 0, -1 for a code bit of 1)

which is the sign of the engines' BOC(1,1) pilot replica (``code * b11``)
at the start of each quarter chip. Code block ``b`` is the 4,092 samples of
millisecond ``b``, ``c[4,092 b]`` to ``c[4,092 b + 4,091]``. The code is read
when the search starts, and you must not rewrite the channel's pilot code
until the search has finished. Code Doppler is not applied.

The chips named in the 33-bit mask ``ACQ_BLANK`` are left out of the
replica. Code sample ``t`` is 0 when bit ``(t >> 2) mod 33`` of the mask is
set. For the L1C pilot you should set ``ACQ_BLANK`` to the channel's TMBOC
position mask, the same mask that its tracking replica uses. The decimator
removes the BOC(6,1) chips of the pilot, so these replica samples would
only add noise, and leaving them out raises the cell SNR by
``10 log10(33 / 29)`` = 0.56 dB. With the reset value 0 every chip is used,
which is the right setting for the Galileo pilot.

Search
~~~~~~

A search tests every hypothesis of code phase and Doppler bin for one PRN
on the held snapshot. You set the code period ``K`` in ms, the coherent
length ``M`` in sub-blocks of 1 ms and the number ``N`` of non-coherent
blocks in ``ACQ_SEARCH``. A hypothesis row is a code offset ``k`` (0 to
``K - 1``) and a bin ``b`` (-40 to 40). Its 4,092 cells are the lags ``l``
of one sub-block.

Sub-block ``w`` starts at snapshot sample ``4,092 w``, and signal window
``w`` is the 8,192 samples from there on. Code block ``c`` is the 4,092 code
samples of millisecond ``c`` followed by 4,100 zeros. With the FFTs below,
window ``w`` and code block ``c`` give the correlation
``sum over i of x[4,092 w + i + l] c[4,092 c + i]`` at lag ``l``, which is
valid for ``l`` up to 4,100. Lags 0 to 4,091 are used.

Block placement
^^^^^^^^^^^^^^^

A coherent sum never spans a code epoch, because the overlay bit can change
sign there and cancel the peak. Every block therefore lies inside one code
period. For code offset ``k`` the first window is ``s = (K - k) mod K``,
whose code block is 0. With ``P = floor(K / M)`` blocks per code period,
block ``n`` (0 to ``N - 1``) lies in period ``q = floor(n / P)`` at slot
``r = n mod P``. It sums the products of windows ``s + q K + r M + m``
with code blocks ``r M + m``, for ``m`` from 0 to ``M - 1``.

The span of a search is ``q K + r M + M`` for the last block
(``n = N - 1``). The search uses windows 0 to ``K + span - 2`` and code
blocks 0 to ``min(N, P) M - 1``. For the Galileo pilot with ``M`` = 4 and
``N`` = 1 the span is 4 and the search uses windows 0 to 6. For the L1C
pilot with ``M`` = 4 and ``N`` = 2 the blocks use code blocks 0 to 3 and 4
to 7 of one period, never a block that wraps from 9 to 0.

Doppler bins
^^^^^^^^^^^^

Bin ``b`` is the frequency ``f0 + 125 b`` Hz, where ``f0`` is the centre
from ``ACQ_DOPPLER``. It is searched as fractional offset ``f = b mod 4``
(0 to 3) and whole-bin shift ``d = (b - f) / 4``, so ``d`` runs from -10 to
10 for ``f`` = 0 and from -10 to 9 for the other offsets. A shift of one
FFT bin is 4,092,000 / 8,192 = 499.51 Hz, so bin ``b`` is searched at
``f0 + 125 f + 499.51 d``, within 4.9 Hz of its nominal frequency.

``ACQ_DOPPLER`` holds ``f0`` as a signed frequency word ``F0`` in 2^-32
cycle per snapshot sample (``F0 = f0 × 2^32 / 4,092,000``). Offset ``f``
mixes the snapshot with the phase of snapshot sample ``j``

.. code-block:: text

   F     = (F0 + 131,202 f) mod 2^32
   phase = (j * F) mod 2^32
   u     = phase[31:22]

which is continuous over the snapshot. The rotor ``(Cr(u), Sr(u))`` comes
from the table ``R(r) = round(2,047 sin(2 pi r / 1,024))`` for ``r`` from 0
to 256, folded like the FFT twiddles with ``u = 256 g + r``: ``(R(256 - r),
R(r))`` for ``g`` = 0, ``(-R(r), R(256 - r))`` for 1, ``(-R(256 - r),
-R(r))`` for 2 and ``(R(r), -R(256 - r))`` for 3. The mixed sample, which
is exact and fits 16 bits, is

.. code-block:: text

   mi[j] = zi[j] Cr(u) + zq[j] Sr(u)
   mq[j] = zq[j] Cr(u) - zi[j] Sr(u)

Spectra
^^^^^^^

Spectra are stored as 8-bit I and Q, each saturated to -127 to 127. A
spectrum is kept in the FFT's bit-reversed order, and bin ``k`` is read from
position ``rev(k)``.

Code block ``c`` is transformed from ``(16,384 c[t], 0)`` for its 4,092
samples and zeros after them. The code spectrum is

.. code-block:: text

   C_c[k] = sat127((X[k] + 512) >>> 10)     per rail

Signal window ``w`` of offset ``f`` is transformed from ``(mi, mq)`` of its
8,192 samples. An SDF FFT emits bins while it computes them, so the scale
comes from the window's energy, which is known before its first bin leaves
the FFT. The energy and the exponent are taken from the unmixed snapshot,
so they do not depend on ``f``:

.. code-block:: text

   E_w = sum over j = 4,092 w .. 4,092 w + 8,191 of zi[j]^2 + zq[j]^2
   e_w = floor((bitlen(E_w) + 2) / 2)        (bitlen(0) = 0)
   S_w[k] = sat127((X[k] + 2^(e_w - 1)) >>> e_w)   per rail

``bitlen(x)`` is the position of the highest set bit plus one. With
the mixer's gain of 2,047 this places the noise at about 16 to 32 LSB rms
per rail. Larger bins saturate, which also limits an in-band CW that the
notch filters do not remove, although the bins beside it keep its leakage.
``e_w`` is at most 11. The search exponent ``e_max`` is the largest ``e_w``
of the windows that the search uses. It is needed by the first coherent
sum, before the last windows are transformed, so the window energies must be
taken from the snapshot when the search starts.

Coherent sums
^^^^^^^^^^^^^

Block ``n`` of hypothesis ``(s, f, d)`` sums, for every bin ``k`` and each of
its ``M`` pairs of window ``w`` and code block ``c``:

.. code-block:: text

   A = S_w[(k + d) mod 8,192]                            (0 to 8,191)
   B = C_c[k]
   P = (A.i B.i + A.q B.q,  A.q B.i - A.i B.q)          A times conj(B), exact
   m = (4,092 d w) mod 8,192                             (0 to 8,191)
   h = e_max - e_w
   T = ((P.i C(m) + P.q S(m) + 2^(13 + h)) >>> (14 + h),
        (P.q C(m) - P.i S(m) + 2^(13 + h)) >>> (14 + h))
   V[k] = sat16(sum of T over the M pairs)                per rail

``C(m)`` and ``S(m)`` are the FFT's twiddle values, so ``T`` is the product
turned by ``W(m)``. This removes the phase that a whole-bin shift ``d``
gives window ``w`` because of its start sample, and the shift by ``h``
puts every window on the scale of ``e_max``. The sum is exact (it needs at
most 20 bits per rail) and saturates once to -32,768 to 32,767, so
passes of up to four products through the partial-sum buffer give the same
result in any grouping.

``V`` is transformed by the inverse FFT. Output position ``p`` holds lag
``l = rev(p)``, and lags from 4,092 up are not used. The block adds to the
row

.. code-block:: text

   v[l] = min(2^32 - 1, (Y.i^2 + Y.q^2) >> 12)
   R[l] = min(2^32 - 1, R[l] + v[l])

where ``R`` starts at 0 for every row and takes the ``N`` blocks in order.

Cells and peaks
^^^^^^^^^^^^^^^

After its last block, every cell of the row is taken in the inverse FFT's
output order (``p`` ascending, lags 4,092 and above skipped). A cell has
the value ``R[l]``, the bin ``b = 4 d + f`` and the code phase

.. code-block:: text

   phase = (4,092 k - l) mod (4,092 K)

in snapshot samples. This is the code phase of the incoming signal at
snapshot sample 0, which is receiver time ``S - 100``, and ``phase >> 2`` is
its chip. Code sample ``t`` holds the chip value at the start of its quarter
chip, so the peak lies on the quarter chip that contains the incoming code
phase, and ``(phase + 0.5) / 4`` chips is the unbiased estimate. Two cells are neighbours when their bins differ by at most 2 and
their code phases by at most 4 samples, counted around the code period
(``min(x, 4,092 K - x)`` of the difference ``x``). A correlation peak
spreads over about four lags on each side and a 4 ms coherent sum over two
bins on each side, and cells on either side of a ``k`` boundary are
compared as one code phase.

The candidate list holds up to eight cells sorted by value, largest first,
and no two of them are neighbours. It is empty at the start of a search.
Each cell in turn is handled as follows:

1. If an entry of the list is a neighbour of the cell and its value is at
   least the cell's value, the cell is dropped.
2. Otherwise every neighbour entry is removed, and the cell is inserted
   after every entry whose value is at least its own.
3. If the list then has nine entries, the last is removed.

The noise sum is the exact sum of ``R[l]`` over every cell of the search.
The cell count is ``81 × 4,092 K``. At the end of the search the first
three entries of the list are the peaks 0 to 2, and a list of fewer entries
leaves the others invalid with every field 0. A peak of value ``V`` above
0 is detected when

.. code-block:: text

   16 × V × 81 × 4,092 K  >=  ACQ_CFAR × noise sum

so ``ACQ_CFAR`` is the threshold ``t`` over the mean cell in 1/16 steps.

With ``N`` = 1 a noise cell is the squared magnitude of a complex Gaussian
sum, so its ratio to the mean cell is exponentially distributed and exceeds
``t`` with probability ``exp(-t)``. The mean is taken over every cell of the
search, and the few cells that hold a 42 dB-Hz pilot raise it by under
0.1 %.
A search of ``n = 81 × 4,092 K`` cells raises at least one false detection
with probability

.. code-block:: text

   Pfa = 1 - (1 - exp(-t))^n,  about n exp(-t)

which is an upper bound, because neighbouring cells are correlated. The
reset value 314 (``t`` = 19.625) sets ``Pfa`` to 1 % for the L1C pilot
(``K`` = 10, 3,314,520 cells) and to 0.4 % for the Galileo pilot (``K`` = 4,
1,325,808 cells), whatever ``M`` is. A threshold of 22 (352) would give
0.09 % and 0.04 %, but it misses part of the found pilots at the detection
target below. With ``N`` = 2 a cell over the mean exceeds ``t`` with
probability ``(1 + 2t) exp(-2t)``, and a factor of 182 (11.375) gives the
same 1 % for the L1C pilot.

Detection target
^^^^^^^^^^^^^^^^

A search with ``M`` = 4 and ``N`` = 1 must find a pilot at 42 dB-Hz on at
least 9 of 10 seeded trials. The 42 dB-Hz is the C/N0 of the pilot component
alone, and the data component is present at its signal's power split. The
whole Galileo E1 signal is therefore at 45.0 dB-Hz (E1-B and E1-C at equal
power) and the whole L1C signal at 43.2 dB-Hz (data at a third of the pilot
power). A trial is found when peak 0 is within one sample and one bin of the
truth, that is when

.. code-block:: text

   |phase + 0.5 - p|  <=  1     (circular over 4,092 K samples)
   |b - fd / 125|     <=  1

where ``p`` is the incoming code phase at snapshot sample 0 in samples,
``fd`` the Doppler in hertz from the centre ``f0``, and ``phase + 0.5`` the
centre of the reported quarter chip. The ten trials of each signal also
require every pilot found to be detected at the reset ``ACQ_CFAR``. The L1C
trials set ``ACQ_BLANK`` to the TMBOC positions of the pilot (chips 0, 4, 6
and 29 of every 33), and the Galileo trials leave it at 0.

Search order
^^^^^^^^^^^^

The order of the rows decides which cells the candidate list keeps, so it
is part of the result. Rows are taken with ``f`` from 0 to 3 as the outer
loop, then ``s`` from 0 to ``K - 1`` (``k = (K - s) mod K``), then ``d``
ascending, and within a row the blocks ``n`` from 0 to ``N - 1``.

The code spectra of the code blocks in use are computed once at the start
of the search and kept. For one fractional offset the signal spectra sit
in a ring of 21 banks. Moving from ``s`` to ``s + 1`` drops one window and
adds the next one, whose FFT is placed inside the previous step's inverse
transforms, so the FFT never waits. With ``M`` = 4 and ``N`` = 1 a search
needs ``4 + 4 (K + 3) + 81 K`` transforms: 356 for the Galileo pilot and
866 for the L1C pilot. At 8,192 cycles each this is 7.1 ms and 17.3 ms of
core time, against the target of 20 ms from the ``ACQ_START`` response to
``ACQ_DONE`` for one PRN with ``M`` = 4 and ``N`` = 1, so the gaps between
transforms must stay under 10 % in the L1C case. Searches with a larger
``M`` or ``N`` take longer and have no time target.

Start, refusal and reset
^^^^^^^^^^^^^^^^^^^^^^^^

A write of 1 to ``ACQ_START`` checks the settings and either starts the
operation or answers SLVERR and changes nothing. With ``ACQ_CTRL.capture``
set, the operation captures a snapshot from ``S`` in ``ACQ_CAPTURE_LO`` and
``ACQ_CAPTURE_HI`` and then searches it, otherwise it searches the held
snapshot. The write is refused when

* a capture or search is running,
* ``ACQ_SEARCH.channel`` is above 39, ``K`` is outside 1 to 10, ``M`` is
  outside 1 to ``K`` or ``N`` is 0,
* ``span + 1`` is above 21, so the next window would find no free bank,
* the snapshot, of ``ACQ_LENGTH`` samples when capturing and of
  ``ACQ_SNAP_LENGTH`` otherwise, has fewer than
  ``4,092 (K + span - 2) + 8,192`` samples,
* it would search the held snapshot and none is held,
* it would capture and ``ACQ_LENGTH`` is 0, or ``S - m`` is outside 64 to
  2^31 - 1, where ``m`` is the index of the last strobe before the write
  (-1 before the first strobe after a core reset).

As an example, the L1C pilot with ``M`` = 1 and ``N`` = 20 has a span of 20
and is accepted, and with ``N`` = 21 a span of 21 and is refused.

An accepted start clears ``ACQ_STATUS.done`` and sets ``busy``. The
settings registers are read at the start, so later writes act on the next
search. When the search ends, the peaks, the noise sum and the exponent are
written to their registers together, ``done`` is set and
``IRQ_STATUS.ACQ_DONE`` is raised. ``busy`` clears in the same cycle unless
``ACQ_CTRL.record`` is set. Then an acquisition record is offered to ring 0,
which drops and counts it like any record that does not fit, and ``busy``
clears only when the record writer has taken the record, so a start cannot
overwrite a result that is still waiting to be written. A start written in
the cycle after ``busy`` clears is accepted.

A core reset stops a capture or search at once and returns every register
to its reset value, so no snapshot is held and no result, record or
interrupt is given for it. A start in the first cycle after the reset is
handled like any other. With ``ACQ_CTRL.capture`` clear it is refused
because no snapshot is held.

PPS output
----------

``pps_out`` rises at the reference time of a sample that you set, delayed by
a phase of whole core cycles (2.44 ns each), and stays high for a set number
of core cycles. Because that time lies ``L`` cycles before the sample's
strobe, the pulse is started from the strobe ``D`` samples earlier, with the
lead ``D = ceil(L / 10) = 6``.

While ``PPS_CTRL.enable`` is set, the strobe of every sample ``n`` is compared
with ``PPS_NEXT``:

* When ``PPS_NEXT = n + D``, the strobe starts the pulse of sample
  ``PPS_NEXT``.
* When ``PPS_NEXT - n - D``, taken as a signed 64-bit number, is negative,
  the pulse can no longer be sent on time. It is skipped and the sticky
  ``PPS_STATUS.skipped`` is set.

In both cases ``PPS_NEXT`` then advances by ``PPS_PERIOD``, and with a period
of 0 the enable clears after that strobe. A ``PPS_NEXT`` that is too close
therefore never stalls the output. With the reset value ``PPS_NEXT`` = 0 and
a period of 40,920,000, for example, the first strobe skips sample 0 and the
first pulse is that of sample 40,920,000. To be sure of the first pulse you
write a ``PPS_NEXT`` at least 64 samples beyond ``SAMPLE_LO``, and you write
its two halves while the enable is clear, because a strobe between the two
writes compares a mix of old and new halves and can skip a pulse.

If the strobe that starts the pulse of sample ``n_p`` is on the strobe
observation point in cycle ``s``, ``pps_out`` is high from cycle
``s + 1 + E + phase`` for ``PPS_WIDTH`` cycles, where ``E = 10 D - L = 9``.
While the strobes follow each other ten cycles apart,
``s = S(n_p) - 10 D``, so the output rises in cycle ``R(n_p) + 1 + phase``.
At the 10:1 clock ratio a phase of 0 to 9 places the edge on each core cycle
of the sample. Every start raises the output after its own delay, even when
several starts are under way. A pulse that starts while the output is still
high keeps it high for ``PPS_WIDTH`` cycles from the new start. Clearing the
enable stops further pulses, and a pulse already started completes. For a
pulse per second at 40.92 Msps you set ``PPS_PERIOD`` to 40,920,000.

A pulse is valid when the strobes of samples ``n_p - D`` to ``n_p`` follow
each other exactly ten cycles apart (the pacer interval). Otherwise an ADC
reset, or the refill after it, came between them. The sample that was at the
ADC port when the pulse rose was then discarded or never taken, and its index
``n_p`` now names a later sample. The pulse has already been sent, so the
timebase flags it when the strobe of ``n_p`` leaves the timebase: it sets the
sticky ``PPS_STATUS.invalid`` and writes ``n_p`` into ``PPS_INVALID``. An
ADC reset never invalidates a pulse whose edge lies more than ``L`` cycles
before the reset is asserted.

Event marks
-----------

Each input ``event_in[k]`` passes two synchronizer flops in the core. While
``EVENT_CTRL`` bit ``k`` is set, every rising edge that the synchronizer
shows is a mark. The cycle ``c`` of the mark is the core cycle in which
``event_in`` rose, two cycles before the synchronizer shows it. A change
inside the setup and hold window of a clock edge can be given a cycle one
late. An input must stay high and low for at least two core cycles each to
give one mark per rising edge.

A mark names the sample that was at the ADC port in its cycle. Its stamp is
the pair (``n``, ``p``), where ``n`` is the last sample with
``R(n) <= c`` and ``p = c - R(n)``, saturated at 15. The timebase holds the
mark for ``L`` cycles and then stamps it against the strobes: ``n`` is the
index of the last strobe that was on the strobe observation point in or
before cycle ``c + L``, and ``p`` is the number of core cycles from that
strobe's cycle to cycle ``c + L``. Before the first strobe after a core
reset, ``n`` is 0 and ``p`` is 15.

A mark is valid when a strobe has been seen since the core reset and ``p``
is less than 10 (the pacer interval). At 10:1 the stamp of a valid mark
lies within one core cycle of the sample at the ADC port
(``c - p - 1 <= T(n) < c - p + 1``), and within two cycles of the input's
own edge. A mark is invalid when no sample at the ADC port reached a strobe
in its cycle: during an ADC reset and the refill after it, after a core
reset before ``R(0)``, and up to ``L`` cycles before an ADC reset is
asserted when that reset discarded the mark's sample. The ``n`` of such a
mark is the index of an earlier sample, and the next index is given to the
first sample after the reset. An ADC reset never invalidates a mark more
than ``L`` cycles before its assertion.

Every mark is published in cycle ``c + L + 1``, valid or not. It increments
the 16-bit mark count of its input, which wraps, and replaces the input's
stamp and valid bit in the ``EVENTk_*`` registers. With event records
enabled it offers an event record to ring 0. The mark raises
``EVENT_MARK`` one cycle later, in cycle ``c + L + 2``. Both
inputs can mark on the same cycle, and each is stamped. Marks still held
when the core is reset are lost, and a held mark is published even if its
enable bit is cleared in the meantime. You read a stamp with
``EVENTk_SAMPLE_LO`` first: that read captures the high half, the cycle, the
valid bit and the count of the same mark, so the three reads form one stamp
even if a new mark arrives between them.

Record rings
------------

The record writer copies records into two rings in memory through the AXI4
write master. Ring 0 takes measurement, event and acquisition records, and
ring 1 takes dump records. A ring is a region of ``SIZE`` units of 64 bytes
that starts at ``BASE``, which is 64-byte aligned, and unit ``u`` lies at
``BASE + 64 u``. Addresses wrap modulo 2^40.

The writer owns ``WRITE``, the unit at which the next record will start,
and the host owns ``READ``, the first unit it has not yet consumed. Both run
from 0 to ``SIZE - 1`` and wrap to 0. The ring holds
``fill = (WRITE - READ) mod SIZE`` units, and at most ``SIZE - 1`` units are
ever in use, so ``WRITE == READ`` means empty. You read records from
``READ`` up to ``WRITE`` and then write ``READ`` past them. Every record is
a whole number of units and starts with its header, and a record can wrap,
so its units after ``SIZE - 1`` continue at unit 0.

Writing a record
~~~~~~~~~~~~~~~~

The writer takes one record at a time and first checks its ring. The record
is dropped when the ring is disabled, or when its length is larger than
``SIZE - 1 - used``, where ``used = (next - READ) mod SIZE`` and ``next`` is
the unit after the last record reserved. ``used`` therefore counts records
still in flight as well as written ones. A dropped record increments
``RINGn_DROPS``, raises ``RECORD_DROP`` and writes nothing. Otherwise the
writer reserves the record's units and writes them with the bursts below.

``WRITE`` moves past a record, by its length modulo ``SIZE``, within two
core cycles after the last B response of the record, and only if every B
response of the record was OKAY. ``RINGn_WRITTEN`` is raised with the
move. ``RINGn_THRESHOLD`` is raised within four further core cycles when
``THRESHOLD`` is not 0 and the fill after the move is at least
``THRESHOLD``. Records of one ring complete
in the order they were reserved, so ``WRITE`` only ever passes whole,
written records.

Each ring counts the records offered to it in a 16-bit sequence number,
which is 0 after a core reset and wraps. A record takes the next number
whether it is written or dropped, and the header carries it, so a gap in the
numbers of a ring shows the records it dropped.

A ``READ`` write is used by the checks from at most four core cycles after
its response. A ``READ`` that has not been moved past a record only makes
the check stricter, so software that only moves ``READ`` forward over read
records never loses one.

Bursts
~~~~~~

Every burst is INCR with ``awsize`` 3 (8 bytes), ``awid`` 0, ``awcache``
0b0010, ``awprot`` 0b000 and every ``wstrb`` bit set. A burst covers one
unit (``awlen`` 7) or two units (``awlen`` 15). From unit ``u`` of a record
with ``r`` units left, the burst covers two units when ``r`` is at least 2,
``u`` is not ``SIZE - 1`` and address bits [11:6] of unit ``u`` are not all
ones. Otherwise it covers one unit. No burst therefore crosses a 4 KB
boundary or the ring end.

The beats of a record are sent in address order and records follow each
other on the W channel without interleaving. The beats of a burst can be
presented as soon as the burst is queued, before, with or after its AW
handshake, because AXI lets a slave hold ``awready`` until it sees
``wvalid``. AW can also run ahead of W by several bursts. At most eight bursts are outstanding, counted from
their AW handshake to their B response. The writer uses one ID, so the
responses return in order. ``wlast`` is set on the last beat of every
burst and only there.

Error responses
~~~~~~~~~~~~~~~

A B response other than OKAY (SLVERR, DECERR, and EXOKAY as well) stops the
ring of its record. ``RINGn_CTRL.enable`` clears, ``RINGn_STATUS.error``
sets and ``RING_ERROR`` is raised, all within two core cycles of the
response.
Neither the record that contains the failing burst nor any later record of
that ring moves ``WRITE``, and new records for the ring are dropped and
counted. Bursts that are already reserved still go out and complete, as AXI
requires. The other ring carries on.

The units of a failed record may hold part of its data. Because ``WRITE``
has not passed them, you never read them as a record. To restart the ring
you wait until ``RINGn_STATUS.busy`` reads 0 and write 1 to
``RINGn_CTRL.enable``, which clears the error. Writing then resumes at
``WRITE``.

Record order
~~~~~~~~~~~~

Records of one source are written in the order the source produced them:
measurement records in epoch order, dump records in the order of the dump
stream and event records of one input in mark order. The order between
sources, and between the two rings, is free, and software must not rely on
it.

Measurement records
~~~~~~~~~~~~~~~~~~~

While ``REC_CTRL.meas`` is set, the writer owns the measurement banks. When
a bank becomes readable (``MEAS_STATUS`` shows it full, 32 core cycles after
its epoch), the writer offers one measurement record for the epoch to ring
0, and when the record is reserved it reads the 40 latches of the bank into
it. It then frees the bank itself, as ``MEAS_RELEASE`` would, after the last
latch has been read, or at once when the record is dropped. The bank is
therefore free before the record's B responses return, and a record is
never mixed from two epochs. Banks are taken oldest first, so the records
follow the epochs. Which epochs find both banks full, and are dropped and
counted in ``EPOCH_DROPS``, depends on the speed of the memory. Every record
names its epoch sample, so you can tell which epochs are missing.

While the writer owns the banks, a ``MEAS_RELEASE`` write answers SLVERR
and changes nothing. The writer owns them while ``REC_CTRL.meas`` is set and
until it has freed the bank it started, which ``REC_STATUS.meas_busy``
shows. You can still read the ``MEAS_*`` registers, which show the oldest
readable bank, but the writer can free that bank between two of your reads.
A host read of a ``MEAS_*`` channel register that meets a read of the
writer in the same engine waits one cycle, and both see the same bank.

Setting ``REC_CTRL.meas`` while a bank is readable hands that bank to the
writer. Clearing it lets the writer finish the bank it has started, and
later banks wait for ``MEAS_RELEASE`` as without records.

Dump records
~~~~~~~~~~~~

Every dump that passes the dump stream observation point (valid and ready
high in one cycle) for a channel whose bit is set in ``DUMP_REC`` is copied
into the writer's dump buffer in that cycle. The buffer holds 40 records,
one for every channel, so the dumps of all channels on one sample fit in it
together. The copy never stalls the dump stream. Records leave the buffer in
the order of the dump stream and are offered to ring 1 as in `Writing a
record`_. A record keeps its place in the buffer from the cycle its dump
passes until the writer has queued the last beat of the record for the W
channel, or until ring 1 has dropped it. The writer queues at most two beats
ahead of the W handshake. A ``DUMP_REC`` write applies to every dump that
passes after its B response.

A dump record can be lost in two places, and each place has its own count.
Both raise ``RECORD_DROP``.

.. list-table::
   :header-rows: 1

   * - Place
     - Cause
     - Count
     - Sequence number
   * - ring 1
     - the ring is disabled, stopped by an error response or has no room,
       see `Writing a record`_
     - ``RING1_DROPS``
     - taken, so the ring shows a gap
   * - dump buffer
     - the dump passes while the buffer holds 40 records, one that leaves in
       the same cycle included
     - dump count of ``SOURCE_DROPS``
     - not taken

A record waits in the buffer only while earlier records of either ring are
being written, because ring 1 takes or drops each record as soon as the
writer offers it. The buffer therefore fills only when memory has accepted
too few beats. For example, when ``wready`` is held low from a time when the
buffer is empty, the first record queues two beats and then waits, so the
buffer keeps the first 40 dump records and the 41st is lost. Forty channels
that dump on one sample lose no record as long as ring 1 has room, even if
memory accepts no beat until the last of the 40 has passed.

Event records
~~~~~~~~~~~~~

While ``REC_CTRL.event`` is set, every mark gives an event record for ring
0. The writer holds one waiting mark per input. A mark that arrives while
the previous mark of its input is still waiting is lost as a record: it
increments the event count of ``SOURCE_DROPS`` and raises ``RECORD_DROP``,
and its ``EVENTk_*`` registers and ``EVENT_MARK`` are still updated. A
waiting mark, and a dump in the buffer, are written even if their enable is
cleared in the meantime.

Record formats
~~~~~~~~~~~~~~

Byte ``k`` of a beat is ``wdata[8k+7:8k]`` and lies at the beat address plus
``k``. Multi-byte fields are little-endian and reserved bytes are 0. Every
record starts with the same eight bytes.

.. list-table:: Header
   :header-rows: 1

   * - Byte
     - Content
   * - 0
     - kind: 1 measurement, 2 dump, 3 event, 4 acquisition
   * - 1
     - length in units
   * - 2 to 3
     - sequence number in the ring
   * - 4 to 7
     - given by the kind


.. list-table:: Measurement record, kind 1, 16 units
   :header-rows: 1

   * - Byte
     - Content
   * - 4
     - number of channels, 40
   * - 8 to 15
     - epoch sample
   * - ``16 + 24 c``
     - channel ``c`` (0 to 39), 24 bytes, as below
   * - 976 to 1,023
     - reserved

.. list-table:: Channel entry of a measurement record
   :header-rows: 1

   * - Byte
     - Content
   * - 0 to 3
     - ``code_frac``
   * - 4 to 7
     - ``period_count``
   * - 8 to 11
     - ``carr_phase``
   * - 12 to 15
     - ``carr_cycles``
   * - 16 to 17
     - [13:0] ``chip``
   * - 18
     - ``cn0``
   * - 19
     - [3:0] ``state``, [5:4] ``lock``, [7] ``active``
   * - 20 to 23
     - reserved

.. list-table:: Dump record, kind 2, 2 units
   :header-rows: 1

   * - Byte
     - Content
   * - 4
     - ``channel``
   * - 5
     - [4:0] ``dump_ms``, [5] ``overlay_wipe``, [6] ``saturated``,
       [7] ``restart``
   * - 6
     - [3:0] ``cmd_seq``, [7:4] ``ms_in_code``
   * - 7
     - [3:0] ``state``, [4] ``overlay_bit``
   * - 8 to 15
     - ``sample``
   * - 16 to 19
     - ``period_count``
   * - 20 to 21
     - [10:0] ``overlay_index``
   * - 24 to 27
     - ``carr_freq``
   * - 28 to 31
     - ``code_freq``
   * - 32
     - [1:0] ``pilot_sel``, [2] ``b6_blank``, [3] ``b6_invert``,
       [7:4] ``code_ms``
   * - 33
     - ``tlp_mode``
   * - 34
     - [0] ``coef_bank``
   * - 36 to 39
     - ``rho``, then ``beta``, 16 bits each
   * - ``40 + 8 t``
     - tap ``t`` in dump-record order (VE to data prompt): ``i`` then
       ``q``, each sign-extended to 32 bits
   * - 112 to 127
     - reserved

All fields come from the dump record of the dump stream.

.. list-table:: Event record, kind 3, 1 unit
   :header-rows: 1

   * - Byte
     - Content
   * - 4
     - input ``k``
   * - 5
     - [3:0] cycle ``p``, [4] valid
   * - 6 to 7
     - mark count of the input, this mark included
   * - 8 to 15
     - sample ``n``
   * - 16 to 63
     - reserved

.. list-table:: Acquisition record, kind 4, 1 unit
   :header-rows: 1

   * - Byte
     - Content
   * - 4
     - ``channel``
   * - 5
     - [3:0] ``K``
   * - 6
     - [3:0] ``M``
   * - 7
     - [4:0] ``N``
   * - 8 to 15
     - snapshot date, ``S - 100``
   * - 16 to 23
     - noise sum
   * - 24 to 27
     - ``ACQ_DOPPLER``
   * - 28 to 29
     - ``ACQ_CFAR``
   * - 30
     - [3:0] ``e_max``
   * - 31
     - [2:0] peaks valid, [6:4] peaks detected, [7] ``gap``
   * - ``32 + 8 p``
     - peak ``p`` (0 to 2): value in bytes 0 to 3, code phase in samples
       in bytes 4 to 5, bin in byte 6 (signed), byte 7 reserved
   * - 56 to 63
     - reserved

The record carries the settings and the result of the search that raised
``ACQ_DONE``. ``ACQ_SCALE`` and ``ACQ_BLANK`` are not in it.

Reset of the memory port
~~~~~~~~~~~~~~~~~~~~~~~~

``rst_core_n`` is the ARESETn of the memory port. A core reset abandons any
burst in flight. While the core is in reset ``awvalid``, ``wvalid`` and
``bready`` are low, and the writer forgets its outstanding bursts. Every
ring register returns to its reset value, so both rings are disabled with
their pointers at 0, the dump buffer is empty and waiting marks are lost. The
interconnect and the memory on the port must be reset with the core, so
that no beat or response is owed after the reset, because AXI has no way to
abandon a burst. Units written in part before the reset are not covered by
a record. After the reset the writer issues nothing until you enable a
ring, and it takes a response in the first cycle after reset only for a
burst it has issued since.

Register map
------------

Every register is 32 bits wide and word aligned. An address that is not a
multiple of 4 answers SLVERR. A write must set all four ``wstrb`` bits,
otherwise it answers SLVERR and changes nothing. An access to an address
that is not in the map answers SLVERR, and a read of it returns 0. A write
to a read-only register answers OKAY and is ignored, and a read of a
write-only register returns 0. Reserved bits read 0 and ignore writes.
``awprot`` and ``arprot`` are ignored.

.. list-table:: Address blocks
   :header-rows: 1

   * - Base
     - Block
   * - ``0x00000``
     - global
   * - ``0x00100``
     - timebase and measurements
   * - ``0x00200``
     - front end
   * - ``0x10000 + 0x1000 * e + 0x100 * s``
     - channel in engine ``e`` (0 to 3), slot ``s`` (0 to 9)
   * - ``0x00300``
     - record rings
   * - ``0x00400``
     - lock estimators and channel controller, common registers
   * - ``0x00500``
     - acquisition
   * - ``0x30000 + 0x1000 * e + 0x100 * s``
     - loop coefficients of engine ``e``, slot ``s``
   * - ``0x40000 + 0x1000 * e + 0x100 * s``
     - lock estimator and controller registers of engine ``e``, slot ``s``
   * - ``0x80000 + 0x10000 * e + 0x1000 * s``
     - code memory of engine ``e``, slot ``s``

Global
~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x43474E31``
   * - ``0x004``
     - ``VERSION``
     - RO
     - ``0x00010000``
   * - ``0x008``
     - ``CONFIG``
     - RO
     - [7:0] channels (40), [11:8] engines (4), [15:12] slots per engine
       (10), [31:16] update delay in samples (512)
   * - ``0x010``
     - ``IRQ_STATUS``
     - W1C
     - sticky event bits, see below
   * - ``0x014``
     - ``IRQ_ENABLE``
     - RW
     - one enable per ``IRQ_STATUS`` bit

``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero, one cycle
after either changes. A status bit that is set by hardware on the same cycle
that a write clears it stays set.

.. list-table:: ``IRQ_STATUS`` bits
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``SAMPLE_GAP``
     - no strobe for more than 32 core cycles after the first strobe
   * - 1
     - ``FIFO_OVERFLOW``
     - an ADC sample found the FIFO full
   * - 2
     - ``DUMP_OVERRUN``
     - any channel dropped a dump
   * - 3
     - ``LATE_UPDATE``
     - any channel applied an update after its apply sample
   * - 4
     - ``UPDATE_OVERRUN``
     - any channel had a pending update replaced
   * - 5
     - ``MEAS_READY``
     - an epoch filled a measurement bank
   * - 6
     - ``EPOCH_DROP``
     - an epoch was dropped
   * - 7
     - ``STATE_CHANGE``
     - the controller changed the state of a channel
   * - 8
     - ``CHANNEL_LOST``
     - the controller declared a channel lost
   * - 9, 10
     - ``RING0_WRITTEN``, ``RING1_WRITTEN``
     - a record was written to ring 0 or ring 1
   * - 11, 12
     - ``RING0_THRESHOLD``, ``RING1_THRESHOLD``
     - the fill of ring 0 or ring 1 reached its threshold
   * - 13
     - ``RING_ERROR``
     - a ring stopped on an error response
   * - 14
     - ``RECORD_DROP``
     - a record was dropped
   * - 15
     - ``EVENT_MARK``
     - an event mark was time-stamped
   * - 16
     - ``NOTCH_LOCK``
     - the locked flag of a notch filter changed
   * - 17
     - ``BLANK_RATE``
     - an AGC window held more blanked samples than
       ``BLANK_AUTO.rate_limit``
   * - 18
     - ``ACQ_DONE``
     - an acquisition search finished

A block whose unit is not built answers every access with SLVERR, and its
``IRQ_STATUS`` bits stay 0.

Timebase and measurements
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - ``0x100``
     - ``SAMPLE_LO``
     - RO
     - number of strobes since the core reset, which is the index the next
       strobe will carry, [31:0]; the read also captures [63:32]
   * - ``0x104``
     - ``SAMPLE_HI``
     - RO
     - sample counter [63:32] as captured by the last ``SAMPLE_LO`` read
   * - ``0x108``
     - ``EPOCH_PERIOD``
     - RW
     - samples between epochs; 0 gives a single epoch
   * - ``0x10C``
     - ``EPOCH_NEXT_LO``
     - RW
     - sample index of the next epoch [31:0]
   * - ``0x110``
     - ``EPOCH_NEXT_HI``
     - RW
     - sample index of the next epoch [63:32]
   * - ``0x114``
     - ``EPOCH_CTRL``
     - RW
     - [0] enable
   * - ``0x118``
     - ``MEAS_STATUS``
     - RO
     - [0] bank 0 full, [1] bank 1 full, [2] bank read next (the oldest
       full bank, or the bank the next epoch fills when none is full)
   * - ``0x11C``
     - ``MEAS_RELEASE``
     - WO
     - any write frees the oldest full bank; SLVERR when no bank is full
       or while the record writer owns the banks
   * - ``0x120``
     - ``MEAS_SAMPLE_LO``
     - RO
     - epoch sample of the oldest full bank [31:0]
   * - ``0x124``
     - ``MEAS_SAMPLE_HI``
     - RO
     - epoch sample of the oldest full bank [63:32]
   * - ``0x128``
     - ``EPOCH_DROPS``
     - RO
     - dropped epochs, saturating
   * - ``0x12C``
     - ``PPS_CTRL``
     - RW
     - [0] enable, [7:4] phase in core cycles
   * - ``0x130``
     - ``PPS_NEXT_LO``
     - RW
     - sample index of the next pulse [31:0]
   * - ``0x134``
     - ``PPS_NEXT_HI``
     - RW
     - sample index of the next pulse [63:32]
   * - ``0x138``
     - ``PPS_PERIOD``
     - RW
     - samples between pulses; 0 gives a single pulse
   * - ``0x13C``
     - ``PPS_WIDTH``
     - RW
     - pulse width in core cycles; 0 acts as 1
   * - ``0x140``
     - ``EVENT_CTRL``
     - RW
     - [0] input 0 enable, [1] input 1 enable
   * - ``0x144``, ``0x150``
     - ``EVENT0_SAMPLE_LO``, ``EVENT1_SAMPLE_LO``
     - RO
     - sample ``n`` of the latest mark of the input [31:0]; the read also
       captures the mark's ``SAMPLE_HI`` and ``INFO``
   * - ``0x148``, ``0x154``
     - ``EVENT0_SAMPLE_HI``, ``EVENT1_SAMPLE_HI``
     - RO
     - sample ``n`` [63:32] as captured by the last ``SAMPLE_LO`` read
   * - ``0x14C``, ``0x158``
     - ``EVENT0_INFO``, ``EVENT1_INFO``
     - RO
     - as captured by the last ``SAMPLE_LO`` read: [3:0] cycle ``p``,
       [4] valid, [31:16] mark count of the input
   * - ``0x15C``
     - ``PPS_STATUS``
     - W1C
     - [0] invalid, a pulse was flagged invalid; [1] skipped, a pulse was
       skipped
   * - ``0x160``
     - ``PPS_INVALID_LO``
     - RO
     - sample ``n_p`` of the last invalid pulse [31:0]; the read also
       captures [63:32]
   * - ``0x164``
     - ``PPS_INVALID_HI``
     - RO
     - sample ``n_p`` of the last invalid pulse [63:32] as captured by the
       last ``PPS_INVALID_LO`` read

While ``EPOCH_CTRL.enable`` is set, the strobe whose index equals
``EPOCH_NEXT`` carries the epoch flag, and ``EPOCH_NEXT`` then advances by
``EPOCH_PERIOD``. With a period of 0 the enable clears after the epoch.
The banks are filled alternately, starting with bank 0 after a reset, and
are read in the order they were filled. A bank becomes readable, and
``MEAS_READY`` is raised, 32 core cycles after its epoch strobe leaves the
timebase, once every slot has written its latch. Until then it reads as not
full, although it already counts as full for the next epoch. A dropped epoch raises no epoch flag
on its strobe, and ``EPOCH_NEXT`` still advances.
``MEAS_SAMPLE_*`` read 0 and ``MEAS_*`` channel registers answer SLVERR when
no bank is full.

The PPS and event-mark registers and their reset values of 0 are described
in `PPS output`_ and `Event marks`_. Like the epoch registers, they are
written between two strobes, so a ``PPS_NEXT`` write is compared with every
strobe after its response. A write of 1 to a ``PPS_STATUS`` bit clears it,
and because the bits are set only on strobes, a write never meets a new
flag.

Front end
~~~~~~~~~

``S`` marks a staged register (see `Register timing of the front end`_).
Notch ``n`` (1 or 2) has its registers at ``0x280 + 0x20 (n - 1)`` plus the
offset in the second table.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - ``0x200``
     - ``FE_CTRL``
     - RW
     - [7:0] requantizer scale, reset 16
   * - ``0x204``
     - ``FE_STATUS``
     - RO
     - [0] a strobe was issued in the last 32 core cycles, [1] notch 1
       locked, [2] notch 2 locked, [3] commit pending
   * - ``0x208``
     - ``FE_GAIN``
     - RW
     - [5:0] gain word sent to ``agc_gain``, reset 32
   * - ``0x20C``
     - ``FE_STAGE``
     - RW, S
     - [0] ``dc``, [1] ``blank``, [2] ``blank_auto``, [3] ``agc``,
       [4] ``agc_freeze``, [5] ``round_sym``, [6] ``req_bypass``,
       [9:8] notch 1 mode,
       [11:10] notch 2 mode, reset 0
   * - ``0x210``
     - ``FE_COMMIT``
     - WO
     - [0] apply at ``FE_APPLY``, [1] cancel the pending commit
   * - ``0x214``
     - ``FE_APPLY``
     - RW
     - sample index [31:0] of a commit with ``[0]`` set, reset 0
   * - ``0x218``
     - ``FE_APPLIED``
     - RO
     - sample index [31:0] on which the last commit took effect, reset 0
   * - ``0x21C``
     - ``FE_SAMPLE``
     - RO
     - index [31:0] of the next sample that the chain takes
   * - ``0x220``
     - ``DC_CTRL``
     - RW, S
     - [3:0] shift ``k``, reset 10
   * - ``0x224``, ``0x228``
     - ``DC_I``, ``DC_Q``
     - RO
     - estimate ``d`` of the rail, 20 bits sign-extended
   * - ``0x230``
     - ``BLANK_CTRL``
     - RW, S
     - [11:0] threshold, reset 4095, [23:16] hold in samples, reset 0
   * - ``0x234``
     - ``BLANK_AUTO``
     - RW, S
     - [7:0] factor, reset 16, [31:16] rate limit per window, reset 65535
   * - ``0x238``
     - ``BLANK_COUNT``
     - RW
     - blanked samples, saturating, any write clears it
   * - ``0x23C``
     - ``BLANK_THRESH``
     - RO
     - [11:0] threshold in force
   * - ``0x240``
     - ``BLANK_WINDOW``
     - RO
     - samples blanked in the last complete window
   * - ``0x250``
     - ``AGC_CTRL``
     - RW, S
     - [4:0] window exponent ``W``, reset 16, [15:8] ``low``, reset 16,
       [23:16] ``high``, reset 112
   * - ``0x254``
     - ``AGC_TARGET``
     - RW, S
     - [7:0] ``high``, reset 8, [15:8] ``low``, reset 64
   * - ``0x258``, ``0x25C``
     - ``AGC_HIGH``, ``AGC_LOW``
     - RO
     - high and low counts of the last complete window
   * - ``0x260``
     - ``AGC_WINDOWS``
     - RO
     - number of complete windows, wrapping
   * - ``0x264``
     - ``REQ_CLIPS``
     - RW
     - clipped samples, saturating, any write clears it
   * - ``0x270``
     - ``NOTCH_SEP``
     - RW, S
     - [15:0] separation ``SEP`` in units of ``2^-14``, reset 1638

.. list-table:: Notch registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - ``0x00``
     - ``NOTCHn_CTRL``
     - RW, S
     - [1:0] mode, [15:8] pole radius ``a``, reset 230, [20:16] step shift
       ``mu``, reset 8, [27:24] power shift ``ps``, reset 8
   * - ``0x04``
     - ``NOTCHn_INIT``
     - RW, S
     - start value of ``zs``, [15:0] real, [31:16] imaginary, reset
       ``(9717, 13191)`` for notch 1 and ``(9717, -13191)`` for notch 2
       (+6.1 and -6.1 MHz)
   * - ``0x08``
     - ``NOTCHn_DET``
     - RW, S
     - detection threshold ``T`` on ``pow``, reset ``0x01000000``
   * - ``0x0C``
     - ``NOTCHn_Z``
     - RO
     - ``zs``, [15:0] real, [31:16] imaginary, reset 0
   * - ``0x10``
     - ``NOTCHn_POWER``
     - RO
     - band power ``pow``, reset 0
   * - ``0x14``
     - ``NOTCHn_STATUS``
     - RO
     - [0] locked, [1] set in mode 1, and in mode 2 while [0] is set,
       which is the decision for the next sample, reset 0

A ``FE_GAIN`` write reaches ``agc_gain`` within eight ``clk_adc`` cycles.
A write made while the previous value is still crossing is sent after it.
``BLANK_RATE`` and ``NOTCH_LOCK`` are raised as described in
`Sample front end`_.

Ring registers
~~~~~~~~~~~~~~

Ring ``n`` (0 or 1) has the registers below at offset ``0x300 + 0x40 n``
plus the offset in the table. Pointers, sizes and thresholds count 64-byte
units. All of them reset to 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - ``0x00``
     - ``RINGn_BASE_LO``
     - RW
     - [31:6] base address [31:6]; [5:0] read 0
   * - ``0x04``
     - ``RINGn_BASE_HI``
     - RW
     - [7:0] base address [39:32]
   * - ``0x08``
     - ``RINGn_SIZE``
     - RW
     - [19:0] ring size, 2 to 1,048,575
   * - ``0x0C``
     - ``RINGn_WRITE``
     - RO
     - [19:0] write pointer
   * - ``0x10``
     - ``RINGn_READ``
     - RW
     - [19:0] read pointer
   * - ``0x14``
     - ``RINGn_THRESHOLD``
     - RW
     - [19:0] fill that raises ``RINGn_THRESHOLD``; 0 disables it
   * - ``0x18``
     - ``RINGn_CTRL``
     - RW
     - [0] enable
   * - ``0x1C``
     - ``RINGn_STATUS``
     - RO
     - [0] error, [1] busy
   * - ``0x20``
     - ``RINGn_DROPS``
     - RW
     - records dropped by the ring, saturating; any write clears it

A ring is busy while it has a reserved record whose last B response has not
returned. A write to ``BASE_LO``, ``BASE_HI`` or ``SIZE`` answers SLVERR and
changes nothing while the ring is enabled or busy, and an accepted one also
sets ``WRITE`` and ``READ`` to 0. A ``SIZE`` outside 2 to 1,048,575 and a
``READ`` not below ``SIZE`` answer SLVERR and change nothing. A ring whose
size is smaller than a record's length plus one drops every such record.

Writing 1 to ``CTRL.enable`` of a disabled ring answers SLVERR while the
ring is busy or its ``SIZE`` is 0. Otherwise it enables the ring, clears
``STATUS.error`` and resumes at ``WRITE``. Writing 1 to an enabled ring
changes nothing. Writing 0 disables the ring, records already reserved still
complete and move ``WRITE``, and later records are dropped. An error
response in the same cycle as a ``CTRL`` write wins, so the ring ends
disabled.

The common registers of the block follow the rings. They also reset to 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - ``0x380``
     - ``REC_CTRL``
     - RW
     - [0] ``meas`` measurement records, [1] ``event`` event records
   * - ``0x384``
     - ``DUMP_REC_LO``
     - RW
     - bit ``c`` enables dump records of channel ``c``, channels 0 to 31
   * - ``0x388``
     - ``DUMP_REC_HI``
     - RW
     - bit ``c - 32`` for channels 32 to 39, [7:0]
   * - ``0x38C``
     - ``SOURCE_DROPS``
     - RW
     - [15:0] dump records lost at the full dump buffer, [31:16] marks
       lost while the previous mark of the input waited, each saturating;
       any write clears both
   * - ``0x390``
     - ``REC_STATUS``
     - RO
     - [0] ``meas_busy``: the writer owns a measurement bank

A drop counted in the same cycle as the write that clears its counter is
counted after the clear, so the counter then reads 1, or 2 when both event
inputs lose a mark in that cycle. Marks lost on both inputs in one cycle
count two.

Acquisition
~~~~~~~~~~~

The settings registers are read when a search starts. The result registers
are written together when a search ends and keep their values until the next
search ends or a core reset.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - ``0x500``
     - ``ACQ_CTRL``
     - RW
     - [0] ``capture``: capture a snapshot before the search; [1]
       ``record``: write an acquisition record; reset 0
   * - ``0x504``
     - ``ACQ_START``
     - WO
     - [0] write 1 to start, see `Start, refusal and reset`_
   * - ``0x508``
     - ``ACQ_SEARCH``
     - RW
     - [5:0] ``channel`` whose pilot code is searched, reset 0; [11:8]
       ``K``, reset 4; [15:12] ``M``, reset 4; [20:16] ``N``, reset 1
   * - ``0x50C``
     - ``ACQ_DOPPLER``
     - RW
     - centre ``F0``, signed, in 2^-32 cycle per snapshot sample, reset 0
   * - ``0x510``
     - ``ACQ_CFAR``
     - RW
     - [15:0] threshold over the mean cell in 1/16, reset 314
   * - ``0x514``
     - ``ACQ_SCALE``
     - RW
     - [7:0] decimator requantizer scale, reset 128
   * - ``0x518``
     - ``ACQ_LENGTH``
     - RW
     - [17:2] samples to capture divided by 4, [1:0] read 0; a write above
       130,944 stores 130,944; reset 130,944
   * - ``0x51C``
     - ``ACQ_CAPTURE_LO``
     - RW
     - capture start sample ``S`` [31:0], reset 0
   * - ``0x520``
     - ``ACQ_CAPTURE_HI``
     - RW
     - ``S`` [63:32], reset 0
   * - ``0x524``
     - ``ACQ_STATUS``
     - RO
     - [0] ``busy``; [1] ``capturing``; [2] ``done``; [3] ``held``, a
       snapshot is held; [6:4] peaks 0 to 2 valid; [10:8] peaks 0 to 2
       detected; [11] ``gap``, the searched snapshot spans a gap (see
       `Snapshot`_)
   * - ``0x528``
     - ``ACQ_SNAP_LO``
     - RO
     - date of snapshot sample 0, ``S - 100``, [31:0]
   * - ``0x52C``
     - ``ACQ_SNAP_HI``
     - RO
     - date [63:32]
   * - ``0x530``
     - ``ACQ_SNAP_LENGTH``
     - RO
     - [17:0] samples held
   * - ``0x534``
     - ``ACQ_EXPONENT``
     - RO
     - [3:0] ``e_max`` of the last search
   * - ``0x538``
     - ``ACQ_NOISE_LO``
     - RO
     - noise sum [31:0]
   * - ``0x53C``
     - ``ACQ_NOISE_HI``
     - RO
     - noise sum [63:32]
   * - ``0x540 + 0x10 p``
     - ``ACQ_PEAKp_VALUE``
     - RO
     - value of peak ``p`` (0 to 2)
   * - ``0x544 + 0x10 p``
     - ``ACQ_PEAKp_CODE``
     - RO
     - [15:0] code phase in samples; [29:16] chip, the code phase divided
       by 4
   * - ``0x548 + 0x10 p``
     - ``ACQ_PEAKp_BIN``
     - RO
     - [7:0] bin ``b``, signed; [8] valid; [9] detected
   * - ``0x570``
     - ``ACQ_BLANK_LO``
     - RW
     - ``ACQ_BLANK`` [31:0], bit ``i`` for the chips at position ``i`` of
       33, reset 0
   * - ``0x574``
     - ``ACQ_BLANK_HI``
     - RW
     - [0] ``ACQ_BLANK`` [32], reset 0

``capturing`` is set from the accepted start until the last snapshot sample
is written, and ``busy`` until the search ends. A capture starts at the
accepted start, the event that sets ``capturing``, and not when sample ``S``
arrives. In the cycle of the accepted start the snapshot registers take the
date ``S - 100`` and the length ``ACQ_LENGTH`` of the new snapshot, and
``held`` clears until the capture ends. A search of the held snapshot leaves
``held`` and the snapshot registers unchanged.

Between an accepted start and its result ``ACQ_STATUS`` reads as follows.
The peak flags and ``gap`` keep the values of the previous result (0 after
a core reset) until the new result is written, together with the peak
registers.

.. list-table::
   :header-rows: 1

   * - Bits
     - From the accepted start
     - From the end of the capture
     - From the result
   * - [0] ``busy``
     - 1
     - 1
     - 0, or 1 until the record writer has taken the record
   * - [1] ``capturing``
     - 1 with ``ACQ_CTRL.capture``, otherwise 0
     - 0
     - 0
   * - [2] ``done``
     - 0
     - 0
     - 1
   * - [3] ``held``
     - 0 with ``ACQ_CTRL.capture``, otherwise 1
     - 1
     - 1
   * - [11:4] peak flags and ``gap``
     - previous result
     - previous result
     - new result

``IRQ_STATUS.ACQ_DONE`` is raised in the cycle in which ``done`` is set.

To hand a peak to a channel, you take ``(phase + 0.5) / 4``
chips as the code phase at receiver time ``S - 100`` and ``f0 + 125 b`` Hz
as the carrier frequency.

Channel
~~~~~~~

Offsets are from the channel base. Writes to the setting registers answer
SLVERR while ``SET_COMMIT`` reads 1, and also when a field is out of range:
``code_ms`` outside 1 to 10, ``overlay_len`` outside 1 to 2,048 or a tap
offset outside -96 to 96.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - ``0x00``
     - ``SET_REPLICA``
     - RW
     - [1:0] ``pilot_sel``, [2] ``b6_blank``, [3] ``b6_invert``, [7:4]
       ``code_ms``, [19:8] ``overlay_len``
   * - ``0x04``
     - ``SET_MASK_LO``
     - RW
     - ``mask[31:0]``
   * - ``0x08``
     - ``SET_MASK_HI``
     - RW
     - [0] ``mask[32]``
   * - ``0x0C``
     - ``SET_TAPS``
     - RW
     - [7:0] ``off_ve``, [15:8] ``off_e``, [23:16] ``off_l``, [31:24]
       ``off_vl``
   * - ``0x10``
     - ``SET_TAPS6``
     - RW
     - [7:0] ``off_e6``, [15:8] ``off_l6``
   * - ``0x14``
     - ``SET_WEIGHTS``
     - RW
     - [15:0] ``rho``, [31:16] ``beta``
   * - ``0x18``
     - ``SET_TLP``
     - RW
     - [7:0] ``tlp_mode``, [8] ``coef_bank``; a bank in use is busy, see
       `Loop coefficients`_
   * - ``0x1C``
     - ``SET_COMMIT``
     - RW
     - write 1 to bit 0 to commit; reads 1 until the copy; writing 0 does
       nothing
   * - ``0x20``
     - ``CMD_APPLY``
     - RW
     - apply sample [31:0]
   * - ``0x24``
     - ``CMD_CARR_FREQ``
     - RW
     - carrier frequency word
   * - ``0x28``
     - ``CMD_CODE_FREQ``
     - RW
     - code frequency word
   * - ``0x2C``
     - ``CMD_CARR_PHASE``
     - RW
     - handoff: carrier phase; NCO: carrier phase step
   * - ``0x30``
     - ``CMD_CODE_FRAC``
     - RW
     - handoff: ``code_frac``
   * - ``0x34``
     - ``CMD_CODE_POS``
     - RW
     - handoff: [9:0] ``chip_in_ms``, [13:10] ``ms_in_code``
   * - ``0x38``
     - ``CMD_CODE_STEP``
     - RW
     - NCO: [7:0] code phase step
   * - ``0x3C``
     - ``CMD_OVERLAY``
     - RW
     - handoff: [10:0] ``overlay_index``
   * - ``0x40``
     - ``CMD_PERIOD``
     - RW
     - handoff: ``period_count``
   * - ``0x44``
     - ``CMD_DUMP``
     - RW
     - [4:0] dump period in ms, [8] overlay wipe, [9] stage (NCO only)
   * - ``0x48``
     - ``CMD_ISSUE``
     - RW
     - write [1:0] kind to issue; reads [0] pending
   * - ``0x50``
     - ``CH_STATUS``
     - RO
     - [0] active, [1] arming, [2] command pending, [3] update pending,
       [7:4] state, [9:8] lock, [23:16] C/N0, [27:24] ``cmd_seq``
   * - ``0x54``
     - ``CH_FLAGS``
     - W1C
     - [0] ``DUMP_OVERRUN``, [1] ``LATE_UPDATE``, [2] ``UPDATE_OVERRUN``,
       [3] ``UPDATE_DISCARD``
   * - ``0x58``
     - ``CH_CARR_FREQ``
     - RO
     - ``carr_freq`` in force
   * - ``0x5C``
     - ``CH_CODE_FREQ``
     - RO
     - ``code_freq`` in force
   * - ``0x60``
     - ``MEAS_PERIOD``
     - RO
     - ``period_count`` of the oldest full bank
   * - ``0x64``
     - ``MEAS_CHIP``
     - RO
     - [13:0] ``chip``
   * - ``0x68``
     - ``MEAS_CODE_FRAC``
     - RO
     - ``code_frac``
   * - ``0x6C``
     - ``MEAS_CYCLES``
     - RO
     - ``carr_cycles``
   * - ``0x70``
     - ``MEAS_CARR_FRAC``
     - RO
     - ``carr_phase``
   * - ``0x74``
     - ``MEAS_STATE``
     - RO
     - [0] active, [7:4] state, [9:8] lock, [23:16] C/N0
   * - ``0x80`` to ``0x98``
     - ``ACT_*``
     - RO
     - the active set, in the layout of ``0x00`` to ``0x18``

The command parameter registers hold their values after an issue, so a
series of commands needs only the registers that change. The ``CMD_*`` and
``SET_*`` registers reset to 0, except ``SET_REPLICA`` as given in
`Channel settings`_.

Loop coefficients
~~~~~~~~~~~~~~~~~

Each channel has two banks of two coefficient sets. Word ``k`` of set ``t``
in bank ``b`` lies at offset ``0x40 * b + 0x20 * t + 4 * k``, with [15:0]
the mantissa and [21:16] the shift. The TLP reads the set of every dump
from the bank named by the dump's ``coef_bank``. An access waits at most
seven cycles while the TLP reads its coefficients. A slot of 10 to 15, or
an offset above ``0x7C`` other than ``COEF_STATUS`` at ``0x80``, answers
SLVERR. The coefficient memory is an SRAM and, like the code memory, is not
reset. You must write every word of the set and bank that a channel will
use, zeros included, before its handoff, because the TLP processes every
dump with the words it finds, whether the loop is closed or not.

.. list-table::
   :header-rows: 1

   * - ``k``
     - Name
     - Scales
   * - 0
     - ``k_p``
     - phase error into the carrier phase step
   * - 1
     - ``k_f``
     - phase error into the carrier word
   * - 2
     - ``k_r``
     - phase error into the rate integrator
   * - 3
     - ``k_ff``
     - FLL error into the carrier word
   * - 4
     - ``k_fr``
     - FLL error into the rate integrator
   * - 5
     - ``k_ci``
     - code error into the code integrator
   * - 6
     - ``k_cp``
     - code error into the proportional code term
   * - 7
     - reserved
     -

A bank that a channel is using, or that a dump still needs, is busy. A
write to any word of a busy bank, the reserved word included, answers SLVERR
and changes nothing. A read of a busy bank is answered as usual with the
stored word. Bank ``b`` of a channel is busy while at least one of these
holds:

* The slot is active or arming (``CH_STATUS`` [0] or [1]) and ``b`` is the
  ``coef_bank`` of its active set (``ACT_TLP`` [8]). This starts on the
  sample that sets ``arming`` or ``active``, or that copies a set with bank
  ``b`` into the active set, and ends on the sample that clears both or
  copies a set with the other bank.
* A dump of the channel with ``coef_bank`` = ``b`` is in flight. A dump is
  in flight from its dump sample, when the slot emits it in step 1, until
  its loop result has left the TLP for the lock estimators. A dump lost with
  ``DUMP_OVERRUN`` is not emitted and holds no bank.

The copy of a committed set and the dump that closes the old integration
fall on the same sample, so the bank that a channel leaves passes from the
first condition to the second without a free cycle. Every change of the busy
state takes effect at the end of the core cycle in which the engine
processes the slot's sample, or in which the result leaves the TLP. A
register read that shows the change (``SET_COMMIT`` reading 0, a new
``ACT_TLP`` or ``CH_STATUS``) is always answered after the busy state has
taken it in. A coefficient access is checked against the busy state of the
cycle in which it is served, which is the cycle before its answer.

The TLP finishes a dump before the update computed from it can reach the
slot. In normal operation a bank held only by dumps is therefore free
before the apply sample of the last one's update (the dump sample plus
512). An update that reaches the slot later raises ``LATE_UPDATE``.

``COEF_STATUS`` shows the busy state of the channel's two banks.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - ``0x80``
     - ``COEF_STATUS``
     - RO
     - [0] bank 0 busy, [1] bank 1 busy

A bank that reads free stays free until a copy makes it the active bank of
the channel again, or until the slot arms for a handoff with that bank in
its active set. Only your own commits and commands cause either. To change
the gains of a running channel:

#. Write the new set or sets into the bank that the channel does not use.
#. Write ``SET_TLP`` with that ``coef_bank`` and commit it. The switch
   happens at the channel's next dump.
#. Wait until ``SET_COMMIT`` reads 0. From then on the new bank is busy.
#. Before you write the old bank again, wait until its bit in
   ``COEF_STATUS`` reads 0.

An idle slot uses no bank, so its two banks are free once its last dump has
left the TLP. After a core reset no bank is busy. For a handoff, every
coefficient write must be answered before the arming sample (``a - 32``),
from which the bank of the active set is busy.

Lock estimators and channel controller
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These registers are common to all channels. The first two hold the common
lock estimator settings (``cg_lock_cfg_t``), and the lock estimators use
the values in force when they take a result, so a write while channels
track acts from the next result taken on, and a window that is open keeps
its sums. Writes answer SLVERR and change nothing when ``cn0_ms`` is 0 or
``REACQ_LEN`` is above 8. They are also refused when they would leave
``REACQ_DWELL`` below ``cn0_ms``: a ``LOCK_CFG`` write whose ``cn0_ms`` is
above the ``REACQ_DWELL`` in force, and a ``REACQ_CFG`` write whose
``REACQ_DWELL`` is below the ``cn0_ms`` in force. Reacquisition dumps last
1 ms, so this keeps a whole window inside every entry. To raise ``cn0_ms``
past ``REACQ_DWELL``, you write ``REACQ_CFG`` first.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - ``0x400``
     - ``LOCK_CFG``
     - RW
     - [7:0] ``cn0_ms``, C/N0 window in ms, reset 20; [11:8]
       ``pli_shift``, PLI time constant ``2^pli_shift`` ms, reset 4;
       [23:16] ``cn0_thresh`` in dB-Hz on the reported scale, reset 30
   * - ``0x404``
     - ``PLI_THRESH``
     - RW
     - [15:0] ``pli_thresh``, signed Q15, reset ``0x4000`` (0.5)
   * - ``0x408``
     - ``PULL_CFG``
     - RW
     - [7:0] ``PULL_QUAL``, reset 50; [31:16] ``PULL_TIMEOUT``, reset 2000
   * - ``0x40C``
     - ``OVERLAY_CFG``
     - RW
     - [7:0] ``OVL_CONFIRM``, reset 8; [12:8] ``OVL_ERRORS``, reset 2
   * - ``0x410``
     - ``TRACK_CFG``
     - RW
     - [7:0] ``LOSS_MS``, ms without both lock flags that end lock, reset
       40; [15:8] ``BUMP_THRESH``, reset 8
   * - ``0x414``
     - ``REACQ_CFG``
     - RW
     - [3:0] ``REACQ_LEN``, 0 to 8, reset 4; [15:8] ``REACQ_DWELL``, reset
       50
   * - ``0x420``
     - ``STATE_CHANGE_LO``
     - W1C
     - bit ``c``: channel ``c`` (0 to 31) changed state
   * - ``0x424``
     - ``STATE_CHANGE_HI``
     - W1C
     - [7:0]: channels 32 to 39 changed state
   * - ``0x428``
     - ``CHANNEL_LOST_LO``
     - W1C
     - bit ``c``: channel ``c`` (0 to 31) was declared lost
   * - ``0x42C``
     - ``CHANNEL_LOST_HI``
     - W1C
     - [7:0]: channels 32 to 39 were declared lost
   * - ``0x440 + 4 p``
     - ``REACQ_PAT``
     - RW
     - entry ``p`` (0 to 7): [7:0] ``step[p]``, code step in 1/64 chip;
       [31:8] ``offset[p]``, signed carrier word offset; reset 0

The carrier offset is in the unit of the carrier word, 2^-32 cycle per
sample (about 0.0095 Hz). A status bit that is set in the same cycle as a
write clears it stays set. The sticky words feed ``IRQ_STATUS`` only
through their events, so clearing them does not clear ``IRQ_STATUS``.

Channel loop registers
~~~~~~~~~~~~~~~~~~~~~~

Each channel has a block at ``0x40000 + 0x1000 * e + 0x100 * s``. A write
to ``CTRL_CFG`` with ``TRACK_MS`` outside 1 to 20 answers SLVERR and
changes nothing. ``TRACK_MS`` should be a multiple of the channel's
``code_ms``. The controller checks this on every result against the
result's ``i.code_ms``, and where ``TRACK_MS`` is not a multiple it stages
``i.code_ms`` as the dump period in lock instead, so the dumps stay aligned
to the code epoch. A ``CN0_OFFSET`` written while the channel tracks acts
on the first result taken after the write. The window that is open then
keeps its sums, and the held ``cn0`` and the code lock flag stay on the old
scale until that window ends. The read-only registers show the controller
state of `Channel controller`_ and are cleared by a core reset and by a
processed restart.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Content
   * - ``0x00``
     - ``CTRL_CFG``
     - RW
     - [4:0] ``TRACK_MS``, track dump period in ms, reset 4; [8]
       ``OVERLAY_SEARCH``, 1 searches the overlay rotation, 0 confirms the
       handoff's index, reset 0; [23:16] ``CN0_OFFSET``, added to the
       channel's C/N0 in 1/32 dB, reset 0
   * - ``0x10``
     - ``CTRL_STATE``
     - RO
     - [3:0] ``last_state``
   * - ``0x14``
     - ``LOCK_STATUS``
     - RO
     - of the channel's last result: [1:0] ``lock``, [15:8] ``cn0``,
       [31:16] ``pli``
   * - ``0x18``
     - ``CTRL_COUNTS``
     - RO
     - [15:0] ``pull_count``, [23:16] ``qual``, [31:24] ``loss``
   * - ``0x1C``
     - ``BUMP_STATUS``
     - RO
     - [7:0] ``early``, [15:8] ``late``, [23:16] ``EARLY_JUMPS``, [31:24]
       ``LATE_JUMPS``
   * - ``0x20``
     - ``OVERLAY_STATUS``
     - RO
     - last decision: [4:0] rotation, [5] inverted, [7:6] outcome (0 none,
       1 success, 2 failure), [15:8] errors, [23:16] ``n``
   * - ``0x24``
     - ``OVERLAY_COLLECT``
     - RO
     - [7:0] ``ovl_count``, [15:8] ``ovl_agree``
   * - ``0x28``
     - ``OVERLAY_SIGNS``
     - RO
     - ``ovl_signs``
   * - ``0x2C``
     - ``OVERLAY_BITS``
     - RO
     - ``ovl_bits``
   * - ``0x30``
     - ``REACQ_STATUS``
     - RO
     - [3:0] ``next_entry``, [15:8] ``dwell``
   * - ``0x34``
     - ``STATE_ENTRIES``
     - RO
     - [7:0] ``LOCK_ENTRIES``, [15:8] ``REACQ_ENTRIES``, [23:16]
       ``OVL_FAILS``, [31:24] ``RECOVERIES``
   * - ``0x38``
     - ``GOOD_CARR``
     - RO
     - ``good_carr``
   * - ``0x3C``
     - ``GOOD_CODE``
     - RO
     - ``good_code``

The jump and entry counts saturate at 255. ``LOCK_STATUS`` is written by
every result and is cleared only by a core reset. A register access to a
channel may be ordered before or after a result of that channel that is
processed at the same time, and software must not rely on the order. A
settings write that lands while the controller processes a result may act
on that result or only on the next one.

Code memory
~~~~~~~~~~~

Each slot has 320 words of pilot code, 320 words of data code and 64 words
of overlay, read and written as 32-bit words.

.. list-table::
   :header-rows: 1

   * - Offset
     - Content
   * - ``0x000`` to ``0x4FC``
     - pilot code word ``k`` at ``4 k``
   * - ``0x800`` to ``0xCFC``
     - data code word ``k`` at ``0x800 + 4 k``
   * - ``0xE00`` to ``0xEFC``
     - overlay word ``k`` at ``0xE00 + 4 k``

Bit ``j`` of word ``k`` is chip (or overlay bit) ``32 k + j``. A code bit of
1 is the chip value -1. Accesses wait for the memory arbiter, which serves
window refills first, acquisition reads second and the host last. You can
load one channel while the others run. A running channel whose own code is
rewritten gives undefined correlations until its next handoff, and no other
channel is affected. The contents are not reset.

Host interface timing
---------------------

The slave handles one access at a time. A write needs both its AW and W
beats, which can arrive in either order. When a read and a write are both
waiting, the order between them is free and software must not rely on it.
Register writes take effect when the response is sent, so a write is seen by
every sample whose strobe reaches the engines after the B response. An
engine takes about 20 core cycles to process the ten slots of one strobe.
An access to a channel that lands inside that rotation is ordered against
the channel's own step as given in `Accesses during a rotation`_. Software
that needs an exact sample uses the apply sample of a command. The response
to a ``CMD_ISSUE`` write reports whether the command was accepted.

A loop update reaches a slot when the engine accepts it on its update
input. An update accepted during the rotation of its apply sample may be
applied on that sample or, as a late update, on the next one.

Accesses during a rotation
~~~~~~~~~~~~~~~~~~~~~~~~~~

Cycles are counted here from the core cycle in which the strobe of sample
``n`` leaves the timebase (cycle 0), which is also the cycle in which it
reaches the four engines. Every engine steps its slot ``s`` for that sample
in cycles ``s + 1`` to ``s + 8``. An access to the channel in slot ``s`` is
placed by the cycle in which its response is raised (``bvalid`` or
``rvalid``):

.. list-table::
   :header-rows: 1

   * - Response raised in cycle
     - The access is ordered
   * - ``s + 2`` or earlier
     - before the slot's step for sample ``n``
   * - ``s + 3`` to ``s + 10``
     - does not occur, because the engine holds an access to a slot while
       the slot is being stepped
   * - ``s + 11`` or later
     - after the slot's step for sample ``n``

A response in cycle ``s + 11`` or later is in turn placed by the same rule
against the next strobe. The rule does not cover an access that the host
interface refuses itself (an unaligned address or a write without all four
``wstrb`` bits), which never reaches the engine, changes nothing and may be
answered in any cycle. Each kind of channel access then behaves as follows.

.. list-table::
   :header-rows: 1

   * - Access
     - Ordered before the step for sample ``n``
     - Ordered after the step for sample ``n``
   * - Setting write (``SET_REPLICA`` to ``SET_TLP``)
     - answers SLVERR when the copy of a commit is made on sample ``n``,
       because the commit is still outstanding
     - is accepted when the commit was copied on sample ``n``
   * - ``SET_COMMIT`` write
     - copied on sample ``n`` when ``n`` is a dump or the arming sample of
       a handoff
     - copied on the next such sample
   * - ``SET_COMMIT`` read
     - reads 1 when the copy is made on sample ``n``
     - reads 0 after that copy
   * - ``CMD_ISSUE`` write
     - answers SLVERR when a command executes on sample ``n``, because it is
       still pending
     - is accepted when the pending command executed on sample ``n``
   * - ``CH_STATUS``, ``CH_FLAGS``, ``CH_CARR_FREQ``, ``CH_CODE_FREQ`` and
       ``ACT_*`` reads
     - return the state after sample ``n - 1``
     - return the state after sample ``n``
   * - ``CH_FLAGS`` write
     - does not clear a flag raised on sample ``n``
     - clears a flag raised on sample ``n``

The lead check of a ``CMD_ISSUE`` write counts from the last strobe that
reached the engine, which is not the same edge. A response raised in cycle
2 or earlier is checked with ``m = n - 1``, and a response in cycle 3 or
later with ``m = n``. An issue to slot ``s`` answered in cycles 3 to
``s + 2`` is therefore checked against sample ``n`` although it is ordered
before the slot's step for that sample. The ``CMD_*`` parameter registers
are read only when a command is issued, so their order against a step
cannot be seen.

Update pending (``CH_STATUS`` bit 3) shows the pending update register when
the read is answered. Loop updates are not ordered against host accesses.

Measurement reads (``MEAS_*``) wait for the slot like any other channel
access, but they read the oldest full bank. A bank is readable only 32
cycles after its epoch strobe, when every slot has written it, so the
rotation cannot be seen in a measurement read.

Code memory accesses are not ordered against the rotation. A read returns
the last word written to that address. A handoff loads the window from the
code memory after its arming sample ``a - 32``, so the code of a channel
must be written, with its B response received, before the strobe of sample
``a - 32`` leaves the timebase. A word written later, up to the start
sample, leaves the correlations of that channel undefined until its next
handoff, like any rewrite of a running channel's code.

Internal observation points
---------------------------

The testbench watches these internal streams of ``cg_top``. They are unit
boundaries of the design and are reached by hierarchical reference from the
testbench wrapper.

.. list-table::
   :header-rows: 1

   * - Stream
     - Signals in ``cg_top``
     - Type
   * - sample strobe leaving the timebase
     - ``strobe``
     - ``cg_strobe_t``
   * - dumps leaving the dump arbiter
     - ``dump_out``, ``dump_out_valid``, ``dump_out_ready``
     - ``cg_dump_t``
   * - TLP results
     - ``tlp_result``, ``tlp_result_valid``, ``tlp_result_ready``
     - ``cg_tlp_result_t``
   * - lock estimator results
     - ``lock_result``, ``lock_result_valid``, ``lock_result_ready``
     - ``cg_lock_result_t``
   * - loop updates leaving the channel controller
     - ``loop_update``, ``loop_update_valid``, ``loop_update_ready``
     - ``cg_update_t``

A record passes a stream in the cycle in which its valid and ready are both
high.
