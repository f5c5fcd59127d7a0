Replica generator and code memory
=================================

Each correlator engine contains one replica generator (``cg_replica``) and
is served by one code memory (``cg_code_mem``). The replica generator keeps
a small code window for each of the ten slots of the engine. It turns the
prompt position that the engine sends for every slot and sample into the
nine tap values, and it refills the window from the code memory as the
prompt moves through the code. The code memory holds the pilot, data and
overlay codes of the ten slots in four SRAM macros and shares them between
the refills, the acquisition engine and the host.

Replica generator
-----------------

Pipeline
~~~~~~~~

The generator takes one request per cycle and answers it exactly
``RepLatency`` (3) cycles later with ``valid`` and ``slot`` copied. It has
no stall, so a rotation of ten slots can start on any cycle.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - The request is registered.
   * - 1
     - Each tap adds its offset to the top six fraction bits and finds its
       chip step (-2 to 2), its bit in the window, its mask index and its
       code period. The window of the slot is compared with the prompt
       word and overlay index, shifted if the prompt has moved, merged
       with a refill word returning in the same cycle, and registered with
       the tap positions.
   * - 2
     - Each tap reads its code bit, mask bit and overlay bit, forms the
       BOC(1,1) and BOC(6,1) signs, and applies the blanking of its
       setting. The nine values are registered as the response.

A tap that crosses either end of the code reads the next or previous
word, and because the last word of a code holds only ``32 - code_ms``
chips, its bit position in the window is moved by ``code_ms``. The BOC(6,1)
sign is bit 16 of ``12 * tap_frac[31:16]``, which is formed as
``(x << 3) + (x << 2)``.

A blanked tap is answered as ``{nonzero, negative} = {0, 0}``. Every tap of
a request with ``hold`` or ``load`` set is also answered as zero, so an
engine that used such a response would add nothing. The response also
carries ``overlay``, the current overlay bit of the window, which is the
raw overlay bit of the prompt whatever ``overlay_wipe`` is.

Code window
~~~~~~~~~~~

Every slot has a window of three positions (previous, current and next) in
three regions: pilot words, data words and overlay bits. A position holds
the identity of its word (word index, or overlay bit index), its contents
and one of four states.

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - idle
     - no word, after reset
   * - need
     - the word must be fetched
   * - wait
     - the refill is in flight
   * - valid
     - the contents are present

A request with ``hold`` set and ``load`` clear leaves the window untouched,
whatever its position fields hold. A request with ``load`` set rebuilds the
whole window around its position with the new ``code_ms`` and
``overlay_len`` and marks all nine positions as needed. A correlated
request compares the prompt word (``chip >> 5``) with the identities in
the window:

* the current word: no change;
* the next word: the window shifts forward and the new next word (the word
  after it, with word ``32 * code_ms - 1`` followed by word 0) is needed;
* the previous word: the window shifts back and the new previous word is
  needed.

The overlay window moves in the same way when the overlay index changes,
and it takes the direction of the code word. That direction is needed
because with a two-bit overlay the previous and next bits are the same
bit. The taps of the sample already read the shifted window.

Refill
~~~~~~

Each cycle the generator picks one needed word and sends it to the code
memory on ``refill_req_o``. Slots are served round-robin and, within a
slot, pilot words come before data words and overlay bits. The slot in
cycle 1 of the pipeline is skipped for that cycle, because its window may
shift in the same cycle. A request is held until ``ready``.

The tag of a refill indexes a table of 16 entries that records the slot,
region and identity of the word. When the word returns, the table entry is
looked up and the word is written to every position of that slot and
region whose identity matches and that waits for a refill. A word that has
left the window while it was in flight matches nothing and is dropped. An
overlay refill returns the whole overlay word, and the bit is picked by
the low five bits of the recorded bit index.

A word is never read by a tap while its refill is outstanding, for the
following reasons:

* At most nine words per slot are needed at one time, and the round-robin
  issues every one of them within 90 cycles. The code memory answers in 3
  cycles and the response is registered once, so a refill completes within
  about 100 cycles, or 10 samples.
* After a forward move the prompt lies at most 5 chips into the new
  current word (a loop step and a host step of 2 chips each on the same
  sample, plus at most 1 chip of code advance). A tap reaches the new next
  word only when the prompt is within 1.5 chips of its start. Within 10
  samples the prompt gains at most 10 chips from the code NCO and 4 chips
  from further steps, so the taps reach at most 20.5 chips into the word.
  That is short of the 22 chips of the shortest word, the last word of a
  10 ms code.
* After a backward move the prompt lies at most 4 chips before the end of
  the new current word. The code NCO only moves forward, so within 10
  samples the prompt falls back at most another 4 chips, and taps reach
  1.5 chips behind it.
* An overlay bit other than the current one is read only by a tap that
  crosses the code epoch, and after a move the next crossing is at least
  1,023 chips away.
* A load is made 32 samples (320 cycles) before the handoff start, and the
  nine words of every slot are complete after about 100 cycles, even when
  all ten slots load at once.

These bounds are checked by assertions (see `Assertions`_).

Special cases
~~~~~~~~~~~~~

The window is also rebuilt when ``code_ms`` or ``overlay_len`` differs from
the values it was built with, which happens when a committed setting
changes them without a handoff. The correlations of that slot are then
undefined for up to 10 samples while the window refills. You should change
the code length or overlay length with a handoff.

An overlay step of a loop update moves the overlay index without the code
epoch. The request then has ``overlay_step`` set, and the three overlay
positions are marked as needed around the new index while the code words
stay. The overlay bits are back within about 100 cycles, and the channel
controller keeps the overlay wipe off until the next dump.

A prompt that moves by more than one word rebuilds the whole window. It
fires an assertion, as does an overlay index that moves without the code
epoch or an overlay step, because the engine never sends such a position.

Code memory
-----------

Layout
~~~~~~

The 7,040 words of an engine (320 pilot, 320 data and 64 overlay words for
each of ten slots) are placed in four ``fakeram7_2048x39`` macros through
``cg_ram_sp``. Slot ``s`` uses the local index ``l = s mod 5``.

.. list-table::
   :header-rows: 1

   * - Macro
     - Slots
     - Rows
   * - 0
     - 0 to 4
     - pilot word ``k`` at ``320 l + k``, overlay word ``k`` at
       ``1600 + 64 l + k``
   * - 1
     - 5 to 9
     - as macro 0
   * - 2
     - 0 to 4
     - data word ``k`` at ``320 l + k``
   * - 3
     - 5 to 9
     - as macro 2

The pilot and data words of one slot sit in different macros, so the host
or the acquisition engine can use one of them while a refill uses the
other. Bits 32 to 38 of every row are spare. They are written as zero and
ignored on read.

Arbitration and timing
~~~~~~~~~~~~~~~~~~~~~~

Every macro is arbitrated on its own in each cycle: refills first,
acquisition reads second and the host last. A refill never waits, so
``refill_rsp_o.ready`` is high in every cycle once the memory has left
reset.

The contents survive a core reset. The flops that drive the macro pins are
reset by a copy of ``rst_n`` that a ``cg_sync_2ff`` asserts and releases on
clock edges, so a reset never moves ``ce``, ``we``, the address or the write
data inside the setup window of a write that is under way. That copy can
fall up to one cycle after ``rst_n`` has risen again, so all three ports
stay idle until the macro side has been seen in reset and out of it again.
They accept requests from four cycles after ``rst_n`` rises, and the
handshake outputs drop at once when ``rst_n`` falls.

.. list-table::
   :header-rows: 1

   * - Port
     - Accepted
     - Answered
   * - refill
     - in any cycle once ``ready`` has risen after reset
     - data 3 cycles after acceptance, in request order
   * - acquisition
     - one read in flight, ``ready`` high when the held read is granted
     - data 3 cycles after acceptance if its macro is free, later if a
       refill uses it
   * - host write
     - request held until ``ready``
     - ``ready`` 2 cycles after the request if its macro is free, and the
       write has taken effect in that cycle
   * - host read
     - request held until ``ready``
     - ``ready`` with ``rdata`` 3 cycles after the request if its macro is
       free

Read data is registered after the macro before it is used.

Host aperture
~~~~~~~~~~~~~

Only the slot field (bits 15 to 12) and the offset (bits 11 to 0) of the
address are decoded, because the host interface selects the engine.

.. list-table::
   :header-rows: 1

   * - Offset
     - Content
   * - ``0x000`` to ``0x4FC``
     - pilot word ``k`` at ``4 k``
   * - ``0x800`` to ``0xCFC``
     - data word ``k`` at ``0x800 + 4 k``
   * - ``0xE00`` to ``0xEFC``
     - overlay word ``k`` at ``0xE00 + 4 k``

Any other offset, an offset that is not word aligned and slots 10 to 15
answer ``error`` one cycle after the request, with ``rdata`` zero and no
change to the memory.

The acquisition port reads pilot words only. A read of a word or slot
outside the memory returns zero.

RAM wrapper
-----------

``cg_ram_sp`` maps a ``Depth`` by ``Width`` single-port array onto
``fakeram7_2048x39`` macros, in rows of 2,048 words and columns of 39 bits,
and registers the row of the last read to select the read data. It checks
at elaboration that the array fits the macros it places, and in simulation
that every access lies inside ``Depth``. The macro has no write mask, so
every write stores a full row. Read data is valid in the cycle after a
read and undefined after a write.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Property
   * - ``cg_replica``
     - the response follows its request by 3 cycles, and no tap of a
       correlated sample reads a window word or overlay bit that is not
       valid
   * - ``cg_replica``
     - request slots are below 10, and the position of a correlated sample
       lies inside the code, the mask and the overlay
   * - ``cg_replica_window``
     - every window is complete within 320 cycles of its load, and a
       position moves by at most one word or overlay bit
   * - ``cg_replica_window``
     - a refill request is held until ``ready``, responses return in tag
       order for a refill in flight, the tag table never overflows, and
       only a needed word is issued
   * - ``cg_code_mem``
     - no port is ready in reset, a refill request lies inside the memory
       and is answered 3 cycles later in order, and a refill is never held
       back at its macro
   * - ``cg_code_mem``
     - one requester per macro and cycle, acquisition and host requests
       held until ``ready``, and one ``ready`` cycle per host request
   * - ``cg_ram_sp``
     - accesses inside the array with known controls
