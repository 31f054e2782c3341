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

The small build has a die of about 316 um by 316 um (97,503 um2 of core)
and the large build one of about 402 um by 402 um (158,087 um2). The flow's macro placer
puts each RAM near the logic that uses it rather than on the die edge only.
In the small build:

- The stage banks fill the lower left corner and the left edge.
- The context entry RAM and the fetch buffers sit on the right edge.
- The transfer unit's PRP rings and segment FIFOs sit on the bottom edge.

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
     - 20
     - 91
     - ``u_cpl`` records and next pointers (4 small, 48 large), ``u_fetch``
       buffer (12), ``u_xfer`` segment FIFOs (4), and in the large build only
       the ``u_queue`` SQ and CQ state (9 each) and the ``u_intr`` table (9)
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

Every figure below was measured by ``make pnr`` on commit ``04f4826``, with
the netlists that it synthesized from the same tree. Each build takes 7 to 13
minutes on 3 threads, synthesis included, depending on the load of the
machine. Two runs of the same tree gave the same figures.

.. list-table:: After routing
   :header-rows: 1

   * - Figure
     - Small
     - Large
   * - Worst setup slack (WC)
     - 419.5 ps
     - 336.4 ps
   * - Setup total negative slack
     - 0 ps
     - 0 ps
   * - Worst hold slack (BC)
     - 15.9 ps
     - 18.0 ps
   * - Hold total negative slack
     - 0 ps
     - 0 ps
   * - Core area
     - 97,503 um2
     - 158,087 um2
   * - Utilization (fill excluded)
     - 42.1%
     - 42.1%
   * - Standard-cell area
     - 24,209 um2
     - 28,806 um2
   * - Macro area
     - 16,859 um2
     - 37,731 um2
   * - Clock skew (WC)
     - 43 ps
     - 55 ps
   * - Routed wire length
     - 1.14 m
     - 1.74 m
   * - DRC violations after detailed route
     - 0
     - 0
   * - Antenna violations
     - 0
     - 0

The standard-cell area grows 9% (small) and 13% (large) over synthesis with
the clock tree, the taps, the tie cells and the buffers of timing repair.

Both builds keep more than 330 ps of setup slack at WC after routing. The
worst hold path at BC ends on
a completion record register file of ``u_cpl`` in both builds, where the
Liberty asks for 50 ps of hold time.

Hold repair inserts 7,705 buffers in the small build (4,687 after the clock
tree and 3,018 after global routing) and 10,663 in the large one (6,413 and
4,250). On the earlier run of commit ``ef376dd``, about two thirds of them
sat on paths that leave an input port through at most one gate. The port budgets count from the ideal clock edge (40 ps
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
