Synthesis and layout
====================

Chlef-GNSS is synthesized and laid out with the OpenROAD flow scripts on the
ASAP7 PDK. One flow configuration (``syn/config.mk``) and one constraint file
(``syn/constraints.sdc``) serve every unit. You choose the unit with the
``UNIT`` variable, and the flow elaborates it from the design file list
``rtl/cg_top.f`` with that unit as the top module and its default parameters.
The whole block is close to a million cells, so layout is done unit by unit.
Synthesis is done unit by unit too, and ``make synth`` then stitches the unit
netlists into one ``cg_top`` netlist, which is timed whole.

Running the flow
----------------

The targets live in ``syn/flow.mk``, which the top-level ``Makefile``
includes. ``FLOW_HOME`` must point to the flow, and ``yosys`` and
``openroad`` must be on ``PATH``. Every run works in a build folder outside
the repository (``SYN_WORK``), one subfolder per unit.

.. list-table:: Targets
   :header-rows: 1

   * - Target
     - What it does
   * - ``make synth``
     - synthesizes every unit and engine part alone, stitches the netlists
       into ``cg_top`` and times it before placement
   * - ``make netlist-BUILD``
     - synthesizes one netlist of the stitched top, for example
       ``make netlist-cg_corr_engine_e1``
   * - ``make synth-UNIT``
     - synthesizes one unit and times it alone, for example
       ``make synth-cg_corr_engine``
   * - ``make synth-whole``
     - synthesizes ``cg_top`` in one hierarchical run and times it
   * - ``make gate-reset``
     - releases the reset of each unit netlist of the stitched top from
       unknown state in Icarus
   * - ``make gate-reset-top``
     - the same for the whole stitched netlist
   * - ``make gate-build``
     - builds the top-level testbench on the stitched netlist in Verilator,
       one library per unit
   * - ``make gate-reset-random``
     - releases the reset of the whole netlist on that build from several
       random start states
   * - ``make gate-open-loop``
     - runs ``open_loop_one`` on that build
   * - ``make gate-build-hier``
     - the same build in Verilator's hierarchical mode, which runs out of
       memory here
   * - ``make synth-units``
     - ``synth-UNIT`` for every unit in ``SYN_UNITS``
   * - ``make synth-engine-parts``
     - ``synth-UNIT`` for every engine layout part in ``ENGINE_PARTS``
   * - ``make pnr``
     - lays out every unit in ``PNR_UNITS`` through to the final database,
       times it at both corners and checks the routing, and fails on any
       unit that misses or that ``PNR_UNBUILT`` names
   * - ``make pnr-UNIT``
     - the same for one unit
   * - ``make pnr-table``
     - prints the layout figures of every unit folder in ``SYN_WORK``

.. list-table:: Variables
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``SYN_WORK``
     - ``build/syn`` beside the repository
     - build folder, which must lie outside the repository
   * - ``SYN_CORES``
     - the cores of the machine divided by ``PNR_JOBS``
     - ``NUM_CORES`` passed to the flow
   * - ``PNR_JOBS``
     - one for every 20 GB of memory, at least one
     - layouts that ``make pnr`` runs side by side
   * - ``SYN_UNITS``
     - the units of ``PNR_UNITS``, the correlator engine, the TLP, the record writer,
       the acquisition FFT and the acquisition engine
     - units for ``synth-units``
   * - ``PNR_UNITS``
     - the front end, timebase, host interface, code memory, dump arbiter,
       dump queue, channel controller, record writer, replica generator, the
       parts of ``ENGINE_PARTS``, and the partitions and units of the TLP,
       the acquisition engine and the two top modules, the largest first
     - units and partitions for ``pnr``
   * - ``PNR_UNBUILT``
     - the lock estimators
     - what has no layout, on which ``pnr`` fails
   * - ``TLP_UNITS``, ``DECIM_UNITS``
     - the register bank, ALU, CORDIC, divider and multiplier of the TLP,
       and the three parts of the decimator
     - units laid out alone inside the TLP and the acquisition engine
   * - ``CG_CUT``
     - empty, and set by each partition
     - the instances that a build cuts out, as module patterns with their
       path from the unit, with ``?`` for the ``$`` that joins them and for
       the brackets of a generate scope
   * - ``ENGINE_PARTS``
     - the two accumulator parts, the pipeline, the registers, the dump
       buffer, the update store and the measurement latches
     - units for ``synth-engine-parts``, and the engine's share of
       ``PNR_UNITS``
   * - ``TOP_UNITS``
     - every unit that ``cg_top`` instantiates, the engine left out
     - units of the stitched top
   * - ``ENGINE_BLOCKS``
     - the engine parts that do not read ``EngineIndex``, with the replica
       generator
     - engine parts of the stitched top
   * - ``ENGINE_INDICES``
     - 0 1 2 3
     - engines of the stitched top
   * - ``GATE_MEMORY_KB``
     - 6000000
     - virtual memory limit of every process of a gate-level build or run
   * - ``GATE_TIMEOUT``, ``GATE_RUN_TIMEOUT``
     - 5400 and 14400
     - time limits in seconds of the gate-level build and of the
       ``open_loop_one`` run
   * - ``GATE_JOBS``, ``GATE_NICE``
     - 2 and 5
     - parallel jobs and ``nice`` level of the gate-level build
   * - ``GATE_FREE_GB``, ``GATE_FREE_WAIT``
     - 8 and 1800
     - free memory that a gate-level build waits for, and how long
   * - ``GATE_CXX_OPT``, ``GATE_SPLIT``
     - ``-O0`` and 20000
     - compiler optimization and Verilator ``--output-split`` of the
       gate-level libraries
   * - ``GATE_SPLIT_UNITS``, ``GATE_SPLIT_CELLS``
     - ``cg_acq`` and 5000
     - units split further, and the cell count from which a submodule gets
       a library of its own
   * - ``GATE_SEEDS``
     - 1 2 3 4
     - seeds of ``gate-reset-random``

The block is laid out unit by unit. Every unit of ``cg_top`` that is
laid out is laid out whole, with its default parameters, except the
correlator engine, which is too large and is laid out as its parts and its
replica generator. One engine stands for all four, because they differ only
in the first channel number that ``EngineIndex`` sets in the engine top and
the update store, and the update store is laid out with its default of 0.
The dump queue, which sits in ``cg_top`` itself, is laid out as a unit of
its own.

The TLP, the lock estimators and the acquisition engine are past 40,000
cells, and the logic of ``cg_top`` and of the engine top outside their
units is not a unit. They are laid out as partitions and as units of their
own, listed below. A partition is a build of a unit with some of its
instances cut out (``CG_CUT``). ``syn/synth_boxes.tcl`` flattens the unit
around those instances and turns every pin of a cut instance into a port
of the partition with the Yosys ``expose`` command. A port that only passes
a signal through, such as a clock or a net between two cut instances, has
no cell to lay out, so it is dropped, and so is an input that nothing
reads. The new ports are named after the instance and its pin, with the
bit index at the end (``u_regfile__alu_data_o_57``), and each takes the
clock domain of the pin it replaces. Every port of a partition or of a
unit laid out alone has the default budgets of a unit port, 40 % of the
period on each side.

.. list-table:: Partitions and the units laid out inside other units
   :header-rows: 1

   * - Build
     - Unit
     - What it holds
   * - ``cg_top_own``
     - ``cg_top``
     - the reset and event synchronizers, the update routing, the
       interrupt collection and the select of the acquisition reads, with
       every unit, engine, code memory and the dump queue cut out
   * - ``cg_corr_engine_own``
     - ``cg_corr_engine``
     - the three selects, the measurement read register and the dump
       record of the engine top, with its parts and replica generator cut
       out
   * - ``cg_tlp_own``
     - ``cg_tlp``
     - the sequencer, the normalizer, the loop state, the coefficient store
       and the write enables and context selects of the register file, with
       the units of ``TLP_UNITS`` cut out
   * - ``cg_tlp_regfile_bank``, ``cg_tlp_alu``, ``cg_tlp_cordic``,
       ``cg_tlp_div``, ``cg_tlp_mul``
     - the unit itself (``TLP_UNITS``)
     - one context bank of the register file, the ALU, the CORDIC, the
       divider and one multiplier. The two banks and the two multipliers
       are the same modules without parameters, so one layout stands for
       both
   * - ``cg_acq_own``
     - ``cg_acq``
     - the registers, the start check and the snapshot, with the search
       and the decimator parts cut out
   * - ``cg_acq_decim_front``, ``cg_acq_decim_back``,
       ``cg_acq_decim_mac``
     - the unit itself (``DECIM_UNITS``)
     - the two halves of the decimator's history and its filter. The
       decimator has no logic of its own
   * - ``cg_acq_search_own``
     - ``cg_acq_search``
     - the search control and queues, the mixer, the planner, the
       non-coherent row, the spectrum store and the code generator, with
       the FFT, the product sums, the candidate list and the detection test
       cut out
   * - ``cg_acq_cand``, ``cg_acq_detect``, ``cg_acq_corr``
     - the unit itself
     - the candidate list, the detection test and the products of the
       product sums
   * - ``cg_acq_sum_own``
     - ``cg_acq_sum``
     - the product sums and spectrum banks without ``cg_acq_corr``
   * - ``cg_acq_fft_0_3``, ``cg_acq_fft_4_6``, ``cg_acq_fft_7_9``,
       ``cg_acq_fft_10_12``
     - ``cg_acq_fft``
     - the butterflies and twiddle multipliers of stages 0 to 3, 4 to 6, 7
       to 9 and 10 to 12, with the other stages cut out. The counters of
       the FFT are in every one of the four

The lock estimators are not split yet and have no layout, so ``make pnr``
fails on ``cg_lock_est`` by name (``PNR_UNBUILT``).

``make pnr`` runs ``PNR_JOBS`` layouts side by side with ``make -k``, the
largest units first, so a failing unit does not stop the others. Each
``make pnr-UNIT`` removes ``pnr.pass`` from the unit folder when it starts
and writes it again only when ``scripts/timing_summary.sh`` passes the
final report, and ``make pnr`` then lists every unit of ``PNR_UNITS``
without it and every entry of ``PNR_UNBUILT``.

You can also call the flow directly from a build folder, for instance to
stop at global routing:

.. code-block:: sh

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=<repository>/syn/config.mk \
        UNIT=cg_frontend NUM_CORES=2 grt

Synthesis of one engine takes about six minutes on one core and of
``cg_top`` about 30 minutes, with a peak of 4.7 GB. The layout of the
registers part (47,411 cells) peaked at 18.7 GB, and that of an engine part
of 26,000 cells at about 10 GB, nearly all of it in detailed routing. A
layout run takes 1 to 2.5 hours on two cores.

Stitched top
------------

``make synth`` builds ``cg_top`` from the netlists below, each synthesized
alone with the same configuration and constraints. Every build has its own
folder in ``SYN_WORK``, and it is made again when a source file, a file
list, ``syn/config.mk`` or ``syn/constraints.sdc`` is newer than its
netlist. You can run two builds side by side with ``make -j2 synth``.

.. list-table:: Builds of the stitched top
   :header-rows: 1

   * - Build
     - Top module
     - Parameters
     - Left as black boxes
   * - every unit of ``TOP_UNITS``
     - the unit
     - defaults
     -
   * - every part of ``ENGINE_BLOCKS``
     - the part
     - defaults
     -
   * - ``cg_engine_update_e0`` to ``_e3``
     - ``cg_engine_update``
     - ``EngineIndex`` 0 to 3
     -
   * - ``cg_corr_engine_e0`` to ``_e3``
     - ``cg_corr_engine``
     - ``EngineIndex`` 0 to 3
     - ``ENGINE_BLOCKS`` and ``cg_engine_update``
   * - ``cg_top_glue``
     - ``cg_top``
     - defaults
     - ``TOP_UNITS`` and ``cg_corr_engine``

The glue builds keep the logic of the top module itself. In ``cg_top`` that
is the reset and event synchronizers, the dump queue, the update routing and
the interrupt collection, and in the engine the three selects of the engine
top.

``cg_top`` gives its units only type parameters, which equal their defaults,
except for the ``EngineIndex`` of the four engines. Inside the engine,
``EngineIndex`` reaches only the engine top and the update store, where it
sets the first channel of the engine, a constant that is added to the slot
of a dump and subtracted from the channel of an update. Because the
constant changes gates, both are synthesized once per engine rather than
shown to be alike. The code memory also has an ``EngineIndex`` parameter,
which ``cg_top`` leaves at its default and which nothing reads.

slang cannot leave a module with type parameters as a black box, so a glue
build elaborates its units in full and ``syn/synth_boxes.tcl`` empties them
before synthesis. ``scripts/synth_stitch.py`` then joins the netlists. It
names the top module of each per-engine build after the build, points every
emptied instance at the netlist of its unit, and stops when a module is
defined twice or an instance has no netlist. OpenROAD links the joined
netlist, ``syn/unit_timing.tcl`` times it as the stage ``stitched`` with
``syn/constraints.sdc``, and ``scripts/timing_summary.sh`` prints the
result. As for a unit, this timing is before placement, at the WC corner,
on data pins only.

The stitched report has two more sections. ``units`` gives the cells, flops,
macros and area of each instance in ``cg_top``, and ``unit boundary paths
WC setup`` lists the worst paths that start in one instance and end in
another. Such a path always passes a net of the top level, so the report
searches the 5,000 worst endpoints through those nets, and it fails when
none of them joins two instances.

Reports
-------

After synthesis or layout the flow runs ``syn/unit_timing.tcl``, which writes
``cg_timing_synth.rpt`` or ``cg_timing_final.rpt`` in the unit's build
folder, or ``cg_timing_stitched.rpt`` in ``cg_top_stitched`` for
``make synth``. ``scripts/timing_summary.sh`` then prints the slack table, the worst
paths and the failing register groups from it. The summary fails when the
report or any of its sections is missing or cannot be read, when a clock
crossing has no exception, or when an endpoint is unconstrained. For
``pnr`` it also fails on negative setup or hold slack at either corner, on
an unrouted net or on a router DRC violation.

.. list-table:: Report sections
   :header-rows: 1

   * - Section
     - Contents
   * - ``summary``
     - unit, stage, standard cells, flops, macros, total cell area and the
       area of the macros
   * - ``macros``
     - count of each macro type, its words and bits, and the memory bits of
       all macros
   * - ``blocks``
     - cells, flops, macros and area of each block, named by up to three
       levels of module instances
   * - ``units``
     - cells, flops, macros and area of each instance in ``cg_top``, for
       ``make synth`` only
   * - ``named paths``
     - the worst path of each path group that the unit names in
       ``syn/unit_timing.tcl``
   * - ``slack CORNER CHECK``
     - worst and total negative slack and the number of failing endpoints
   * - ``worst paths``
     - the three worst paths with their logic depth
   * - ``worst register paths``
     - the three worst paths from register to register, without the port
       budgets
   * - ``reset-driven paths``
     - data paths through a reset net, before placement only
   * - ``unit boundary paths WC setup``
     - the ten worst paths from one instance of ``cg_top`` to another, for
       ``make synth`` only
   * - ``failing groups``
     - every failing endpoint, grouped by start and end register with the bit
       index removed
   * - ``path detail``
     - the full timing of the three worst paths
   * - ``routing``
     - routing completeness and router DRC count, after layout only
   * - ``unsynchronized crossings``
     - paths between the clocks that no exception covers
   * - ``unconstrained``
     - endpoints and ports without constraints

Logic depth counts the cells between the launching register or port and the
endpoint, buffers included.

``make pnr-table`` (``scripts/pnr_table.py``) reads the flow's metrics
JSON files and logs of each unit folder and the unit's
``cg_timing_final.rpt``. It prints one row per unit with the last finished
flow step, the standard cells, their area and the utilization of that
step, the worst setup and hold slack at each corner, the router DRC count
and the summed run time of the finished steps. A ``+`` after the step means
that a later step has started but not finished, and the router violations
of each finished pass of a running detailed route are listed under the
table. The target fails when a unit has no final timing report, no router
DRC count, or a figure or report section that cannot be read, so it passes
only on finished layouts. You can name the units with ``PNR_TABLE_UNITS``.

The summary also fails when the macro table does not add up to the macro
count, when the block table does not add up to the cell count, and when a
named path group matches no cell or no path. A macro's words and bits are
read from its name, so a macro named other than ``fakeram7_WORDSxBITS``
stops the report. A generate scope, such as
``gen_engine[0]``, stays with the instance below it in a block name. The
block table is only useful for a unit that is synthesized hierarchically
or stitched, because a flat netlist keeps the instance
names of its flops but not of its gates, and those gates are counted in
``top``. For ``make synth`` the summary also fails when the ``units`` table
does not add up to the cell count or when no path between units is listed.

Before placement only data pins are timed, at the WC corner. The resets are
not buffered yet, so their recovery and removal checks are left to the laid
out design, where both corners are timed with extracted parasitics and
propagated clocks. For the same reason a data path that runs through a reset
net is listed in ``reset-driven paths`` with its unbuffered slack and is left
out of the slack figures until layout.

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - the RTL is SystemVerilog with type parameters and packed structs
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - without it the adders are mapped to slow ripple chains
   * - ``ADDER_MAP_FILE``
     - empty
     - adders go to the flow's parallel-prefix carry logic rather than to
       chains of full-adder cells
   * - ``SYNTH_HIERARCHICAL``
     - 1 for the whole ``cg_top``, ``cg_corr_engine`` and ``cg_acq``, else 0
     - the sub-blocks of a large unit are mapped one at a time, which keeps
       run time and memory down
   * - ``SYNTH_CANONICALIZE_TCL``
     - ``syn/synth_boxes.tcl`` in a glue build
     - empties the units of a glue build after elaboration
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - ``fakeram7_2048x39``, ``fakeram7_256x256``, ``fakeram7_64x256``
     - the code memory and coefficient macro, the short FFT delay lines, and
       the channel state macro of the TLP, the lock estimators and the
       channel controller
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - setup at the slow corner, hold at both
   * - ``MACRO_PLACE_HALO``
     - ``2 2``
     - 2 µm around each macro keeps the code memory arrays compact
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - the macros have no layout view
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``
     - 30 and 0.55 for ``cg_top``, else 45 and 0.60
     - the whole top needs channels between its macros
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY`` of the engine parts, the
       update store left out
     - 30 and 0.50
     - at 45 % the boc6 accumulator part was far from routing clean after
       the first pass of detailed routing, and at 30 % both accumulator
       parts routed clean
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY`` of ``cg_host_if``
     - 12 and 0.60
     - the die is sized by the ports rather than by the cells
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY``, ``IO_PLACER_H``,
       ``IO_PLACER_V`` of ``cg_dump_arb`` and ``cg_dump_fifo``
     - 15 and 0.60, 35 and 0.60, ``M4 M6`` and ``M5 M7`` for both
     - the pins take two layers on each edge, which keeps the die and its
       clock tree small
   * - ``CORE_UTILIZATION``, ``CORE_ASPECT_RATIO``, ``PLACE_DENSITY`` of
       ``cg_code_mem``
     - 55, 1.4 and 0.60
     - the die is fitted to the four tall macros
   * - ``CG_HOLD_BUFFER_PERCENT`` of the units of ``CG_HOLD_UNITS``
     - 60
     - the hold repair after clock-tree synthesis may insert buffers up to
       60 % of the instance count instead of the flow's 20 %

The macros have no RTL. The files ``syn/fakeram7_*_blackbox.v`` give slang
their ports, and the flow replaces them with the Liberty views.
``cg_ram_sp`` picks the macro with its ``MacroDepth`` parameter (2048, 256
or 64).

Constraints
-----------

.. list-table:: Clocks
   :header-rows: 1

   * - Clock
     - Port
     - Frequency
     - Period
   * - ``clk_core``
     - ``clk_core``, or ``clk`` in a unit that has only the core clock
     - 409.2 MHz
     - 2.444 ns (2443.79 ps)
   * - ``clk_adc``
     - ``clk_adc``, only in ``cg_top`` and ``cg_frontend``
     - 40.92 MHz
     - 24.438 ns (24437.9 ps)

Both periods are rounded down, so they are never looser than the stated
frequencies. The SDC stops with an error when a unit has neither core clock
port, or has ADC-domain ports but no ``clk_adc``.

The two clocks are frequency-locked with no known phase, so they are declared
as asynchronous clock groups. The groups use ``-allow_paths`` because
OpenSTA drops every maximum delay bound between asynchronous groups
otherwise. This also means that a crossing without an exception is timed as
if the clocks were related, so the timing report lists every such path and
the summary fails on it.

Every port gets a minimum and a maximum delay on its own clock.

.. list-table:: Port delays
   :header-rows: 1

   * - Ports
     - Clock
     - Input max
     - Input min
     - Output max
     - Output min
   * - ``adc_i``, ``adc_q``, ``agc_gain``, ``rst_adc_n``
     - ``clk_adc``
     - 40 %
     - 5 %
     - 40 %
     - −20 ps
   * - all others
     - ``clk_core``
     - 40 %
     - 5 %
     - 40 %
     - −20 ps

Percentages are of the clock period. The −20 ps output minimum stands for
the hold time of the receiving register. Inputs are driven by a
``BUFx2_ASAP7_75t_R`` and outputs carry 4 fF.

.. list-table:: Timing exceptions
   :header-rows: 1

   * - Exception
     - Paths
     - Value
     - Reason
   * - false path
     - to the asynchronous set and reset pins of every reset synchronizer
       stage (``chain_q``), which is where ``rst_core_n`` and ``rst_adc_n``
       enter ``cg_top``
     -
     - assertion is asynchronous by design, and the chain retimes the release
   * - false path
     - to the D pin of the first flop (``meta_q``) of every two-flop
       synchronizer outside the FIFOs, which covers ``event_in``
     -
     - the input is a level or a toggle that can change at any time
   * - maximum delay, no hold check
     - FIFO gray pointers from their clock into their synchronizers
     - faster clock period
     - bit skew stays under one period, so the synchronized pointer is never
       more than one step old
   * - maximum delay, no hold check
     - FIFO storage (``mem_q``) to the read clock
     - read clock period
     - an entry is read no earlier than two read cycles after the pointer
       that covers it is captured
   * - maximum delay, no hold check
     - bus synchronizer word (``data_q``) to the destination clock, the gain
       word into ``clk_adc``
     - destination clock period
     - the word is sampled two destination cycles after the request toggles

The reset ports of a unit other than ``cg_top`` carry a reset that the
top level has already released through its synchronizers, so their recovery
and removal are timed against the input budget like any other input.

The maximum delays ignore clock latency, which is what ``-datapath_only``
means in other tools. The OpenSTA inside the flow has no ``-datapath_only``
option.

The SDC finds the synchronizers by the register and instance names inside
the wrappers in ``rtl/common``: ``meta_q``, ``chain_q``, ``mem_q``,
``data_q``, ``u_wr_ptr_sync``, ``u_rd_ptr_sync`` and ``u_req_sync``. A gray
pointer is named by its clock instead, because synthesis merges its top bit
with the equal bit of the binary pointer. Note that renaming any of them changes the constraints.
Only the synchronizer wrappers name a register ``meta_q``, and the SDC
stops with an error on a ``meta_q`` whose instance name does not end in
``sync`` or ``reset``, because such a register would lose its timing.
A FIFO or bus synchronizer with a missing part stops the SDC with an error,
and a crossing that loses its exception appears in the timing report.

Measured results
----------------

Synthesis figures are before placement, at the WC corner, with data pins
only.

Stitched top
~~~~~~~~~~~~

The figures below come from ``make synth`` on the present design, with the
TLP register file in two banks and the decimator in three parts. The 26
netlists were synthesized two at a time with one core each on a machine
shared with layouts. The first stitched timing was ended by the machine's
memory limit, and the second, which rebuilt nothing, passed. The instance
table below is from an earlier run. No timed path fails.

.. list-table:: ``cg_top`` from ``make synth``
   :header-rows: 1

   * - Figure
     - Value
   * - Standard cells
     - 1,334,678, of which 207,041 are flops
   * - Macros
     - 120 (109 ``fakeram7_2048x39``, 2 ``fakeram7_256x256`` and 9
       ``fakeram7_64x256``), 8,984,576 bits
   * - Area
     - 574,413.6 µm², of which 388,771.5 µm² is macros
   * - Worst setup slack
     - +435.7 ps, inside the channel controller, from the overlay match
       confirmation (``u_overlay.confirm_2q``) to the winning rotation
       (``u_overlay.winner_o``), 41 cells
   * - Worst path between units
     - +887.2 ps, from the settling counter of the timebase
       (``settle_q``) to the ring registers of the record writer
       (``u_regs.next_o``), 33 cells
   * - Failing endpoints, paths through reset nets, unsynchronized
       crossings, unconstrained endpoints
     - none
   * - Run time of the earlier run
     - 102 minutes of Yosys over the 26 builds, one at a time on a loaded
       machine, 44 of them for the acquisition engine, at most 0.9 GB,
       then 12.5 minutes and 8.8 GB to stitch and time

.. list-table:: Instances of ``cg_top`` from ``make synth``
   :header-rows: 1

   * - Instance
     - Netlist
     - Cells
     - Flops
     - Macros
     - Area (µm²)
   * - ``gen_engine[0].u_engine``
     - ``cg_corr_engine_e0`` and the engine parts
     - 185,159
     - 34,736
     - 0
     - 26,935.3
   * - ``gen_engine[1].u_engine``
     - ``cg_corr_engine_e1`` and the engine parts
     - 185,188
     - 34,736
     - 0
     - 26,945.8
   * - ``gen_engine[2].u_engine``
     - ``cg_corr_engine_e2`` and the engine parts
     - 185,720
     - 34,736
     - 0
     - 27,005.3
   * - ``gen_engine[3].u_engine``
     - ``cg_corr_engine_e3`` and the engine parts
     - 185,209
     - 34,736
     - 0
     - 26,940.5
   * - ``gen_engine[0..3].u_code_mem``
     - ``cg_code_mem``, each
     - 1,748
     - 214
     - 4
     - 13,761.1
   * - ``u_acq``
     - ``cg_acq``
     - 287,504
     - 29,961
     - 95
     - 356,498.9
   * - ``u_tlp``
     - ``cg_tlp``
     - 92,154
     - 10,506
     - 2
     - 16,634.6
   * - ``u_lock_est``
     - ``cg_lock_est``
     - 68,283
     - 11,715
     - 2
     - 12,980.9
   * - ``u_chan_ctrl``
     - ``cg_chan_ctrl``
     - 37,511
     - 2,846
     - 2
     - 7,866.2
   * - ``u_frontend``
     - ``cg_frontend``
     - 32,236
     - 3,179
     - 0
     - 4,229.2
   * - ``u_rec_writer``
     - ``cg_rec_writer``
     - 16,271
     - 2,627
     - 3
     - 6,939.6
   * - ``u_timebase``
     - ``cg_timebase``
     - 6,571
     - 1,312
     - 0
     - 1,005.6
   * - ``u_dump_arb``
     - ``cg_dump_arb``
     - 3,814
     - 814
     - 0
     - 670.5
   * - ``u_dump_fifo``
     - ``cg_top_glue``
     - 3,239
     - 3,239
     - 0
     - 1,227.8
   * - ``u_host_if``
     - ``cg_host_if``
     - 2,273
     - 247
     - 0
     - 269.7
   * - ``u_reset_adc``, ``u_reset_core``, ``u_event_sync``
     - ``cg_top_glue``
     - 8
     - 8
     - 0
     - 3.1
   * - top level
     - ``cg_top_glue``
     - 14,729
     - 0
     - 0
     - 1,207.9

The four engines differ by a few hundred cells because their first channel
is a different constant in the dump and update paths. An engine has 4,522
cells of its own (the three selects of the engine top). The blocks section
of the report gives its parts, for example 34,333 cells for the pipeline
and 32,014 for the settings and commands.
The worst slack of the stitched top is that of a register path inside a
unit, because no port budget applies between units. The worst path between
two units has a third of the period to spare.

Units synthesized alone
~~~~~~~~~~~~~~~~~~~~~~~

Each unit synthesized and timed alone gives the figures below. The worst
slack includes the port budgets above, and the register column gives the
worst path between registers. A row with a note comes from the design
before the changes it names. The other rows are from the present sources
of their units, except that the TLP's record register has been renamed
since, with no change in logic. In the runs of ``cg_corr_engine``,
``cg_tlp`` and ``cg_lock_est`` the synchronizer exception also covered the
paths into the record registers of the dump buffer, the TLP and the lock
estimators, so those paths were not timed.

With the blanker's divider and before the notch changes, the front end
gave 33,033 cells and a worst setup slack of +749.8 ps in
``make synth-cg_frontend``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (µm²)
     - Worst setup slack (ps)
     - Worst register path slack (ps)
     - Measured by
   * - ``cg_frontend``, before the pacer's fixed start fill, the blanker's
       divider and the notch changes
     - 31,951
     - 0
     - 4,206.9
     - 702.1
     - 702.1
     - ``make synth-cg_frontend``
   * - ``cg_timebase``, before the event marks and the PPS output
     - 2,864
     - 0
     - 434.3
     - 826.5
     - 1580.8
     - ``make synth-cg_timebase``
   * - ``cg_host_if``, before the reserved register blocks of the loop,
       ring and acquisition units
     - 1,711
     - 0
     - 210.8
     - 1121.1
     - 1954.3
     - ``make synth-cg_host_if``
   * - ``cg_code_mem``
     - 1,748
     - 4
     - 13,761.1
     - 1107.8
     - 1933.7
     - ``make synth-cg_code_mem``
   * - ``cg_corr_engine``, before the step dump and the coefficient bank
       check
     - 184,179
     - 0
     - 27,004.3
     - 157.0
     - 1239.6
     - ``make synth-cg_corr_engine``
   * - ``cg_replica``, before the overlay bit refetch
     - 33,119
     - 0
     - 4,064.8
     - 1134.1
     - 1281.7
     - ``make synth-cg_replica``
   * - ``cg_dump_arb``, before the loop, state and overlay fields of the
       dump record
     - 3,791
     - 0
     - 676.7
     - 229.5
     - 1973.4
     - ``make synth-cg_dump_arb``
   * - ``cg_tlp``
     - 92,154
     - 2
     - 16,634.6
     - 166.0
     - 604.3
     - ``make synth-cg_tlp``
   * - ``cg_lock_est``, before the lock indicators were averaged over time
     - 68,283
     - 2
     - 12,980.9
     - 951.8
     - 951.8
     - ``make synth-cg_lock_est``
   * - ``cg_chan_ctrl``, before the lock indicators were averaged over time
       and the reacquisition restart
     - 37,511
     - 2
     - 7,866.2
     - 365.0
     - 381.6
     - ``make synth-cg_chan_ctrl CG_FILE_LIST=rtl/loop/ctrl_elab.f``
   * - ``cg_acq_fft``, with 15 deep delay-line macros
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
   * - ``cg_acq``, before the snapshot gap flag and ``ACQ_BLANK``
     - 287,504
     - 95
     - 356,498.9
     - 631.2
     - 764.1
     - ``make synth-cg_acq``

The record writer gives its figures in its own unit document. The lock
estimators and the channel controller keep their channel state in
``fakeram7_64x256`` macros, and so does the TLP for its loop state. With
that state in flops they had 126,398 and 100,264 cells, and the TLP 106,008.

The acquisition units are read from ``rtl/acq/acq_unit.f``, which holds
the engine and the wrappers it needs without the rest of the design. The
engine (``cg_acq``) is synthesized hierarchically, as it is inside
``cg_top``, and its cells, macros and memory are given in the acquisition
engine document. The present FFT holds the delay lines of stages 4 to 6 in
one wide macro each, which leaves 9 macros. Synthesized alone, the FFT's
worst path is a port path from ``valid_i`` through the step enable to
``valid_o``, which keeps only the 20 % of the period that the port budgets
leave. Inside the engine
``valid_i`` comes from a register, and the same step enable has 990.9 ps of
slack. The engine's worst path is the register bus input against its 40 %
input budget, and its worst register path runs from the search settings
through the detection test's products.

No path fails in any of these runs. ``m_axi_req.bready`` comes from a flop
in the record writer that rises one cycle after the core leaves reset, so
no output of ``cg_top`` is driven by the core reset net.

The whole design in one run (``make synth-whole``) has not completed on
the connected design, so it has no figures.

In the ``cg_corr_engine`` row, the tightest path is the command issue
check (``u_regs``, 26 cells from the register bus through the slot decode,
the parameter select and the apply-sample subtraction to the pending
command registers). It has 157.0 ps of slack, because the host slot is
decoded before the one-hot select, and it will lose more to wires after
placement. The worst register path of the engine is the replica window
refill request (``u_replica``, 24 cells, 1239.6 ps). The dump arbiter's
low figure is a port budget effect, because ``in_ready_o`` depends on
``in_valid_i`` through the round-robin grant and such a path keeps only 20 %
of the period between the input and output budgets.

The engine is more than three times the 50,000 cells that the architecture
assumed, so it is laid out as the parts described in "Engine split" below,
none of which is over 40,000 cells.

The TLP holds 10,506 flops, of which about 5,300 are the register files
of its two contexts. Its worst path is the port path from
``dump_i.channel`` through the channel check to ``dump_ready_o``, a port
budget effect like the dump arbiter's. Its worst
register path (``u_alu``, 31 cells) is the rounding shift of the ALU. The
micro-program is decoded from constant columns rather than read from a
table, because a 64 × 121-bit table is inferred as a ROM above the flow's
4,096-bit limit.

``make pnr`` over the whole of ``PNR_UNITS`` has not passed. The state of
each unit and part is given in the layout section at the end of this
document.

Gate-level checks
-----------------

The gate-level checks run on the stitched netlist that ``make synth``
writes, with the ASAP7 cell models of the flow (its ``*_RVT_*.v`` files and
``empty.v``) and the macro models of ``dv/models``. They are outside CI. The
netlist must come from the sources of your checkout. ``make synth`` only
rebuilds a unit whose sources are newer than its netlist, so after you
switch branches you should compare the unit netlists with the history of
``rtl`` before you trust a gate-level result.

Reset in Icarus, unit by unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-reset`` checks each instance of ``cg_top`` alone in Icarus. The
instances are the units of ``TOP_UNITS`` and the four engines, each engine
with its parts. ``scripts/gate_reset_bench.py`` writes a testbench for each
from the ports of its netlist, in which every flop and macro starts
unknown. The testbench holds the resets for 40 core cycles with the clocks
running and every other input at zero, releases them, and then checks every
core cycle for 400 cycles that the control outputs are known. The control
outputs are every output of up to 16 bits, which covers the valid, ready,
event, select and slot outputs, and the handshake bits inside the wider
struct ports: the valid, ready and error bits at the top of each register
bus, refill and acquisition read struct, and the ``awvalid``, ``wvalid``,
``bready``, ``awready``, ``wready``, ``bvalid``, ``arready`` and ``rvalid``
fields of the AXI ports. The script stops when such a port does not have
the width it expects. For any other wide output, which carries data, the
testbench only prints how many of its bits are still unknown at the end.
The target fails when any control output of any instance is ever unknown.

.. list-table:: Reset from unknown state, from ``make gate-reset``
   :header-rows: 1

   * - Instance
     - Control outputs checked
     - Result
     - Wide outputs still unknown at the end (bits)
   * - ``u_frontend``
     - 8
     - known in every cycle
     -
   * - ``u_timebase``
     - 10
     - known in every cycle
     -
   * - each ``u_code_mem``
     - 6
     - known in every cycle
     -
   * - ``u_dump_arb``
     - 2
     - known in every cycle
     - ``out_o`` (808 of 808)
   * - ``u_tlp``
     - 4
     - known in every cycle
     - ``result_o`` (445 of 445)
   * - ``u_lock_est``
     - 2
     - known in every cycle
     -
   * - ``u_chan_ctrl``
     - 6
     - known in every cycle
     - ``update_o`` (171 of 177)
   * - ``u_host_if``
     - 20
     - known in every cycle
     -
   * - ``u_rec_writer``
     - 14
     - known in every cycle
     - ``m_axi_req_o`` (99 of 140, the address, data and other payload)
   * - ``u_acq``
     - 7
     - known in every cycle
     -
   * - each engine with its parts
     - 9
     - known in every cycle
     - ``dump_o`` (802 of 808), ``meas_rd_data_o`` (157 of 157)

Every wide output that is still unknown is a payload that goes with a
known valid signal. The whole target took 19.5 minutes and at most 3.2 GB
in Icarus, under four minutes for any one instance. These figures are from
a stitched netlist whose channel controller, lock estimator, record writer,
acquisition engine and glue were built from sources older than the present
ones, and the target has not been run on the rebuilt netlist.

``make gate-reset-top`` runs the same check on the whole netlist with
``dv/gate/tb_gate_reset.sv``, which picks the control fields of the host
and memory ports by their bit positions. Icarus had grown to 13.8 GB after
2 minutes 45 seconds of elaboration when the run was stopped, so this check
has no result. The glue logic of ``cg_top`` (reset and event
synchronizers, dump queue, update routing and interrupt collection) is
therefore checked from random start states in Verilator instead.

Verilator build
~~~~~~~~~~~~~~~

``make gate-build`` builds the top-level testbench (``dv/tb``) on the
netlist. Verilator cannot hold the whole netlist within the 6 GB that a
build may take here. Its hierarchical mode does not help, because its first
run parses every module before it hands the blocks to separate runs.
``make gate-build-hier``, with every unit module as a hierarchical block,
reached 5.7 GB in that first run after 4 minutes 44 seconds and then failed
with ``std::bad_alloc``.

The target therefore makes each unit a Verilator library of its own
(``--lib-create``), built from that unit's netlist alone. The engine parts
are built once and called by the four engine libraries. At the 20 to
45 kB per cell that the other libraries took, the 287,000 cells of the
acquisition engine would need 6 to 13 GB in one run, so
``scripts/gate_split.py`` gives every submodule of it with 5,000 cells or more a library of its own
and renames the escaped module names that Yosys gave them. The testbench is
then built on the glue netlist of ``cg_top`` and the wrappers of the unit
libraries. Every library runs under the limits of the build, and a library
that does not build fails the target.

The figures below and the two checks that follow use a netlist in which the
channel controller, the lock estimators, the record writer, the
acquisition engine and the glue were synthesized again after the stitched
run above. Its sources predate ``ACQ_BLANK``, the front end's divider and
notch changes and the renamed record registers.

Each library takes 5 to 8 ms of processor time per cell at ``-O0``. A higher
optimization level makes the compile slower, so the default is ``-O0``,
which leaves the model slower to run.

.. list-table:: Gate-level build at ``-O0``, from ``make gate-build``
   :header-rows: 1

   * - Library
     - Cells
     - Wall time
     - Processor time
     - Largest process
   * - ``cg_engine_regs``
     - 32,014
     - 5 min 58 s
     - 229 s
     - 1.29 GB
   * - ``cg_engine_pipe``
     - 34,333
     - 7 min 39 s
     - 238 s
     - 1.37 GB
   * - ``cg_engine_acc_pilot``
     - 24,827
     - 5 min 6 s
     - 169 s
     - 0.65 GB
   * - ``cg_engine_acc_boc6``
     - 19,701
     - 4 min 21 s
     - 136 s
     - 0.53 GB
   * - ``cg_engine_dump_buf``
     - 15,169
     - 2 min 55 s
     - 92 s
     - 0.43 GB
   * - ``cg_engine_meas``
     - 14,405
     - 3 min 6 s
     - 93 s
     - 0.40 GB
   * - ``cg_replica``
     - 34,429
     - 6 min 0 s
     - 194 s
     - 0.87 GB
   * - each ``cg_engine_update_eN``
     - 5,759 to 6,317
     - 58 s to 1 min 15 s
     - 37 to 48 s
     - 0.30 GB
   * - each ``cg_corr_engine_eN``, its own cells
     - 4,522 to 4,530
     - 1 min 0 s to 1 min 3 s
     - 38 to 40 s
     - 0.36 GB
   * - ``cg_tlp``
     - 92,154
     - 14 min 1 s
     - 529 s
     - 1.99 GB
   * - ``cg_lock_est``
     - 70,500
     - 10 min 52 s
     - 451 s
     - 2.52 GB
   * - ``cg_chan_ctrl``
     - 39,285
     - 5 min 17 s
     - 204 s
     - 0.95 GB
   * - ``cg_frontend``
     - 32,236
     - 4 min 59 s
     - 193 s
     - 0.95 GB
   * - ``cg_rec_writer``
     - 16,475
     - 2 min 26 s
     - 111 s
     - 0.50 GB
   * - ``cg_timebase``
     - 6,571
     - 1 min 13 s
     - 46 s
     - 0.30 GB
   * - ``cg_dump_arb``
     - 3,814
     - 1 min 2 s
     - 40 s
     - 0.29 GB
   * - ``cg_host_if``
     - 2,273
     - 39 s
     - 23 s
     - 0.28 GB
   * - ``cg_code_mem``
     - 1,748
     - 26 s
     - 16 s
     - 0.28 GB
   * - ``cg_acq``, 17 libraries
     - 287,093
     - 44 min 40 s in all
     - 1,775 s
     - 1.68 GB
   * - testbench on the ``cg_top`` glue
     - 17,976
     - 4 min 51 s
     - 305 s
     - 0.73 GB

The 41 libraries hold 768,791 cells and took 4,872 processor seconds, and
the whole build 5,177. They were built two at a time beside other jobs on a
shared machine, first by their own rules of ``make gate-build`` and then by
``make gate-build`` itself for the testbench, so the wall times are longer
than on an idle machine and do not add up to one run. The largest process
of any step stayed at 2.52 GB, well inside the limit.

Reset from random state in Verilator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Verilator has two states, so ``make gate-reset-random`` checks the reset of
the whole netlist by starting it from several random states instead of from
unknown ones. ``dv/gate/gate_reset.cpp`` is linked to the model of ``make
gate-build``. For every seed of ``GATE_SEEDS`` it draws every flop and
macro word from that seed, holds both resets for 40 core cycles with every
input low, releases them and records the control outputs of ``tb_top``
after each of the next 400 core cycles. These are ``agc_gain``,
``pps_out``, ``irq``, the handshake outputs of both AXI ports and the valid
and ready signals of the strobe, dump, loop result, lock and update
streams. ``scripts/gate_reset_compare.py`` then requires that the start
states differ between seeds and that the control outputs follow the same
course on every seed.

.. list-table:: Reset from random state, from ``make gate-reset-random``
   :header-rows: 1

   * - Seed
     - Control outputs after the last cycle
     - Course of the control outputs
   * - 1, 2 and 4
     - ``0x1548b20``
     - the same on the three seeds
   * - 3
     - ``0x548b20``
     - differs

Each seed took about a minute. The start states differed on every seed,
and every seed left reset with the same control word after the first core
cycle (``0x40020``). Seed 3 ended with ``update_ready`` low where the others
have it high, so the target fails and the README lists it among the known
issues. ``update_ready`` is the ready of the loop update stream from the
engines back to the channel controller, and the cycle at which it first
differs has not been looked for. If the glue selects that ready by the
channel field of an update that is not valid, the difference is harmless,
but this has not been checked.

Open-loop test
~~~~~~~~~~~~~~

``make gate-open-loop`` runs ``open_loop_one`` with seed 1 on the build of
``make gate-build``. The harness compares every dump with the model as it
does on the RTL. The testbench is built with ``CG_GATE_LEVEL`` defined,
which leaves out the acquisition preload tasks, which a netlist does not
have, and reads the observation points through the tap macros that
``scripts/synth_stitch.py`` writes beside the netlist, because synthesis
splits the wide nets of the top into single bits. The run stops at
``GATE_RUN_TIMEOUT`` seconds, and the target fails unless the test passes.

The test was started on the finished build and fails. From the first
strobes after reset (core cycle 245) the harness finds no run of ADC
samples that matches the strobe samples, for example strobe 0 carries
(0, 0) where ADC sample 8 (16, -31) requantizes to (1, -2), and every
later strobe differs as well. The run had not finished when this was
written. The cause has not been looked for. It can lie in the netlist of
the front end or in the way the library wrappers of Verilator evaluate a
unit with two clocks, and the RTL run of the same test passes.

Engine split
------------

The correlator engine is laid out as the parts below, each part alone.
Every ``cg_engine_pick`` ORs its rows under a one-hot select, so an empty
select reads zero. The sequencer keeps its slot as a one-hot register
beside the binary number, and so does the last pipeline stage for the
accumulator writes. The seven pipeline selects, the accumulator reads
and every accumulator write enable therefore need no decode. The other
selects decode their slot number once, with ``slot_select`` in
``cg_engine_pkg``. Assertions in the pipeline check that each one-hot
register agrees with its slot number.

The shadow, command and update selects sit in the engine top, which drives
them from the sequencer's one-hot register. The host-read selects sit in
``u_regs`` and read the addressed slot directly. Each accumulator part
keeps the saturation flags of its own taps, and the engine top ORs the two,
which gives the flag of one bank over every tap.

.. list-table:: Parts of one engine, from ``make synth-cg_corr_engine``
   :header-rows: 1

   * - Part
     - Module
     - Contents
     - Cells
     - Area (µm²)
   * - accumulators, pilot
     - ``cg_engine_acc_pilot``
     - lanes 0 to 4 (VE, E, P, L, VL)
     - 24,440
     - 3,882.4
   * - accumulators, BOC(6,1) and data
     - ``cg_engine_acc_boc6``
     - lanes 5 to 8 (BOC(6,1) and data)
     - 19,552
     - 3,105.9
   * - pipeline
     - ``cg_engine_pipe``
     - slot state, pipeline stages, NCO, control and active set selects
     - 33,849
     - 4,926.8
   * - settings and commands
     - ``cg_engine_regs``
     - shadow settings, pending commands, register decode and host-read
       selects
     - 34,227
     - 5,005.5
   * - dump path
     - ``cg_engine_dump_buf`` and ``cg_engine_update``
     - dump record fields and pending loop updates
     - 20,107
     - 3,263.9
   * - measurements
     - ``cg_engine_meas``
     - two measurement banks and their selects
     - 13,119
     - 2,086.5
   * - replica generator
     - ``cg_replica``
     - code windows and refill
     - 34,332
     - 4,149.2
   * - engine top
     - ``cg_corr_engine``
     - glue and the shadow, command and update selects
     - 4,553
     - 583.9
   * - total
     -
     -
     - 184,179
     - 27,004.3

The cells come from the hierarchical report of the engine before the step
dump and the coefficient bank check, the ``cg_corr_engine`` row above,
where each part is mapped on its own but with the engine's constants. The
parts synthesized alone with their port budgets are given at the end of
the next section.

Port budgets between engine parts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every part is laid out alone and signed off with port delays, so a path
from one part to another is split three ways: the sender's arrival at its
port, the share of the glue in the engine top, and the share left to the
receiver for its own logic and setup. The three must add up to at most
one period. ``syn/constraints.sdc`` holds the split as a table of
connections, and a part synthesized or laid out as its own unit (``make
synth-UNIT``, ``make pnr-UNIT``) takes its input and output delays from
the rows that name it. An output is given the period minus its arrival,
and an input is assumed to arrive at the period minus the share left.
When a port is in several rows, the earliest arrival and the smallest
share left apply. The engine's own ports keep the default budgets as
``cg_top`` sees them, so an engine input arrives at 40 % and an engine output
must arrive by 60 %.

.. list-table:: Connections between engine parts, from ``syn/constraints.sdc``
   :header-rows: 1

   * - Sender
     - Arrival (%)
     - Glue (%)
     - Receiver
     - Left (%)
     - Sum (%)
   * - pipeline ``read_select_o``
     - 30
     - 10
     - pipeline ``shadow_set_i``, ``committed_i``, ``cmd_i``, ``update_i``, ``update_pending_i``, ``saturated_i``
     - 60
     - 100
   * - registers ``shadow_set_o``, ``committed_o``, ``cmd_o``
     - 30
     - 10
     - pipeline ``shadow_set_i``, ``committed_i``, ``cmd_i``
     - 60
     - 100
   * - update store ``pending_o``, ``valid_o``
     - 30
     - 10
     - pipeline ``update_i``, ``update_pending_i``
     - 60
     - 100
   * - accumulators ``saturated_o``
     - 20
     - 10
     - pipeline ``saturated_i``
     - 60
     - 90
   * - pipeline ``update_clear_o``, ``update_slot_o``
     - 80
     - 0
     - update store ``clear_i``, ``clear_slot_i``
     - 20
     - 100
   * - pipeline ``commit_clear_o``, ``flag_set_o``
     - 75
     - 0
     - registers ``commit_clear_i``, ``flag_set_i``
     - 25
     - 100
   * - pipeline ``cmd_clear_o``, ``host_slot_o``
     - 30
     - 0
     - registers ``cmd_clear_i``, ``pipe_slot_i``
     - 70
     - 100
   * - pipeline ``ctrl_o``, ``active_set_o``, ``busy_o``
     - 40
     - 0
     - registers ``ctrl_i``, ``active_set_i``, ``busy_i``
     - 60
     - 100
   * - pipeline ``last_index_o``
     - 30
     - 0
     - registers ``last_index_i``
     - 70
     - 100
   * - update store ``valid_o``
     - 30
     - 0
     - registers ``update_pending_i``
     - 70
     - 100
   * - update store ``overrun_o``, ``overrun_slot_o``
     - 30
     - 0
     - registers ``overrun_i``, ``overrun_slot_i``
     - 70
     - 100
   * - pipeline ``acc_select_o``, ``acc_run_o``, ``acc_clear_o``, ``acc_keep_o``, ``acc_add_o``
     - 30
     - 0
     - accumulators ``select_i``, ``run_i``, ``clear_i``, ``keep_i``, ``add_i``
     - 70
     - 100
   * - pipeline ``acc_valid_o``, ``acc_keep_o``, ``acc_slot_o``
     - 30
     - 5
     - dump buffer ``push_valid_i``, ``push_slot_i``
     - 65
     - 100
   * - pipeline ``rep_req_o``
     - 30
     - 0
     - replica ``req_i``
     - 60
     - 90
   * - replica ``rsp_o``
     - 60
     - 0
     - pipeline ``rep_rsp_i``
     - 40
     - 100
   * - pipeline ``claim_slot_o``
     - 30
     - 0
     - dump buffer ``claim_slot_i``
     - 70
     - 100
   * - dump buffer ``claim_ok_o``
     - 51
     - 0
     - pipeline ``claim_ok_i``
     - 49
     - 100
   * - pipeline ``claim_valid_o``
     - 75
     - 0
     - dump buffer ``claim_valid_i``
     - 25
     - 100
   * - pipeline ``meta_valid_o``
     - 60
     - 0
     - dump buffer ``meta_valid_i``
     - 40
     - 100
   * - pipeline ``meta_slot_o``
     - 30
     - 0
     - dump buffer ``meta_slot_i``
     - 70
     - 100
   * - pipeline ``meta_o``
     - 80
     - 0
     - dump buffer ``meta_i``
     - 20
     - 100
   * - dump buffer ``head_slot_o``
     - 30
     - 5
     - accumulators ``read_select_i``
     - 65
     - 100
   * - dump buffer ``head_slot_o``
     - 30
     - 5
     - engine port ``dump_o``
     - 40
     - 75
   * - dump buffer ``head_meta_o``, ``head_valid_o``
     - 60
     - 0
     - engine port ``dump_o``, ``dump_valid_o``
     - 40
     - 100
   * - accumulators ``dump_o``
     - 60
     - 0
     - engine port ``dump_o``
     - 40
     - 100
   * - engine port ``dump_ready_i``
     - 40
     - 0
     - dump buffer ``pop_i``
     - 60
     - 100
   * - pipeline ``meas_write_o``, ``meas_bank_o``, ``meas_slot_o``, ``meas_o``
     - 30
     - 0
     - measurements ``write_i``, ``write_bank_i``, ``write_slot_i``, ``write_data_i``
     - 70
     - 100
   * - registers ``meas_slot_o``
     - 47
     - 3
     - measurements ``read_slot_i``
     - 50
     - 100
   * - engine port ``meas_rd_slot_i``, ``meas_rd_valid_i``
     - 40
     - 3
     - measurements ``read_slot_i``
     - 50
     - 93
   * - engine port ``meas_bank_i``
     - 40
     - 0
     - measurements ``read_bank_i``
     - 50
     - 90
   * - measurements ``read_data_o``
     - 73
     - 0
     - registers ``meas_i``
     - 27
     - 100
   * - measurements ``read_data_o``
     - 73
     - 0
     - engine top ``meas_rd_data_q``
     - 27
     - 100
   * - engine top ``meas_rd_data_q``
     - 30
     - 0
     - engine port ``meas_rd_data_o``
     - 40
     - 70
   * - engine port ``reg_req_i``, ``meas_full_i``, ``meas_rd_valid_i``
     - 40
     - 0
     - registers ``reg_req_i``, ``meas_full_i``, ``meas_port_busy_i``
     - 60
     - 100
   * - registers ``reg_rsp_o``
     - 60
     - 0
     - engine port ``reg_rsp_o``
     - 40
     - 100
   * - engine port ``strobe_i``
     - 40
     - 0
     - pipeline ``strobe_i``
     - 60
     - 100
   * - engine port ``update_i``, ``update_valid_i``
     - 40
     - 0
     - update store ``update_i``, ``update_valid_i``
     - 60
     - 100
   * - update store ``update_ready_o``
     - 60
     - 0
     - engine port ``update_ready_o``
     - 40
     - 100
   * - update store ``overrun_o``
     - 30
     - 0
     - engine port ``update_overrun_o``
     - 40
     - 70
   * - engine port ``refill_rsp_i``
     - 40
     - 0
     - replica ``refill_rsp_i``
     - 60
     - 100
   * - replica ``refill_req_o``
     - 60
     - 0
     - engine port ``refill_req_o``
     - 40
     - 100
   * - pipeline ``dump_overrun_o``, ``late_update_o``
     - 60
     - 0
     - engine port ``dump_overrun_o``, ``late_update_o``
     - 40
     - 100
   * - pipeline ``meta_valid_o``, ``meta_o[17]``
     - 60
     - 0
     - engine port ``coef_use_o``
     - 40
     - 100
   * - pipeline ``meta_slot_o``
     - 30
     - 5
     - engine port ``coef_use_o``
     - 40
     - 75
   * - pipeline ``ctrl_o``, ``active_set_o``
     - 40
     - 5
     - engine port ``coef_hold_o``
     - 40
     - 85
   * - engine port ``rst_n``
     - 40
     - 0
     - every part but the measurements, ``rst_n``
     - 60
     - 100

Percentages are of the clock period. A row joins every sender port to
every receiver port in it. The glue share covers the cells of the engine
top: the three ``cg_engine_pick`` selects and the ``read_committed``,
``read_saturated`` and ``read_update_pending`` reductions (10 %), the
decode of ``head_select``, the channel adders of ``dump_o`` and
``coef_use_o``, the bank decode of ``coef_hold_o`` and the AND of the dump
push (5 %), and the read-slot multiplexer of the measurement latches
(3 %). ``meta_o[17]`` is the coefficient bank of the record, which leaves a
register, and it is named alone because it also forms ``coef_use_o``.
Note that it moves if ``cg_dump_meta_t`` is reordered.

A registered output of the pipeline or the registers is given 30 %,
because the pipeline's clock tree took 358 ps in layout, and one that
passes through logic is given its measured depth with some margin. The
shares were set from the paths below. Each part was synthesized alone with
``make synth-UNIT``, and its netlist was then timed in OpenSTA with every
port delay set to zero. No make target runs that timing.

.. list-table:: Paths that set the shares, synthesized alone, WC, ideal clock
   :header-rows: 1

   * - Part
     - Path
     - Delay (ps)
     - Share of the period
   * - ``cg_engine_pipe``
     - ``update_i`` to ``update_clear_o``
     - 792.7
     - 32.4 %
   * - ``cg_engine_pipe``
     - clock to ``meta_valid_o``, 22 cells through the step logic
     - 1,166.1
     - 47.7 %
   * - ``cg_engine_pipe``
     - clock to ``meta_o``
     - 1,268.5
     - 51.9 %
   * - ``cg_engine_pipe``
     - clock to ``read_select_o``
     - 285.3
     - 11.7 %
   * - ``cg_engine_update``
     - ``clear_i`` to the pending flags
     - 169.7
     - 6.9 %
   * - ``cg_engine_dump_buf``
     - clock to ``head_slot_o``
     - 537.9
     - 22.0 %
   * - ``cg_engine_dump_buf``
     - ``pop_i`` to ``claim_ok_o``
     - 151.1
     - 6.2 %
   * - ``cg_engine_meas``
     - ``read_slot_i`` to ``read_data_o``
     - 342.7
     - 14.0 %
   * - ``cg_engine_regs``
     - ``meas_i`` to the read data register
     - 444.0
     - 18.2 %

The clear of a pending loop update is the longest chain. The slot select
leaves the pipeline by 30 %, the select in the engine top takes 10 %, the
pipeline decides the take, arm and stop of stage 0 by 80 %, and the
update store has 20 % to clear the flag. The dump claim runs from
``dump_ready_i`` at 40 % through the dump buffer's ``claim_ok_o`` by 51 %
and the pipeline's ``meta_valid_o`` by 60 %, which is when ``coef_use_o``
must leave the engine. ``meta_valid_o`` also depends on the step logic,
which takes 47.7 % of the period in synthesis before any clock tree, so
it is the tightest output of the pipeline in layout.

The SDC checks the table in every unit's flow. It stops with an error
when a row adds up to more than one period, when a row gives an engine
port other than the default budget, when a pattern matches no port of the
part being timed, or when a port of an engine part other than its clock
is in no row. The per-part budgets change only the maximum delays, and
every port keeps the minimum delay of the defaults above.

.. list-table:: Engine parts synthesized alone
   :header-rows: 1

   * - Part
     - Cells
     - Area (µm²)
     - Worst setup slack (ps)
     - Worst register path slack (ps)
     - Measured by
   * - ``cg_engine_pipe``
     - 34,333
     - 5,133.3
     - 174.0
     - 1,149.9
     - ``make synth-cg_engine_pipe``
   * - ``cg_engine_regs``
     - 32,014
     - 4,714.7
     - 115.0
     - 1,370.9
     - ``make synth-cg_engine_regs``
   * - ``cg_engine_update``
     - 5,759
     - 996.3
     - 268.4
     - 2,001.7
     - ``make synth-cg_engine_update``
   * - ``cg_engine_dump_buf``
     - 15,169
     - 2,322.5
     - 117.7
     - 1,772.8
     - ``make synth-cg_engine_dump_buf``
   * - ``cg_engine_meas``
     - 14,405
     - 2,184.5
     - 219.3
     - 2,296.1
     - ``make synth-cg_engine_meas``
   * - ``cg_engine_acc_pilot``
     - 24,827
     - 3,803.4
     - 341.9
     - 1,591.8
     - ``make synth-cg_engine_acc_pilot``
   * - ``cg_engine_acc_boc6``
     - 19,701
     - 3,033.2
     - 315.4
     - 1,581.2
     - ``make synth-cg_engine_acc_boc6``

Every part meets setup in synthesis with these budgets. The worst path
of the pipeline is ``claim_ok_i`` to ``meta_valid_o`` and the next is
``update_i`` to ``update_clear_o`` (+184.9 ps, 18 cells). From its
registers, ``meta_valid_o`` arrives at 1,166.1 ps in the table of paths
above, about 300 ps inside its 60 % before any clock tree.
The worst paths of the other parts are ``reg_req_i`` to ``meas_slot_o``
in the registers, ``clear_slot_i`` into the overrun flag in the update
store, ``pop_i`` to ``claim_ok_o`` in the dump buffer, ``read_slot_i`` to
``read_data_o`` in the measurement latches and ``read_select_i`` to
``dump_o`` in the accumulator parts. Synthesis times data pins before
placement with an ideal clock, so the layout adds each part's clock
insertion delay to its registered outputs.

Layout
------

Every unit of ``PNR_UNITS`` is laid out whole, the engine as its parts,
and the TLP, the acquisition engine and the two top modules as the
partitions and units described under "Running the flow". A unit passes when ``make pnr-UNIT`` finds every net routed, no
router DRC violation and no failing setup or hold endpoint at either
corner. The runs used two flow cores each on a machine shared with other
jobs, except the boc6 accumulator runs before the fourth and the last runs
of the pipeline and the front end, which had three. They were started
one unit at a time with ``make pnr-UNIT``, not by ``make pnr``, which has
not been run as a whole since it started to run its units side by side.
The partitions and the units inside the TLP and the acquisition engine
were run with one or two flow cores, up to eight side by side, and three
of their detailed routes were ended by the machine's memory limit, so no
more than about 20 GB of layouts should run at once.

.. list-table:: Layout state
   :header-rows: 1

   * - Unit or part
     - State
     - Runs
   * - ``cg_timebase``
     - passed
     - 1
   * - ``cg_host_if``
     - passed on a floorplan sized by its ports
     - 2
   * - ``cg_engine_acc_pilot``
     - passed
     - 1
   * - ``cg_engine_update``
     - passed with the connection table
     - 2
   * - ``cg_engine_acc_boc6``
     - passed with the connection table at 30 % utilization, in its fourth
       run. The second passed with the earlier port budgets of 15 % and
       85 %
     - 4
   * - ``cg_code_mem``
     - passed on the fitted die with the larger repair allowance. The first
       run failed hold at BC, the second stopped in clock-tree synthesis,
       and a fourth, at 45 % and an aspect ratio of 1.2 beside the third,
       was stopped in detailed routing once the third had passed
     - 4
   * - ``cg_dump_arb``
     - passed with pins on two layers each way at 15 %. The first run
       stopped at pin placement, the second in clock-tree synthesis, and a
       fourth, at 10 % beside the third, was stopped after detailed routing
       once the third had passed
     - 4
   * - ``cg_dump_fifo``
     - passed with pins on two layers each way at 35 %, hold repaired with
       2,850 buffers
     - 1
   * - ``cg_chan_ctrl``
     - passed at the default 45 % utilization, hold repaired with 2,743
       buffers. The first run was ended by the machine's memory limit in
       detailed routing at 8.8 GB while four other layouts ran, and the
       second took it on from global routing. Detailed routing left 9,459
       and 1,043 violations after its first and third passes, reached 0
       and peaked at 12.9 GB
     - 2
   * - ``cg_rec_writer``
     - passed at the default 45 % utilization, hold repaired with 6,557
       buffers. The first run was ended by the machine's memory limit in
       detailed routing at 9.1 GB while four other layouts ran, and the
       second took it on from global routing. Detailed routing left 8,987
       and 2,243 violations after its first two passes, kept a single
       violation through its stubborn-tile passes, reached 0 after 2 hours
       21 minutes and peaked at 9.6 GB
     - 2
   * - ``cg_frontend``
     - passed at 30 % utilization on the present design. Of the earlier
       runs, two passed on earlier designs and three were stopped (in
       detailed placement when the machine was needed, by the machine's
       memory limit in detailed routing, and in global placement when the
       blanker rule changed)
     - 6
   * - ``cg_replica``
     - passed at the default 45 % utilization in its second run. The first
       was stopped by the machine's memory limit in detailed routing, at
       10.4 GB while three other layouts ran
     - 2
   * - ``cg_engine_pipe``
     - passed with the connection table, after a first run that failed
       setup at its output ports in clock-tree synthesis and a second run
       with the per-part budgets that preceded the table, whose result is
       not recorded here
     - 3
   * - ``cg_engine_dump_buf``
     - passed with the connection table. A first run, from the source
       before its record register was renamed, also passed
     - 2
   * - ``cg_engine_regs``
     - passed with the connection table at 20 % utilization, after a first
       run at 30 % stopped at pin placement because its 6,490 ports need a
       die perimeter of 623 um
     - 2
   * - ``cg_engine_meas``
     - passed with the connection table in its third run. The second was
       laid out with ``read_data_o`` due by 70 % of the period, where it
       missed setup by 2.6 ps at WC, and passed when re-timed after the
       share moved to 73 % (``make retime-cg_engine_meas``). A first run at
       45 % was stopped in global placement
     - 3
   * - ``cg_top_own``
     - passed
     - 1
   * - ``cg_tlp_alu``, ``cg_tlp_cordic``, ``cg_tlp_div``, ``cg_tlp_mul``
     - passed
     - 1 each
   * - ``cg_acq_cand``, ``cg_acq_detect``, ``cg_acq_decim_mac``
     - passed
     - 1 each
   * - ``cg_tlp_regfile_bank``
     - failed setup. After clock-tree synthesis and the resizer's repair,
       450 read-port outputs (``alu_data_o``, ``factor_data_o``) missed
       setup at WC by up to 222.9 ps (TNS −14,837.6 ps), and the run was
       stopped there to free the machine. The read paths run from the
       address ports through the register multiplexers to the data ports,
       and the unit-port budgets leave them 20 % of the period
     - 1
   * - ``cg_corr_engine_own``
     - failed setup twice on the fanout of the read select through the
       three selects, every net routed and no router violation. Its die is
       set by its 6,363 ports. At 4 % utilization (119 um) the worst setup
       slack at WC was −44.6 ps with 185 failing outputs, and at 6 % it is
       −13.7 ps with 11 (``read_select_o`` of the pipeline to its
       ``update_i``). The second run's detailed route was ended once by the
       memory limit and taken on from global routing
     - 2
   * - ``cg_tlp_own``
     - not finished. The first run stopped at floorplan, because the
       166.6 um coefficient macros did not fit a die at 40 %, and the
       second in global routing, with 245 overflowing edges, 208 of them on
       M6 along the pin edges. The third, with the pins on M4 and M5, was
       ended twice by the machine's memory limit in detailed routing at
       9.2 and 10.0 GB while other layouts ran, and was taken on from
       global routing once more
     - 3
   * - ``cg_acq_own``
     - failed twice. At 40 % utilization a clock buffer could not be
       legalized after clock-tree synthesis. At 30 %, on a die of
       183,488 um2 set by its 16 macros, global routing ended with 32,792
       overflowing edges on M2 to M7 at 3.7 % average usage
     - 2
   * - ``cg_acq_corr``
     - ended by the machine's memory limit in detailed routing at 10.6 GB
       while three other layouts ran, and not run again
     - 1
   * - ``cg_acq_sum_own``
     - stopped in the repair of global routing after 80 minutes at 6 GB to
       free memory for the TLP partition
     - 1
   * - ``cg_acq_decim_front``
     - stopped in detailed routing, with 3,735 violations after its first
       pass and 7.1 GB, to free memory for ``make synth``
     - 1
   * - ``cg_acq_search_own``, ``cg_acq_decim_back``, ``cg_acq_fft_0_3``,
       ``cg_acq_fft_4_6``, ``cg_acq_fft_7_9``, ``cg_acq_fft_10_12``
     - not run
     - 0

The runs column counts the runs started, including those in progress.
The table below gives the figures of every run that reached the final
report. The cells and area are the standard cells of the flow's final
metrics, tap cells included and fillers left out.

.. list-table:: Layout figures, from ``make pnr-table``
   :header-rows: 1

   * - Unit or part
     - Cells
     - Area (µm²)
     - Utilization
     - WC setup (ps)
     - BC setup (ps)
     - WC hold (ps)
     - BC hold (ps)
     - Router DRC
     - Run time
     - Measured by
   * - ``cg_timebase``
     - 8,457
     - 1,120.9
     - 50.6 %
     - +60.1
     - +279.8
     - +20.3
     - +26.4
     - 0
     - 1:34:13
     - ``make pnr-cg_timebase``
   * - ``cg_host_if``
     - 3,600
     - 348.0
     - 15.7 %
     - +879.2
     - +1,201.7
     - +14.9
     - +33.7
     - 0
     - 0:54:34
     - ``make pnr-cg_host_if``
   * - ``cg_engine_acc_pilot``
     - 25,766
     - 3,945.2
     - 31.2 %
     - +100.2
     - +279.1
     - +55.1
     - +45.2
     - 0
     - 2:29:41
     - ``make pnr-cg_engine_acc_pilot``
   * - ``cg_engine_update``
     - 8,063
     - 1,184.2
     - 54.0 %
     - +383.5
     - +455.4
     - +40.5
     - +39.0
     - 0
     - 0:23:53
     - ``make pnr-cg_engine_update``
   * - ``cg_engine_pipe``
     - 49,275
     - 6,123.2
     - 35.9 %
     - +3.0
     - +119.6
     - +33.1
     - +20.2
     - 0
     - 1:03:24
     - ``make pnr-cg_engine_pipe``
   * - ``cg_engine_dump_buf``
     - 17,303
     - 2,524.8
     - 32.7 %
     - +45.0
     - +167.1
     - +45.4
     - +37.2
     - 0
     - 0:42:34
     - ``make pnr-cg_engine_dump_buf``
   * - ``cg_engine_regs``
     - 47,411
     - 5,778.7
     - 24.6 %
     - +15.8
     - +112.5
     - +83.0
     - +37.2
     - 0
     - 1:38:57
     - ``make pnr-cg_engine_regs``
   * - ``cg_engine_meas``, third run
     - 15,185
     - 2,295.3
     - 31.7 %
     - +9.1
     - +253.2
     - +38.9
     - +51.4
     - 0
     - 1:07:48
     - ``make pnr-cg_engine_meas``
   * - ``cg_engine_meas``, second run, re-timed with ``read_data_o`` at 73 %
     - 15,472
     - 2,333.6
     - 32.2 %
     - +70.7
     - +303.1
     - +37.7
     - +51.4
     - 0
     - 0:49:47
     - ``make pnr-cg_engine_meas``, ``make retime-cg_engine_meas``
   * - ``cg_frontend``
     - 37,620
     - 4,656.4
     - 31.7 %
     - +353.2
     - +1,070.9
     - +38.5
     - +25.8
     - 0
     - 0:51:52
     - ``make pnr-cg_frontend``
   * - ``cg_code_mem``
     - 4,900
     - 366.8
     - 55.7 %
     - +804.6
     - +1,124.6
     - +71.3
     - +21.6
     - 0
     - 0:44:35
     - ``make pnr-cg_code_mem``
   * - ``cg_dump_arb``
     - 8,383
     - 993.9
     - 22.3 %
     - +163.0
     - +335.7
     - +31.6
     - +47.1
     - 0
     - 0:54:58
     - ``make pnr-cg_dump_arb``
   * - ``cg_chan_ctrl``
     - 44,477
     - 5,379.4
     - 47.2 %
     - +30.7
     - +282.1
     - +57.3
     - +11.3
     - 0
     - 2:38:50
     - ``make pnr-cg_chan_ctrl``
   * - ``cg_replica``
     - 36,456
     - 4,348.6
     - 47.0 %
     - +453.2
     - +1,242.7
     - +54.4
     - +22.7
     - 0
     - 1:45:04
     - ``make pnr-cg_replica``
   * - ``cg_rec_writer``
     - 27,224
     - 3,059.1
     - 50.1 %
     - +112.8
     - +314.3
     - +35.2
     - +19.9
     - 0
     - 2:58:09
     - ``make pnr-cg_rec_writer``
   * - ``cg_dump_fifo``
     - 24,143
     - 2,906.3
     - 43.0 %
     - +300.7
     - +884.5
     - +36.1
     - +47.4
     - 0
     - 1:20:19
     - ``make pnr-cg_dump_fifo``
   * - ``cg_code_mem``, first run, without a hold margin
     - 6,847
     - 435.9
     - 30.5 %
     - +815.7
     - +1,131.2
     - +2.5
     - −18.6
     - 0
     - 1:09:55
     - ``make pnr-cg_code_mem``
   * - ``cg_top_own``
     - 689
     - 54.2
     - 66.7 %
     - +137.2
     - +335.0
     - +65.7
     - +30.1
     - 0
     - 0:07:22
     - ``make pnr-cg_top_own``
   * - ``cg_tlp_alu``
     - 3,515
     - 450.6
     - 49.9 %
     - +140.3
     - +846.7
     - +9.1
     - +25.9
     - 0
     - 0:29:00
     - ``make pnr-cg_tlp_alu``
   * - ``cg_tlp_cordic``
     - 19,905
     - 2,659.8
     - 46.4 %
     - +271.6
     - +903.7
     - +42.2
     - +26.5
     - 0
     - 1:29:41
     - ``make pnr-cg_tlp_cordic``
   * - ``cg_tlp_div``
     - 12,911
     - 1,778.3
     - 47.6 %
     - +1,109.9
     - +1,286.4
     - +34.7
     - +23.1
     - 0
     - 0:59:30
     - ``make pnr-cg_tlp_div``
   * - ``cg_tlp_mul``
     - 2,727
     - 320.5
     - 46.5 %
     - +365.2
     - +951.1
     - +34.9
     - +27.4
     - 0
     - 0:17:51
     - ``make pnr-cg_tlp_mul``
   * - ``cg_acq_cand``
     - 9,946
     - 1,140.8
     - 46.1 %
     - +553.0
     - +1,068.1
     - +24.7
     - +44.3
     - 0
     - 1:30:33
     - ``make pnr-cg_acq_cand``
   * - ``cg_acq_detect``
     - 10,818
     - 1,262.9
     - 47.7 %
     - +95.5
     - +839.8
     - +17.9
     - +44.1
     - 0
     - 0:39:39
     - ``make pnr-cg_acq_detect``
   * - ``cg_acq_decim_mac``
     - 11,661
     - 1,369.3
     - 46.3 %
     - +748.8
     - +1,164.7
     - +25.7
     - +30.0
     - 0
     - 0:55:02
     - ``make pnr-cg_acq_decim_mac``
   * - ``cg_corr_engine_own``, second run, failed
     - 12,108
     - 1,103.2
     - 11.7 %
     - −13.7
     - +204.7
     - +72.3
     - +50.8
     - 0
     - 1:12:36
     - ``make pnr-cg_corr_engine_own``

The run times add up the flow steps from synthesis to the final report.
The boc6 accumulator part has its own table below.

Engine parts
~~~~~~~~~~~~

The pilot accumulator part was laid out with ``make
pnr-cg_engine_acc_pilot CORE_UTILIZATION=30 PLACE_DENSITY=0.50``, the
settings that ``syn/config.mk`` now gives it, with the present RTL and
the budgets before the accumulator inputs moved from 20 % to 30 %. Its
final database, re-timed with the present budgets in a separate OpenSTA
run rather than by a make target, gives the same worst slacks at both
corners. Detailed routing left 5,207, 414, 177, 2 and 0 violations
after passes 1 to 5, and it took 92 minutes and peaked at 9.7 GB. The
worst setup path at both corners is ``saturated_o`` against its 80 %
output budget, two cells from its flop. At WC the worst hold paths run
from the accumulator stage inputs (``select_i``, ``add_i``) into the
accumulators, and at BC they are the feedback paths of the saturation
flags.

The update store was laid out at the default 45 % utilization and density
0.60 with the connection table, which leaves ``clear_i`` and
``clear_slot_i`` 20 % of the period. Detailed routing needed four passes
(1,511 violations after the first) and 17 minutes, with a peak of 3.0 GB.
Its worst setup path at WC runs from ``clear_slot_i`` through five cells
into the overrun flag. ``make retime-cg_engine_update`` on the same
database gives the same four slacks. ``syn/config.mk`` keeps the default
settings for this part.

The first run of the pipeline part used the port budgets from before its
outputs to the registers and the dump buffer got their own. After
clock-tree synthesis (7,376 sinks, 358 ps from the clock port to a flop)
the resizer left 2,604 endpoints failing setup at WC by up to 193.5 ps,
every one of them an output port. Hold was repaired with 6,549 buffers.
The worst groups are the dump record fields (``meta_o``, 47 ports, up to
198.6 ps, 22 cells of overlay index logic behind the 40 % default), the
slot controls (``ctrl_o``, 980 ports, 120.6 ps) and the active settings
(``active_set_o``, 1,420 ports, 73.8 ps) against the 80 % budget, and the
accumulator stage (``acc_add_o``, ``acc_select_o`` and the other controls,
up to 61.8 ps) and ``read_select_o`` (56.4 ps), also against 80 %. These
figures come from the resizer and a timing check of the clock-tree
database with placement parasitics. The run was stopped in global
routing to free the machine for a second run, because the failures came
from the port budgets rather than from placement. A second run, with
per-part budgets that the connection table has since replaced, left the
worst setup endpoint at +27.5 ps at WC after clock-tree synthesis
(``flag_set_o`` against a 25 % budget), with hold repaired by 6,491
buffers. The third run, with the connection table and three flow cores,
passed. Detailed routing started from 9,714 violations after the first
pass, reached 0 in 38 minutes and peaked at 15.3 GB. Its worst setup path
at WC is the dump claim from ``claim_ok_i`` to ``meta_valid_o`` (+3.0 ps),
and the update clear from ``update_i`` to ``update_clear_o`` keeps
+67.2 ps.

The registers part was laid out at 20 % utilization with the connection
table and two flow cores. Detailed routing left 12,949, 1,735, 1,103, 19
and 0 violations after passes 1 to 5, took 74 minutes and peaked at
18.7 GB, so it must not share the machine with another detailed route of
that size. Its worst setup path at WC runs from the register request
(``reg_req_i``) through 31 cells into the command register (``cmd_o``).

The pipeline, dump buffer and measurement parts take the settings of the
accumulator parts, the registers part is placed at 20 % utilization to fit
its 6,490 ports, and every part takes its port delays
from the connection table. The pilot accumulator part keeps
the budgets it was laid out with, so its layout still applies.

A finished layout can be timed against the present constraints with
``make retime-UNIT``, which reads ``6_final.odb`` with
``syn/constraints.sdc`` in place of the ``6_final.sdc`` saved with the
layout, and checks all four corners and the routing as ``make pnr-UNIT``
does. Its report is ``cg_timing_retime.rpt``.

The smaller accumulator part, ``cg_engine_acc_boc6``, was laid out four
times. The first run used the default settings, and the others placed
the part at 30 % utilization. Run 4, with ``make pnr-cg_engine_acc_boc6``
and the budgets of the connection table, passed, with its worst setup path
from the saturation flag register to ``saturated_o`` at WC.

.. list-table:: Layout runs of ``cg_engine_acc_boc6``
   :header-rows: 1

   * - Run
     - Command
     - Register budgets
     - After global routing
     - Detailed routing
   * - 1
     - ``make pnr-cg_engine_acc_boc6`` at 45 % utilization and density
       0.60
     - 15 % and 85 %
     - three ``saturated_o`` outputs missed setup by 1.6 ps, hold repaired
       with 22 buffers
     - 4,550 violations after the first pass, then stopped
   * - 2
     - ``make pnr-cg_engine_acc_boc6 CORE_UTILIZATION=30
       PLACE_DENSITY=0.50``
     - 15 % and 85 %
     - worst setup slack −15.2 ps (TNS −108.7 ps), hold +36.3 ps, no
       overflow
     - 4,005, 384, 151 and 0 violations after passes 1 to 4
   * - 3
     - ``make pnr-cg_engine_acc_boc6 PLACE_DENSITY=0.40
       CELL_PAD_IN_SITES_GLOBAL_PLACEMENT=1
       CELL_PAD_IN_SITES_DETAIL_PLACEMENT=1 ROUTING_LAYER_ADJUSTMENT=0.70
       PLACE_PINS_ARGS="-min_distance 1 -corner_avoidance 2"
       DETAILED_ROUTE_END_ITERATION=1`` at 30 % utilization, which stops
       detailed routing after two passes
     - 20 % and 80 %
     - worst setup slack +75.3 ps, hold +40.6 ps, no overflow
     - 3,942 and 352 violations after passes 1 and 2, where the limit
       stopped it

Run 2 passed ``make pnr-cg_engine_acc_boc6``: every net is routed, the
router left no violation, and no setup or hold path fails at either
corner. Run 3 tried to ease the M2 pin access (end-of-line keep-outs,
spacing and shorts) that the first passes of the earlier runs stumbled on,
with a lower density, one site of padding beside every cell and the pins
spread along the edges. Its first pass left 3,942 violations against 4,005
for run 2, so the extra spreading made little difference. With the 80 %
output budget its worst setup slack after global routing was +75.3 ps,
against −15.2 ps in run 2. Run 3 was limited to two passes of detailed
routing to fit the time available and ended with 352 violations, which
``make pnr`` rejects. Its timing was measured with those violations in
place.

.. list-table:: Layout figures of ``cg_engine_acc_boc6``, from ``make pnr-table``
   :header-rows: 1

   * - Run
     - Cells
     - Area (µm²)
     - Utilization
     - WC setup (ps)
     - BC setup (ps)
     - WC hold (ps)
     - BC hold (ps)
     - Router DRC
     - Run time
   * - 2
     - 20,612
     - 3,144.1
     - 31.2 %
     - +14.7
     - +176.5
     - +56.7
     - +49.2
     - 0
     - 1:40:52
   * - 3
     - 20,887
     - 3,186.3
     - 31.7 %
     - +106.7
     - +279.8
     - +52.9
     - +49.3
     - 352
     - 0:57:51
   * - 4
     - 20,595
     - 3,147.2
     - 31.3 %
     - +134.2
     - +298.2
     - +47.4
     - +49.2
     - 0
     - 1:09:19

``cg_timing_final.rpt`` counts the fillers as well (62,078 cells over the 10,066.5 µm² core in run 2). In both
runs the worst setup path is ``saturated_o`` against its output budget.
At WC the worst hold paths run from the accumulator stage inputs
(``select_i``, ``run_i``, ``add_i``) into the accumulators, and at BC they
are the feedback paths of the accumulators. Detailed routing took 84 minutes
of run 2 and peaked at 8.4 GB.

``syn/config.mk`` gives the part the utilization and density of run 2.
``syn/constraints.sdc`` has the budgets of run 3, except that the
accumulator stage inputs now arrive at 30 % rather than 20 %. The part
has not been laid out with these constraints, so it has no passing layout
with the present ones. The pilot part passed with the same settings and
the budgets of run 3.

Small units
~~~~~~~~~~~

The host interface has far more ports than its cells can border at 45 %
utilization, so its first run stopped at pin placement (1,382 pins against
1,124 positions). ``syn/config.mk`` sizes its floorplan by the ports, at
12 %. The timebase's worst setup path is ``sample_i`` to
``meas_release_ack_o`` through seven cells against the two port budgets.

Hold and the size of the die
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The minimum input delay of 5 % (122.2 ps) is counted from the ideal clock
edge at the port, while the flops see the propagated clock. A path from an
input port to a flop therefore needs as much delay as the clock tree takes
to reach the flop, less 122.2 ps and the delay of its own cells. In a unit
whose die is set by its macros or its ports rather than by its cells, the
tree is long for the number of cells, and the hold buffers of the input
paths exceed the resizer's default limit of a fifth of the instance count.

The code memory failed this way twice. Its four macros are 20.3 µm wide and
166.6 µm tall, with their pins along one long side. At 30 % utilization the
die was 218 µm square, and after clock-tree synthesis the clock reached the
flops 356 ps after the port at WC (163 ps at the macro clock pins). The
worst hold paths, before repair, ran from ``rst_n`` and ``reg_req_i`` into
the port reset and host registers, at −229.6 ps (WC) and −140.4 ps (BC).
The first run, without a margin, reached +0.2 ps with 936 buffers but left
32 macro input pins 18.6 ps short at BC after routing. The second, with a
40 ps margin, reached the buffer limit at 1,135 buffers with hold still
38.6 ps short.

The dump arbiter stopped the same way. On M4 and M5 alone its 4,052 pins
needed a die of 110 µm at 6 % utilization, where 820 endpoints, nearly all
the record register's data inputs, failed hold by up to 192.5 ps, and the
repair stopped at its limit of 1,828 buffers.

Both now have smaller dies and a larger repair allowance:

* ``cg_code_mem`` is placed at 55 % utilization with an aspect ratio of
  1.4, a die of 137.7 × 191.2 µm.
* ``cg_dump_arb`` and ``cg_dump_fifo`` place their pins on M6 and M7 as
  well as on M4 and M5, which more than doubles the pins an edge can
  hold. The arbiter's die is 70.9 µm at 15 %, where hold needed 106
  buffers, against 2,085 at 10 % (85.9 µm) in a run beside it.
* The units of ``CG_HOLD_UNITS`` (code memory, dump arbiter, dump queue,
  channel controller and record writer) skip the flow's repair after
  clock-tree synthesis and run it from ``syn/cts_repair.tcl`` with
  ``-max_buffer_percent`` set by ``CG_HOLD_BUFFER_PERCENT`` (60), then
  legalize the placement. The repair targets, the margins and every check
  are the flow's.

The code memory's 40 ps hold margin is gone. It was a repair target
rather than a check, and it spent the buffers on paths that already met
hold. The code memory then needed 876 buffers, and after routing its
worst hold slack was +21.6 ps at BC, on the host write data into the macro
of slot group 0.
