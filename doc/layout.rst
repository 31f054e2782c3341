Layout
======

We place and route ``pln_top`` on ASAP7 with the OpenROAD flow scripts,
starting from the netlist that synthesis writes for the build. ``make pnr``
signs off the small build whole, in five steps that each have a target of
their own:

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
     - the test fails, or a control output is unknown after reset

Every step runs even when an earlier one has failed, and a step whose
input is missing fails. The target prints one line for each step with its
time, and the figures of the routed design, and it fails when any step
fails. The summary is kept in ``build/signoff/small/summary.txt``.

``make pnr-large`` synthesizes the large build and lays it out with the same
settings, without the equivalence and gate-level steps. A release signs off
the small build with ``make pnr`` and synthesizes the large build with
``make synth``. The design settings are in ``syn/pnr/config.mk``, the
constraints are those of synthesis (``syn/constraints.sdc``), and the tool
commands are in ``tools/``.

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

The small build has a die of about 350 um by 350 um (119,906 um2 of core)
at commit ``65246d1``. The large build had one of about 402 um by 402 um
(158,087 um2) at commit ``f559848``. The flow's macro placer
puts each RAM near the logic that uses it rather than on the die edge only.
In the small build of ``f559848``:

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
     - 22
     - 91
     - ``u_cpl`` records and next pointers (4 small, 48 large), ``u_fetch``
       buffer (12), ``u_xfer`` segment FIFOs (4), and in the small build
       the ``u_ctx`` I/O list and the ``u_xfer`` binder wait queue (1 each),
       and in the large build the ``u_queue`` SQ and CQ state (9 each) and
       the ``u_intr`` table (9)
   * - ``fakeregfile_64x64``
     - 8.4 x 28.0
     - 2
     - 7
     - ``u_xfer`` PRP rings (2), and in the large build only the ``u_ctx``
       state (5)

The small column counts the macros of ``65246d1`` and the large column
those of ``f559848``.

We set the halo to 2 um instead of the platform's 10 um. Around register
files of 6 um by 17 um, a 10 um halo would take more area than the macros
themselves. 2 um is also the keep-out of the power grid around each macro.
The placer keeps the full halo on the pin side of each register file and
packs the other sides close.

Results
-------

``make pnr`` was last run whole on commit ``a4e7ffb``, which holds every
unit of the release. Synthesis, layout and both equivalence proofs passed
there in one run (10.1, 14.4 and 2.7 minutes on a loaded machine). Its two
gate-level steps failed to compile, because two binder tests probed the
unit hierarchy, which a netlist does not keep. Those probes are now left
out of the gate-level testbench (``PLN_NETLIST``), and ``make gls-small``
and ``make xstart-small`` then passed on the same netlist: ``io_prp`` seed
8 with 14 commands in 82,673 cycles, and ``io_basic`` seed 6 with 36
commands and 79,276 cycles checked with no unknown control output. The
small column of the table after routing is of that run.

Before that, the small build was synthesized and laid out on commit ``65246d1``, which
holds SGL, the error unit and the complete mailbox, and the equivalence and
gate-level figures below are of the same netlists. ``make pnr`` was then run
whole on commit ``67b99d0``, whose RTL, constraints and layout settings are
those of ``65246d1``. It wrote the same synthesized netlist, gave the same
figures after routing, and passed every step. The large build was last
measured by ``make pnr-large`` on commit ``f559848``, before SGL, the error
unit and the complete mailbox were merged, and has not been laid out since.

.. list-table:: ``make pnr`` on commit ``67b99d0``, 3 threads, machine heavily loaded
   :header-rows: 1

   * - Step
     - Result
     - Time
   * - Synthesis
     - pass
     - 10.1 min
   * - Layout
     - pass
     - 28.2 min
   * - Equivalence
     - pass
     - 6.9 min
   * - Gate-level test from a random start
     - pass
     - 1.3 min
   * - Gate-level start from unknown values
     - pass
     - 1.1 min

The machine was shared, with a load average of 40 to 75 on 8 cores, so the
times vary by several times between runs. The first layout of ``65246d1``
took 43 minutes and its synthesis 2.

.. list-table:: After routing
   :header-rows: 1

   * - Figure
     - Small (``a4e7ffb``)
     - Small (``65246d1``)
     - Large (``f559848``)
   * - Worst setup slack (WC)
     - 417.7 ps
     - 294.3 ps
     - 438.7 ps
   * - Setup total negative slack
     - 0 ps
     - 0 ps
     - 0 ps
   * - Worst hold slack (BC)
     - 6.5 ps
     - 8.0 ps
     - 15.0 ps
   * - Hold total negative slack
     - 0 ps
     - 0 ps
     - 0 ps
   * - Core area
     - 123,087 um2
     - 119,906 um2
     - 158,066 um2
   * - Utilization (fill excluded)
     - 41.9%
     - 41.6%
     - 41.9%
   * - Standard-cell area
     - 34,535 um2
     - 32,784 um2
     - 28,447 um2
   * - Macro area
     - 17,063 um2
     - 17,063 um2
     - 37,731 um2
   * - Clock skew (WC)
     - 41 ps
     - 47 ps
     - 32 ps
   * - Routed wire length
     - 1.71 m
     - 1.63 m
     - 1.70 m
   * - DRC violations after detailed route
     - 0
     - 0
     - 0
   * - Antenna violations
     - 0
     - 0
     - 0
   * - Opens and dead ends in the wiring
     - 0
     - 0
     - not counted
   * - Hold buffers (after the clock tree, after global routing)
     - 3,785 (334, 3,451)
     - 964 (96, 868)
     - 5,506 (715, 4,791)

The standard-cell area of the small build grows 7.1% over synthesis
(32,237 um2 on ``a4e7ffb``) with the clock tree, the taps, the tie cells and
the buffers of timing repair. Hold repair on ``a4e7ffb`` added four times
the buffers of ``65246d1``, almost all after global routing, for a design
that grew by about 4% in cells. We have not found out why.

The worst setup path of the small build runs inside ``u_queue``, from the
credit counter of the flow control to its credit register. The worst hold
path at BC ends on a data pin of the context entry RAM of ``u_ctx``,
launched from the first decode stage. The Liberty of the RAM macros asks for
50 ps of hold time.

Port timing and hold repair
---------------------------

A neighbour of the block runs on the same clock and sees it after a tree
like our own, so it launches an input and captures an output that much
after the ideal edge. The constraints count the early side of every port
from the clock at a register of ``u_ctrl`` (the controller state), 30 ps
after it on the inputs and 20 ps of hold on the outputs. In the routed
small build that pin sees the clock 164 ps after the edge at BC and 283 ps
at WC. The late side of the ports still counts from the ideal edge, with a
fifth of the period, as before.

With the early side counted from the ideal edge (40 ps on the inputs),
every short input path was delayed by about the whole tree in hold repair.
We first tried a fixed figure instead, the shortest insertion delay at BC
of the earlier routed tree (190 ps) plus 30 ps on the inputs and plus 20 ps
on the outputs. That removed the padding at BC, but the tree takes 331 to
350 ps at WC, where the same input paths then failed hold by up to 88 ps
and were padded again. A fixed figure fits one corner only, so we count
from a clock pin of the tree.

.. list-table:: Hold repair in the small build
   :header-rows: 1

   * - Figure
     - Ideal edge (``04f4826``)
     - Fixed 220 ps
     - Register clock (``f559848``)
   * - Hold buffers after the clock tree
     - 4,687
     - 2,373
     - 381
   * - Hold buffers after global routing
     - 3,018
     - 2,952
     - 810
   * - Hold buffers in all
     - 7,705
     - 5,325
     - 1,191
   * - Of these, behind an input port
     - about two thirds
     - 919
     - 1
   * - Worst setup slack
     - 419.5 ps
     - 422.5 ps
     - 421.9 ps
   * - Worst hold slack
     - 15.9 ps
     - 11.8 ps
     - 11.4 ps

A buffer counts as behind an input port when its input traces back to the
port through buffers and at most one single-input gate. The share in the
first column comes from the earlier run of commit ``ef376dd``, counted by
paths that leave an input port through at most one gate.

In the run of ``f559848``, 73 endpoints failed hold after the clock tree,
the worst on the data pins of the context entry RAM and the completion
record register files, whose Liberty asks for 50 ps of hold time. After
global routing no endpoint failed hold, and the 810 buffers of that step
pad 950 endpoints that met it by a narrow margin. The worst port slacks of
the routed small build are these:

.. list-table:: Worst hold slack at the ports, small build
   :header-rows: 1

   * - Ports
     - BC
     - WC
   * - Inputs
     - 23.1 ps
     - 30.7 ps
   * - Outputs
     - 31.0 ps
     - 81.5 ps

In the large build the pin sees the clock 225 ps after the edge at BC and
401 ps at WC. At WC that is later than the late input budget (375 ps from
the edge), and static timing then also takes 375 ps as the early arrival of
the inputs, which is the safer side for hold.

.. list-table:: Hold repair in the large build
   :header-rows: 1

   * - Figure
     - Ideal edge (``04f4826``)
     - Register clock (``f559848``)
   * - Hold buffers after the clock tree
     - 6,413
     - 715
   * - Hold buffers after global routing
     - 4,250
     - 4,791
   * - Hold buffers in all
     - 10,663
     - 5,506
   * - Of these, behind an input port
     -
     - 385
   * - Worst setup slack
     - 336.4 ps
     - 438.7 ps
   * - Worst hold slack
     - 18.0 ps
     - 15.0 ps

After the clock tree, 400 endpoints of the large build failed hold by up to
57 ps, the worst on a write address register of the firmware port
(``u_mbox``), which is fed by an input. After global routing 144
endpoints failed by up to 21 ps. The first 1,509 buffers of that step fixed
them, and the other 3,282 raised the worst hold slack from 6 ps to 18 ps.
The worst port slacks of the routed large build are these:

.. list-table:: Worst hold slack at the ports, large build
   :header-rows: 1

   * - Ports
     - BC
     - WC
   * - Inputs
     - 77.3 ps
     - 109.7 ps
   * - Outputs
     - 34.8 ps
     - 83.4 ps

Equivalence
-----------

The routed netlist is proved equal to the RTL in two proofs of the
equivalence checker, which both must pass:

- The RTL against the synthesized netlist. Synthesis writes the design at
  its inner stages beside the netlist, and the checker takes them as hints.
  Registers may be merged or dropped, every power-up state of the netlist
  must act as one of the RTL, and an unknown value in the RTL may hold
  either value, so the netlist must agree whatever it holds.
- The synthesized netlist against the routed one, register by register.
  Layout adds the clock tree and buffers and resizes cells but keeps every
  register under its name.

The RAM macros are black boxes in both proofs and are compared at their
pins. Synthesis keeps the polarity of every register, which the proofs
need. Both proofs take the whole design, not unit by unit.

.. list-table:: Equivalence of the small build, commit ``65246d1``
   :header-rows: 1

   * - Proof
     - Registers
     - Macros
     - Result
     - Time
   * - RTL against the synthesized netlist
     - 52,003 bits in the RTL, 49,391 in the netlist
     - 34
     - equivalent
     - 5 to 12 min
   * - Synthesized against routed netlist
     - 49,391 paired
     - 34
     - equivalent
     - 1 to 3 min

With one cell of the routed netlist changed by hand (an AND2 made an OR2 in
``u_bar``), the second proof reports the netlists as not equivalent.

Without the hints the first proof had not ended after its 30 minute budget,
with about 15,000 compare points still open. A direct proof of the RTL
against the routed netlist, with the same hints, also passed, in
21 minutes. ``make equiv-small`` runs the two shorter proofs.

Gate-level simulation
---------------------

The synthesized netlist of the small build runs the top-level testbench
and C model of the regression with the platform's RVT cell models, whose
timing blocks are left out, and with our own models of the RAM macros
(``rtl/macros``). We simulate it rather than the routed netlist because a
zero-delay run of the routed clock tree would race, and the routed netlist
is proved equal to it. The bound checkers are left out, since
they reach into the RTL hierarchy. The netlist's ``pln_top`` has no
parameters, so ``dv/gls/filelist.sh`` declares the testbench's parameters
on a copy of it. The tests are listed in ``dv/gls/gls.list`` and
``dv/gls/xstart.list``.

- ``make gls-small`` starts every register of the cells from a random value,
  as the regression starts the RTL. The RAM contents start unknown.
- ``make xstart-small`` starts every register and RAM from unknown values.
  The checker ``dv/gls/tb_xcheck.sv`` fails the run at any clock edge after
  the first edge with ``rst_n`` low where a valid, ready or flush request
  output, ``fw_irq`` or ``be_abort_req`` is unknown. ``m_axi_wlast``,
  ``be_wr_last`` and ``be_wr_err`` are checked only while their valid is
  asserted. ``m_axi_wlast`` is carried in the write data register of
  ``pln_dma``, which has no reset, and it was unknown throughout
  ``reg_reset``, which sends no write.

.. list-table:: Gate-level runs of the small build, commit ``65246d1``
   :header-rows: 1

   * - Target
     - Test and seed
     - Result
     - Cycles
     - Time
   * - ``make gls-small``
     - ``io_prp`` 8
     - passed, 14 commands
     - 82,957
     - 1.3 to 9.3 min
   * - ``make xstart-small``
     - ``io_basic`` 6
     - passed, 36 commands, no cycle with an unknown control output
     - 78,745
     - 1.1 to 8.2 min

A gate-level test is given 5,400 s instead of the regression's 900 s,
because the runs above took up to 9 minutes on the loaded machine. The
checker of ``make xstart-small`` fails when a control output is unknown. A
first version of it, which also checked ``m_axi_wlast`` without its valid,
failed ``reg_reset`` in every cycle.

Not covered
-----------

- DRC beyond the router's own checks has not been run to the end. The
  flow's KLayout deck was started by hand on the small build's GDS of
  ``f559848`` and was stopped after 25 minutes, still in its first rules.
  The RAMs have no layout to check in any case.
- LVS was not run.
- The routed netlist was not simulated, and no gate-level run used
  back-annotated delays. Timing rests on static timing alone.
- The RAM macros are black boxes in the equivalence proofs. Their models
  are checked in simulation only.
- The large build was not laid out at the release commit, and its netlists
  were neither proved equivalent nor simulated.
- IR drop and power were not analysed beyond the flow's own report.
