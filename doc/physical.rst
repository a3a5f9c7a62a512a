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
``<interface>_<signal>``. The wrapper holds no logic. The flow runs with
``NUM_CORES = 2`` unless ``PNR_CORES`` says otherwise, and only one layout run
may be active on a machine at a time. The work area is
``build/pnr/<unit>/``, and the flow's console output is in ``flow.log``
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
   * - ``ingest``, ``ct``, ``fft``, ``spmul``, ``phgen``, ``out``
     - 10
     - 45 %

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
report together with the flow's metrics and prints every value it read. The
run passes only if all of the following hold:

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

Gate-level reset check
----------------------

``make gls-csr`` simulates the synthesized ``lip_csr`` netlist in Icarus with
the PDK's Verilog cell models, whose flip-flops start at X. The testbench
holds ``rst_n`` low for four cycles with every input at zero, then checks
that every control output (``apb_pready``, ``apb_pslverr``, the command
pulses to ``lip_seq``, the ingest enables, ``quiesce`` and ``irq``) is known
in the first three cycles after reset and after one APB read. The read of
the ID register must return ``LIP_ID``. The netlist comes from the synthesis
step of ``make pnr PNR_UNIT=csr``, and the target runs that step alone if the
netlist is missing.

Results
-------

Whole-block synthesis at full size gave positive slack for every unit of
both builds timed alone, from +92.4 ps (``lip_phgen`` of the CS build, 960,715
cells) to over +1 ns for the FFTs. The README lists every unit. The first
full-size run found ``lip_out`` at -199.9 ps, where one power sum register
drove the whole partial-product array of the scale multiplier, and one more
register stage in front of the multiply fixed it. Linked, the RD block has
1,690,101 cells and 509 macros with a worst setup slack of +351.7 ps, and the
CS block 2,032,883 cells and 429 macros with +92.4 ps, both inside
``lip_phgen``. Every path between units has positive slack, and the worst
path into any unit comes from the APB ports into ``lip_csr`` (+533.8 ps and
+512.1 ps).

These figures predate three changes that have not been synthesized at full
size since. The CS build dropped the pass R, A, W and C logic of
``lip_phgen`` and ``lip_spmul``, ``lip_rcmc`` clears from registered
controls, and the CS geometry engine registers its shifts by log2(N_r)
before the subtracts that follow them. That shift and subtract stage was the
worst path of the CS ``lip_phgen``, and after the first change a reduced-size
run of the whole unit missed 3.0 ns on it by 69.8 ps. With the split, one
engine alone (``make synth-phgen-cs``) has +164.9 ps.

The ``lip_csr`` layout was run at full size, at 20 % utilization and with two
threads. It ran with the register map of 16 geometry words and no auxiliary
base, before the CS build added them, and the current ``lip_csr`` has not been
laid out to the end. A run on the current map (20,711 cells) passed global
routing with +32.8 ps setup and +31.0 ps hold slack and was stopped in
detailed routing.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - cells after clock tree and hold repair
     - 16,606 (1,892 µm²)
   * - router DRC violations, unrouted nets
     - 0, 0
   * - worst setup slack, WC and BC
     - +132.0 ps and +621.3 ps, no negative slack
   * - worst hold slack, WC and BC
     - +56.7 ps and +26.9 ps, no negative slack
   * - wall time
     - 142 min

``make pnr`` printed ``passed`` for this run. No other unit has been laid out.
``make gls-csr`` passed with 53 checks on the synthesized ``lip_csr`` of that
same register map and has not been run on the current one.
