Layout and sign-off
===================

The layout runs the stock OpenROAD flow on the IHP SG13G2 platform, starting
from the synthesis netlist rather than from the flow's own synthesis. The
small build is laid out whole with its SRAM macros. The large build is laid
out unit by unit from the same config and constraints, each unit with its
own macros. The tools that run each step and their versions are listed in
``tools/README.rst``.

The small build can also be laid out with its eleven units kept as modules.
Each unit is then synthesized alone with the ports of its text, the top's
own logic is synthesized with every unit a black box, and layout adds no
port to a module. This costs some area, but lets the routed netlist be
proved unit by unit where the whole is too large for one proof.

Set-up
------

The files in ``pnr/`` are read by the flow:

- ``config.mk`` sets the platform, the corners (``slow fast``), a hold
  margin of 0.2 ns, the core utilization and placement density, and the
  fill cells. It reads the SRAM cells that the netlist instantiates and
  adds their LEF, GDS and Liberty (slow, typical and fast) to the flow.
  Macros are placed automatically with a halo of 20 um.
- ``dln_top.sdc`` is the one set of constraints for every run: the 64 MHz
  clock on ``clk``, and separate minimum (0.5 ns) and maximum (5.0 ns) input
  and output delays on every other port, so that it applies to dln_top and
  to each unit alike. It holds no timing exception.
- ``pdn.tcl`` builds the core grid (Metal1 rails, TopMetal1 and TopMetal2
  straps and ring) and a grid over each macro. The macros bring ``VDD!``,
  ``VDDARRAY!`` and ``VSS!`` up on vertical Metal4 straps, so horizontal
  Metal5 stripes cross them and connect to TopMetal1. ``VDD!`` and
  ``VDDARRAY!`` both join VDD.
- ``floorplan_pre.tcl`` and ``floorplan_post.tcl`` keep the asynchronous
  reset pins out of the floorplan's timing repair and restore them before
  the constraints are written. The reset tree is not buffered until
  placement, so the repair would otherwise chase recovery paths that the
  later stages fix by buffering. The pins are found at every level of the
  hierarchy, so that the same holds inside kept units.
- ``final_post.tcl`` writes ``signoff.rpt`` after the final extraction: the
  worst setup and hold slack of each path group at each corner, and the
  number of signal nets with two or more pins that carry no wire.
- ``summary.py`` reads ``signoff.rpt``, the router's violation count and
  the final report, and prints a pass or fail table with the cells after
  layout, the macros and the die side. A missing report or a figure it
  cannot read fails the run.
- ``pick_modules.py`` copies named modules out of a netlist, for the unit
  by unit proofs.

Targets
-------

None of these run in CI. Every output goes under ``build/pnr/``.

.. list-table::
   :header-rows: 1

   * - Target
     - What it checks
   * - ``make pnr``
     - Synthesis, layout and sign-off of the small build: every net routed,
       no router DRC violation, no negative setup or hold slack at the slow
       and fast corners at 64 MHz, and an equivalence proof of the routed
       netlist against the RTL with the macros compared at their pins
   * - ``make pnr-units``
     - The same for each unit of the large build in turn; the unit's ports
       are constrained as the top's are, by the same SDC
   * - ``make pnr-unit UNIT=dln_fe``
     - The same for one unit of the large build
   * - ``make pnr-small-units``
     - The small build laid out with its units kept, and proved unit by
       unit: the whole routed netlist against the synthesis netlist, each
       unit's synthesis module against the unit's RTL at the small build's
       parameters, and the top's own logic with the units as black boxes
   * - ``make gates``
     - The small build's synthesis netlist with the kit's cell and SRAM
       models in the simulator: ``top_e2e_1k`` (``dv/top/tb_gates.f``), and
       ``dv/gates/tb_reset_x.sv``, which starts every register at X, holds
       reset for 8 cycles and checks that tvalid, tlast, tuser, irq, pready
       and pslverr are known in reset and for 200 cycles after it

The gate-level bench defines ``DLN_GATE_LEVEL``, which leaves out the one
measurement of ``dv/top/tb.sv`` that reads signals inside the design.

The routed netlist is proved equal to its RTL in two proofs, and both must
pass:

- the synthesis netlist against the RTL, guided by the stages that
  synthesis writes, with rst_n held low for the first 4 cycles, because
  synthesis takes the reset to be asserted at the start, and with an X of
  the RTL treated as a don't-care;
- the routed netlist against the synthesis netlist, register by register
  from the first cycle.

The reference is written from the RTL with the same defines as the
synthesis. A single proof from the RTL straight to the routed netlist is
guided only as far as the synthesis netlist, and it left the large
arithmetic cones of dln_chest open after layout had resized and rebuilt
them.

For the unit by unit proof, the whole routed netlist is proved against the
synthesis netlist, every unit's module is taken out of the synthesis
netlist and proved against the unit's RTL at the small build's
``FFT_MAX_LOG2``, and the top's own logic (reset synchronizer and wiring)
is proved with the units as black boxes. The stages of the whole run are
flat, so a unit's proof is guided by the stages of the unit synthesized
alone with the same options. The thirteen proofs together cover the small
build, but the claim that they add up to the whole rests on the kept
module ports and is not itself proved.

Results
-------

Every unit of the large build was laid out and proved with ``make
pnr-unit`` (4 cores, on a machine shared with other jobs), each on its first
attempt with the same config and SDC, on RTL equal to this tree's. Each
proof ran in two steps, the routed netlist against the synthesis netlist
register by register and the synthesis netlist against the RTL with rst_n
held low for 4 cycles, and both ended with exit 0 in every run of the table.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells after layout
     - Macros
     - Die side (mm)
     - Setup slack, slow / fast (ns)
     - Hold slack, slow / fast (ns)
     - Router DRC, unrouted nets
     - Equivalence
   * - dln_fe
     - 28,245
     - 0
     - 0.78
     - 1.223 / 6.503
     - 0.372 / 0.188
     - 0, 0
     - proved
   * - dln_pre
     - 39,587
     - 14
     - 1.38
     - 1.735 / 6.800
     - 0.193 / 0.124
     - 0, 0
     - proved
   * - dln_sig
     - 23,443
     - 2
     - 0.78
     - 4.829 / 5.118
     - 0.234 / 0.176
     - 0, 0
     - proved
   * - dln_gi
     - 42,848
     - 0
     - 0.96
     - 1.915 / 3.927
     - 0.339 / 0.169
     - 0, 0
     - proved
   * - dln_sync
     - 18,415
     - 0
     - 0.64
     - 1.634 / 6.717
     - 0.282 / 0.195
     - 0, 0
     - proved
   * - dln_fft
     - 60,653
     - 24
     - 3.55
     - 2.142 / 7.767
     - 0.365 / 0.012
     - 0, 0
     - proved
   * - dln_pmap
     - 21,938
     - 3
     - 0.93
     - 3.568 / 4.879
     - 0.274 / 0.183
     - 0, 0
     - proved
   * - dln_chest
     - 76,415
     - 6
     - 1.68
     - 2.672 / 4.644
     - 0.396 / 0.151
     - 0, 0
     - proved
   * - dln_trk
     - 50,566
     - 4
     - 1.26
     - 1.671 / 4.588
     - 0.589 / 0.144
     - 0, 0
     - proved
   * - dln_fdi
     - 23,050
     - 17
     - 2.75
     - 2.794 / 4.293
     - 0.520 / 0.129
     - 0, 0
     - proved
   * - dln_csr
     - 17,110
     - 0
     - 0.62
     - 4.417 / 7.867
     - 0.321 / 0.190
     - 0, 0
     - proved

Each unit's run, from synthesis to both proofs, took a few minutes (about
3 for dln_csr).

A single proof of dln_chest from the RTL to the routed netlist gives no
answer (8,478 points open after an hour with no reset named, 268 after 40
minutes with rst_n held low). The points left open are the data inputs of
the interpolator's segment registers, cones of some 23,000 gates
that the synthesis stages did not guide through the logic that layout had
resized and rebuilt. Split at the synthesis netlist, both steps take about
a minute.

The small build was laid out with its units kept (``make
pnr-small-units``) on RTL equal to this tree's, on its first attempt, in
about 21 minutes for synthesis, layout and the proofs with 4 cores on a
loaded machine:

.. list-table::
   :header-rows: 1

   * - Run
     - Cells after layout
     - Macros
     - Die side (mm)
     - Setup slack, slow / fast (ns)
     - Hold slack, slow / fast (ns)
     - Router DRC, unrouted nets
   * - small build, units kept
     - 415,070
     - 62
     - 4.02
     - 2.029 / 7.071
     - 0.231 / 0.111
     - 0, 0

Every proof of the same run ended with exit 0:

.. list-table::
   :header-rows: 1

   * - Module
     - Proof
   * - dln_fe
     - proved
   * - dln_pre
     - proved
   * - dln_sig
     - proved
   * - dln_gi
     - proved
   * - dln_sync
     - proved
   * - dln_fft
     - proved
   * - dln_pmap
     - proved
   * - dln_chest
     - proved
   * - dln_trk
     - proved
   * - dln_fdi
     - proved
   * - dln_csr
     - proved
   * - dln_top, units as black boxes
     - proved
   * - whole routed netlist against the synthesis netlist, register by register
     - proved

Each unit is synthesized alone with its own stages, which guide its proof,
and the top with every unit a black box. With every unit built in place
inside one flat synthesis of the top, the stages do not lead the checker
through dln_chest's and dln_fe's modules (no answer in 5 minutes, and for
dln_fe none after an hour).
The claim that the module proofs add up to the whole rests on the kept
module ports, and is not itself proved.

A routed module cannot be proved alone against its synthesis module. Output
bits that the top leaves unconnected (bit 47 of ``sync_fill_desc``, for
example) are dead logic at the top, and layout removed their drivers inside
the module, so the routed module leaves those outputs undriven. Keeping the
module ports does not stop this, and the checker refuses to compare an
undriven output (seven of the twelve modules). This is why the second step
is made on the whole netlist, where it is quick.

``make gates`` was run on RTL equal to this tree's. The reset check
passed, with every control output known in and after reset, and
``top_e2e_1k`` passed on the small build's synthesis netlist with 25,579
checks, no error, 686,813 cycles and an MER of 28.82 dB against 29.02 dB,
the same figures as the RTL.

Not run: the flat small build (``make pnr``) on any tree, KLayout's DRC
and LVS on the merged GDS, and a gate-level run of the routed netlist with
delays.
