Synthesis
=========

We synthesize ``pln_top`` in both builds on ASAP7 to learn early whether the
RTL meets 533 MHz and the area budgets. The standard cells are the platform's
RVT cells at the slow corner (SS libraries), and every RAM over 4,096 bits is
one of the platform's SRAM or register file macros. ``make synth`` runs both
builds and leaves the netlists and reports in ``build/syn/large`` and
``build/syn/small``. The commands and settings live in ``tools/``.

Every figure below was measured by ``make synth`` on commit ``3828a85``.
Synthesis gives the same netlist for the same sources, but an edit in one
unit moves the slack of paths in units that did not change. Across the edits
listed under "Timing changes" the write realignment of ``pln_dma`` moved
between 82 ps and -43 ps in the large build with its RTL untouched, so the
worst paths of two runs of nearly the same RTL are often different paths.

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
     - 7,592
     - 34.5%
     - 788
     - 8,684
     - 788
   * - ``pln_dma``
     - 3,483
     - 15.8%
     - 0
     - 3,535
     - 0
   * - ``pln_queue``
     - 2,108
     - 9.6%
     - 0
     - 2,291
     - 1,483
   * - ``pln_stage``
     - 2,010
     - 9.1%
     - 11,008
     - 2,004
     - 11,008
   * - ``pln_ctx``
     - 1,732
     - 7.9%
     - 3,035
     - 1,693
     - 16,321
   * - ``pln_decode``
     - 1,144
     - 5.2%
     - 0
     - 1,196
     - 0
   * - ``pln_cpl``
     - 950
     - 4.3%
     - 3,956
     - 1,809
     - 3,956
   * - ``pln_intr``
     - 801
     - 3.6%
     - 0
     - 1,251
     - 742
   * - ``pln_pi`` without the engine
     - 522
     - 2.4%
     - 0
     - 523
     - 0
   * - ``pln_pi_engine``
     - 422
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
     - 342
     - 1.5%
     - 989
     - 508
     - 989
   * - ``pln_mbox``
     - 301
     - 1.4%
     - 0
     - 969
     - 0
   * - ``pln_bar``
     - 174
     - 0.8%
     - 0
     - 175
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
     - 5
     - 0
   * - Total
     - 22,038
     - 100%
     - 19,775
     - 25,524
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
build meets it and the large build misses it by 43 ps.

.. list-table:: Worst setup slack at 1,876 ps, measured by ``make synth``
   :header-rows: 1

   * - Build
     - Layout estimate
     - Ideal clock
   * - Large
     - 24.1 ps
     - -43.1 ps
   * - Small
     - 16.5 ps
     - 49.2 ps

The worst path of the layout estimate runs in ``pln_dma`` from the data
return slice (``u_dv_skid``) through the read realignment to its output slice
(``u_rd_align.u_out_skid``) in the large build. In the small build it runs
from the controller state in ``pln_ctrl`` to the issue counter of one
``pln_xfer`` channel.

At an ideal clock the ten worst endpoints of both builds are in ``pln_dma``,
behind its two realignments. Each computes a byte rotation in the cycle that
uses it and drives it onto the select lines of 128-bit rotators, whose nets
fan out to more than 120 pins.

- In the large build they are bits of the W slice (``u_wr.u_w_skid``). The
  beat counter gives the first and last beat, these set the first lane, and
  the stream position less the first lane is the rotation.
- In the small build eight are bits of the read realignment's output slice.
  The rotation is the first lane of the returned beat in ``u_dv_skid`` less
  the carry count of its channel. The other two are bits of the write
  realignment's stream register (``u_wr.cur``).

.. list-table:: Ten worst paths at an ideal clock, measured by ``make synth``
   :header-rows: 1

   * - Small endpoint
     - Depth
     - Slack
     - Large endpoint
     - Depth
     - Slack
   * - ``u_dma/u_rd_align.u_out_skid.main_data[3]``
     - 21
     - 49 ps
     - ``u_dma/u_wr.u_w_skid.main_data[104]``
     - 18
     - -43 ps
   * - ``u_dma/u_rd_align.u_out_skid.main_data[4]``
     - 21
     - 60 ps
     - ``u_dma/u_wr.u_w_skid.main_data[90]``
     - 18
     - -37 ps
   * - ``u_dma/u_rd_align.u_out_skid.main_data[7]``
     - 21
     - 60 ps
     - ``u_dma/u_wr.u_w_skid.main_data[94]``
     - 18
     - -31 ps
   * - ``u_dma/u_rd_align.u_out_skid.main_data[8]``
     - 21
     - 60 ps
     - ``u_dma/u_wr.u_w_skid.main_data[89]``
     - 18
     - -31 ps
   * - ``u_dma/u_rd_align.u_out_skid.main_data[2]``
     - 21
     - 63 ps
     - ``u_dma/u_wr.u_w_skid.main_data[97]``
     - 18
     - -31 ps
   * - ``u_dma/u_rd_align.u_out_skid.main_data[5]``
     - 21
     - 63 ps
     - ``u_dma/u_wr.u_w_skid.main_data[99]``
     - 18
     - -31 ps
   * - ``u_dma/u_rd_align.u_out_skid.main_data[6]``
     - 21
     - 63 ps
     - ``u_dma/u_wr.u_w_skid.main_data[100]``
     - 18
     - -31 ps
   * - ``u_dma/u_rd_align.u_out_skid.main_data[9]``
     - 21
     - 63 ps
     - ``u_dma/u_wr.u_w_skid.main_data[101]``
     - 18
     - -31 ps
   * - ``u_dma/u_wr.cur[0]``
     - 21
     - 84 ps
     - ``u_dma/u_wr.u_w_skid.main_data[103]``
     - 18
     - -31 ps
   * - ``u_dma/u_wr.cur[1]``
     - 21
     - 84 ps
     - ``u_dma/u_wr.u_w_skid.main_data[98]``
     - 18
     - -31 ps

Depth counts the cells after the launching register or port.

The protection engine meets the clock with 518 ps (small) and 326 ps (large)
to spare.

Paths near the clock
--------------------

The table lists every unit whose worst path at an ideal clock has less than
100 ps to spare in either build. Only the large build's ``pln_dma`` misses,
and the layout estimate meets all of them, so they are paths to watch after
layout rather than firm failures.

.. list-table:: Worst path into each unit at an ideal clock
   :header-rows: 1

   * - Unit
     - Large
     - Small
     - Path in the large build (start to end, cells)
     - Construct
   * - ``pln_dma``
     - -43 ps
     - 49 ps
     - ``u_wr.beat`` to ``u_wr.u_w_skid.main_data``, 18
     - The write realignment described above. Registering the first and
       last flags and the first lane of the next beat beside the counter
       would take the rotation off the counter.
   * - ``pln_queue``
     - 28 ps
     - 102 ps
     - ``c_credit`` to ``credit``, 30
     - In P3 a claim takes the least of its request, the entries available,
       the entries to the ring's end and the CQ credit, and the credit less
       that size is written back to the CQ's credit flops in the same cycle.
   * - ``pln_xfer``
     - 65 ps
     - 123 ps
     - ``g_chan[1].u_chan.rsv_cnt`` to ``g_chan[5].u_chan.iss_cnt``, 32
     - The scheduler's pick works on registered requests, but the take still
       checks each channel's live request, built from its counters, and
       feeds the counters of the taken channel.
   * - ``pln_pi``
     - 73 ps
     - 151 ps
     - ``u_dma/u_wr.beat`` to ``u_out.main_data``, 23
     - The W beat logic of ``pln_dma`` decides the take of the protection
       pipe's output slice.
   * - ``pln_fetch``
     - 77 ps
     - 353 ps
     - ``u_dma/u_rd_issue.pos`` to ``u_grant_fifo.count``, 24
     - ``frd_ready`` comes from the split engine of ``pln_dma``, which frees
       itself in the cycle its last chunk issues, and pops the grant FIFO.
   * - ``pln_cpl``
     - 81 ps
     - 459 ps
     - ``app_cq`` to ``head``, 20
     - The list ends of the append's CQ are compared, and with the pop
       decision the result enables that CQ's head flops.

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
