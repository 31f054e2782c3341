Synthesis
=========

We synthesize ``pln_top`` in both builds on ASAP7 to learn early whether the
RTL meets 533 MHz and the area budgets. The standard cells are the platform's
RVT cells at the slow corner (SS libraries), and every RAM over 4,096 bits is
one of the platform's SRAM or register file macros. ``make synth`` runs both
builds and leaves the netlists and reports in ``build/syn/large`` and
``build/syn/small``. The commands and settings live in ``tools/``.

Every figure below was measured by ``make synth`` on commit ``da3e7af``.
Synthesis gives the same netlist for the same sources, but an edit in one
unit moves the slack of paths in units that did not change. While the
``pln_dma`` changes listed under "Timing changes" were made, the worst path
of ``pln_queue`` measured 39 ps, 40 ps and -55 ps in the large build with
its RTL untouched, so the worst paths of two runs of nearly the same RTL are
often different paths.

Setup
-----

- Each unit below ``pln_top`` stays a module of its own, and so does
  ``pln_pi_engine`` inside ``pln_pi``. Logic is not moved across these
  borders, so the area of each unit is its own.
- Macro area is listed apart and never counted in the standard-cell area.
- Registers keep the polarity of the RTL, so the netlists can be proved
  equivalent to it.
- Nets that reach eight or more register or macro pins get their buffer trees
  in synthesis. Without them the path reports show such nets as one small cell
  and nanoseconds late.

The constraints are in ``syn/constraints.sdc``. They hold no exceptions.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 1,876 ps (533 MHz)
   * - Input delay, all inputs but ``clk``
     - 375 ps late, 40 ps early
   * - Output delay, all outputs
     - 375 ps late, -20 ps early
   * - Input drive
     - BUFx2 of the RVT library
   * - Output load
     - 2 fF

``rst_n`` is synchronous, so it is timed as a data input like any other.

Synthesis gives two views of timing, and we quote both:

- The layout estimate adds wires from a rough placement, the clock tree and
  the buffers at the ports. Synthesis steers by this figure.
- The ideal-clock figure is static timing of the netlist with an ideal clock
  and wires by fan-out alone. It gives the ten worst paths and the worst path
  into each unit.

Neither replaces timing after layout.

Area
----

.. list-table:: Standard-cell and macro area in um2, measured by ``make synth``
   :header-rows: 1

   * - Unit
     - Small cells
     - Small share
     - Small macros
     - Large cells
     - Large macros
   * - ``pln_xfer``
     - 7,565
     - 34.3%
     - 788
     - 8,681
     - 788
   * - ``pln_dma``
     - 3,518
     - 16.0%
     - 0
     - 3,550
     - 0
   * - ``pln_queue``
     - 2,099
     - 9.5%
     - 0
     - 2,287
     - 1,483
   * - ``pln_stage``
     - 2,012
     - 9.1%
     - 11,008
     - 2,016
     - 11,008
   * - ``pln_ctx``
     - 1,735
     - 7.9%
     - 3,035
     - 1,690
     - 16,321
   * - ``pln_decode``
     - 1,148
     - 5.2%
     - 0
     - 1,203
     - 0
   * - ``pln_cpl``
     - 948
     - 4.3%
     - 3,956
     - 1,806
     - 3,956
   * - ``pln_intr``
     - 800
     - 3.6%
     - 0
     - 1,253
     - 742
   * - ``pln_pi`` without the engine
     - 520
     - 2.4%
     - 0
     - 520
     - 0
   * - ``pln_pi_engine``
     - 426
     - 1.9%
     - 0
     - 426
     - 0
   * - ``pln_be``
     - 382
     - 1.7%
     - 0
     - 382
     - 0
   * - ``pln_fetch``
     - 341
     - 1.5%
     - 989
     - 508
     - 989
   * - ``pln_mbox``
     - 308
     - 1.4%
     - 0
     - 973
     - 0
   * - ``pln_bar``
     - 170
     - 0.8%
     - 0
     - 174
     - 0
   * - ``pln_ctrl``
     - 73
     - 0.3%
     - 0
     - 74
     - 0
   * - ``pln_top`` itself
     - 3
     - 0.0%
     - 0
     - 6
     - 0
   * - Total
     - 22,046
     - 100%
     - 19,775
     - 25,549
     - 35,286

.. list-table:: Area budgets, measured by ``make synth``
   :header-rows: 1

   * - Budget
     - Target
     - Measured
     - Result
   * - Standard-cell area, large over small
     - at most 1.6
     - 1.16
     - met
   * - ``pln_pi_engine`` share of the small build's standard-cell area
     - at most 10%
     - 1.9%
     - met

The whole of ``pln_pi`` with its engine is 4.3% of the small build.

The ratio stays low because the state that grows with the build (context
entries and context state) sits in macros, while the eight DMA channels, the
protection pipe and the DMA engine are the same in both builds.

``pln_xfer`` is a third of the standard-cell area. The PRP rings and the
segment FIFOs of its eight channels are each one RAM shared by the channels,
and both map onto register file macros (788 um2 in all).

Timing
------

Both builds meet 533 MHz by the layout estimate. At an ideal clock the small
build meets it and the large build misses it by 55 ps, in ``pln_queue``.

.. list-table:: Worst setup slack at 1,876 ps, measured by ``make synth``
   :header-rows: 1

   * - Build
     - Layout estimate
     - Ideal clock
   * - Large
     - 19.5 ps
     - -54.7 ps
   * - Small
     - 2.3 ps
     - 57.9 ps

In both builds the worst path of the layout estimate runs from the
controller state in ``pln_ctrl`` to the page increment of the read split
engine in ``pln_dma`` (``u_rd_issue.page_low_inc``). The path passes the
arbitration, which ``halt`` and ``init_req`` reach, and then the carry chain
of a single increment, so synthesis has moved the increments of the two
clients behind their multiplexer.

At an ideal clock the ten worst endpoints of the large build are all flags
of ``sq_pend`` in ``pln_queue``, reached from the CQ credit of the P3 claim.
In the small build six are bits of the write queue data and the metadata
size in ``pln_xfer``, and four are the registered lanes that the W stage of
``pln_dma`` takes from the host stream (``u_wr.next_lanes``).

.. list-table:: Ten worst paths at an ideal clock, measured by ``make synth``
   :header-rows: 1

   * - Small endpoint
     - Depth
     - Slack
     - Large endpoint
     - Depth
     - Slack
   * - ``u_xfer/wq_data[3]``
     - 25
     - 58 ps
     - ``u_queue/sq_pend[0]``
     - 33
     - -55 ps
   * - ``u_xfer/u_bind.meta_high[19]``
     - 25
     - 70 ps
     - ``u_queue/sq_pend[2]``
     - 33
     - -55 ps
   * - ``u_xfer/u_bind.meta_high[18]``
     - 25
     - 76 ps
     - ``u_queue/sq_pend[6]``
     - 33
     - -55 ps
   * - ``u_xfer/wq_data[10]``
     - 23
     - 95 ps
     - ``u_queue/sq_pend[9]``
     - 33
     - -55 ps
   * - ``u_xfer/wq_data[11]``
     - 23
     - 96 ps
     - ``u_queue/sq_pend[12]``
     - 33
     - -55 ps
   * - ``u_xfer/wq_data[12]``
     - 23
     - 98 ps
     - ``u_queue/sq_pend[15]``
     - 33
     - -55 ps
   * - ``u_dma/u_wr.next_lanes[1]``
     - 24
     - 104 ps
     - ``u_queue/sq_pend[16]``
     - 33
     - -55 ps
   * - ``u_dma/u_wr.next_lanes[2]``
     - 24
     - 104 ps
     - ``u_queue/sq_pend[21]``
     - 33
     - -55 ps
   * - ``u_dma/u_wr.next_lanes[3]``
     - 24
     - 104 ps
     - ``u_queue/sq_pend[22]``
     - 33
     - -55 ps
   * - ``u_dma/u_wr.next_lanes[5]``
     - 24
     - 106 ps
     - ``u_queue/sq_pend[24]``
     - 33
     - -55 ps

Depth counts the cells after the launching register or port.

The protection engine meets the clock with 507 ps (small) and 424 ps (large)
to spare.

Paths near the clock
--------------------

The table lists every unit whose worst path at an ideal clock has less than
100 ps to spare in either build. Only the large build's ``pln_queue`` misses,
and the layout estimate meets all of them, so they are paths to watch after
layout rather than firm failures. ``pln_dma`` has 131 ps (large) and 104 ps
(small) to spare and has left the table.

.. list-table:: Worst path into each unit at an ideal clock
   :header-rows: 1

   * - Unit
     - Large
     - Small
     - Path in the large build (start to end, cells)
     - Construct
   * - ``pln_queue``
     - -55 ps
     - 116 ps
     - ``c_credit`` to ``sq_pend``, 33
     - In P3 a claim takes the least of its request, the entries available,
       the entries to the ring's end and the CQ credit, and whether the SQ
       is still behind its tail after that claim is written to its
       ``sq_pend`` flag in the same cycle.
   * - ``pln_xfer``
     - 53 ps
     - 58 ps
     - ``u_bind.ext_meta`` to ``u_bind.meta_high``, 25
     - The metadata size of a command is the block count times the
       metadata bytes per block, multiplied in one cycle.
   * - ``pln_stage``
     - 54 ps
     - 124 ps
     - ``u_be/u_rd_skid.main_data`` to ``cur_page``, 24
     - The channel in the output slice of ``pln_be`` selects the staging
       cursor that is advanced in the same cycle.

Timing changes
--------------

The last figures before these changes were -82 ps (large) and -151 ps
(small) at an ideal clock, and the layout estimate met the clock by 0.1 ps
and 13.7 ps. Apart from the two cycles of the first item, the changes keep
the behaviour at the ports.

- The queue pipeline registers its pick before the SQ and CQ RAM reads, and
  ``pln_fetch`` moves the oldest issued tag into a head register and decides
  per tag. The order FIFO of ``pln_fetch`` and the RAM read enables of
  ``pln_queue`` no longer appear among the worst paths. Both add a cycle,
  which ``doc/units/front.rst`` and ``doc/units/cmd.rst`` give.
- The scheduler of ``pln_xfer`` picks jobs from the requests of the cycle
  before. The unit's worst path in the large build went from -66 ps to
  65 ps.
- ``pln_fetch`` holds the receive and send counts of a free tag at zero
  instead of clearing them at issue. ``frd_ready`` reaches ``pln_fetch``
  late, and these counts were the large build's worst endpoints (-41 ps).
  Only the busy bit now waits for it.
- ``pln_group_pick`` resets only its phase and valid bits, so ``rst_n`` and
  ``init_req`` no longer reach the 72-bit snapshots of the interrupt and
  completion picks.
- ``pln_cpl`` compares the list ends at the append's registered CQ when a pop
  and an append meet on one list. Before, the offer's row reads drove the
  head enables of every CQ. Together with the change above this took the
  unit's worst path from 26 ps to 81 ps, and it costs 40 um2 in the large
  build.
- ``pln_stage`` advances a write cursor from the channel's own page and beat
  rather than from the page the writer port selected. Its worst path in the
  small build went from 78 ps to 206 ps.

Before the last three items the figures were -43.1 ps (large) and 49.2 ps
(small) at an ideal clock, and 24.1 ps and 16.5 ps by the layout estimate.
The ten worst endpoints of both builds were then in the two realignments of
``pln_dma``, each of which computed its rotation in the cycle that used it.
These items keep the behaviour and the latency at the ports.

- The W stage of ``pln_dma`` registers the first and last flags and lanes of
  the coming beat beside the beat counter, together with the rotation and
  the lanes taken from the host stream. With the rotation in one 4-bit
  register its fan-out to more than 250 select pins still cost about 900 ps
  (-44 ps), so it is kept as one-hot selects of two byte rotators in a row,
  with a copy for every four output lanes. The W slice no longer appears
  among the worst paths.
- The read realigner of ``pln_dma`` takes the return slice in front of it
  into its own module. The slice registers the carry count of the beat's
  channel and the rotation as the beat enters its head.
- The read split engine of ``pln_dma`` registers whether the next read ends
  the request, for both read size limits, so ``frd_ready`` no longer waits
  for the position compare. The worst path into ``pln_fetch`` went from
  77 ps to 290 ps in the large build.
