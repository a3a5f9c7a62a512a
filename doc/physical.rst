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

Clocks are ideal and there is no wire load. Paths from ``rst_n`` are excluded
in this check only, because the reset has no buffer tree until placement.
Each run writes ``build/synth/<build>-log2n<N>/summary.txt`` with the cells,
macros and worst setup slack of every unit and of the linked block, and the
target fails if any of those lines is missing. ``SYNTH_LOG2_N=10`` gives the
reduced variant.

Unit layout
-----------

``make pnr PNR_UNIT=<unit>`` runs the stock OpenROAD flow (platform
``asap7``) from synthesis to the final report for one unit. Each unit has a
thin wrapper in ``syn/pnr/wrap/lip_<unit>_pnr.sv`` that turns its interface
ports into flat ports, one per interface signal, named
``<interface>_<signal>``. The wrapper holds no logic. ``make synth-phgen``
and ``make synth-ctrcmc`` read ``lip_spmul`` and ``lip_rcmc`` through these
same wrappers, so the timing runs and the layouts see one set of ports.
``make pnr-elab`` elaborates every wrapper with slang against the current
RTL, using the file list and parameters that the flow itself would use.
The flow runs with ``NUM_CORES = 2`` unless ``PNR_CORES`` says otherwise,
and only one layout run may be active on a machine at a time. The work area
is ``build/pnr/<unit>/``, and the flow's console output is in ``flow.log``
there.

Datapath units are laid out at a reduced line length, because their RAMs
grow with ``LOG2_N`` while their logic hardly changes. The control units
run at full size.

.. list-table::
   :header-rows: 1

   * - Unit
     - ``LOG2_N``
     - Core utilization
   * - ``csr``
     - 14
     - 20 %
   * - ``seq``
     - 14
     - 45 %
   * - ``axi``
     - (none)
     - 35 %
   * - ``route``
     - (none)
     - 30 %
   * - ``ingest``, ``ct``, ``dce``, ``spmul``
     - 10
     - 45 %
   * - ``fft``, ``rcmc``, ``phgen``, ``out`` and their parts
     - 10
     - 45 %

A layout above about 60,000 cells does not fit in the 24 GB of our
machines, and ``lip_fft``, ``lip_rcmc``, ``lip_phgen`` and ``lip_out`` are
well above that at every size (see the results below). Their bulk is
therefore laid out one part at a time, from the same ``config.mk`` and
``constraint.sdc``. A part takes the file list of its unit, so
``PNR_UNIT=fft_stage`` reads ``rtl/fft/files.f``.

.. list-table::
   :header-rows: 1

   * - ``PNR_UNIT``
     - Wrapped module
     - Parameters
   * - ``fft_stage``
     - ``lip_fft_stage`` with its delay line
     - ``LOG2_N`` 10, ``M`` 8 (the largest stage with a twiddle multiply)
   * - ``rcmc_lane``
     - ``lip_rcmc_fir``, one of the two interpolation lanes
     - (none)
   * - ``phgen_geo``
     - ``lip_phgen_geo``, one geometry engine
     - (none)
   * - ``out_power``
     - ``lip_out_power``, the detected power path
     - ``LOG2_N`` 10

The flow stops synthesis when it infers a memory above
``SYNTH_MEMORY_MAX_BITS`` (4,096 bits). The twiddle tables of
``lip_fft_stage`` are inferred as two 256 by 32-bit memories at
``LOG2_N = 10`` although they are constants that map to logic, so the limit
is 8,192 bits for ``fft`` and ``fft_stage`` only.

``make pnr-synth PNR_UNIT=<unit>`` runs the flow's synthesis step alone and
prints the cell count, which is the quickest way to see whether a unit or
part fits.

Units with a wide boundary are limited by their pins, not by their cells.
``lip_csr`` has about 2,900 ports for about 11,000 cells, and at 35 %
utilization the die edge has no room for them, which is why it runs at 20 %.

Each corner check uses its own libraries. Setup is repaired at the slow
corner (``CORNER = WC``), and both setup and hold are checked at the slow and
the fast corner (``CORNERS = WC BC``, FF at 0.77 V and 25 °C). The macro
Liberty files have one corner only and are read for both.

After the flow, the target reloads the final database with its extracted
parasitics (``syn/pnr/report.tcl``) and reports the worst and total negative
slack for setup and hold at each corner and the number of signal nets that
have two or more pins but no wire. ``syn/pnr/check.sh`` then reads that
report together with the flow's metrics and prints every value it read
(cells, macros, area, wall time, router violations, unrouted nets and the
slack figures). A value that is missing from its report fails the run, as
does a missing report. The run passes only if all of the following hold:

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
netlist is missing.

The whole block is checked on the netlist of ``make synth-rd`` at
``LOG2_N = 8``, the smallest size that takes a legal job (256 by 256).
Synthesis keeps the unit hierarchy, so ``lip_top`` is a small netlist that
instantiates one netlist per unit. That netlist is about 1.56 million cells,
and neither simulator can hold it on our machines. Icarus needs about
11 kB per cell to compile the PDK cell models (652 MB for the 59,467 cells of
``lip_spmul``), and Verilator about 30 kB per cell, or 14 kB once the cells
are flattened onto their Liberty functions. We therefore keep the five
largest datapath units (``lip_fft`` twice, ``lip_rcmc``, ``lip_phgen`` and
``lip_out``, 1,281,785 cells together) at RTL. They are written back by Yosys
from the same elaboration that was mapped, so their parameters and ports are
exactly those of the netlist. Every other unit and the top level run as
gates, which is 274,525 cells and includes every unit that drives a port of
the block.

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
       ``0x00000800``
   * - ``make gls-top-chain``
     - Verilator, cells flattened onto their Liberty functions, random
       initial state
     - The top-level test ``preload`` at 256 by 256, a random scene
       through passes R, A, W, B, C and D with STEP set. Memory is compared
       with the bit-true model at every pass boundary and the SQNR of the
       image against the float64 model must reach 110 dB, as on RTL

``GLS_RTL_UNITS`` sets which units stay at RTL and ``GLS_LOG2_N`` the size.
Both targets run ``make synth-rd SYNTH_LOG2_N=8 SYNTH_JOBS=2`` first if the
netlist is missing or older than the RTL, and ``syn/pnr/gls/split.tcl``
writes the simulation netlists.

The first run of the reset check failed. Every valid and ready output,
``irq``, ``s_apb_pready``, ``s_apb_pslverr`` and ``m_axi_arid`` were known
and every ready and valid output was low in reset (246 checks passed), but
``m_axi_awid`` (bits 2:0), ``m_axi_awlen``, ``m_axi_arlen`` and
``m_axi_wlast`` stayed X after reset (48 checks failed). They come from the
payload registers of the ``lip_skid`` buffers on the AW, AR and W paths of
``lip_axi``, which had no reset. RTL simulation cannot show this because
Verilator starts every register at a random 0 or 1. Those three buffers now
clear their output register in reset (``RESET_OUT``). After the change
``lip_axi`` was synthesized again alone with the unit script of
``make synth-rd`` at ``LOG2_N = 8`` and the other units' netlists were kept
from the first run, since no other unit changed. ``make gls-top-reset`` then
printed ``lip_top gls: 294 passed, 0 failed``. Icarus took 22 minutes and
3.4 GB to compile the first netlist and ``vvp`` 2.4 minutes, on a machine
shared with other builds.

``make gls-top-chain`` has not completed a run. Verilator took 6 CPU minutes
and 3.8 GB to write 548 MB of C++ in 179 files for the mixed netlist, and
with two compile jobs on the loaded machine only 2 of those files were
compiled after 8 minutes, so the build was stopped. The test itself has not
been run at 256 by 256 on RTL either, so it is not yet known that the
``preload`` test passes at that size.

Results
-------

Whole-block synthesis at full size (``make synth-rd`` and
``make synth-cs`` with ``SYNTH_JOBS=2``) gives positive slack for every unit
of both builds timed alone, from +296.1 ps (``lip_seq`` of the CS build) and
+298.9 ps (``lip_phgen`` of the RD build) to over +1 ns for the FFTs. The
README lists every unit. Linked, the RD block has 1,690,069 cells and 509
macros with a worst setup slack of +298.9 ps, and the CS block 1,697,570
cells and 429 macros with +308.9 ps. Every path between units has positive
slack, and the worst path into any unit comes from the APB ports into
``lip_csr`` (+514.5 ps and +512.1 ps). The runs took 87 and 80 minutes on a
machine shared with other builds.

The CS ``lip_phgen`` (649,855 cells) now has +308.9 ps. Its geometry engines
register their shifts by log2(N_r) ahead of the subtracts that follow them,
and before that change a reduced-size run of the whole unit missed 3.0 ns on
that stage by 69.8 ps. The first full-size run of the project found
``lip_out`` at -199.9 ps, where one power sum register drove the whole
partial-product array of the scale multiplier, and one more register stage
in front of the multiply fixed it. Both runs were made on the RTL before two
small later changes: the CS ``lip_spmul`` lost a flop that only its checker
read, and the AW, AR and W skid buffers of ``lip_axi`` clear their output
registers in reset.

The ``lip_csr`` layout was run at full size, at 20 % utilization and with two
threads. It ran with the register map of 16 geometry words and no auxiliary
base, before the CS build added them, and the current ``lip_csr`` has not been
laid out to the end. A run on the current map (20,711 cells) passed global
routing with +32.8 ps setup and +31.0 ps hold slack and was stopped in
detailed routing.

Every layout figure below was printed by ``make pnr PNR_UNIT=<unit>`` (the
cells after clock tree and hold repair, the macros, the worst setup and hold
slack at each corner, the router violations and the wall time). Cell counts
of units that have not been laid out come from the synthesis step alone
(``make pnr-synth PNR_UNIT=<unit>``) or from the reduced whole-block run
(``make synth-rd SYNTH_LOG2_N=8``), as the last column says. ``lip_csr``
ran on the earlier register map described above with two threads, and
``lip_axi`` with four, both on a shared machine. ``lip_axi`` was laid out
from the RTL before its skid buffers cleared their output registers in
reset.

.. list-table::
   :header-rows: 1

   * - ``PNR_UNIT``
     - ``LOG2_N``
     - Cells
     - Macros
     - Setup WC, BC (ps)
     - Hold WC, BC (ps)
     - Router violations
     - Wall time
     - Printed by
   * - ``csr``
     - 14
     - 16,606
     - 0
     - +132.0, +621.3
     - +56.7, +26.9
     - 0
     - 142 min
     - ``make pnr PNR_UNIT=csr``
   * - ``axi``
     - 14
     - 25,258
     - 5
     - +489.9, +842.3
     - +95.0, +11.4
     - 0
     - 185 min
     - ``make pnr PNR_UNIT=axi``

``make pnr`` printed ``passed`` for both runs. The first ``lip_axi`` run
stopped at clock tree synthesis with -188 ps of hold slack at BC. Its
inputs go straight into registers and into the register files that track
bursts, the port minimum delays are taken against the ideal clock, and the
clock arrives about 215 ps late at those registers, so each such input needs
that much of hold buffering. Repair reached the flow's cap of 20 % of the
instances in buffers and gave up. ``syn/pnr/repair_cap.tcl`` raises the cap
to 60 % (``PNR_MAX_BUFFER_PERCENT``) for clock tree synthesis and global
routing, and the second run inserted 8,931 hold buffers, which is most of
the difference between the 11,778 cells of synthesis and the 25,258 of the
layout.

The units and parts that have not been laid out are listed below with
their cell counts, RAM macros included. The parts and ``lip_dce`` were
counted by the flow's own synthesis step at the layout size
(``make pnr-synth PNR_UNIT=<unit>``), the whole units by the reduced
whole-block run (``make synth-rd SYNTH_LOG2_N=8``), which maps each unit
alone with the same libraries and RAM macros.

.. list-table::
   :header-rows: 1

   * - Unit or part
     - ``LOG2_N``
     - Cells
     - Macros
     - Printed by
   * - ``rcmc_lane``
     - (none)
     - 98,960
     - 0
     - ``make pnr-synth PNR_UNIT=rcmc_lane``
   * - ``out_power``
     - 10
     - 64,624
     - 8
     - ``make pnr-synth PNR_UNIT=out_power``
   * - ``fft_stage``
     - 10
     - 33,774
     - 2
     - ``make pnr-synth PNR_UNIT=fft_stage``
   * - ``phgen_geo``
     - (none)
     - 32,311
     - 0
     - ``make pnr-synth PNR_UNIT=phgen_geo``
   * - ``dce``
     - 10
     - 26,448
     - 8
     - ``make pnr-synth PNR_UNIT=dce``
   * - ``lip_rcmc``
     - 8
     - 371,075
     - 0
     - ``make synth-rd SYNTH_LOG2_N=8``
   * - ``lip_phgen``
     - 8
     - 315,509
     - 0
     - ``make synth-rd SYNTH_LOG2_N=8``
   * - ``lip_fft`` (each)
     - 8
     - 246,660 and 247,041
     - 0
     - ``make synth-rd SYNTH_LOG2_N=8``
   * - ``lip_out``
     - 8
     - 101,500
     - 26
     - ``make synth-rd SYNTH_LOG2_N=8``
   * - ``lip_seq``
     - 8
     - 72,393
     - 0
     - ``make synth-rd SYNTH_LOG2_N=8``
   * - ``lip_ingest``
     - 8
     - 64,546
     - 16
     - ``make synth-rd SYNTH_LOG2_N=8``
   * - ``lip_spmul``
     - 8
     - 59,467
     - 2
     - ``make synth-rd SYNTH_LOG2_N=8``
   * - ``lip_ct``
     - 8
     - 37,668
     - 16
     - ``make synth-rd SYNTH_LOG2_N=8``
   * - ``lip_dce``
     - 8
     - 14,839
     - 2
     - ``make synth-rd SYNTH_LOG2_N=8``
   * - ``lip_csr``
     - 8
     - 12,453
     - 0
     - ``make synth-rd SYNTH_LOG2_N=8``
   * - ``lip_axi``
     - 8
     - 11,778
     - 5
     - ``make synth-rd SYNTH_LOG2_N=8``
   * - ``lip_route``
     - 8
     - 1,381
     - 0
     - ``make synth-rd SYNTH_LOG2_N=8``

The same run linked the whole RD block at ``LOG2_N = 8`` (1,556,331 cells and
67 macros, worst setup slack +203.2 ps inside a geometry engine of
``lip_phgen``). ``lip_rcmc`` does not shrink with ``LOG2_N`` at all, and
``lip_fft`` and ``lip_phgen`` shrink by less than a fifth from the full size.

``make gls-csr`` passed with 53 checks on the synthesized ``lip_csr`` of that
same register map and has not been run on the current one.

Not laid out
~~~~~~~~~~~~

The following have not been laid out:

* ``lip_fft``, ``lip_rcmc``, ``lip_phgen`` and ``lip_out`` as whole units,
  because each is above 100,000 cells at the smallest size. Their parts
  (``fft_stage``, ``rcmc_lane``, ``phgen_geo``, ``out_power``) have wrappers
  and have not been laid out yet. ``rcmc_lane`` (98,960 cells) and
  ``out_power`` (64,624 cells) are above 60,000 cells themselves, so an
  interpolation lane would have to be split further (its 16 multipliers and
  14 adders are the obvious cut) and the power path may not fit either.
* ``lip_seq`` (72,393 cells) and ``lip_ingest`` (64,546 cells and 16 macros)
  are above 60,000 cells as well and have no part wrappers. A layout of
  either may not fit in memory.
* ``lip_ct``, ``lip_dce`` and ``lip_spmul`` have wrappers that elaborate and
  have not been laid out.
* ``lip_route`` had a wrapper that no longer elaborated, because the CS
  multiplier lanes 2 and 3 were missing from it. It has been fixed, and its
  layout was started only late and is not recorded here.
* ``lip_csr`` with the current register map has not finished a layout.
* The CS build has no layout of any unit.
