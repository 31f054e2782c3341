Layout
======

We place and route ``pln_top`` on ASAP7 with the OpenROAD flow scripts,
starting from the netlist that synthesis writes for the build. The design
settings are in ``syn/pnr/config.mk``, the constraints are those of
synthesis (``syn/constraints.sdc``), and the tool commands are in
``tools/``. ``make layout-small`` and ``make layout-large`` run the flow
through to GDS in ``build/pnr/<build>`` and print the figures of the routed
design. ``PNR_CORES`` sets the threads of the flow (3 by default).

A release signs off the small build with ``make pnr`` and synthesizes the
large build with ``make synth``. ``make pnr-large`` synthesizes the large
build and lays it out with the same settings, without the equivalence and
gate-level steps.

Settings
--------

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

We set the halo to 2 um instead of the platform's 10 um. Around register
files of 6 um by 17 um, a 10 um halo would take more area than the macros
themselves. 2 um is also the keep-out of the power grid around each macro.
The placer keeps the full halo on the pin side of each register file and
packs the other sides close.

The macro Liberty files of the platform hold one typical corner, so the RAMs
time the same at WC and BC, and they ask for 50 ps of hold time on their
data pins. The platform has no layout for the macros, and the GDS carries
them as empty cells.

The platform's FF library gives the XOR2 and XNOR2 cells one A-to-Y arc more
(a non-unate one) than its SS library. Static timing matches the arcs of the
two corners and leaves that extra arc out at BC, where the two unate arcs of
each cell are still timed.

Port timing
-----------

A neighbour of the block runs on the same clock and sees it after a tree
like our own, so it launches an input and captures an output that much after
the ideal edge. The constraints therefore count the early side of every
port from the clock at a state register of ``u_ctrl``, 30 ps after it on the
inputs and 20 ps of hold on the outputs. The late side is a fifth of the
period (375 ps), counted from the same pin on the inputs and from the ideal
edge on the outputs, which is the stricter choice there.

The early side must not be counted from the ideal edge, because hold repair
then delays every short input path by about the whole clock tree. A fixed
figure in its place fits one corner only, since the tree is much slower at
WC than at BC.

Floorplan and macros
--------------------

The flow's macro placer puts each RAM near the logic that uses it rather
than only on the die edge.

.. list-table:: Macros in the netlist of ``make synth``, commit ``ed84a53``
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
     - 22
     - 113
     - ``u_cpl`` records and next pointers (4 small, 48 large), ``u_fetch``
       buffer (12), ``u_xfer`` segment FIFOs (4), ``u_ctx`` I/O list and
       ``u_xfer`` binder wait queue (1 each small, 2 each large), and in the
       large build only the ``u_queue`` SQ and CQ state (9 each), the
       ``u_intr`` table (9) and the ``u_mbox`` forward queue (18)
   * - ``fakeregfile_64x64``
     - 8.4 x 28.0
     - 2
     - 7
     - ``u_xfer`` list rings (2), and in the large build only the ``u_ctx``
       state (5)

Sign-off
--------

``make pnr`` signs off the small build in five steps, each of which has a
target of its own:

.. list-table::
   :header-rows: 1

   * - Step
     - Target
     - Fails when
   * - Synthesis
     - ``make synth-small``
     - synthesis stops
   * - Layout through to GDS in ``build/pnr/small``
     - ``make layout-small``
     - a flow step fails, the router leaves a DRC violation, a net has an
       antenna violation, the routed wiring has an open or a dead end, or
       the worst setup or hold slack of the two corners is negative
   * - Equivalence of the routed netlist with the RTL
     - ``make equiv-small``
     - either proof ends without an answer or finds a difference
   * - Gate-level test from a random start
     - ``make gls-small``
     - the test fails or does not finish
   * - Gate-level start from unknown values
     - ``make xstart-small``
     - the test fails, a control output is unknown after reset, or an
       output of ``pln_top`` is neither checked nor listed as data

Every step runs even when an earlier one has failed, and a step whose input
is missing fails. Each run starts by removing the results of the last one,
so no step reads a stale input. The target prints one line for each step
with its time, and the figures of the routed design, and it fails when any
step fails. The summary is kept in ``build/signoff/small/summary.txt``.

The wiring check counts the opens and dead ends of the routed wires on the
final database, after the flow. The layout figures, with the DRC and
antenna counts of detailed routing, are read from the flow's reports by
``syn/pnr/summary.py``. A missing report fails the step.

Equivalence
~~~~~~~~~~~

The routed netlist is proved equal to the RTL in two proofs, which must
both pass:

- The RTL against the synthesized netlist. Synthesis writes the design at
  its inner stages beside the netlist, and the checker takes them as hints,
  which the proof needs to end within its budget. Registers may be merged or
  dropped, every power-up state of the netlist must act as one of the RTL,
  and an unknown value in the RTL may hold either value, so the netlist
  must agree whatever it holds.
- The synthesized netlist against the routed one, register by register.
  Layout adds the clock tree and buffers and resizes cells but keeps every
  register under its name.

The RAM macros are black boxes in both proofs and are compared at their
pins. Both proofs take the whole design, not unit by unit.

Gate-level simulation
~~~~~~~~~~~~~~~~~~~~~

The synthesized netlist of the small build runs the top-level testbench
and C model of the regression with the platform's RVT cell models, whose
timing blocks are left out, and with our own models of the RAM macros
(``rtl/macros``). We simulate it rather than the routed netlist because a
zero-delay run of the routed clock tree would race, and the routed netlist
is proved equal to it. The bound checkers and the unit probes of the
testbench are left out (``PLN_NETLIST``), since they reach into the RTL
hierarchy. The netlist's ``pln_top`` has no parameters, so
``dv/gls/filelist.sh`` declares the testbench's parameters on a copy of it.
The tests are listed in ``dv/gls/gls.list`` and ``dv/gls/xstart.list``.

- ``make gls-small`` starts every register of the cells from a random value,
  as the regression starts the RTL. The RAM contents start unknown.
- ``make xstart-small`` starts every register and RAM from unknown values.
  The checker ``dv/gls/tb_xcheck.sv`` fails the run at any clock edge after
  the first edge with ``rst_n`` low where a control output of ``pln_top`` is
  unknown. The control outputs are every valid, ready and flush request
  output, ``fw_irq`` and ``be_abort_req``. ``m_axi_wlast``, ``be_wr_last``
  and ``be_wr_err`` are checked only while their valid is asserted, because
  ``m_axi_wlast`` is carried in the write data register of ``pln_dma``,
  which has no reset. Every other output carries the payload of a channel,
  which is read only while its valid is asserted, and is listed in
  ``dv/gls/data_outputs.list``. Before the simulation,
  ``dv/gls/check_outputs.sh`` fails the run when an output of ``pln_top`` is
  neither checked nor listed there, or is both.

A gate-level test is given 5,400 s instead of the regression's 900 s,
because a netlist of cells runs slower than the RTL on a shared machine.

Figures
-------

The figures below are of the small build at commit ``565f071``, the RTL with
Zone Append and the port-level mends of the transfer unit, the DMA engine
and the mailbox, measured by ``make pnr`` in one run from a new layout. Timing
is the worst of the two corners. The large build was not laid out on this
commit. Release 1.0 (commit ``ed84a53``) gave 303.1 ps of setup slack,
14.0 ps of hold slack and 1,248 hold buffers on 28,689 um2 of cells, the RTL
with Dataset Management (commit ``1db13f2``) gave 415.1 ps, 2.8 ps and 900
hold buffers on 31,033 um2, and the RTL with Zone Append before the mends
(commit ``76e6d8b``) gave 390.1 ps, 2.5 ps and 1,284 hold buffers on
35,746 um2. No ECO or metal change has been made to any of these layouts.

.. list-table:: Sign-off of the small build, ``make pnr``, commit ``565f071``
   :header-rows: 1

   * - Figure
     - Small
     - Pass when
   * - Worst setup slack (WC)
     - 390.6 ps
     - at least 0
   * - Worst hold slack (BC)
     - 5.6 ps
     - at least 0
   * - Hold buffers (after the clock tree, after global routing)
     - 1,536 (586, 950)
     -
   * - Core area
     - 127,271 um2
     -
   * - Utilization (fill excluded)
     - 41.7%
     -
   * - Standard-cell area
     - 35,978 um2
     -
   * - Macro area
     - 17,123 um2
     -
   * - DRC violations after detailed routing
     - 0
     - 0
   * - Nets with antenna violations
     - 0
     - 0
   * - Opens and dead ends in the wiring
     - 0
     - 0
   * - Equivalence, RTL against the synthesized netlist
     - equivalent
     - equivalent
   * - Equivalence, synthesized against the routed netlist
     - equivalent
     - equivalent
   * - Gate-level test (``io_prp`` seed 8)
     - passed, 14 commands in 82,841 cycles
     - pass
   * - Start from unknown values (``io_basic`` seed 6)
     - passed, 36 commands in 78,993 cycles, none of the 31 checked outputs unknown
     - pass

The run took 10.2 minutes on a host shared with other runs (synthesis 1.4,
layout 6.1, equivalence 1.6, the two gate-level runs 1.1).

Hold repair
~~~~~~~~~~~

Both sides of the input delays count from the clock at a state register of
``u_ctrl`` (the reference pin of ``syn/constraints.sdc``). When the late
side counted from the ideal edge, the early side (30 ps after that pin) lay
past the late side (375 ps) as soon as the clock tree reached the register
more than 345 ps after the edge at WC. Static timing then took the late
value for both sides, and hold repair after global routing padded paths
that met hold until it reached its area limit, which took the small build
from about 1,000 to about 3,800 hold buffers. With both sides on the
reference pin the early side always lies before the late side, and the
hold buffers that remain pad endpoints that meet hold by a narrow margin
after global routing (Figures).

Not covered
-----------

- DRC beyond the router's own checks has not been run to the end, and the
  RAMs have no layout to check in any case.
- LVS was not run.
- The routed netlist was not simulated, and no gate-level run used
  back-annotated delays. Timing rests on static timing alone.
- The RAM macros are black boxes in the equivalence proofs. Their models
  are checked in simulation only.
- The large build was not laid out at the release commit or after it. It
  was last laid out by ``make pnr-large`` on commit ``f559848``, before SGL, the error
  unit, the complete mailbox, the walk engine and the present input delay
  budget, and its netlists were neither proved equivalent nor simulated.
- IR drop and power were not analysed beyond the flow's own report.
