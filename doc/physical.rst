Physical design
===============

Lippe-IFP is built in the ASAP7 PDK with RVT standard cells and one clock
(``clk``) at 333 MHz, a period of 3.0 ns. Every RAM of more than 4,096 bits
is tiled from the PDK's fakeram7 (one port) and fakeregfile (one read and one
write port) macros by ``lip_ram_sp`` and ``lip_ram_1r1w`` when ``LIP_ASAP7`` is
defined. Smaller arrays stay flip-flops. The whole block is far too large for
one layout run on our machines, so we use two flows:

* ``make synth`` synthesizes and times the whole block at full size.
* ``make pnr`` takes one unit at a time through the OpenROAD flow to a routed
  layout, from one ``config.mk`` and one ``constraint.sdc``.

Both flows leave their outputs under ``build/`` and nothing they write is
kept in the repository.

Whole-block synthesis
---------------------

``make synth`` synthesizes and times both builds at full size
(``LOG2_N = 14``), and ``make synth-rd`` or ``make synth-cs`` takes one of
them. Elaborating the block into one flat module and mapping a million cells
in one Yosys process did not finish in 80 minutes, so the flow keeps the
hierarchy instead:

1. Yosys reads ``rtl/rd.f`` or ``rtl/cs.f`` with ``read_slang
   --keep-hierarchy`` and gives every unit under ``lip_top`` a plain module
   name, ``unit_<instance>`` (``unit_fft0``, ``unit_rcmc`` and so on). Checker
   and bind files are left out, and the macros are black boxes taken from
   their Liberty views.
2. The top level's own logic is mapped with every unit as a black box.
3. Each unit is synthesized alone, ``SYNTH_JOBS`` of them at a time (four by
   default), datapath units first. Each is flattened, mapped to the
   slow-corner libraries (SS, 0.63 V, 100 °C), then buffered and sized by ABC
   at a 3.0 ns target.
4. OpenSTA times each unit alone with its ports budgeted by
   ``syn/pnr/constraint.sdc``, then links the unit netlists under the top
   level and times the whole block, which includes every path between units.
   For each unit it reports the worst path that enters through the unit's
   input pins, so the paths between units are listed unit by unit.

Clocks are ideal and there is no wire load. The ports are timed against
the clock pin of a flip-flop, as in the layout runs (see "Constraints"). Paths from ``rst_n`` are excluded in
this check only, because the reset has no buffer tree until placement.
Each run writes ``build/synth/<build>-log2n<N>/summary.txt`` with the cells,
macros and worst setup slack of every unit and of the linked block, and the
target fails if any of those lines is missing. ``SYNTH_LOG2_N=10`` gives the
reduced variant. Every step leaves its wall time and peak memory in a
``.time`` file beside its log.

A full run takes over an hour, while a change to one unit needs only that
unit again. ``SYNTH_UNITS`` names the units to synthesize (all of them when
it is empty), and the top level is always mapped again. Every other unit
keeps its netlist only if its key is unchanged. The key is a SHA-256 of the
unit's part of the elaboration (its module and every module below it, with
source locations removed), of ``syn/synth/unit.tcl``, of the library list and
clock target, and of the Yosys version, and it is stored beside the netlist
when the netlist is made. ``syn/synth/unit_key.py`` writes that part of the
elaboration with its modules, wires and cells sorted and the private names
renumbered within each module, because Yosys numbers them across the whole
design and an edit in ``lip_seq`` would otherwise change the key of
``lip_ct``. Anything that reaches a unit changes its key, be it one of its
files, a package constant it uses or a parameter from the top level, while a
change elsewhere does not. If a unit that was not named has no netlist with
the current key, the run stops before linking and names the unit.
``summary.txt`` starts with the units that were synthesized and the ones that
were kept. For example, after a change to the sequencer and the register
block::

    make synth-rd SYNTH_UNITS="seq csr"

``SYNTH_REUSE=1`` skips a named unit whose netlist is already current, and
``SYNTH_TIMING=0`` stops after synthesis. The gate-level targets below use
both.

Synthesis results
~~~~~~~~~~~~~~~~~

Both builds were synthesized and timed whole at full size by one ``make
synth SYNTH_JOBS=2 SYNTH_REUSE=1`` on ``f0d1359``, whose RTL is that of
this tree. It synthesized ``lip_ingest`` again and kept the netlists of the
other units from a run on ``6ece66f``, whose keys were unchanged. Their
cell counts equal those of a run from scratch on ``b7c61ef``. The figures are those of ``summary.txt``, each unit alone and then
the linked block. The units that were cut into modules of their own for layout (the
multiply lane of ``lip_spmul``, the power path of ``lip_out``, the tap
multipliers and adder tree of ``lip_rcmc`` and the CS geometry engine of
``lip_phgen``) are synthesized here whole. The cuts are at existing
registers, so each unit is the same cycle for cycle (see "Unit layout").

.. list-table::
   :header-rows: 1

   * - Unit
     - RD cells
     - RD setup slack (ps)
     - CS cells
     - CS setup slack (ps)
   * - ``lip_fft`` (each of two)
     - 303,152
     - +1,018.8
     - 303,406
     - +1,035.5
   * - ``lip_phgen``
     - 230,577
     - +490.8
     - 394,625
     - +276.1
   * - ``lip_rcmc``
     - 371,475
     - +669.1
     - (none)
     - (none)
   * - ``lip_out``
     - 110,347
     - +478.8
     - 110,343
     - +406.6
   * - ``lip_seq``
     - 31,827
     - +242.2
     - 31,777
     - +259.6
   * - ``lip_ingest``
     - 67,302
     - +999.0
     - 86,666
     - +834.4
   * - ``lip_spmul``
     - 60,244
     - +1,030.8
     - 85,830
     - +1,102.8
   * - ``lip_ct``
     - 42,395
     - +448.6
     - 45,215
     - +785.3
   * - ``lip_dce``
     - 20,356
     - +1,079.1
     - 19,396
     - +1,079.1
   * - ``lip_csr``
     - 13,716
     - +556.7
     - 13,283
     - +466.3
   * - ``lip_axi``
     - 12,035
     - +684.1
     - 12,065
     - +759.5
   * - ``lip_route``
     - 1,381
     - +991.2
     - 1,378
     - +988.6
   * - whole block, linked
     - 1,567,980 (511 macros)
     - +448.6
     - 1,407,411 (431 macros)
     - +276.1
   * - worst path into a unit from another unit or a port
     - (a port into ``lip_csr``)
     - +556.7
     - (a port into ``lip_csr``)
     - +466.3

Every unit of both builds meets 3.0 ns alone and linked, and so does every
path between units. The linked RD block has its worst path inside
``lip_ct``, from the position counter of the write-combining buffer to the
address pins of one of its RAM macros, +448.6 ps as in ``lip_ct`` alone. The
linked CS block has its worst path in the seed program of the CS geometry
engine, +276.1 ps as in ``lip_phgen`` alone. In both builds the worst path
into a unit starts at a port of the block and enters ``lip_csr`` with the
slack of its APB read path alone. The worst path between two
units runs from ``lip_csr`` into ``lip_seq``, +1,041.1 ps in the RD build
and +1,070.5 ps in the CS build.

``lip_seq`` has the least slack of any unit alone, from the staging bank
port (``job.stage``) into the completion record store, with +242.2 ps in
the RD build and +259.6 ps in the CS build. Alone, that port is given the
900 ps input delay of ``constraint.sdc``. In the linked block it is driven
by ``lip_csr``, and every path into ``lip_seq`` has over 1 ns to spare.
``lip_seq`` has 31,827 cells and 2 macros in the RD build. Its parameter
sets sit in a slot RAM, where flip-flops took 72,454 cells.

The other worst paths inside a unit are these. In the RD ``lip_phgen`` the
path runs from the state register of the geometry engine to the remainder
of its square root and division, and in the CS one from the step counter of
the seed program to its program counter. In ``lip_out`` it runs from the
pass parameters (``pass.ctl``) to the output row address in both builds, and
in ``lip_rcmc`` inside the shift stage, from the fraction of the shift to the
carry of the next one. The worst paths of ``lip_csr``, ``lip_axi`` and
``lip_route``, and of the CS ``lip_spmul``, pass straight through the unit
from an input port to an output port (``apb.paddr`` to ``apb.prdata``,
``quiesce`` to an ``aw_ready``, ``ct_rd.valid`` to ``fft0_in.valid`` and
``phasor1.valid`` to ``in.ready``), and such a path gets the 1,150 ps left
between the two port delays.

Each build has one geometry engine (``lip_phgen_geo``) in ``lip_phgen``.
One engine is enough to keep pass C and S2 at full rate from 1,024 range
samples up (see the design document), and the hierarchy of this run shows
that there is exactly one. The elaborated unit (``unit_phgen.il``) contains
one ``lip_phgen_geo`` cell in each build, ``g_rd.u_geo`` in the RD
build and ``g_cs.u_cs.u_geo.u_geo`` in the CS build, where it sits in the one
``lip_phgen_cs_geo`` beside the seed program. In the flattened netlist
(``unit_phgen.v``) every name of the engine carries that one prefix.

``make synth-phgen-cs`` times one split CS geometry engine alone, with
its ports budgeted by ``constraint.sdc``. The engines load the bin and the
job words into registers of their own in the cycle after ``start`` (see
"Streams between units" in the design document), so that the arithmetic
starts at a register and the 900 ps input budget of a port needs no timing
exception. On the RTL of ``5004ae3``, whose RD engine is that of this
tree and whose CS seed program has the older wide adder (see "Gate-level
results"), ``make synth-phgen-cs`` met
3.0 ns with +151.1 ps (121,348 cells), with its worst path inside the seed
program from ``f0`` through the 64-bit seed sum into ``seeds.phase3``. On
the RTL of this tree the CS engine is timed inside the whole ``lip_phgen`` by
``make synth`` (+276.1 ps above), and ``make synth-phgen-cs`` was not run
again. On ``5004ae3`` ``make synth-phgen`` gives
+356.1 ps for ``lip_phgen`` at ``LOG2_N`` 10 (223,490 cells) and +1,005.3
ps for ``lip_spmul``.

Each timing step checks its constraints before it reports. The reference pin
of the port delays must be the clock pin of a flip-flop on ``clk``, not of a
RAM macro, and OpenSTA's ``check_setup`` must find no port without a delay
and no unconstrained endpoint. ``summary.txt`` names the pin of every unit
(``_638779_/CLK`` of a ``DFFHQx4_ASAP7_75t_R`` in the RD ``lip_rcmc``, for
example). In the linked block the top level has no flip-flops of its own, so
the first one by name lies in a unit, in ``lip_rcmc`` for the RD build
(``g_rd.u_rcmc/_638779_/CLK``) and in ``lip_axi`` for the CS build
(``u_axi/_19414_/CLK``), the same pins as in the unit runs. One case needed a
rule of its own.
``m_axi_bready`` and ``m_axi_rready`` of ``lip_axi`` are ``rst_n`` itself,
so the false path from ``rst_n`` leaves them with no timed path and
``check_setup`` lists them as unconstrained endpoints.
``syn/synth/check.tcl`` accepts an endpoint whose only startpoint is
``rst_n``, names it in ``summary.txt`` and fails on anything else that
``check_setup`` reports. In layout ``rst_n`` is timed, and both outputs are
constrained there.

Unit synthesis is one Yosys process per unit. The run on ``b7c61ef``
shared eight cores with three layouts, a gate-level simulation and test
builds (a load of 10 to 13), so its wall times are long for the work done.
Yosys took 977 s for the RD build and 1,414 s for the CS build, two units
at a time, and the whole run took 2,414 s and 2,445 s. In that run the
longest units were the two
FFTs (310 s and 353 s in the RD build, 687 s and 688 s in the CS build,
about 1.2 GB each), ``lip_phgen`` (278 s and 0.96 GB in the RD build, 670 s
and 1.56 GB in the CS build), ``lip_rcmc`` (247 s, 1.23 GB) and ``lip_out``
(227 s and 243 s). Every other unit took under 100 s and 0.4 GB. Timing
the linked block is the largest single step, 1,115 s and 5.51 GB for the
RD build and 837 s and 4.93 GB for the CS build. These figures count when
choosing ``SYNTH_JOBS`` on a shared machine. The run on ``f0d1359``, with
``lip_ingest`` alone to synthesize, took 1,659 s for both builds.

Two register stages exist for timing alone. The geometry engines of the CS
``lip_phgen`` register the shift ahead of the subtract, and in ``lip_out``
the power sum that feeds the whole partial-product array of the scale
multiplier is registered once more before it.

Hold at unit boundaries
~~~~~~~~~~~~~~~~~~~~~~~

Each unit is laid out alone, and its hold check assumes that an input
changes no earlier than the 40 ps minimum input delay of
``constraint.sdc`` plus the modelled ``BUFx2`` driver, 53.4 ps at BC on
the inputs of ``lip_seq`` and ``lip_ct`` that feed their RAM macros. The
sending unit only keeps its outputs stable for 0 ps, so the two sides of a
boundary are not checked against each other by the layouts. ``make synth``
therefore times the linked block once more for hold at the fast corner,
after the setup check and in an OpenSTA process of its own
(``syn/synth/sta_hold.tcl``). It reads the FF libraries that the layouts
use at BC, the macro Liberty files (one corner, flat 50 ps hold) and the
same unit netlists.

The check makes the assumptions of the unit constraints. The clock is
ideal, so every flip-flop and macro is clocked at the same time, and there
is no wire load. The uncertainty is that of ``constraint.sdc``, which has
none for hold, as in the layout sign-off. The netlists come from synthesis
and have no hold buffers. Paths from the block's input ports and to its
output ports are left out, because those ports face the SoC.

Every input of every unit is followed to the cell pins that it drives
inside the unit. OpenSTA's hold slack at those pins is the worst slack of
any path through the input, whichever unit launched it, including paths
through ``lip_route`` and through the top level's own logic. The report
has one line per receiving unit and interface with its worst slack, its
earliest arrival and the units that drive it, then the earliest arrival at
any unit input and a summary with the number of endpoints behind the unit
inputs. The worst path is written to ``lip_top.hold``. The step fails on a
negative slack, a missing library or netlist, a report line it cannot
read, or no endpoint at all.

``make synth-hold-rd`` or ``make synth-hold-cs`` runs only this check, and
first synthesizes again the units whose elaboration has changed (see the
keys above).

The figures below are from the ``make synth SYNTH_JOBS=2 SYNTH_REUSE=1``
run on ``f0d1359`` of "Synthesis results".

.. list-table::
   :header-rows: 1

   * - Result at BC
     - RD
     - CS
   * - worst hold slack at a unit input (ps)
     - +1.1
     - +1.1
   * - endpoints behind the unit inputs
     - 52,119
     - 26,753
   * - unit inputs driven from another unit
     - 7,210
     - 7,457
   * - earliest arrival at a unit input (ps)
     - 43.5
     - 43.5
   * - inputs arriving before 40 ps
     - 0
     - 0
   * - wall time and peak memory of the check
     - 158 s, 4.74 GB
     - 150 s, 4.24 GB

Every boundary meets hold, but three have almost no margin, the same in
both builds. In each a ``DFFHQx4`` of the sending unit drives the write
data of a ``fakeregfile_128x64`` in the receiving unit with no logic
between, and reaches it after 51 to 52 ps against the macro's 50 ps hold.

.. list-table::
   :header-rows: 1

   * - Into
     - From
     - Path
     - Hold slack (ps)
   * - ``lip_seq`` ``job``
     - ``lip_csr``
     - ``job.copy_data`` to the slot RAM
     - +1.1
   * - ``lip_ct`` ``rd``
     - ``lip_axi``
     - ``u_resp.r_data`` to the return buffer
     - +1.4
   * - ``lip_axi`` ``rd_ct``
     - ``lip_ct``
     - ``rd.ar_addr`` to the read address store
     - +2.3

Every other interface has at least 27.8 ps (``wr_dce`` into ``lip_axi``
in the RD build). The earliest arrival at any unit input is 43.5 ps (``evt``
into ``lip_seq``), above the 40 ps of the constraint. On the three
paths above the data arrives 2.0 to 2.7 ps earlier than in the receiving
unit timed alone at BC, where the same pins see 53.4 ps (``lip_seq`` and
``lip_ct``) and 55.0 ps (``lip_axi``). In layout the macro clock pins are
reached later than the flops (see "Hold repair in ``ct``"), and this
ideal-clock check does not cover that skew.

Unit layout
-----------

``make pnr PNR_UNIT=<unit>`` runs the stock OpenROAD flow (platform
``asap7``) from synthesis to the final report for one unit. Each unit has a
thin wrapper in ``syn/pnr/wrap/lip_<unit>_pnr.sv`` that turns its interface
ports into flat ports, one per interface signal, named
``<interface>_<signal>``. The wrapper holds no logic. ``make synth-phgen``,
``make synth-phgen-cs`` and ``make synth-ctrcmc`` read ``lip_phgen``, its CS
geometry engine, ``lip_spmul`` and ``lip_rcmc`` through these same wrappers,
so the timing runs and the layouts see one set of ports.
``make pnr-elab`` elaborates every wrapper with slang against the current
RTL, using the file list and parameters that the flow itself would use.
The flow runs with ``NUM_CORES = 2`` unless ``PNR_CORES`` says otherwise.
The work area is ``build/pnr/<unit>/``, and the flow's console output is in
``flow.log`` there.

Several layouts can run side by side, each from its own clone of the tree
and in its own work area. A layout stays under 1 GB until detailed routing,
where it grows to between 4.6 GB (``lip_route``, 4,143 cells) and 8.0 GB
(``lip_csr``, 18,420 cells on a die sized by its pins), and to 19.6 GB for
``ct`` (54,488 cells, 40 macros), see the Peak memory column of the layout
table. Three layouts of up to 50,000 cells with two router threads each fit
in 24 GB of memory with 24 GB of swap beside test builds. Five at once ran
the machine out of memory, and the kernel killed one router.

Datapath units are laid out at a reduced line length, because their RAMs
grow with ``LOG2_N`` while their logic hardly changes. The control units
run at full size.

.. list-table::
   :header-rows: 1

   * - Unit
     - ``LOG2_N``
     - Core utilization
   * - ``csr``, ``seq``
     - 14
     - 20 % and 45 %
   * - ``axi``
     - (none)
     - 35 %
   * - ``route``
     - (none)
     - 2 %
   * - ``phgen_cs_reduce``
     - (none)
     - 30 %
   * - ``out_wr``
     - (none)
     - 30 %
   * - ``ingest``, ``ct``, ``dce``, ``spmul`` and their parts
     - 10
     - 45 %
   * - ``fft``, ``rcmc``, ``phgen``, ``out`` and their parts
     - 10, where the part has a size
     - 45 %

A layout is limited to about 60,000 cells. ``lip_fft``, ``lip_rcmc``,
``lip_phgen`` and ``lip_out`` are far above that at every size, and
``lip_ingest`` is just above it, so their bulk is laid out one part at a
time, from the same ``config.mk`` and ``constraint.sdc``. A part takes the
file list of its unit, so ``PNR_UNIT=fft_stage`` reads ``rtl/fft/files.f``.
Where a unit repeats one block (two ingest channels, eight interpolation
taps, three multiply lanes), one copy stands for all of them.

.. list-table::
   :header-rows: 1

   * - ``PNR_UNIT``
     - Wrapped module
     - Parameters
   * - ``fft_stage``
     - ``lip_fft_stage`` with its delay line
     - ``LOG2_N`` 10, ``M`` 8 (the largest stage with a twiddle multiply)
   * - ``rcmc_mul``
     - ``lip_rcmc_mul``, four tap multipliers of one interpolation lane
     - ``TAPS`` 4 (the lane has eight)
   * - ``rcmc_sum``
     - ``lip_rcmc_sum``, the adder tree of one interpolation lane (14
       ``lip_fp_add``)
     - (none)
   * - ``phgen_geo``
     - ``lip_phgen_geo``, one geometry engine
     - (none)
   * - ``phgen_cs_seed``
     - ``lip_phgen_cs_seed``, the seed program of one CS geometry engine
       (its 150-bit adds and division)
     - (none)
   * - ``phgen_cs_tiles``
     - ``lip_phgen_cs_tiles``, the tile products of slices 0 to 2 of the
       engine's wide multiply (27 tiles)
     - (none)
   * - ``phgen_cs_tiles_high``
     - ``lip_phgen_cs_tiles``, slices 3 to 9 (28 tiles)
     - (none)
   * - ``phgen_cs_reduce``
     - ``lip_phgen_cs_reduce``, the carry-save reduction of the wide
       multiply
     - (none)
   * - ``out_power_lane``
     - ``lip_out_power_lane``, one of the two lanes of the detected power
       path (squares, collection banks and the azimuth adder chain)
     - (none)
   * - ``out_power_range``
     - ``lip_out_power_range``, the rest of the power path (control,
       accumulator RAM, range adders, scaling and uint16 conversion)
     - ``LOG2_N`` 10
   * - ``ingest_chan``
     - ``lip_ingest_chan``, one RD channel
     - ``LOG2_N`` 10
   * - ``ingest_cs_chan``
     - ``lip_ingest_chan``, one CS channel with its four-pulse gather,
       gather buffer and block writer
     - ``LOG2_N`` 10, ``BUILD`` 1
   * - ``spmul_lane``
     - ``lip_spmul_lane`` as one S2 multiply lane of the CS build, with its
       window multiply
     - ``WINDOW`` 1
   * - ``spmul_rd_lane``
     - ``lip_spmul_lane`` as the second of the two multiply lanes of the RD
       ``lip_spmul`` (window multiply, complex multiply and output FIFO)
     - ``PHASOR_ONLY`` 1
   * - ``fft_reorder``
     - ``lip_fft_reorder``, the output reorder buffer of ``lip_fft``
     - ``LOG2_N`` 10
   * - ``rcmc_shift``
     - ``lip_rcmc_shift``, the shift path of ``lip_rcmc`` (shift state,
       offsets and phase indices of both lanes)
     - ``LOG2_N`` 10
   * - ``phgen_sincos``
     - ``lip_phgen_sincos``, one sine and cosine generator of ``lip_phgen``
     - (none)
   * - ``phgen_shift``
     - ``lip_phgen_shift``, the RCMC shift source of the RD ``lip_phgen``
     - ``LOG2_N`` 10
   * - ``phgen_cs_lane``
     - ``lip_phgen_cs_lane``, one CS phase recurrence with its sine and
       cosine (the Φ2 lane, which restarts at bin N_r/2)
     - (none)
   * - ``out_pack``
     - ``lip_out_pack``, the block packer of ``lip_out``
     - (none)
   * - ``out_wr``
     - ``lip_out_wr``, the block and burst FIFOs and AXI writer of
       ``lip_out``
     - (none)

The whole interpolation lane (``rcmc_lane``, 98,960 cells) is above the
limit, so it is taken as its two halves, the two modules that
``lip_rcmc_fir`` instantiates. A CS geometry engine (130,586 cells) is its
``lip_phgen_geo`` (``phgen_geo``), its seed program and its wide multiply,
whose 55 tile products alone are 69,104 cells and are taken in two groups.
The parts of the engine add up to 142,488 cells, because synthesis cannot
optimize across the cuts. The power path of ``lip_out`` (65,010 cells) is
two lanes of 26,036 cells and the range part of 14,830, and the RD
``lip_spmul`` (73,419 cells) is its spectrum store and control around two
lanes of 37,315 cells (``make pnr-synth PNR_UNIT=spmul_rd_lane``, commit
``7def1a6``). Every cut is at a register that was already there,
so the units are unchanged cycle for cycle. ``ingest_cs_chan`` reuses the
wrapper of ``ingest_chan`` with ``BUILD`` set, and ``phgen_cs_tiles_high``
the wrapper of ``phgen_cs_tiles`` with other slices (``PNR_WRAP_<part>`` in
``config.mk``). The wrappers of the whole ``out_power`` and
``phgen_cs_geo`` stay for the timing runs that read them.

The flow stops synthesis when it infers a memory above
``SYNTH_MEMORY_MAX_BITS`` (4,096 bits). The twiddle tables of
``lip_fft_stage`` are inferred as two 256 by 32-bit memories at
``LOG2_N = 10`` although they are constants that map to logic, so the limit
is 8,192 bits for ``fft`` and ``fft_stage``. The two constant tables of
``lip_phgen_sincos`` are inferred as 1,024 by 41-bit memories in the same
way, so ``phgen_sincos`` and ``phgen_cs_lane`` run with 65,536 bits. No
other part has a raised limit.

``make pnr-synth PNR_UNIT=<unit>`` runs the flow's synthesis step alone and
prints the cell count, which is the quickest way to see whether a unit or
part fits. A later ``make pnr`` in the same work area starts from that
netlist.

Units with a wide boundary are limited by their pins, not by their cells.
``lip_csr`` has about 2,900 ports for about 14,000 cells, and at 35 %
utilization the die edge has no room for them, which is why it runs at 20 %.
``lip_route`` has about 3,400 ports for 1,500 cells and runs at 2 %, and
``phgen_cs_reduce`` has 3,151 ports for 10,600 cells and runs at 30 %.
``out_wr`` holds 24 register-file macros in a die of 134 µm at 45 %, where
the power grid could not repair a supply channel between two of them
(PDN-0179), so it runs at 30 %.

Each corner check uses its own libraries. Setup is repaired at the slow
corner (``CORNER = WC``), and both setup and hold are checked at the slow and
the fast corner (``CORNERS = WC BC``, FF at 0.77 V and 25 °C). The macro
Liberty files have one corner only and are read for both. The flow's hold
repair runs after clock tree synthesis and again after global routing, with
the flow's default cap on repair buffers.

After the flow, the target reloads the final database with its extracted
parasitics (``syn/pnr/report.tcl``) and reports the worst and total negative
slack for setup and hold at each corner and the number of signal nets that
have two or more pins but no wire. ``syn/pnr/check.sh`` then reads that
report together with the flow's metrics and logs and prints every value it
read: cells, macros, area, hold buffers (the sum of what every
``repair_timing`` call inserted), wall time (with the synthesis of an
earlier ``make pnr-synth`` added), peak memory (the largest resident set
of any step), router violations, unrouted nets and the slack figures. A
value that is missing from its report fails the run, as does a missing
report. The run passes only if all of the following hold:

* The detailed router reports no DRC violation.
* No signal net is left unrouted.
* The worst setup and hold slack is at least zero at WC and at BC.
* The total negative slack is zero at WC and at BC.

Constraints
-----------

``syn/pnr/constraint.sdc`` is shared by every unit and by the whole-block
check. Times are in picoseconds.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Applies to
   * - clock period
     - 3000
     - ``clk``
   * - setup uncertainty
     - 50
     - ``clk``
   * - reference pin of every port delay
     - clock pin of the unit's first flip-flop by name, RAM macros left out
     - every port except ``clk``
   * - input delay, maximum
     - 900
     - every input except ``clk``
   * - input delay, minimum
     - 40
     - every input except ``clk``
   * - output delay, maximum
     - 900
     - every output
   * - output delay, minimum
     - 0
     - every output
   * - driving cell
     - ``BUFx2_ASAP7_75t_R``
     - every input except ``clk``
   * - output load
     - 2 fF
     - every output

A unit port faces a neighbouring unit, so each side of the boundary gets 30 %
of the period. The remaining 40 % covers the few paths that run straight
through a unit, such as the APB read path from ``paddr`` to ``prdata`` in
``lip_csr`` and the ready paths of ``lip_route``. ``rst_n`` is an ordinary
input here. It comes from a reset synchronizer in the SoC, and the flow
builds its buffer tree during placement.

In the SoC the register on the far side of a port hangs on the same clock
tree as the unit's own registers. The port delays are therefore taken from
the clock pin of one of the unit's flip-flops (``-reference_pin``), whose
arrival follows the tree at each corner as the neighbour's would. The flop
is the first by name, so that every read of the file picks the same pin.
The flow writes the constraints out and reads them back at each stage, and
``write_sdc`` keeps the reference pin by its literal name, so the pin chosen
when synthesis reads the file is the one used to the end. ``clk`` has no
ideal latency. OpenSTA adds the ideal latency of the reference pin to
output delays but not to input delays, so with a latency every input would
be early by that amount before the tree exists.
The synthesis timing targets (``make synth``, ``make synth-ctl`` and the
others) read the same file. The reduced-size targets were run again with it
at commit ``7def1a6``, and ``make synth`` (both builds) on the tree of
``e1b1079``.

This assumes that the SoC balances its clock tree across units, which is
the usual practice. A unit whose own tree is shallow, such as
``lip_route`` (33 ps at BC against 106 to 127 ps for ``lip_csr``), must
have its root delayed to the common insertion delay at the top level.

Before this, the ports were timed against a virtual clock ``vclk`` with a
source latency of 215 ps, the fast-corner insertion delay of ``lip_axi``.
One latency cannot follow the tree from one corner to the other, because
the insertion delay at WC is about 1.5 times that at BC. At BC a register
early in the tree launched its output some 20 to 50 ps before the virtual
clock's edge, so every output driven straight from a register needed hold
buffers. ``lip_csr`` took 3,204 of them and ``lip_axi`` 4,133, where they
need none and 522 with the reference pin (see "Layout results"). ``make pnr-ports`` times a
finished layout again in OpenSTA with its extracted parasitics, changing
only the port constraints, and its figures are under "Layout results". Each of its modes is a run of its own, because
OpenSTA 3.1 crashes when port delays with a reference pin are removed.

There is no timing exception in the layout runs. The only one anywhere is
the ``rst_n`` false path of the whole-block check described above.

Gate-level simulation
---------------------

``make gls-csr`` simulates the synthesized ``lip_csr`` netlist in Icarus with
the PDK's Verilog cell models, whose flip-flops start at X. The testbench
holds ``rst_n`` low for four cycles with every input at zero, then checks
that every control output (``apb_pready``, ``apb_pslverr``, the command
pulses to ``lip_seq``, the ingest enables, ``quiesce`` and ``irq``) is known
in the first three cycles after reset and after one APB read. The read of
the ID register must return ``LIP_ID``. The netlist comes from the synthesis
step of ``make pnr PNR_UNIT=csr``, and the target runs that step alone if the
netlist is missing. Note that an existing netlist is used as it is, so after
an RTL change it must be removed (``make pnr-clean PNR_UNIT=csr``) first.

Icarus 13 cannot compile the geometry loops of ``prm_row`` and
``prm_row_write`` in ``lip_pkg``. It aborts with an internal assertion on the
write of ``result.geo[2*pair]``, an element of an array member of a packed
structure under a loop index. The netlist is flat gates and the testbench
uses only the package's types and constants (``LIP_ID`` among them), so the
target compiles the testbench against a copy of ``lip_pkg`` with every
function removed (``build/gls-csr/lip_pkg_types.sv``, written by ``awk`` in
the recipe). The flip-flops still start at X and every check is unchanged.
The target prints ``lip_csr gls: <n> passed, <m> failed`` and fails unless at
least one check passed and none failed.

The whole block is checked on the netlist of ``make synth-rd`` at
``LOG2_N = 9``. That is the smallest size at which the ``preload`` test
submits a legal job, because its scene has a 160-sample chirp and N_c may be
at most N_r/2 (at 256 by 256 the SUBMIT is refused with BAD_CHIRP).
Synthesis keeps the unit hierarchy, so ``lip_top`` is a small netlist that
instantiates one netlist per unit. The whole netlist is about 1.56 million
cells, and neither simulator can hold it on our machines. Icarus needs about
11 kB per cell to compile the PDK cell models, and Verilator about 14 kB per
cell once the cells are flattened onto their Liberty functions. We therefore
keep the five largest datapath units (``lip_fft`` twice, ``lip_rcmc``,
``lip_phgen`` and ``lip_out``) at RTL. They are written back by Yosys from the
same elaboration that was mapped, so their parameters and ports are exactly
those of the netlist. Every other unit and the top level run as gates, which
includes every unit that drives a port of the block. The datapath units kept
at RTL here are checked on their own netlists by their unit tests instead.

.. list-table::
   :header-rows: 1

   * - Target
     - Simulator and cell models
     - What is checked
   * - ``make gls-top-reset``
     - Icarus, PDK Verilog models, flip-flops and RAM models start at X
     - Inputs idle at zero and ``rst_n`` low for 16 cycles. From the third
       cycle of reset every ready and valid output must be 0. After reset
       every valid and ready, ``irq``, ``s_apb_pready``,
       ``s_apb_pslverr``, ``m_axi_wlast`` and the AXI IDs and lengths must
       be known in the 8 cycles after reset and in the 4 cycles after
       reads of ``ID`` and ``BUILD``, which must return ``LIP_ID`` and
       ``LOG2_N`` in bits 15:8
   * - ``make gls-top-chain``
     - Verilator, cells flattened onto their Liberty functions, random
       initial state
     - The top-level test ``preload`` at 512 by 512, a random scene
       through passes R, A, W, B, C and D with STEP set. Memory is compared
       with the bit-true model at every pass boundary and the SQNR of the
       image against the float64 model must reach 110 dB, as on RTL
   * - ``make gls-unit-<unit>`` for ``fft``, ``rcmc``, ``phgen``,
       ``phgen-cs`` and ``out``
     - Verilator, cells flattened onto their Liberty functions, random
       initial state
     - The unit's own test from ``dv/unit/<unit>`` against its C reference,
       unchanged, on the netlist of that unit

``GLS_RTL_UNITS`` sets which units stay at RTL and ``GLS_LOG2_N`` the size.
The whole-block targets run ``make synth-rd`` for the gate units only, with
``SYNTH_REUSE=1``, so a unit is synthesized again only when its key has
changed, and every gate unit's key is checked against the elaboration before
``syn/pnr/gls/split.tcl`` writes the simulation netlists. Verilator holds
about 3.9 GB until it exits, so it runs as a step of its own and the C++ is
compiled afterwards at ``-O0`` with ``GLS_JOBS`` (3) compile jobs.

The netlist has no checkers, while a few top-level tests read checker
counters by hierarchical name (``dut.u_seq.u_seq_chk`` and the like).
``syn/pnr/gls/lip_top_gls_probes.sv`` binds stand-ins for those names into
``lip_top`` so that the testbench elaborates. They hold all ones and never
count, so no test that reads them is run on gates.

A unit test on gates uses the netlist that ``make synth-rd`` makes for that
unit at the size its testbench runs: ``LOG2_N = 12`` for ``lip_fft`` (the
testbench is built with ``-GLOG2_N=12``) and ``lip_out``, and 14 for
``lip_rcmc`` and ``lip_phgen``, whose testbenches take the full size and which
hardly shrink with ``LOG2_N`` anyway. The unit's RTL is left out of the build
and ``syn/pnr/gls/lip_<unit>_gls.sv``, a module of the same name and ports,
connects the testbench's interfaces to the netlist ports one signal at a time.
It stops the elaboration if the testbench asks for another ``LOG2_N`` than the
netlist has. Checkers and binds are left out. Each target elaborates the
block again in the synthesis folder of its size, so two runs that use one
folder (``gls-unit-fft`` and ``gls-unit-out``, or any of them and a
``make synth-rd`` of the same size) must not run at the same time.

``make gls-unit-phgen-cs`` runs the ``lip_phgen`` testbench with ``BUILD``
set to CS on the netlist of ``make synth-cs`` at ``LOG2_N = 14``. It shares
the wrapper of the RD target, which also stops the elaboration if the
testbench's ``BUILD`` is not that of the netlist. A smaller ``LOG2_N`` would
not make this netlist smaller, because the CS part of ``lip_phgen`` takes no
size parameter. In ``lip_phgen`` the size sets only the group counter of
pass C, which the CS build does not have, so the test runs at the full size
as on RTL.

Under the simulation flags (``-Wno-fatal``) Verilator reports a ``$fatal``
during elaboration as a warning and goes on, so the unit targets add
``-Werror-USERFATAL`` to make the size and build checks stop the build. With
a stand-in for the CS netlist that has its ports and no logic, the
``gls-unit-phgen-cs`` recipe stops with ``lip_phgen netlist is synthesized at
LOG2_N 12, not 14`` when the netlist size is set to 12, and with ``lip_phgen
netlist is of build 1, not 0`` when the testbench is built for RD.

Gate-level results
~~~~~~~~~~~~~~~~~~

``make gls-top-reset`` and ``make gls-top-chain`` ran on the RTL of this
tree. ``make gls-unit-fft`` ran on the tree of ``e1b1079``, whose
``lip_fft`` is that of this tree. The other rows are the last runs of
their targets, on the tree in the Commit column, and the unit each of them
tests has not changed since. Times are wall times on a machine shared with
layouts and other builds. Memory figures are peak resident sizes as the
targets print them.

The ``preload`` test at 512 by 512 must pass on RTL first. On the tree of
``e1b1079`` the testbench of ``make test-top-preload``, run with the plusargs of
``make gls-top-chain`` (seed 14, ``+size=9``), passes 22 checks with none
failed in 601,425 cycles (26.9 s), with an SQNR of 131.71 dB against the
float64 model. At 256 by 256 (``+size=8``) the SUBMIT is refused with
BAD_CHIRP and the test fails, which is why the gate-level runs use
``LOG2_N = 9``.

.. list-table::
   :header-rows: 1

   * - Target
     - Commit
     - Netlist
     - Result
     - Build
     - Simulation
   * - ``make gls-top-reset``
     - ``69f56ea``
     - eight units and the top level at gates, five units at RTL, 547,976
       cells flattened
     - ``lip_top gls: 294 passed, 0 failed``
     - synthesis of the gate units again where their keys changed, split
       92 s and 4.40 GB, Icarus 153 s and 3.06 GB, the whole target 316 s
     - 31 cycles in 18 s, 1.05 GB
   * - ``make gls-top-chain GLS_JOBS=2``
     - ``3634d08``
     - the netlist of the row above
     - ``preload: 22 passed, 0 failed``, SQNR 131.71 dB, every pass held
       at its boundary and compared with the model
     - Verilator 211 s and 3.57 GB, then the C++ 130 s with two jobs of at
       most 0.94 GB, the whole target 1,369 s
     - 601,425 cycles in 1,007 s (597 cycles per second), 41 MB
   * - ``make gls-unit-fft``
     - ``e1b1079``
     - ``lip_fft`` at ``LOG2_N = 12``, 260,464 cells (619,883 flattened)
     - ``lip_fft: 84 passed, 0 failed``, sizes 256 to 4,096 in both
       directions, one sample per cycle on back-to-back lines
     - synthesis 560 s with one job and 0.85 GB, flattening 214 s and
       2.95 GB, Verilator 439 s and 3.08 GB, then the C++ 323 s with two
       jobs of at most 0.88 GB each, the whole target 1,772 s
     - 190,882 cycles in 154 s, 28 MB
   * - ``make gls-unit-phgen-cs``
     - ``e14b29b``
     - ``lip_phgen`` (CS) at ``LOG2_N = 14``, 394,625 cells synthesized
       again by the target
     - ``phgen: 1155441 passed, 0 failed``, the same checks and cycle count
       as on RTL
     - synthesis 610 s with one job, flattening 177 s and 4.46 GB,
       Verilator 750 s and 5.84 GB, then the C++ 533 s with two jobs of at
       most 1.49 GB each, the whole target 4,088 s
     - 514,882 cycles in 2,016 s, 44 MB
   * - ``make gls-unit-rcmc``
     - ``1c134d0``
     - ``lip_rcmc`` at ``LOG2_N = 14``, 371,328 cells (839,761 flattened)
     - ``rcmc: 278036 passed, 0 failed``, every pass of the unit test
       including the rate pass at 2.0 samples per cycle each way
     - synthesis 428 s with one job, flattening 151 s and 4.20 GB,
       Verilator 441 s and 4.46 GB, then the C++ 460 s with one job and
       3.15 GB
     - 666,442 cycles in 782 s, 33 MB
   * - ``make gls-unit-phgen``
     - ``794b7e9``
     - ``lip_phgen`` (RD) at ``LOG2_N = 14``, 230,577 cells (703,257
       flattened)
     - ``phgen: 249181 passed, 0 failed``, the same checks and cycle count
       as on RTL. The testbench's own sincos and geometry engine instances,
       which check those modules alone, stay at RTL
     - synthesis 226 s with one job, flattening 64 s and 2.73 GB, Verilator
       204 s and 3.73 GB, then the C++ 193 s with one job and 2.73 GB, the
       whole target 1,103 s
     - 787,710 cycles in 379 s, 28 MB
   * - ``make gls-unit-out``
     - ``5004ae3``
     - ``lip_out`` at ``LOG2_N = 12`` with its power path in lane and range
       modules, 104,222 cells
     - ``tb_out: 517 passed, 0 failed``
     - synthesis 165 s, flattening 29 s and 1.25 GB, Verilator 70 s and
       1.21 GB, then the C++ 64 s with one job and 1.08 GB
     - 324,952 cycles in 70 s
   * - ``make gls-csr``
     - ``da9c7ac``
     - ``lip_csr`` at ``LOG2_N = 14`` from the flow's synthesis step, 16,401
       cells with 2,213 flip-flops
     - ``lip_csr gls: 53 passed, 0 failed``
     - synthesis 139 s, Icarus compile 4.3 s and 189 MB, the whole target
       156 s and 192 MB at most
     - 1.6 s, 66 MB

Two copies of the ``lip_csr`` testbench, each with one expectation broken,
were run through the same recipe to confirm that the checks can fail. One
expects ``LIP_ID`` with bit 0 inverted and reports 52 passed and 1 failed.
The other also checks the control outputs 0.1 ns after the start, before the
first clock edge, and reports 11 of them as X (55 passed, 11 failed). Both
runs ended with ``$fatal`` and a failed target.

The ``make gls-top-chain`` run above took the same 601,425 cycles and
reached the same SQNR as the RTL run of the same test. Its log gives 69,767
AR and 70,479 AW requests and at most 134 reads in flight.

On the tree of ``e1b1079`` the CS ``lip_phgen`` passed its testbench on
RTL (``make test-phgen-cs`` prints ``phgen: 1155441 passed, 0 failed``
after 514,882 cycles) and failed on its netlist with ``phgen: 1 passed, 1000
failed``, every phasor of the three lanes wrong from the first bin on. We
wrote the elaborated design that ``make synth-cs`` maps (``unit_phgen`` of
``design.il``, before any synthesis pass) back as Verilog and ran the
testbench on it through the same wrapper, and it failed with the same first
ten errors. Traced against the RTL run, the first signal that differed was
``chunk`` in the wide adder of ``lip_phgen_cs_seed``, in the step that forms
U = 2^64 − Y. Its carry bit (bit 50) was set in the elaborated design and
clear in the RTL.

The cause is the ``read_slang`` front end of Yosys 0.69, the version on our
machines. It gives a part-select or bit-select of a variable whose type is a
signed typedef (``wide_t`` here) the sign of that variable, so
``(CHUNK_W + 1)'(add_b[CHUNK_W-1:0])`` was sign-extended. In SystemVerilog a
part-select is unsigned, and Verilator and Icarus extend it with zeros. A
small module shows it. With ``b`` of type ``typedef logic signed [11:0]``
holding 8, ``5'(b[3:0])`` and a plain assignment of ``b[3:0]`` to a 5-bit
net both give 24 in Yosys (``eval`` after ``read_slang``) and 8 in Icarus,
and ``b[3]`` widened to 5 bits gives 31. The same selects give 8 when ``b``
is declared ``logic signed [11:0]``, ``int`` or ``integer``, or when the
select is written ``unsigned'(b[3:0])`` or ``{1'b0, b[3:0]}``.

The adder zero-extends its chunks by concatenation, and the row above is
the run on that RTL, with a netlist synthesized again. Every other
select of a ``wide_t`` variable in ``lip_phgen_cs_seed`` is a single sign
bit used as a condition or a 64-bit select assigned to a 64-bit variable,
where the front end's sign has no effect. A search of ``rtl/`` finds no
other file that selects bits of a variable of a signed typedef.
``lip_dce`` and ``lip_dce_pair`` declare signed typedefs too, but select
only whole elements of packed arrays of them, which are signed in
SystemVerilog as well. The synthesis table and the ``phgen_cs_seed``
layout row are from the fixed RTL.

On ``e1b1079`` Verilator peaked at 6.25 GB on this netlist, close to the
6.3 GB expected from 5.3 kB per flattened cell, and 5.84 GB on ``e14b29b``.
The recipe sets no memory limit.

The synthesis for these runs is fast next to the simulation of the whole
block. Verilator needs about 5 to 6.5 kB per flattened cell (5.0 kB for
``lip_fft``, 5.3 kB for the CS ``lip_phgen``, 6.5 kB for the whole block)
and Yosys about 4 to 8 kB per flattened cell to flatten a unit. A C++ compile
job at ``-O0`` took up to 3.15 GB in the ``1c134d0`` builds and at most
1.54 GB in the ``e1b1079`` builds.

The netlist has no checkers, so ``make gls-top-chain`` runs with the probe
stand-ins of ``syn/pnr/gls/lip_top_gls_probes.sv`` for the ``lip_seq``
strobes that the job-queue tests watch. Without them the testbench does not
elaborate against the netlist.

Results
-------

Layout results
~~~~~~~~~~~~~~

Every layout below ran under the constraints of "Constraints", with hold
repaired to a 20 ps margin, each from its own clone of the tree with two
router threads (``PNR_CORES=2``) beside other layouts and builds. The rows
ran on these trees: ``route`` on ``17c725a``; ``phgen_cs_reduce``,
``out_power_range``, ``axi``, ``csr`` and ``out_power_lane`` on
``269c3b9``; ``dce``, ``fft_stage`` and ``phgen_cs_tiles_high`` on
``1c134d0``; ``phgen_geo`` on ``5cbf816``; ``rcmc_sum`` on ``5004ae3``;
``phgen_cs_tiles`` on
``69cdf34`` and ``rcmc_mul`` on ``580f078``; ``ct`` and ``spmul_lane`` on
``d9a8b29``; ``seq`` and ``phgen_cs_seed`` on ``b7c61ef``; ``out_pack``,
``fft_reorder``, ``phgen_shift`` and ``rcmc_shift`` on ``8813ab1``;
``spmul_rd_lane`` on ``e1b1079``; ``dce_cs`` and ``csr_cs`` on
``6ece66f``; ``route_cs`` on ``57d5c28``; and ``ingest_chan`` and
``ingest_cs_chan`` on ``90e1e5b``. Between each of these trees and this
one, ``git diff`` of what the flow reads for the row shows only checker and
bind files (which the flow leaves out), a comment in ``lip_evt_if``,
settings of other parts in ``config.mk``, the ``BUILD`` parameter of the
``ct`` wrapper (RD by default) and modules that the row's wrapper does not
instantiate. The Build column names the build that contains the row's
RTL, "both" for a part that the two builds share unchanged. A ``_cs`` row
is the CS build of the unit above it, laid out from the same wrapper with
``BUILD = 1``. Every figure was printed by ``make pnr
PNR_UNIT=<unit>``.

.. list-table::
   :header-rows: 1

   * - ``PNR_UNIT``
     - Build
     - ``LOG2_N``
     - Cells
     - Hold buffers
     - Macros
     - Setup WC, BC (ps)
     - Hold WC, BC (ps)
     - Router violations
     - Wall time
     - Peak memory
     - Result
   * - ``route``
     - RD
     - (none)
     - 4,143
     - 0
     - 0
     - +880.1, +1,016.9
     - +100.2, +54.4
     - 0
     - 30 min
     - 4.6 GB
     - passed
   * - ``route_cs``
     - CS
     - (none)
     - 4,150
     - 0
     - 0
     - +851.0, +997.6
     - +101.9, +53.2
     - 0
     - 14 min
     - 4.6 GB
     - passed
   * - ``out_pack``
     - both
     - (none)
     - 4,293
     - 0
     - 0
     - +529.5, +856.7
     - +86.2, +50.0
     - 0
     - 31 min
     - 1.9 GB
     - passed
   * - ``phgen_shift``
     - RD
     - 10
     - 7,557
     - 0
     - 0
     - +1,306.6, +1,698.2
     - +83.2, +49.7
     - 0
     - 66 min
     - 2.7 GB
     - passed
   * - ``rcmc_shift``
     - RD
     - 10
     - 10,752
     - 0
     - 0
     - +1,019.7, +1,088.4
     - +83.6, +48.0
     - 0
     - 89 min
     - 3.3 GB
     - passed
   * - ``phgen_cs_reduce``
     - CS
     - (none)
     - 14,863
     - 13
     - 0
     - +1,276.4, +1,685.8
     - +60.2, +28.1
     - 0
     - 45 min
     - 6.0 GB
     - passed
   * - ``spmul_rd_lane``
     - RD
     - (none)
     - 37,706
     - 41
     - 0
     - +432.3, +1,085.4
     - +29.6, +22.9
     - 0
     - 202 min
     - 8.9 GB
     - passed
   * - ``out_power_range``
     - both
     - 10
     - 16,752
     - 58
     - 8
     - +499.9, +972.2
     - +22.2, +20.6
     - 0
     - 67 min
     - 6.1 GB
     - passed
   * - ``fft_reorder``
     - both
     - 10
     - 4,423
     - 223
     - 8
     - +1,409.0, +1,750.5
     - +65.4, +15.1
     - 0
     - 60 min
     - 2.5 GB
     - passed
   * - ``axi``
     - both
     - (none)
     - 17,531
     - 522
     - 5
     - +684.8, +924.4
     - +61.0, +19.9
     - 0
     - 87 min
     - 6.7 GB
     - passed
   * - ``csr``
     - RD
     - 14
     - 18,420
     - 0
     - 0
     - +112.3, +622.5
     - +82.0, +53.2
     - 0
     - 112 min
     - 8.0 GB
     - passed
   * - ``csr_cs``
     - CS
     - 14
     - 18,156
     - 0
     - 0
     - +49.6, +548.5
     - +78.8, +55.5
     - 0
     - 56 min
     - 8.0 GB
     - passed
   * - ``out_power_lane``
     - both
     - (none)
     - 26,479
     - 35
     - 0
     - +603.8, +1,382.0
     - +48.8, +24.9
     - 0
     - 151 min, 103 of them running
     - 8.4 GB
     - passed
   * - ``dce``
     - RD
     - 10
     - 27,970
     - 22
     - 8
     - +1,365.5, +1,709.9
     - +42.9, +12.6
     - 0
     - 103 min
     - 8.2 GB
     - passed
   * - ``dce_cs``
     - CS
     - 10
     - 32,712
     - 29
     - 0
     - +1,186.9, +1,694.1
     - +46.7, +21.8
     - 0
     - 55 min
     - 9.3 GB
     - passed
   * - ``phgen_cs_tiles_high``
     - CS
     - (none)
     - 31,510
     - 0
     - 0
     - +411.6, +1,267.4
     - +82.0, +52.5
     - 0
     - 82 min
     - 7.5 GB
     - passed
   * - ``rcmc_sum``
     - RD
     - (none)
     - 30,850
     - 0
     - 0
     - +774.3, +1,480.7
     - +85.4, +50.3
     - 0
     - 78 min
     - 7.7 GB
     - passed
   * - ``phgen_geo``
     - both
     - (none)
     - 33,933
     - 10
     - 0
     - +479.7, +1,681.0
     - +34.5, +30.7
     - 0
     - 73 min
     - 9.0 GB
     - passed
   * - ``phgen_cs_seed``
     - CS
     - (none)
     - 38,354
     - 0
     - 0
     - +822.6, +1,462.1
     - +46.3, +36.0
     - 0
     - 219 min
     - 11.2 GB
     - passed
   * - ``fft_stage``
     - both
     - 10
     - 33,907
     - 85
     - 2
     - +431.0, +1,030.7
     - +59.8, +16.3
     - 0
     - 111 min
     - 9.2 GB
     - passed
   * - ``spmul_lane``
     - CS
     - (none)
     - 35,864
     - 4
     - 0
     - +473.5, +1,088.7
     - +31.3, +17.9
     - 0
     - 62 min
     - 9.5 GB
     - passed
   * - ``phgen_cs_tiles``
     - CS
     - (none)
     - 35,937
     - 42
     - 0
     - +332.0, +1,223.4
     - +88.2, +55.1
     - 0
     - 76 min
     - 8.6 GB
     - passed
   * - ``seq``
     - RD
     - 14
     - 35,670
     - 9
     - 2
     - +43.8, +1,117.3
     - +54.8, +12.5
     - 0
     - 206 min
     - 9.2 GB
     - passed
   * - ``rcmc_mul``
     - RD
     - (none)
     - 36,084
     - 0
     - 0
     - +370.6, +1,268.8
     - +100.0, +49.5
     - 0
     - 80 min
     - 8.3 GB
     - passed
   * - ``ingest_chan``
     - RD
     - 10
     - 38,725
     - 416
     - 8
     - +899.0, +1,516.5
     - +47.2, +26.4
     - 0
     - 83 min
     - 12.1 GB
     - passed
   * - ``ingest_cs_chan``
     - CS
     - 10
     - 49,660
     - 62
     - 16
     - +823.2, +1,506.9
     - +32.1, +27.2
     - 0
     - 153 min, 42.4 of them held
     - 16.4 GB
     - passed
   * - ``ct``
     - RD
     - 10
     - 54,488
     - 3,971
     - 40
     - +818.8, +1,425.6
     - +51.7, +22.3
     - 0
     - 175 min
     - 19.6 GB
     - passed

``ct`` needed 3,971 hold buffers, nearly all of them in front of its 40
macros (see "Hold repair in ``ct``"). The detailed router of
``ingest_cs_chan`` was held (SIGSTOP) for 42.4 minutes while that of
``ingest_chan`` finished, because the two together would have needed
about 28 GB, so 111 minutes of its wall time were running. ``spmul_rd_lane`` took 202 minutes,
most of them waiting on swap beside eight other layouts, and
``out_power_lane`` was held for 48.5 minutes at the end of global routing
to keep memory for other runs, so 103 minutes of its wall time were
running. Detailed routers of more than about 40 GB together, against 23 GB
of memory and swap files beside it, either thrash or are killed, so we run
at most three of the larger parts at once.

``phgen_cs_reduce`` first stopped in pin placement at 45 % utilization. Its
3,151 ports need a die perimeter of 303 µm and 45 % gives 263 µm, so it
runs at 30 %.

``dce``, ``fft_stage`` and ``phgen_cs_tiles_high`` ran side by side, with
four to six test and synthesis builds on the same eight cores. Their three
detailed routers together reached 22.8 GB, past the 24 GB machine with the
builds beside them, and a swap file taken for that carried about 7 GB for
half an hour. Their wall times are therefore long for their size. Three
layouts of 30,000 cells or more do not fit in this machine together with
builds. ``fft_stage`` is the largest stage with a twiddle multiply at
``LOG2_N = 10``, and its BC hold slack of +16.3 ps is below the 20 ps aim
of the repair, since the repair runs on global-route parasitics, but it is
positive.

Timing the ports from the clock tree removed nearly all hold repair.
``route`` needs no hold buffer at all, where the virtual clock cost it 168,
and ``axi`` needs 522 where it needed 4,133. Every one of those 522 sits on
an address, data or enable pin of the register-file macros in
``lip_axi_resp`` (the write tracking and the read address store). The
macros' clock pins are reached later than the flops that drive them, so
this is skew inside the unit, and the repair after clock tree synthesis
started at -59.7 ps on 126 such pins. ``phgen_cs_reduce``,
``out_power_range`` and ``out_power_lane`` need 13, 58 and 35.
``csr`` needs none either, where it took 3,204 under the virtual clock with
a 50 ps margin, and falls from 21,606 to 18,420 cells.

``make pnr-ports`` times a finished layout again with its extracted
parasitics, changing only the port constraints. On the layouts of ``route``,
``axi`` and ``csr`` it printed the figures below. The constraints as written and the
first flop give the same slack, as they should, and the split row is the
bound for a neighbour anywhere on the unit's clock tree. Against the
virtual clock 215 ps late, which the constraints once used, outputs driven
from registers early in the tree miss hold at BC, which is where the hold
buffers of those layouts went.

.. list-table::
   :header-rows: 1

   * - Unit
     - Ports timed against
     - Setup WC, BC (ps)
     - Hold WC, BC (ps)
     - Hold endpoints failing at BC
   * - ``route``
     - first flop by name, as written
     - +880.1, +1,016.9
     - +100.2, +54.4
     - 0
   * - ``route``
     - earliest flop for inputs, latest for outputs (33.0 ps apart by
       0.3 ps at BC)
     - +880.4, +1,017.2
     - +99.9, +54.4
     - 0
   * - ``route``
     - ``vclk`` at 215 ps
     - +880.1, +1,016.9
     - -26.5, -120.4
     - 493
   * - ``axi``
     - first flop by name, as written
     - +684.8, +924.4
     - +61.0, +19.9
     - 0
   * - ``axi``
     - earliest flop for inputs, latest for outputs (126.8 and 150.2 ps
       at BC)
     - +707.2, +947.8
     - +61.6, +17.0
     - 0
   * - ``axi``
     - ``vclk`` at 215 ps
     - +684.8, +924.4
     - +69.4, -31.3
     - 711
   * - ``csr``
     - first flop by name, as written (``ch_enable[0]``, 116.3 ps at BC)
     - +112.3, +622.5
     - +82.0, +53.2
     - 0
   * - ``csr``
     - earliest flop for inputs, latest for outputs (105.7 and 122.0 ps
       at BC)
     - +130.1, +638.9
     - +72.9, +45.4
     - 0
   * - ``csr``
     - ``vclk`` at 215 ps
     - +112.3, +622.5
     - +88.8, -49.8
     - 576

Under the virtual clock, ``route`` (4,311 cells), ``csr`` (21,606 cells)
and ``axi`` (21,141 cells) passed with 168, 3,204 and 4,133 hold buffers,
the last two only with a 50 ps hold margin, and those buffers sat mostly on
outputs driven straight from registers. ``csr`` at a 20 ps margin failed BC
hold by 18.3 ps after routing.

Hold repair in ``ct``
~~~~~~~~~~~~~~~~~~~~~

A second ``make pnr PNR_UNIT=ct`` on the RTL of ``lip_ct`` and the
RAM wrappers (as in ``d9a8b29``) inserted the same 3,971 hold buffers
in its clock tree step. That repair started from 1,592 endpoints below the
20 ps margin, the worst at -108.8 ps on a write data pin of the return
buffer. ``make pnr-hold PNR_UNIT=ct`` read a copy of the database that the
step writes (``4_1_cts.odb`` with ``4_cts.sdc``). It finds the buffers by
their instance names (``hold<N>``) and follows each one through any logic to
the flops, macro pins or ports behind it. A buffer is counted for the worst
hold path to those endpoints, and a path's slack before the repair is taken
as its slack less the delay of the hold buffers on it. The global route step
of that layout found no hold violation and added no buffer, and ``make
pnr-hold PNR_UNIT=ct HOLD_STAGE=5_1_grt`` finds the same 3,971 buffers in
the same groups there. The script estimates parasitics from placement at
either stage. Every path below is worst at BC, and the launch clock of a
port is the reference pin of the port delays.

.. list-table::
   :header-rows: 1

   * - Path
     - Hold buffers
     - Endpoints below 20 ps before the repair
     - Capture clock less launch clock at BC, median and largest (ps)
   * - input port to macro
     - 2,062
     - 646
     - 94.5, 174.4
   * - (``rd_r_data`` to the return buffer write data)
     - 1,810
     -
     -
   * - (``wr_in_data`` to the WCB write data)
     - 252
     -
     -
   * - flop to macro
     - 1,855
     - 947
     - 115.7, 177.0
   * - (``pair_low`` to the WCB write data)
     - 937
     -
     -
   * - (``hold_data`` to the WCB write data)
     - 659
     -
     -
   * - (addresses, enables and the held-line select of both RAMs)
     - 259
     -
     -
   * - input port to flop (``pass_ctl`` to the table, ring, status and
       auxiliary base registers)
     - 50
     - 50
     - 66.8, 69.4
   * - flop to flop
     - 4
     - 4
     - 32.9, 38.6
   * - macro output to flop
     - 0
     - (none)
     - (none)

The return buffer of ``lip_ct_rd`` (256 by 256 bits, eight
``fakeregfile_128x64`` in four columns and two rows) is written from
``rd_r_data`` straight from the port, so each data bit reaches two macros.
Each of the four lines of the write-combining buffer (512 by 128 bits,
eight ``fakeram7_128x64`` in two columns and four rows) is written with
``pair_low`` in the low half and lane 0 of ``wr_in_data`` in the high half,
or with ``hold_data`` after a write has met a drain read, so each write data
bit reaches four macros. These write data nets carry 3,658 of the 3,971
buffers. The macro outputs need none, as their 218 ps clock-to-output
covers any skew.

Clock tree synthesis gives the macro clock pins a tree of their own
(``clk``, 48 sinks, three buffer levels, up to four macros on a leaf buffer
within 67.2 µm) beside the flip-flop tree (``clk_regs``, 7,420 sinks, six
levels), and its latency balancing between the two inserted no delay
buffer. In the paths we looked at, the macro leaf stage is a buffer
driving long wires, 120 to 168 ps at BC and up to 86 ps more of wire to the
pin, where a flip-flop leaf stage takes 20 to 60 ps. The macros are
therefore clocked later than the flops that write them. The clock arrival
at the end of the clock tree step was:

.. list-table::
   :header-rows: 1

   * - Clock pins
     - WC, min / median / max (ps)
     - BC, min / median / max (ps)
   * - 7,420 flip-flops
     - 460.9 / 493.2 / 533.8
     - 306.9 / 333.2 / 371.4
   * - 32 WCB macros (``clk``)
     - 385.4 / 537.4 / 598.9
     - 273.8 / 413.9 / 471.4
   * - 8 return buffer macros (``wclk`` and ``rclk``)
     - 430.0 / 508.2 / 571.7
     - 314.1 / 380.6 / 429.4
   * - reference pin of the port delays (``_74710_/CLK``)
     - 466.0
     - 312.0 (296.4 early)

The constraint has no virtual clock. Its reference pin is reached at
312.0 ps at BC, near the flops' median of 333.2 ps, and 69 to 102 ps before
the median of the macro clock pins. A virtual clock 215 ps late would have
sat before every one of them.

Two typical paths at BC, from the full reports in the ``9_hold_4_1_cts``
log:

* ``rd_r_data[188]`` to ``wdata_in[60]`` of return buffer tile row 1,
  column 2. The data is launched from the reference pin at 296.4 ps and,
  with the 40 ps minimum input delay and the input buffer, reaches the pin
  at about 372 ps. The macro's ``wclk`` is reached at 352.2 ps and its
  Liberty hold time is 50 ps, so the data may not arrive before 402.2 ps,
  or 422.2 ps with the margin. Four hold buffers add 65.5 ps and leave
  +35.3 ps.
* ``hold_data[6]`` to ``wd_in[6]`` of WCB line 0, tile row 2, column 0. The
  flop is clocked at 320.9 ps and its data reaches the pin through the write
  data multiplexer at about 458 ps. The macro's ``clk`` is reached at
  442.3 ps (a 168.3 ps leaf buffer and 85.9 ps of wire), so the data may not
  arrive before 490.0 ps. Seven hold buffers add 105.5 ps and leave
  +73.1 ps, more than this pin needs, because the net also feeds the other
  three rows and the latest of them sets the count.

The buffers fix hold at the macro inputs, and two things together make
them necessary: the macro clock pins are reached 95 to 116 ps (median)
after the data is launched, and the macro models ask for a 50 ps hold time.
If the capture clock of each short path is moved back to its launch clock,
84 of the 1,593 macro endpoints stay below the margin, and with a 10 ps hold
time as well, about what a flip-flop needs at BC, none does (``make pnr-hold``
prints both counts). Neither the constraint nor the RTL is the cause:

* The constraint only decides where port data is launched. A neighbour
  clocked like the median flop would launch some 20 ps later than the
  reference pin, still long before the macro clock pins. The 50
  ``pass_ctl`` buffers are the one group that the reference pin causes,
  because those base registers are clocked 65 to 69 ps after it. A
  neighbouring register on the common tree can be clocked as early as the
  reference pin, so these are real hold paths at the boundary, and we leave
  the constraint as it is.
* An input register in front of the return buffer (257 flops and one more
  cycle from an R beat to the buffer) would turn the 1,810 port-to-macro
  buffers into flop-to-macro buffers with the same skew, and so would any
  other register stage in front of a macro. No register stage in the RTL
  removes them while the macros are clocked late. The count follows from
  the number of macro input nets: 256 return buffer write data bits on two
  rows and 4 × 128 WCB write data bits on four rows.
* The macro Liberty files give a flat 50 ps setup and hold and a 218 ps
  clock-to-output for every pin, slew and load, in one corner that both WC
  and BC read. That hold time is a property of the models, not a
  characterized value, and we keep it.

The change that would remove most of the buffers is in the clock tree
step, which must reach the macro clock pins at the flops' insertion delay.
``make pnr-cts-trial PNR_UNIT=ct CTS_TRIAL=<name> CTS_TRIAL_ARGS=<options>``
runs that step again from the layout's placement with other options, in a
work area of its own, and ``make pnr-hold`` reads the result. On the
placement of this layout:

.. list-table::
   :header-rows: 1

   * - ``CTS_TRIAL_ARGS`` besides the flow's own
     - Macro clusters
     - Endpoints below 20 ps
     - Hold buffers
   * - (none)
     - up to 4 within 67.2 µm
     - 1,592
     - 3,971
   * - ``-macro_clustering_size 2``
     - up to 2 within 67.2 µm
     - 688
     - 2,359
   * - ``-macro_clustering_size 2 -macro_clustering_max_diameter 30``
     - up to 2 within 30 µm
     - 418
     - 609

Macro clusters of two within 30 µm bring the return buffer clock pins to
294.8 to 334.8 ps at BC, among the flops, and the port-to-macro buffers
fall from 2,062 to 166. Some WCB macros stay late (up to 461.3 ps), and
they carry most of the remaining 389 flop-to-macro buffers. The count
depends strongly on the clustering and only ``ct`` was tried, so a setting
for ``config.mk`` must be checked on every unit with macros. ``config.mk`` is
shared by every unit, so such a change means running every layout again,
and it has not been made. These trials stop after the clock tree step, so
their figures are not layout results.

``axi`` shows the same cause. Its 522 buffers sit on the address, data and
enable pins of its register-file macros, whose clock pins are reached later
than the flops that drive them (see "Layout results").

``ingest_chan`` has another cause. ``make pnr-hold PNR_UNIT=ingest_chan``
puts all of its 416 buffers between the packed beat register of
``lip_ingest_slot`` (``beat_data``) and the write data pins of the eight
beat buffer macros. Without the buffers the BC hold slack there would be
-20.8 to +18.0 ps (median -4.4 ps). The macro clock pins are reached a
median 10.3 ps after the launching flops, but with no skew at all 414 of the
421 endpoints would still be below the 20 ps repair margin, and with a 10 ps
hold in place of the macro models' flat 50 ps none would be. The buffers
therefore pay for the macros' hold time, not for skew.

Not laid out
~~~~~~~~~~~~

The following have no layout under the current constraints.
Cell counts are from the flow's own synthesis step
(``make pnr-synth PNR_UNIT=<unit>``) at the layout size.

* ``ct_cs`` (47,695 cells) and ``seq_cs`` (35,477 cells), the CS builds of
  ``ct`` and ``seq``. ``ct_cs`` contains the CS passes of the corner turn (the transposing mode of the
  write-combining buffer, the single-beat S1 writes, the S1 conversion and
  the CS ring walk), which ``ct`` leaves out. Going by ``ct`` (19.6 GB,
  175 minutes), it needs about 20 GB for three hours with no other layout
  beside it. ``seq_cs`` differs from ``seq`` only in the job mode that its
  SUBMIT check accepts. Neither has a finished layout.
* ``phgen_sincos`` (78,092 cells) and ``phgen_cs_lane`` (94,208 cells) are
  above the 60,000 cells that a layout part may have, so each must be split
  (the sine tables apart from the recurrence and rotation) before it is
  laid out. Their earlier runs were stopped in detailed routing for memory.
* ``out_wr`` (36,354 cells, 24 register-file macros) stopped in the power
  grid at 45 % utilization and, at 30 %, in detailed routing for memory. It
  has had no complete run.
* ``lip_fft``, ``lip_rcmc``, ``lip_phgen`` and ``lip_out`` as whole units,
  each above 100,000 cells at every size (246,660, 371,075, 315,509 and
  101,500 cells in ``make synth-rd SYNTH_LOG2_N=8``). Their parts above
  leave out the control of each unit around its parts (the FFT stage
  control, the pass control of ``lip_rcmc``, the RD recurrence lanes and
  chirp path of ``lip_phgen`` and the pass control of ``lip_out``), because
  the flow cannot place a unit with its parts as black boxes. The sincos,
  the CS recurrence lane and the writer of ``lip_out`` have wrappers but no
  layout (see above).
* ``lip_ingest`` as a whole, which is two channels of 36,279 cells in the RD
  build. One channel stands for both.
