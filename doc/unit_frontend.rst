Front end, timebase and clock crossings
=======================================

The front end takes one 8-bit complex sample per ``clk_adc`` cycle, carries
it into the core clock through an asynchronous FIFO and hands it to the
timebase as a requantized 4-bit sample at most once per ten core cycles. The
timebase numbers every sample, marks the measurement epochs and keeps the two
measurement banks. The clock crossings and reset synchronizers sit in small
wrappers in ``rtl/common`` that you can reuse elsewhere.

Sample path
-----------

The ADC input register (``cg_frontend``) takes ``adc_i`` and ``adc_q`` on
every rising edge of ``clk_adc`` and writes them into the 16-entry sample
FIFO on the next edge. A sample that finds the FIFO full is dropped and
gives one ``overflow_evt_o`` pulse in the core domain.

In the core domain the pacer (``cg_fe_pacer``) pops the FIFO in runs. The
FIFO gives the pacer its read-side count (``rd_count_o``), the entries that
the synchronized write pointer shows. A run starts in the cycle in which that
count reaches ``pacer_fill`` (2), and from then on the pacer pops once every
ten cycles. When a pop is due and the FIFO is empty, the run ends and the
pacer waits for the fill again. Between runs the spacing counter rests at
ten, so the first pop of a run is never closer than ten cycles to the last
pop of the previous one. The popped pair is widened to the 12-bit chain word
(``16 * adc``) and registered, and then passes the cleaning chain and the
requantizer. ``sample_o`` is registered, and the timebase registers it once
more into ``strobe_o``.

At 10:1 the ADC writes one entry every ten core cycles and the pacer pops one
every ten, so every sample of a run spends as long in the FIFO as the first.
The first pop happens when the second entry shows, two to three core cycles
after its write (two synchronizer flops and the registered pointer, one cycle
more when the synchronizer resolves late). A later entry only has to show
within ten cycles of its pop, so that extra cycle can never empty the FIFO
within a run. With a fill of 1 it could, and a run would restart one sample later.
Starting on a count read at some later cycle would make the time in the FIFO
uncertain by up to one sample, which is why the start takes the exact cycle
in which the count steps to the fill.

.. list-table:: Latency from the ADC port to the strobe
   :header-rows: 1

   * - Step
     - Core cycles
   * - input register to FIFO write
     - 10
   * - FIFO write to the write of the second sample of a run
     - 10
   * - write pointer shown on the read side
     - 3 (less the phase of the ADC edge within a core cycle)
   * - pop to ``sample_o.valid``
     - 26
   * - ``sample_o`` to ``strobe_o``
     - 2
   * - total, ``PortLatency`` in ``cg_pkg``
     - 51

The phase between the clocks and the synchronizer leave the latency between
50 and 52 cycles, and the specification defines the sample's reference time
with ``L`` = 51. ``cg_pkg`` derives ``PortLatency`` from ``pacer_fill`` and the
stage latencies, and ``PpsLead`` (6) from it.

Every stage takes a sample word (``cg_fe_word_t``) with a valid flag and a
commit flag, and gives one word after a fixed number of cycles. Because
samples arrive at least ten cycles apart, a stage may spread one sample over
up to ten cycles, and its state recurrences only have to close within ten.

.. list-table:: Core-domain latency
   :header-rows: 1

   * - Cycle
     - Step
   * - ``t``
     - pacer pops the FIFO, the commit is decided
   * - ``t + 1``
     - chain input register
   * - ``t + 1`` to ``t + 2``
     - DC removal (``cg_fe_dc``)
   * - ``t + 2`` to ``t + 4``
     - pulse blanker (``cg_fe_blank``)
   * - ``t + 4`` to ``t + 14``
     - notch 1 (``cg_fe_notch``)
   * - ``t + 14`` to ``t + 24``
     - notch 2
   * - ``t + 24``
     - requantizer scale multiply
   * - ``t + 25``
     - round and clamp, AGC level, ``tap_o.valid``
   * - ``t + 26``
     - ``sample_o.valid``, AGC counts

Each stage keeps its own copy of the settings in force. The staged registers
in ``cg_fe_regs`` hold still while a commit is pending, and every stage copies
its part of them when a word with the commit flag reaches it, so all stages
switch on the same sample whatever their latency. The commit is pending
until the committed sample leaves the requantizer.

DC removal and blanker
~~~~~~~~~~~~~~~~~~~~~~

The DC stage subtracts the estimate in the cycle after the input and updates
the estimate in the next cycle, so the output always uses the estimate from
before the sample. The half step that rounds the update is added to the
error in the first cycle, so the update itself keeps one adder, and the
output takes bit 7 of the estimate as a carry to round it. The blanker
takes the magnitude in its first cycle and decides in its second. It also
counts its own AGC window, because the automatic threshold has to be ready
for the first sample of the next window.

At the end of a window the sum of the passed magnitudes and the count of
passed samples above 0 go into a restoring divider that takes two quotient
bits per cycle. The quotient is at most 2,048, which gives 12 bits in six
cycles, and the product with the factor and the clamp take one cycle each.
The new threshold is therefore in place nine cycles after the compare of the
window's last sample, which is the earliest cycle in which the next sample
can enter the blanker. Every window holds exactly ``2^W`` samples, so the
passed count is the window length less the blanked count, and the raise is
chosen when that count is at most ``2^(W-1) - 1`` or no passed sample lies
above 0. The doubled threshold then goes through the same clamp.

A commit clears the automatic threshold in the cycle in which the committed
word enters the blanker and its settings are loaded, so the committed sample
is already compared with ``BLANK_CTRL.threshold``. A notch that a commit
turns on restarts its filter state in the cycle that loads its settings as
well. The window counts of the blanker and the AGC restart one cycle after
their settings are loaded, which is the first cycle that uses them.

Notch filters
~~~~~~~~~~~~~

Each notch has two pipelined 17 by 17 multipliers with registered operands
and products, and a step counter that issues the twelve products of one
sample over six cycles:

.. list-table::
   :header-rows: 1

   * - Step
     - Multiplier 0
     - Multiplier 1
     - Result registered
   * - 1
     - ``zsr * f1r``
     - ``zsi * f1i``
     -
   * - 2
     - ``zsr * f1i``
     - ``zsi * f1r``
     -
   * - 3
     - ``f1r * f1r``
     - ``f1i * f1i``
     - ``pr``
   * - 4
     - ``a * pr``
     - ``e1r * f2r``
     - ``pi``
   * - 5
     - ``a * pi``
     - ``e1i * f2i``
     - ``q``
   * - 6
     - ``e1i * f2r``
     - ``e1r * f2i``
     - ``fr``, ``q - pow``
   * - 7
     -
     -
     - ``fi``, ``gr``, ``er``, ``pow``
   * - 8
     -
     -
     - ``gi``, ``ei``, locked flag
   * - 9
     -
     -
     - ``z``, ``f1``, ``f2``, ``f3``, ``e1``, output word
   * - 10
     -
     -
     - restart of notch 2 by the separation rule, cascade error ``c2``
       of notch 1

The input of the next sample can arrive in step 10, which only registers it,
so the restart and a new sample never compete. The LMS step and the band
power use the values of earlier samples, because the gradient of the
current sample would only be ready after step 10. Notch 1 hands its ``zs``,
locked flag and mode with every output word to notch 2, which keeps them with
that sample for the separation rule. Both halves of ``z`` are written in
step 9, so a ``NOTCHn_Z`` read never mixes two samples. Each notch loads
``NOTCH_SEP`` with its other settings on the committed sample, so the
staged register never reaches the separation rule. A restart of notch 2 by
that rule in step 10 sets back the band power, the lock flag and ``z``
that steps 7 to 9 wrote, so ``NOTCH2_Z``, ``NOTCH2_POWER``,
``NOTCH2_STATUS`` and the notch 2 bit of ``FE_STATUS`` read copies taken in
step 10.

Notch 2 hands its error registers and its mode back to notch 1
(``cg_fe_cascade_t``). Because notch 2 runs exactly ten cycles behind
notch 1 and samples are at least ten cycles apart, notch 2 holds its error of
the previous sample in step 10 of notch 1, whatever the spacing. Notch 1
registers it there as ``c2``, with the flag set when notch 1 was applied to
that sample and notch 2 was adapting. While the flag is set, the gradient
products of steps 4 to 6 take ``c2`` and ``f3`` in place of ``e1`` and
``f2``, which costs two operand multiplexers and no multiplier cycle.

AGC and requantizer
~~~~~~~~~~~~~~~~~~~

The requantizer multiplies both rails by the scale in its first cycle, and
the AGC classifies the same products in the next one, so the statistics use
the scale of the sample's own requantization. A ``FE_CTRL`` write is held
until no sample lies between the multiply and ``sample_o``, which takes at
most three cycles. A window end steps the gain word two cycles after the
last sample, and a ``FE_GAIN`` write in the same cycle wins.

The requantizer takes ``round_sym`` and ``req_bypass`` with the committed
sample. While bypassed, the multiplier gets the unit scale 16 in place of
``FE_CTRL`` and the rounding is symmetric, so the AGC statistics see the
same products as the rounding, and the clip counter holds.

Gaps and status
~~~~~~~~~~~~~~~

The pacer counts the cycles since the chain last issued a sample
(``sample_o.valid``), so the gap is measured at the output and not at the
FIFO, which lies 26 cycles earlier. After the first sample since a core
reset, the 33rd consecutive cycle without one raises one ``gap_evt_o``
pulse, and the next sample re-arms the check, so a long gap gives exactly one
event. ``FE_STATUS[0]`` reads 1 while the last sample lies at most 32 cycles
back.

Clock crossings
---------------

.. list-table::
   :header-rows: 1

   * - Crossing
     - Wrapper
     - Direction
   * - sample pair
     - ``cg_async_fifo``, 16 entries, gray-coded pointers
     - ADC to core
   * - FIFO overflow
     - ``cg_pulse_sync``, one toggle per event
     - ADC to core
   * - gain word
     - ``cg_bus_sync``, request and acknowledge toggles
     - core to ADC
   * - event marks
     - ``cg_sync_2ff``, in the top level
     - asynchronous to core
   * - resets
     - ``cg_reset_sync``, asynchronous assertion, two-flop release
     - each domain

The FIFO, the pulse synchronizer and the bus synchronizer each contain a
reset bridge, so a reset of either domain clears both sides of the crossing
and the pointers, toggles and synchronizer flops restart together. The FIFO
storage and the word register of the bus synchronizer are not reset, because
a source reset must not change data that the destination may be sampling at
that moment.

The FIFO read side and the destination side of the bus synchronizer drive
logic that stays out of reset when only the other domain is reset (the pacer
and ``agc_gain_o``). They must therefore change only on their own clock
edges. The other domain's reset is caught by a ``cg_reset_sync`` and then
passed through a ``cg_sync_2ff``, so it is asserted as well as released on a
clock edge of the side. Only the side's own reset acts at once, and it also
resets the logic behind the side. The FIFO write side, the source side of the
bus synchronizer and both sides of the pulse synchronizer are held in reset
by a ``cg_reset_sync`` whose input is the AND of both domain resets.

A write reset clears the FIFO write pointer at once, and that jump crosses
through the pointer synchronizer. The read side registers the synchronized
pointer once more, so the jump always arrives after the bridged reset and the
pacer never pops a stale entry. In the same way a core reset can reach the
ADC side of the bus synchronizer before its bridged reset. The load that it
causes then repeats the last word launched, so ``agc_gain_o`` never shows a
mix of two words.

The FIFO read data is taken straight from the write-domain storage through
the read pointer. Its entry was written at least three read-clock cycles
before the registered write pointer shows it, so the path needs only the
usual maximum-delay constraint of an asynchronous FIFO.

Gain word
~~~~~~~~~

A ``FE_GAIN`` write or a step of the AGC loop changes the word in the core
(``cg_fe_agc``), which then asks ``cg_bus_sync`` to send it. The word is launched when the previous one has been acknowledged,
and the ADC side loads it into ``agc_gain_o`` two to four ``clk_adc`` cycles
after the launch. A write made while an earlier word is crossing is sent
after it, and several such writes send only the latest value.

Resets
------

.. list-table::
   :header-rows: 1

   * - Event
     - Sample path
     - ``agc_gain``
   * - ADC reset alone
     - FIFO emptied from both sides, the pacer's run ends and it waits for
       the fill, the core sees no samples, one gap event, the sample counter
       holds and carries on afterwards, samples already in the cleaning
       chain still reach a strobe, and the chain keeps its settings and
       state
     - 32 during the reset, then ``FE_GAIN`` is sent again
   * - Core reset alone
     - FIFO emptied from both sides, ADC samples discarded until the write
       side is released, core pipeline and counters cleared, the pacer
       waits for the fill
     - holds its value; ``FE_GAIN`` reads 32 and is sent only when written

The bus synchronizer knows a destination reset from a source reset by a third
``cg_reset_sync`` that watches the ADC reset alone in the core clock. While
it is low, the current ``FE_GAIN`` is marked for sending, and it is sent once
the handshake leaves reset.

Timebase
--------

``cg_timebase`` counts strobes in a 64-bit sample counter that starts at 0
after a core reset. The counter, the epoch compare and the epoch advance are
split into 32-bit halves. The lower halves are compared and incremented in
the cycle of ``sample_i.valid``, and the upper halves follow in the next
cycle. This is allowed because samples arrive at least ten cycles apart, and
every result is complete before the next sample.

Epochs
~~~~~~

While ``EPOCH_CTRL.enable`` is set, the strobe whose index equals
``EPOCH_NEXT`` is an epoch hit. ``EPOCH_NEXT`` then advances by
``EPOCH_PERIOD``, and with a period of 0 the enable clears. A hit takes a free
measurement bank and carries the epoch flag and the bank number on its strobe.
A hit that finds both banks full is dropped: its strobe carries no epoch flag,
``EPOCH_DROPS`` counts it (saturating) and ``epoch_drop_evt_o`` pulses.
``EPOCH_NEXT`` advances for a dropped hit as well.

Measurement banks
~~~~~~~~~~~~~~~~~

The timebase keeps a full flag and the epoch sample of each bank, and a
pointer to the oldest bank.

* An epoch fills the oldest bank when no bank is full, otherwise the other
  one. After reset the first epoch fills bank 0, and when both banks are free
  the next epoch fills the bank after the last one filled.
* ``MEAS_RELEASE`` frees the oldest full bank and moves the pointer to the
  other bank. It answers an error when no bank is full.
* ``meas_bank_o`` is the oldest bank and ``meas_full_o`` says whether it is
  readable. ``MEAS_STATUS[2]`` and ``MEAS_SAMPLE_*`` read 0 when no bank is
  readable.
* ``meas_ready_evt_o`` pulses once for every epoch that fills a bank, in the
  cycle in which the bank becomes readable.

A bank is marked full in the cycle its epoch strobe leaves the timebase, so
the next epoch already counts it, but it becomes readable only 32 cycles
later (``SettleCycles``). By then every slot of every engine has written its
latch, so the engines answer ``MEAS_*`` reads without holding them.

Register timing
~~~~~~~~~~~~~~~

A timebase access waits while a sample is in the timebase pipeline, which is
at most three cycles. A host write and a hardware update of the epoch
registers or banks never fall in the same cycle, and a write takes effect
between two strobes, so it applies to every strobe after its response. A
``SAMPLE_LO`` read returns the number of strobes issued so far and captures
the upper half for ``SAMPLE_HI``.

Accesses to read-only registers are ignored and answer without an error, and
a read of ``MEAS_RELEASE`` returns 0. Undefined offsets in either block answer
an error.

PPS output
~~~~~~~~~~

``cg_timebase_marks`` keeps a lead counter that runs ``PpsLead`` samples
ahead of the sample counter, in halves like the counter itself. In the cycle
of ``sample_i.valid`` it compares ``PPS_NEXT`` with the lead for equality and
forms the sign of ``PPS_NEXT - lead`` from the lower-half borrow and both
borrow cases of the upper half. In the next cycle an equal compare starts the
pulse and a negative one skips it and sets ``PPS_STATUS.skipped``. Either one
advances ``PPS_NEXT`` exactly as an epoch hit advances ``EPOCH_NEXT``.

A start sets one bit in a 25-bit pending vector, at position
``PpsExtra + phase`` (``PpsExtra = 10 * PpsLead - PortLatency = 9``), and the
vector shifts down by one every cycle. The output rises when bit 0 is set.
Each start keeps its own delay, so starts that are closer than their delay,
with ``PPS_PERIOD`` of 1 or 2, still give one rise each.

Each start also enters a flight register of ``PpsLead`` bits that shifts on
every strobe, with a bad bit beside it. A strobe that follows its predecessor
by more than ten cycles sets the bad bit of every pulse in flight. The pulse
leaves the register with the strobe of its own sample, and if it is bad,
``PPS_STATUS.invalid`` sets and ``PPS_INVALID`` takes that strobe's index.

Event marks
~~~~~~~~~~~

The top level synchronizes ``event_in`` with ``cg_sync_2ff``. A rising edge
of an enabled input enters a delay line of ``PortLatency - 2`` (49) flops per
input, and the mark is stamped as it leaves, from the index of the last
strobe and the saturating count of cycles since it. The stamp is valid when
that count is below ten. The line holds every mark in flight, so marks that
are closer together than the port latency are all kept. Marks are published
(``mark_valid_o``, the ``EVENTk_*`` registers and the record writer's waiting
mark) one cycle after they are stamped, 52 cycles after the edge reached
``event_in``.

Ports
-----

.. list-table:: ``cg_frontend``
   :header-rows: 1

   * - Port
     - Domain
     - Description
   * - ``clk_adc``, ``rst_adc_n``
     - ADC
     - sample clock and its synchronized reset
   * - ``adc_i``, ``adc_q``
     - ADC
     - 8-bit signed rails
   * - ``agc_gain_o``
     - ADC
     - 6-bit gain word, reset 32
   * - ``clk_core``, ``rst_core_n``
     - core
     - core clock and its synchronized reset
   * - ``sample_o``
     - core
     - ``cg_sample_t``, valid at most once per ten cycles
   * - ``reg_req_i``, ``reg_rsp_o``
     - core
     - register block ``0x00200``
   * - ``tap_o``
     - core
     - ``cg_fe_tap_t``, cleaned sample and its index for the acquisition
       engine
   * - ``gap_evt_o``, ``overflow_evt_o``, ``notch_lock_evt_o``,
       ``blank_rate_evt_o``
     - core
     - one-cycle event pulses

.. list-table:: ``cg_timebase``
   :header-rows: 1

   * - Port
     - Description
   * - ``sample_i``
     - ``cg_sample_t`` from the front end
   * - ``strobe_o``
     - ``cg_strobe_t``, registered, two cycles after ``sample_i``
   * - ``reg_req_i``, ``reg_rsp_o``
     - register block ``0x00100``
   * - ``meas_bank_o``, ``meas_full_o``
     - oldest bank, and whether it is readable
   * - ``meas_ready_evt_o``
     - one-cycle event pulse, 32 cycles after the epoch strobe
   * - ``epoch_drop_evt_o``
     - one-cycle event pulse, aligned with the strobe of the dropped epoch
   * - ``pps_o``
     - PPS output, registered
   * - ``event_i``
     - synchronized event inputs
   * - ``mark_valid_o``, ``mark_o``, ``mark_evt_o``
     - published marks with their stamps and valid bits, and their
       interrupt pulse

.. list-table:: Wrappers
   :header-rows: 1

   * - Module
     - Parameters
     - Ports
   * - ``cg_reset_sync``
     - ``Stages`` (2)
     - ``clk``, ``rst_n``, ``rst_sync_n``
   * - ``cg_sync_2ff``
     - ``Width``, ``ResetValue``
     - ``clk``, ``rst_n``, ``d_i``, ``q_o``
   * - ``cg_pulse_sync``
     -
     - ``src_clk``, ``src_rst_n``, ``src_pulse_i``, ``dst_clk``,
       ``dst_rst_n``, ``dst_pulse_o``
   * - ``cg_bus_sync``
     - ``Width``, ``ResetValue``
     - ``src_clk``, ``src_rst_n``, ``src_data_i``, ``src_send_i``,
       ``src_busy_o``, ``dst_clk``, ``dst_rst_n``, ``dst_data_o``
   * - ``cg_async_fifo``
     - ``data_t``, ``Depth``
     - ``wr_clk``, ``wr_rst_n``, ``wr_valid_i``, ``wr_data_i``,
       ``wr_ready_o``, ``wr_full_o``, ``rd_clk``, ``rd_rst_n``,
       ``rd_valid_o``, ``rd_data_o``, ``rd_count_o``, ``rd_ready_i``

``wr_ready_o`` and ``rd_valid_o`` are low while the side is in reset.
``wr_full_o`` is high only out of reset, so the front end counts a refused
sample as an overflow only when the FIFO is really full. The pulse
synchronizer needs a destination clock fast enough to see every toggle, which
holds for the ADC-to-core direction. Its pulse leaves from a flop, one cycle
after the synchronized toggle changes. A reset of either side clears the
toggle synchronizer and the seen flop with some skew, and an XOR of the two
would glitch high into the core's sticky ``FIFO_OVERFLOW``, which that reset
does not clear.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Module
     - Checks
   * - ``cg_async_fifo``
     - no write when full, no read when empty, each gray pointer and the
       write pointer seen by the read side change at most one bit per cycle,
       each gray pointer matches its binary pointer, and the read count is
       at most the depth and 0 exactly when the FIFO is empty
   * - ``cg_bus_sync``
     - the word is stable while it crosses, and a launch waits for the
       acknowledge
   * - ``cg_fe_pacer``, ``cg_frontend``, ``cg_fe_regs``
     - pops and samples at least ten cycles apart, a run starts on a count
       of exactly the fill and pops on every interval until the FIFO is
       empty, each sample leaves the chain exactly 26 cycles after its pop,
       one gap event per gap, the scale never changes under a sample, staged
       settings hold still while a commit is pending, register handshake
   * - ``cg_fe_dc``, ``cg_fe_blank``, ``cg_fe_notch``, ``cg_fe_agc``
     - no sample arrives while the previous one is still being processed,
       notch band power within 0 to ``2^31``, blanker divider idle when a
       window closes, and its quotient and remainder exact for the window's
       sum and count
   * - ``cg_pulse_sync``
     - the toggle changes only for a source pulse, and the pulse is the
       registered change of the synchronized toggle
   * - ``cg_timebase``
     - input spacing, strobe index equal to the counter and counter still
       between strobes, oldest bank full whenever a bank is full, no release
       on an epoch cycle, no epoch both taken and dropped, ``MEAS_READY``
       exactly when a bank becomes readable and 32 cycles after its epoch,
       saturating drop count, register handshake
   * - ``cg_timebase_marks``
     - lead counter ``PpsLead`` ahead of the sample counter, no pulse both
       started and skipped, each start rises after ``PpsExtra`` plus its
       phase, a pulse flagged invalid only behind a strobe gap, each mark
       published exactly 50 cycles after its edge is detected, valid stamps
       within the pacer interval, no register write on a strobe cycle
