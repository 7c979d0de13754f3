Layout and sign-off
===================

The layout runs the stock OpenROAD flow on the IHP SG13G2 platform, starting
from the synthesis netlist rather than from the flow's own synthesis. The
small build is laid out whole with its SRAM macros. The large build is laid
out unit by unit from the same config and constraints, each unit with its
own macros. The tools that run each step and their versions are listed in
``tools/README.rst``.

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
  later stages fix by buffering.
- ``final_post.tcl`` writes ``signoff.rpt`` after the final extraction: the
  worst setup and hold slack of each path group at each corner, and the
  number of signal nets with two or more pins that carry no wire.
- ``summary.py`` reads ``signoff.rpt`` and the router's violation count
  and prints a pass or fail table. A missing report or a figure it cannot
  read fails the run.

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
   * - ``make gates``
     - The small build's synthesis netlist with the kit's cell and SRAM
       models in the simulator: ``top_e2e_1k`` (``dv/top/tb_gates.f``), and
       ``dv/gates/tb_reset_x.sv``, which starts every register at X, holds
       reset for 8 cycles and checks that tvalid, tlast, tuser, irq, pready
       and pslverr are known in reset and for 200 cycles after it

The gate-level bench defines ``DLN_GATE_LEVEL``, which leaves out the one
measurement of ``dv/top/tb.sv`` that reads signals inside the design. The
equivalence check uses the hints of the synthesis run and treats an X of the
RTL as a don't-care. Its reference is written from the RTL with the same
defines as the synthesis.

Results
-------

These figures are from runs on 2026-12-21 of the steps that ``make pnr``
and ``make pnr-units`` chain (synthesis, layout, summary, equivalence), each
started on its own. Every layout below closed on its first attempt with the
same config and SDC, and every unit of the large build was laid out. The
large build was not laid out whole.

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
   * - small build, whole
     - 371,404
     - 62
     - 3.91
     - 0.552 / 6.372
     - 0.635 / 0.095
     - 0, 0
     - no answer (exit 2), twice
   * - dln_fe
     - 22,465
     - 0
     - 0.70
     - 3.249 / 7.693
     - 0.342 / 0.182
     - 0, 0
     - still running at the deadline
   * - dln_pre
     - 33,560
     - 14
     - 1.33
     - 2.657 / 7.188
     - 0.220 / 0.151
     - 0, 0
     - proved
   * - dln_sig
     - 23,279
     - 2
     - 0.78
     - 4.825 / 5.117
     - 0.223 / 0.167
     - 0, 0
     - proved
   * - dln_gi
     - 33,936
     - 0
     - 0.86
     - 1.553 / 3.760
     - 0.275 / 0.180
     - 0, 0
     - proved
   * - dln_sync
     - 14,589
     - 0
     - 0.58
     - 1.610 / 4.356
     - 0.306 / 0.197
     - 0, 0
     - proved
   * - dln_fft
     - 59,637
     - 24
     - 3.55
     - 2.677 / 7.484
     - 0.470 / 0.011
     - 0, 0
     - proved
   * - dln_pmap
     - 10,786
     - 3
     - 0.79
     - 4.638 / 5.040
     - 0.210 / 0.192
     - 0, 0
     - proved
   * - dln_chest
     - 75,725
     - 6
     - 1.68
     - 2.562 / 4.446
     - 0.451 / 0.121
     - 0, 0
     - no answer (exit 2), 8,478 points open
   * - dln_trk
     - 48,252
     - 4
     - 1.24
     - 2.061 / 4.596
     - 0.400 / 0.149
     - 0, 0
     - proved
   * - dln_fdi
     - 12,228
     - 17
     - 2.71
     - 3.501 / 4.558
     - 0.545 / 0.102
     - 0, 0
     - proved
   * - dln_csr
     - 17,067
     - 0
     - 0.61
     - 3.345 / 4.563
     - 0.298 / 0.195
     - 0, 0
     - proved

The small build grew from 282,525 cells before layout to 371,404 after it.
Clock tree synthesis left a skew of about 1.8 ns across its 36,423 clock
sinks, and timing repair added 85,227 buffers, 60,952 of them for hold
right after the clock tree, where repair stopped at its buffer limit; the
remaining hold violations were cleared after global routing. The power
grid analysis found every shape of VDD and VSS connected, with a worst IR
drop of 31 mV, although pdngen warned of 26 narrow channels between macros.

The small build's equivalence was not decided. A first run, naming no
reset, ended with no answer after its hour; the checker was stopped twice on
the way by the machine running out of memory and restarted itself. A second
run, holding rst_n low for 4 cycles with a budget of 40 minutes, also ended
with no answer (the checker found no relation between the registers). A
failed or undecided proof fails ``make pnr``, so the small build's sign-off
stays open until it is proved, for example unit by unit.

On the small build's synthesis netlist, ``top_e2e_1k`` passed with 25,573
checks, no error and 686,813 cycles, the same figures as the RTL. The reset
check fails: ``m_axis_tlast`` and ``m_axis_tuser`` are X in reset and after
it, on the RTL as on the netlist, because the output holding register of
``dln_fdi_out`` has no reset. tvalid, irq, pready and pslverr are known.

Not run: KLayout's DRC and LVS on the merged GDS, and a gate-level run of
the routed netlist with delays.
