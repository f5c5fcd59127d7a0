Tracking-loop processor
=======================

``cg_tlp`` turns every dump of the 40 channels into the loop result of the
interface specification: the normalized prompt, the three discriminator
outputs, the new carrier and code words and the carrier phase step. It is
one statically scheduled datapath. A constant program of micro-operations,
the same for every dump, is issued one micro-instruction per cycle to two
pipelined multipliers, a saturating ALU and one issue slot shared by a
vectoring CORDIC and a divider. The modes of ``tlp_mode`` are applied by
selects inside the operations, so no dump takes a branch and every dump
takes the same time. A new dump is taken every 64 cycles, and its result is
valid 111 cycles after it was taken.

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
     - ``logic``
     - core clock and active-low asynchronous reset
   * - ``dump_i``, ``dump_valid_i``, ``dump_ready_o``
     - in, in, out
     - ``dump_t`` (``cg_dump_t``)
     - dump stream from the dump arbiter, taken when valid and ready are
       both high
   * - ``result_o``, ``result_valid_o``, ``result_ready_i``
     - out, out, in
     - ``result_t`` (``cg_tlp_result_t``)
     - one result per dump in the order the dumps were taken, held stable
       until ready
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - register bus of the loop coefficient block ``0x30000``
   * - ``coef_hold_i``
     - in
     - ``hold_t`` (``cg_coef_hold_t``), 40 x 2
     - bit ``b`` of channel ``c`` is set while the slot is active or
       arming and ``b`` is its active ``coef_bank``
   * - ``coef_use_i``
     - in
     - ``uses_t`` (``cg_coef_uses_t``), one ``cg_coef_use_t`` per engine
     - channel and ``coef_bank`` of each dump an engine emits, in the cycle
       its record fields are written

The result carries ``channel``, ``sample``, ``cmd_seq``, ``restart``,
``dump_ms`` and ``overlay_wipe`` copied from the dump, ``closed_loop`` from
``tlp_mode[7]``, the normalization shift ``s`` as ``exponent``, ``y_P`` as
``prompt_i`` and ``prompt_q``, ``e_p``, ``e_f`` and ``e_c`` as
``phase_error``, ``freq_error`` and ``code_error``, and ``F'``, ``code``
and ``step`` as ``carr_freq``, ``code_freq`` and ``carr_step``. A dump with
``closed_loop`` at 0 is processed in full, writes the loop state and
produces a result, and the units downstream decide what to do with it.

The ``info`` field of the result is filled as the interface specification
lists under loop information. Its dump fields are kept in the context from
the cycle the dump is taken, and its rails ``x_VE``, ``x_P`` and ``x_VL``
are read at the head of the result queue from the rail registers 3, 4, 7,
8, 11 and 12 of the context, which no operation writes after the load.

Mode by channel state
---------------------

The mode is fixed when the dump is taken. If the dump's ``state`` is
pull-in (2), overlay sync (3) or reacquisition (5), bits 6:3 of
``tlp_mode`` are replaced by ``4'b0100`` (coefficient set 0, FLL assist
on, Costas) before the context keeps the mode. Everything after that,
the coefficient address, the mode decode and the FLL predicate, sees the
replaced bits, so an acquiring channel runs exactly as if the host had
written that mode. ``closed_loop``, the code discriminator and combine
are never replaced, and ``info.state`` carries the state as received.

Frames and contexts
-------------------

A free-running counter divides time into frames of 64 cycles. A dump is
taken only in the first cycle of a frame (phase 0), so ``dump_ready_o`` is
high in that cycle alone, and only when a context is free and no context
still owns the dump's channel. The counter is held at phase 63 in reset,
so ``dump_ready_o`` is low in reset and the first frame starts one cycle
after the reset ends. The dump then runs through the program in the
context it was taken into, and program cycle ``c`` of the dump falls in
frame ``c / 64`` after the one it was taken in, at phase ``c % 64``.

The program ends at cycle 110, so a dump spends two frames in the
datapath and two contexts are enough to take a dump in every frame. Each
context holds the dump fields the result needs, the decoded mode, the
normalization shift and a register file of its own. The contexts are used
in turn. A context is freed when its result is taken, so results leave in
the order the dumps came in, and a context whose result is held by
``result_ready_i`` low keeps it stable until it is taken. While every
context is in use no dump is taken, and the datapath never stalls.

The architecture asks for four contexts, which a latency of up to 256
cycles would need at one dump per frame. The latency is 111 cycles, so two
contexts cover the datapath, and the other two would only hold finished
results. A context is needed again at cycle 128, two frames after it was
taken, and its result is valid from cycle 111, so the result must be taken
within its first 17 cycles. A result taken later delays the next dump by
one frame. The lock estimators take a result
within 8 cycles while their own buffer of 8 results has room, so this
only happens when the chain after them backs up. Four contexts would
raise that allowance to 145 cycles, at the cost in the table below, and
the unit keeps two. ``NumContexts`` in ``cg_tlp_pkg`` can be set to 4
without other changes, and the testbench passes with it.

.. list-table:: Cost of the contexts (synthesis, WC corner)
   :header-rows: 1

   * - Contexts
     - Cells
     - Flops
     - Area (µm²)
     - Worst setup slack (ps)
   * - 2 (built)
     - 106,008
     - 14,776
     - 17,572.5
     - 122.7
   * - 4
     - 142,769
     - 20,105
     - 22,306.1
     - 77.4

Both rows were measured with ``make synth-cg_tlp``, the second on a copy
with ``NumContexts`` set to 4, while the loop state was still held in flops.
With the loop state in its RAM the built unit has 90,716 cells, 10,263
flops, 16,443.6 µm² and a worst setup slack of 150.4 ps, measured the same
way. The four-context copy was not synthesized again, and by the earlier
difference it would add about 36,800 cells. The worst path of both is the port path
from ``dump_i.channel`` through the channel check to ``dump_ready_o``,
which keeps only 20 % of the period between the port budgets. Inside
``cg_top`` it runs from the dump arbiter without those budgets.

Each micro-instruction holds one slot for each unit. Every slot names the
stage (0 or 1) it belongs to, and the stage selects the context that was
started that many frames ago. A slot whose context was not started
(because no dump was taken in that frame) writes nothing. Phase 0 carries
no slot, because the stage history moves at the end of that cycle.

The program is folded at elaboration into a table of 64 micro-instructions
of 121 bits, one per phase. The table is not stored as a memory. Each
instruction bit is decoded from a one-hot decode of the next phase and a
64-bit constant column, and the instruction register takes the result one
cycle ahead. Indexing the table directly would make synthesis infer a
7,744-bit ROM, which the flow refuses above 4,096 bits.

Loading a dump
--------------

The load steps run outside the program at fixed cycles after the dump is
taken. The program reads no loaded register before it is ready.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - The dump is taken. Its fields go to the context, ``rho``, ``beta``,
       ``Fd`` and ``Cd`` go to its register file, and the eighteen rails are
       registered.
   * - 1
     - The magnitudes of the eighteen rails are ORed and the shift ``s`` is
       found. The loop state of the channel is read, cleared when the dump
       is a restart, and written to the register file. The mode is decoded.
       The first coefficient word is read.
   * - 2
     - The sixteen pilot rails (VE to L6) are shifted by ``s`` and written
       to the register file. The data prompt takes part only in finding the
       shift.
   * - 1 to 7
     - One coefficient word per cycle is read from the coefficient memory,
       ``k_p`` first, and written to the register file a cycle later.

Units
-----

Every unit takes its operands from the register file in the issue cycle
and writes its result into the register file of the same context. The
latency is the number of cycles from the issue to the first cycle in which
an operation can read the result.

.. list-table::
   :header-rows: 1

   * - Unit
     - Latency
     - Pipeline
   * - Multiplier 0 and 1
     - 3
     - Operand registers, two 18 x 9 partial products, their sum. Each
       operand is a part of a register: the low 18 bits, bits 33:16
       (``.hi``), bits 15:0 unsigned (``.lo``) or bits 15:0 signed
       (``.m``, the coefficient mantissa).
   * - ALU
     - 4
     - Operand registers, a three-input 52-bit add, an arithmetic right
       shift with the rounding half added, then the rounding bit dropped,
       saturation and the final select.
   * - CORDIC
     - 28
     - Operand registers, the shift of the pair to 16 bits by the rule of
       the normalization, the pair shifted, the rotation into the right
       half-plane, then 24 iterations with the angle table.
   * - Divider
     - 23
     - Operand registers, the magnitude of ``N`` and the length of ``D``,
       the normalization of both, 18 quotient stages, then the shift back,
       saturation and sign into an output register.

The iteration stages of the CORDIC and the quotient stages of the divider
load only in the cycle a valid issue reaches them and hold otherwise. Each
unit is busy for three issues per dump, so most of the time neither toggles,
and a simulation skips the idle stages.

The CORDIC normalizes every pair it gets. A 16-bit pair such as ``y_P``
has a shift of 0 and passes unchanged, and the FLL pair of up to 33 bits
is shifted as the specification prescribes. The angle table
``cg_tlp_atan_pkg`` is written by ``gen_cg_tlp_atan_pkg.py``, next to it.

The divider forms ``trunc(N * 2^16 / D)`` for ``-2^34 <= N < 2^34`` and
``0 <= D < 2^33``, clamped to 18 bits, and 0 when ``D`` is 0. Both
operands are normalized by their bit lengths ``n`` of ``|N|`` and ``d`` of
``D``, so that each becomes a 35-bit mantissa with bit 34 set, and no bit
is lost. Eighteen restoring stages, one 36-bit compare and subtract each,
then develop the mantissa quotient ``q = trunc(|N'| * 2^17 / D')``, which
lies below 2^18. The result is ``q >> (d - n + 1)``. This equals the
exact quotient because truncating twice by powers of two truncates once.
A numerator two or more bits longer than the denominator gives a quotient
above 2^17 and saturates without a shift, and a shift of 18 or more gives
0. The sign is applied after the saturation, so ``-2^17`` is reached
exactly.

Register file
-------------

Each context has 77 registers. Every register is read as a 50-bit signed
value. The loaded registers are written by the load steps, and every bank
is written by one unit only.

.. list-table::
   :header-rows: 1

   * - Address
     - Contents
     - Width
     - Written by
   * - 0 to 2
     - constants 0, 42 and 36440
     -
     -
   * - 3 to 18
     - normalized rails ``x`` of VE, E, P, L, VL, E6, P6 and L6, ``i``
       before ``q``
     - 16
     - load, cycle 2
   * - 19 to 22
     - ``rho``, ``beta``, ``Fd``, ``Cd`` (``Cd`` unsigned)
     - 16, 16, 32, 32
     - load, cycle 0
   * - 23 to 26
     - ``R``, ``K``, ``p_i``, ``p_q``
     - 48, 32, 16, 16
     - load, cycle 1
   * - 27 to 33
     - coefficient words ``k_p`` to ``k_cp``
     - 22
     - load, cycles 2 to 8
   * - 34 to 41, 42 to 49
     - products ``p0.0`` to ``p0.7`` and ``p1.0`` to ``p1.7``
     - 36
     - multipliers 0 and 1
   * - 50 to 73
     - ALU results
     - 50
     - ALU
   * - 74 to 76
     - prompt angle, FLL angle, ``e_c``
     - 32, 32, 18
     - CORDIC, CORDIC, divider

The carrier aiding product ``dF * 2788952`` is formed from four partial
products, because ``F' - Fd`` has 33 bits: 2788952 is split into
``42 * 2^16 + 36440`` and ``dF`` into ``dF.hi * 2^16 + dF.lo``. A gain term
of a 32-bit angle is formed the same way from ``e.hi * m`` and
``e.lo * m``, which the ``term`` operation adds as ``(a << 16) + b``.

ALU operations
--------------

The predicates come from the mode of the context: ``combine`` is
``tlp_mode[2]``, ``power`` is the early-minus-late power discriminator,
``TM61`` is code discriminator 3, ``phase`` is a carrier discriminator of
0 or 1, and ``FLL`` is a kept previous prompt together with
``tlp_mode[5]`` or ``tlp_mode[4]``.

.. list-table::
   :header-rows: 1

   * - Operation
     - Result
   * - ``add(a, b, c)``
     - ``a + b + c``
   * - ``sub(a, b, c)``
     - ``a - b + c``
   * - ``halfsub(a, b)``
     - ``(a - b) >>> 1``
   * - ``combine(a, b, c)``
     - ``clamp16((a + b + 8192) >>> 14)`` when the predicate holds, else
       ``c``
   * - ``term(a, b, c)``
     - ``((a << 16) + b + 2^(h-1)) >>> h`` with ``h = c[21:16]``, and
       ``(a << 16) + b`` when ``h`` is 0
   * - ``aid(a, b, c)``
     - ``(((a + b) << 16) + c) >>> 32``
   * - ``shiftadd(a, b)``
     - ``a + (b >>> 16)``
   * - ``select(a, b)``
     - ``a`` when the predicate holds, else ``b``
   * - ``codeselect(a, b, c)``
     - ``b`` for double delta, ``c`` for TM61, else ``a``

A saturation (``s16``, ``s32``, ``s48`` or ``u32``) can follow any
operation.

Program
-------

The table lists every micro-operation by the cycle after the dump was
taken. Names follow the interface specification: ``dLE = y_L - y_E``,
``dV = (x_VL - x_VE) >>> 1``, ``dd = dLE - dV`` and ``d6 = x_L6 - x_E6``.
The pair ``u`` is ``x_P`` for TM61 and ``y_P`` otherwise, and ``v`` is the
difference that the selected discriminator multiplies by ``u``. The
CORDIC issue ``cordic`` is four-quadrant for the pilot PLL and
two-quadrant otherwise, and ``cordic2q`` is always two-quadrant. In cycle
110 the context retires.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Multiplier 0
     - Multiplier 1
     - ALU
     - CORDIC or divider
   * - 3
     - ``p0.0 = rho * xPi``
     - ``p1.0 = beta * xP6i``
     -
     -
   * - 4
     - ``p0.1 = rho * xPq``
     - ``p1.1 = beta * xP6q``
     -
     -
   * - 5
     - ``p0.2 = rho * xEi``
     - ``p1.2 = beta * xE6i``
     -
     -
   * - 6
     - ``p0.3 = rho * xEq``
     - ``p1.3 = beta * xE6q``
     - ``yPi = combine(p0.0, p1.0, xPi) if combine, s16``
     -
   * - 7
     - ``p0.4 = rho * xLi``
     - ``p1.4 = beta * xL6i``
     - ``yPq = combine(p0.1, p1.1, xPq) if combine, s16``
     -
   * - 8
     - ``p0.5 = rho * xLq``
     - ``p1.5 = beta * xL6q``
     - ``yEi = combine(p0.2, p1.2, xEi) if combine, s16``
     -
   * - 9
     -
     -
     - ``yEq = combine(p0.3, p1.3, xEq) if combine, s16``
     -
   * - 10
     -
     -
     - ``yLi = combine(p0.4, p1.4, xLi) if combine, s16``
     -
   * - 11
     - ``p0.6 = p_i * yPi``
     - ``p1.6 = p_q * yPq``
     - ``yLq = combine(p0.5, p1.5, xLq) if combine, s16``
     - ``aP = cordic(yPi, yPq)``
   * - 12
     - ``p0.7 = p_i * yPq``
     - ``p1.7 = p_q * yPi``
     - ``dVi = halfsub(xVLi, xVEi)``
     -
   * - 13
     - ``p0.0 = yEi * yEi``
     - ``p1.0 = yEq * yEq``
     - ``dVq = halfsub(xVLq, xVEq)``
     -
   * - 14
     -
     -
     - ``dot = add(p0.6, p1.6)``
     -
   * - 15
     - ``p0.1 = yLi * yLi``
     - ``p1.1 = yLq * yLq``
     - ``cross = sub(p0.7, p1.7)``
     -
   * - 16
     -
     -
     - ``dLEi = sub(yLi, yEi)``
     -
   * - 17
     -
     -
     - ``dLEq = sub(yLq, yEq)``
     -
   * - 18
     -
     -
     - ``d6i = sub(xL6i, xE6i)``
     -
   * - 19
     -
     -
     - ``d6q = sub(xL6q, xE6q)``
     - ``aF = cordic2q(dot, cross)``
   * - 20
     -
     -
     - ``ddi = sub(dLEi, dVi)``
     -
   * - 21
     -
     -
     - ``ddq = sub(dLEq, dVq)``
     -
   * - 22
     -
     -
     - ``ui = select(xPi, yPi) if TM61``
     -
   * - 23
     -
     -
     - ``uq = select(xPq, yPq) if TM61``
     -
   * - 24
     -
     -
     - ``vi = codeselect(dLEi, ddi, d6i)``
     -
   * - 25
     -
     -
     - ``vq = codeselect(dLEq, ddq, d6q)``
     -
   * - 26
     -
     -
     - ``powE = add(p0.0, p1.0)``
     -
   * - 27
     - ``p0.2 = ui * ui``
     - ``p1.2 = uq * uq``
     - ``powL = add(p0.1, p1.1)``
     -
   * - 29
     - ``p0.3 = vi * ui``
     - ``p1.3 = vq * uq``
     -
     -
   * - 30
     -
     -
     - ``Du = add(p0.2, p1.2)``
     -
   * - 31
     -
     -
     - ``Npow = sub(powL, powE)``
     -
   * - 32
     -
     -
     - ``Nu = add(p0.3, p1.3)``
     -
   * - 33
     -
     -
     - ``Dpow = add(powL, powE)``
     -
   * - 36
     -
     -
     - ``N = select(Npow, Nu) if power``
     -
   * - 37
     -
     -
     - ``D = select(Dpow, Du) if power``
     -
   * - 39
     -
     -
     - ``e_p = select(aP, 0) if phase``
     -
   * - 41
     -
     -
     -
     - ``e_c = divide(N, D)``
   * - 43
     - ``p0.4 = e_p.hi * k_r.m``
     - ``p1.4 = e_p.lo * k_r.m``
     -
     -
   * - 44
     - ``p0.5 = e_p.hi * k_f.m``
     - ``p1.5 = e_p.lo * k_f.m``
     -
     -
   * - 45
     - ``p0.6 = e_p.hi * k_p.m``
     - ``p1.6 = e_p.lo * k_p.m``
     -
     -
   * - 46
     -
     -
     - ``t_r = term(p0.4, p1.4, k_r)``
     -
   * - 47
     -
     -
     - ``e_f = select(aF, 0) if FLL``
     -
   * - 48
     -
     -
     - ``t_f = term(p0.5, p1.5, k_f)``
     -
   * - 49
     -
     -
     - ``step = term(p0.6, p1.6, k_p), s32``
     -
   * - 51
     - ``p0.7 = e_f.hi * k_fr.m``
     - ``p1.7 = e_f.lo * k_fr.m``
     -
     -
   * - 52
     - ``p0.0 = e_f.hi * k_ff.m``
     - ``p1.0 = e_f.lo * k_ff.m``
     -
     -
   * - 54
     -
     -
     - ``t_fr = term(p0.7, p1.7, k_fr)``
     -
   * - 55
     -
     -
     - ``t_ff = term(p0.0, p1.0, k_ff)``
     -
   * - 58
     -
     -
     - ``R' = add(R, t_r, t_fr), s48``
     -
   * - 59
     -
     -
     - ``fsum = add(Fd, t_f, t_ff)``
     -
   * - 63
     -
     -
     - ``F' = shiftadd(fsum, R'), s32``
     -
   * - 65
     - ``p0.1 = e_c * k_ci.m``
     - ``p1.1 = e_c * k_cp.m``
     -
     -
   * - 67
     -
     -
     - ``dF = sub(F', Fd)``
     -
   * - 68
     -
     -
     - ``t_ci = term(0, p0.1, k_ci)``
     -
   * - 69
     -
     -
     - ``t_cp = term(0, p1.1, k_cp)``
     -
   * - 73
     - ``p0.2 = dF.hi * 36440``
     - ``p1.2 = dF.lo * 42``
     -
     -
   * - 74
     - ``p0.3 = dF.hi * 42``
     - ``p1.3 = dF.lo * 36440``
     -
     -
   * - 92
     -
     -
     - ``aidlo = aid(p0.2, p1.2, p1.3)``
     -
   * - 98
     -
     -
     - ``aid = add(p0.3, aidlo)``
     -
   * - 102
     -
     -
     - ``csum = sub(Cd, K, aid)``
     -
   * - 106
     -
     -
     - ``code = add(csum, t_ci, t_cp), u32``
     -

The program is checked twice. At elaboration every unit slot of every
phase is claimed at most once, no slot falls in phase 0, and every
operation ends by the retirement. At the start of a simulation every
source of every operation is checked against the latencies: the last
earlier operation that writes the register must have finished, and a
register that no operation writes must be loaded by then.

Budget
------

.. list-table::
   :header-rows: 1

   * - Resource
     - Used per dump
     - Available per frame
   * - ALU
     - 45
     - 64
   * - Multipliers
     - 36
     - 128
   * - CORDIC or divider issues
     - 3
     - 64
   * - Coefficient memory port
     - 7 reads
     - 64 cycles

The initiation interval is one frame, 64 cycles. The longest dependency
chain runs from the prompt through the CORDIC, the carrier filter, the
carrier aiding and the code word. Its last ALU operations wait for free
ALU phases, because the next dump's combination and code discriminator
fill phases 6 to 27, and this sets the retirement at cycle 110. The result
is therefore valid in cycle 111 after the dump was taken, against a budget
of 256. A dump offered between frame starts waits for the next one, so the
time from a dump being offered to its result is at most 174 cycles, and
the 40 dumps of one sample leave the TLP within 63 + 39 x 64 + 111 cycles.

Retirement and results
----------------------

At retirement the context writes ``R'``, ``K'`` clamped to 32 bits and
``y_P`` into the loop state of its channel, marks the previous prompt as kept and presents its
result. The result fields are read straight from the register file of the
context, which no later operation writes, so the result needs no copy. A
channel whose earlier dump has not retired cannot be taken, so a dump
never reads a loop state that is still being computed. Two dumps of one
channel are at least 1 ms apart in use, so this hold only matters to a
testbench that sends them closer.

Loop state
----------

The loop state of a channel (the rate integrator, the proportional term and
the previous prompt, 113 bits) is one row of the state RAM, a ``cg_ram_sp``
on one ``fakeram7_64x256`` macro with rows 0 to 39 in use. Only the TLP
writes it. The row is read in the cycle the dump is taken, so it is on the
RAM output in cycle 1, and written at retirement, which the program places
in phase 46 of a frame, so the read and the write never meet. After a core
reset the rows are written with zeros, one per cycle, and ``dump_ready_o``
stays low until the last one is done.

Coefficient memory
------------------

The coefficients of the 40 channels sit in one ``fakeram7_2048x39`` macro
behind ``cg_ram_sp``. Word ``k`` of set ``t`` in bank ``b`` of channel
``c`` is at address ``32 c + 16 b + 8 t + k``, which fills 1,280 words.
The register offset ``0x40 b + 0x20 t + 4 k`` maps onto the same word, so
the block decodes ``e`` and ``s`` from the address, forms ``c = 10 e + s``
and appends the offset bits 6:2.

The TLP reads the port in cycles 1 to 7 of every dump it takes. A host
access waits while the TLP reads, so it waits at most seven cycles, and it
is answered in the cycle after it reaches the macro. A read returns bits
21:0 as written and 0 above. An address outside the block, a slot of 10
to 15, an offset above ``0x7C`` other than ``0x80``, or an offset that is
not a multiple of 4 is answered with ``error`` and reaches neither the
memory nor the loops.
The reserved word 7 of each set reads 0 and ignores writes, and it is
answered without waiting for the memory.

Busy banks
----------

A write to a busy bank is answered with ``error`` in the first cycle it
is seen and reaches neither the memory nor the loops. It does not wait for
the TLP's reads, and neither does a read of ``COEF_STATUS`` at offset
``0x80``. Reads of a busy bank wait and are answered as before.

The busy state of bank ``b`` of channel ``c`` is the OR of two parts. The
first is bit ``b`` of ``coef_hold_i[c]``, which each engine forms from the
active and arming flags and the active ``coef_bank`` of its slots, all of
them registers. The second is a 3-bit count of the channel's dumps in
flight on that bank, one count for each of the 80 pairs. A count goes up in
the cycle after an engine reports an emitted dump on ``coef_use_i`` and
down in the cycle after the dump's result is taken from ``result_o``, when
the context is freed. The engines report a dump in the same cycle in which
they write the active set, so when a commit switches the bank at a dump the
old bank's count goes up in the cycle in which its hold bit falls. Neither
part is registered again, so the busy state follows the engine's own
registers in the same cycle, and a host read of ``CH_STATUS``, ``ACT_TLP``
or ``SET_COMMIT``, which takes several cycles to return, never shows a
switch that the busy state has not taken in.

A dump is emitted long before the TLP can read its coefficients, because
it passes the engine's dump buffer, the arbiter and the dump queue first.
Between emission and the end of the result, a dump of one channel is at
least 1 ms away from the next in normal use, so a count above 1 is not
expected, and 3 bits leave room for a testbench that sends dumps closer.

The path from an engine's slot registers through the hold bit and the
40-way channel select to the answer register crosses the chip, and it has
a whole cycle. It has not been timed by a synthesis run.

Choices where the specification is open
---------------------------------------

* A carrier discriminator of 3 behaves as 2 (FLL only): ``e_p`` is 0, and
  the FLL is on whenever a previous prompt is kept.
* The FLL angle is that of ``dot + j cross``, so ``dot`` is the first
  element of the pair.
* ``K'`` takes part in ``code`` at full precision, and the loop state keeps
  it clamped to the 32-bit range. ``K'`` can leave that range only when
  ``k_cp`` has a shift of 0 or 1.
* A core reset clears ``R``, ``K`` and the previous prompt of every channel
  and marks the previous prompt as not kept.
* A dump is taken only when the dumps of its channel taken before it have
  retired, so the results are those of processing the dumps one after
  another.

Assertions
----------

The unit checks its own handshakes and invariants in simulation: the dump
and the result stay stable until taken, every register request is
answered exactly once, no dump is taken into a busy context, no slot issues
to a context that is not running, a channel's state is never read while
another context owns it, a waiting dump is taken within one frame unless
every context is in use or its channel is in flight, every dump retires
within 256 cycles, and the results leave in the order of the dumps. The
coefficient block also checks that the memory is never written in a bank
that is busy, that every coefficient read of the loops falls in a bank that
a dump holds, and that no in-flight count wraps.

The TLP bench feeds ``coef_use_i`` from its dump stream, one cycle before it
offers each dump, and ``coef_hold_i`` from the test. Its test
``bank_busy`` writes a held bank, its reserved word, the bank of a dump
whose result is held back and the bank of the last of 40 dumps, and
checks each answer and ``COEF_STATUS`` against the busy state it keeps
itself. The bench's test ``coef_regs`` expects ``COEF_STATUS`` at ``0x80``
and an error only from ``0x84`` on.
