Layout
======

We place and route ``pln_top`` on ASAP7 with the OpenROAD flow scripts,
starting from the netlist that synthesis writes for the build.
``make pnr-small`` and ``make pnr-large`` synthesize the build, run the flow
through to GDS in ``build/pnr/small`` or ``build/pnr/large``, and print the
figures of the routed design. ``make pnr`` runs both builds. The design
settings are in ``syn/pnr/config.mk`` and the constraints are those of
synthesis (``syn/constraints.sdc``). The tool commands are in ``tools/``.

The target fails when a step of the flow fails or when detailed routing
leaves DRC violations. A timing miss does not fail it, so the printed slacks
must be read.

Setup
-----

.. list-table::
   :header-rows: 1

   * - Item
     - Setting
   * - Standard cells
     - RVT, without the cells that the platform bars (as in synthesis)
   * - Corners
     - WC (SS, 0.63 V, 100 C) for setup and BC (FF, 0.77 V, 25 C) for hold,
       both timed in every step
   * - Core
     - square, 40% utilization, 2 um margin
   * - Macro halo
     - 2 um
   * - Placement density
     - 0.55
   * - Routing layers
     - M2 to M7, clock from M4
   * - Power grid
     - the platform's own, M1 and M2 rails, M5 and M6 straps, macro pins
       strapped from M4 to M5
   * - Parasitics of the final figures
     - extracted from the routed wires

The core is sized by utilization rather than by a fixed outline, so the same
settings serve both builds.

The macro Liberty files of the platform hold one typical corner, so the RAMs
time the same at WC and BC. The platform has no layout for them either, and
the GDS carries them as empty cells.

The platform's FF library gives the XOR2 and XNOR2 cells one A-to-Y arc more
(a non-unate one) than its SS library. Static timing matches the arcs of the
two corners and leaves that extra arc out at BC, where the two unate arcs of
each cell are still timed.

Floorplan
---------

The small build has a die of 333 um by 333 um (108,362 um2 of core) and the
large build one of 402 um by 402 um (158,023 um2). The flow's macro placer
puts each RAM near the logic that uses it rather than on the die edge only.
In the small build:

- The stage banks fill the lower left corner and the left edge.
- The context entry RAM and the fetch buffers sit on the right edge.
- The transfer unit's PRP rings and segment FIFOs sit on the bottom edge.
- The completion unit's record and next-pointer register files form a block
  across the middle of the core.

In the large build the stage banks form a row along the top edge, the ten
context entry RAMs fill the lower right, and the register files of the
completion, queue and interrupt units line the left side.

.. list-table:: Macros
   :header-rows: 1

   * - Macro
     - Size (um)
     - Small
     - Large
     - Used in
   * - ``fakeram_256x128``
     - 16.7 x 84.0
     - 8
     - 8
     - ``u_stage`` banks
   * - ``fakeram7_64x256``
     - 33.3 x 46.8
     - 2
     - 10
     - ``u_ctx`` entry RAM
   * - ``fakeregfile_32x46``
     - 6.1 x 16.8
     - 64
     - 91
     - ``u_cpl`` records (32) and next pointers (16), ``u_fetch`` buffer
       (12), ``u_xfer`` segment FIFOs (4), and in the large build only the
       ``u_queue`` SQ and CQ state (9 each) and the ``u_intr`` table (9)
   * - ``fakeregfile_64x64``
     - 8.4 x 28.0
     - 2
     - 7
     - ``u_xfer`` PRP rings (2), and in the large build only the ``u_ctx``
       state (5)

We set the halo to 2 um instead of the platform's 10 um. Around register
files of 6 um by 17 um, a 10 um halo would take more area than the macros
themselves. 2 um is also the keep-out of the power grid around each macro.
The placer keeps the full halo on the pin side of each register file and
packs the other sides close.

Results
-------

Every figure below was measured by ``make pnr`` on commit ``ef376dd``, with
the netlists that it synthesized from the same tree. Each build takes 7 to 13
minutes on 3 threads, synthesis included, depending on the load of the
machine. Two runs of the same tree gave the same figures.

.. list-table:: After routing
   :header-rows: 1

   * - Figure
     - Small
     - Large
   * - Worst setup slack (WC)
     - 266.6 ps
     - 372.1 ps
   * - Setup total negative slack
     - 0 ps
     - 0 ps
   * - Worst hold slack (BC)
     - 13.0 ps
     - 11.7 ps
   * - Hold total negative slack
     - 0 ps
     - 0 ps
   * - Core area
     - 108,362 um2
     - 158,023 um2
   * - Utilization (fill excluded)
     - 42.3%
     - 42.1%
   * - Standard-cell area
     - 24,474 um2
     - 28,858 um2
   * - Macro area
     - 21,353 um2
     - 37,731 um2
   * - Clock skew (WC)
     - 46 ps
     - 49 ps
   * - Routed wire length
     - 1.31 m
     - 1.73 m
   * - DRC violations after detailed route
     - 0
     - 0
   * - Antenna violations
     - 0
     - 0

The standard-cell area grows 11% (small) and 13% (large) over synthesis with
the clock tree, the taps, the tie cells and the buffers of timing repair.

In the small build the worst setup path at WC runs from the ``m_axi_bvalid``
port to the outstanding count of ``u_dma/u_b``. It passes a chain of hold
buffers and still has 266 ps to spare. In the large build it runs inside
``u_queue`` from ``c_avail`` to ``credit``. The worst hold path at BC ends on
a RAM clock pin in both builds (the context entry RAM in the small build, a
completion record register file in the large one), where the Liberty asks
for 50 ps of hold time.

Hold repair inserts 9,410 buffers in the small build (6,184 after the clock
tree and 3,226 after global routing) and 14,404 in the large one. Of these,
6,074 (small) and 7,627 (large) sit on paths that leave an input port through
at most one gate. The port budgets count from the ideal clock edge (40 ps
early), while the registers behind the ports see a clock tree of 190 to
230 ps at BC, so each such path is delayed by about that much. The
constraints hold no clock latency for the ports, and we have left them as
they are.

Not covered
-----------

- DRC beyond the router's own checks has not been run to the end. The
  flow's KLayout deck was started by hand on the small build's GDS and was
  stopped after 25 minutes, still in its first rules. The RAMs have no
  layout to check in any case.
- LVS was not run.
- The routed netlist has not been proved equivalent to the RTL or simulated.
- IR drop and power were not analysed beyond the flow's own report.
