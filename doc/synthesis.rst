Synthesis
=========

We synthesize ``pln_top`` in both builds on ASAP7 to learn early whether the
RTL meets 533 MHz and the area budgets. The standard cells are the platform's
RVT cells at the slow corner (SS libraries), and every RAM over 4,096 bits is
one of the platform's SRAM or register file macros. ``make synth`` runs both
builds and leaves the netlists and reports in ``build/syn/large`` and
``build/syn/small``. The commands and settings live in ``tools/``.

Every figure in the Area and Timing sections was measured by ``make synth`` on
commit ``d569fb2``, which holds SGL, the error unit, the complete mailbox and
the ``pln_xfer`` changes at the head of "Timing changes".
Synthesis gives the same netlist for the same sources, but an edit in one
unit moves the slack of paths in units that did not change. While the
``pln_dma`` changes listed under "Timing changes" were made, the worst path
of ``pln_queue`` measured 39 ps, 40 ps and -55 ps in the large build with
its RTL untouched, so the worst paths of two runs of nearly the same RTL are
often different paths, and their slack moves by tens of ps.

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

Release figures
---------------

The Area and Timing sections below are of commit ``d569fb2``. The release
RTL (commit ``a4e7ffb``) adds the error log fields, the pipelined binder, the
fetch hold until the SQ head has moved and the RAM FIFO without a bubble.
``make synth-large`` and the synthesis step of ``make pnr`` gave these
figures on it:

.. list-table::
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Standard-cell area
     - 33,704 um2
     - 32,237 um2
   * - Macro area
     - 37,100 um2
     - 16,314 um2
   * - Slack by the layout estimate
     - 30.5 ps
     - 8.3 ps
   * - Slack at an ideal clock
     - 4.9 ps
     - -45.3 ps
   * - Worst path at an ideal clock
     - ``u_xfer`` channel ``busy`` into the ``u_stage`` write cursor
     - ``u_dma`` write lane select (``lane_lo`` into ``next_lanes``)

The cell ratio is 1.05 and the protection engine is 1.3% of the small
build. ``pln_dma`` did not change in this release, and its write lane select
had 66.6 ps to spare in the large build of the same commit, so this miss is
one more case of the run-to-run spread described above.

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
     - 13,797
     - 44.5%
     - 871
     - 13,774
     - 953
   * - ``pln_dma``
     - 3,526
     - 11.4%
     - 0
     - 3,576
     - 0
   * - ``pln_stage``
     - 2,196
     - 7.1%
     - 11,008
     - 2,188
     - 11,008
   * - ``pln_queue``
     - 2,132
     - 6.9%
     - 0
     - 2,344
     - 1,483
   * - ``pln_ctx``
     - 1,588
     - 5.1%
     - 3,117
     - 567
     - 16,486
   * - ``pln_mbox``
     - 1,475
     - 4.8%
     - 0
     - 1,395
     - 1,483
   * - ``pln_err``
     - 1,225
     - 4.0%
     - 0
     - 2,160
     - 0
   * - ``pln_decode``
     - 1,162
     - 3.7%
     - 0
     - 1,218
     - 0
   * - ``pln_cpl``
     - 1,113
     - 3.6%
     - 330
     - 1,850
     - 3,956
   * - ``pln_intr``
     - 805
     - 2.6%
     - 0
     - 1,267
     - 742
   * - ``pln_pi`` without the engine
     - 573
     - 1.9%
     - 0
     - 577
     - 0
   * - ``pln_pi_engine``
     - 422
     - 1.4%
     - 0
     - 423
     - 0
   * - ``pln_be``
     - 382
     - 1.2%
     - 0
     - 382
     - 0
   * - ``pln_fetch``
     - 339
     - 1.1%
     - 989
     - 507
     - 989
   * - ``pln_bar``
     - 176
     - 0.6%
     - 0
     - 176
     - 0
   * - ``pln_ctrl``
     - 73
     - 0.2%
     - 0
     - 73
     - 0
   * - ``pln_top`` itself
     - 4
     - 0.0%
     - 0
     - 6
     - 0
   * - Total
     - 30,990
     - 100%
     - 16,314
     - 32,482
     - 37,100

.. list-table:: Area budgets, measured by ``make synth``
   :header-rows: 1

   * - Budget
     - Target
     - Measured
     - Result
   * - Standard-cell area, large over small
     - at most 1.6
     - 1.05
     - met
   * - ``pln_pi_engine`` share of the small build's standard-cell area
     - at most 10%
     - 1.4%
     - met

The whole of ``pln_pi`` with its engine is 3.2% of the small build.

The ratio stays low because the state that grows with the build (context
entries and context state) sits in macros, while the eight DMA channels, the
protection pipe and the DMA engine are the same in both builds.

``pln_xfer`` is 44% of the small build's standard-cell area. Each of its
eight channels has an SGL walker with its own descriptor decode and prefetch
beside the PRP walker, which took the unit from about 7,600 to about 13,800
um2. The PRP rings and the segment FIFOs of the channels are each one RAM
shared by the channels, on register file macros.

The completion list RAMs of ``pln_cpl`` have one row for every context of the
build, rounded up to a power of two. The small build needs 64 rows, which fit
in 330 um2 of macros.

Timing
------

Both builds meet 533 MHz by the layout estimate, which synthesis steers by.
At an ideal clock the large build misses by 51.1 ps and the small build by
74.1 ps. No failing path is in ``pln_xfer``, whose worst path has 63.5 ps
(large) and 68.6 ps (small) to spare.

.. list-table:: Worst setup slack at 1,876 ps, measured by ``make synth``
   :header-rows: 1

   * - Build
     - Layout estimate
     - Ideal clock
   * - Large
     - 13.8 ps
     - -51.1 ps
   * - Small
     - 16.8 ps
     - -74.1 ps

The failing paths at an ideal clock are in three units whose RTL did not
change since commit ``f6beb85``:

- ``pln_queue``, from the pipeline's P3 operation into the CQ rows of the
  small build (-74.1 ps, 10 cells) and into the read operation of the large
  build (-48.2 ps). Most of the delay is in nets that reach 29 to 113 gates
  without a buffer tree.
- ``pln_stage``, from a channel's context through ``pln_be`` into the write
  cursor of staging (-51.1 ps large, -21.2 ps small).
- ``pln_cpl``, from the appended CQ into the list heads (-8.9 ps large).

Each of these units had more than 20 ps to spare on commit ``f6beb85``. The
ideal-clock figure of a unit moves with changes elsewhere, because synthesis
trades the time that the layout estimate leaves spare for area. On the way to
this commit the worst path at an ideal clock moved between ``pln_queue``
(from ``rst_n`` into the per-queue flags, -50.1 and -64.2 ps in the large
build), ``pln_xfer`` and ``pln_stage`` from run to run, while the layout
estimate stayed between 0.6 and 16.8 ps.

.. list-table:: Ten worst paths at an ideal clock, measured by ``make synth``
   :header-rows: 1

   * - Small endpoint
     - Depth
     - Slack
     - Large endpoint
     - Depth
     - Slack
   * - ``u_queue/u_rows.u_cq_ram.g_flop.u_flop.mem[5][9]``
     - 10
     - -74.1 ps
     - ``u_stage/cur_page[1][4]``
     - 24
     - -51.1 ps
   * - ``u_queue/u_rows.u_cq_ram.g_flop.u_flop.mem[5][10]``
     - 10
     - -74.1 ps
     - ``u_stage/cur_page[3][4]``
     - 24
     - -51.1 ps
   * - ``u_queue/u_rows.u_cq_ram.g_flop.u_flop.mem[5][11]``
     - 10
     - -74.1 ps
     - ``u_stage/cur_page[4][4]``
     - 24
     - -51.1 ps
   * - ``u_queue/u_rows.u_cq_ram.g_flop.u_flop.mem[5][12]``
     - 10
     - -74.1 ps
     - ``u_stage/cur_page[6][4]``
     - 24
     - -51.1 ps
   * - ``u_queue/u_rows.u_cq_ram.g_flop.u_flop.mem[5][13]``
     - 10
     - -74.1 ps
     - ``u_queue/rd_op[17]``
     - 25
     - -48.2 ps
   * - ``u_queue/u_rows.u_cq_ram.g_flop.u_flop.mem[5][14]``
     - 10
     - -74.1 ps
     - ``u_stage/cur_page[2][0]``
     - 26
     - -38.0 ps
   * - ``u_queue/u_rows.u_cq_ram.g_flop.u_flop.mem[5][15]``
     - 10
     - -74.1 ps
     - ``u_stage/cur_page[1][5]``
     - 23
     - -32.6 ps
   * - ``u_queue/u_rows.u_cq_ram.g_flop.u_flop.mem[5][16]``
     - 10
     - -74.1 ps
     - ``u_stage/cur_page[3][5]``
     - 23
     - -32.6 ps
   * - ``u_queue/u_rows.u_cq_ram.g_flop.u_flop.mem[5][17]``
     - 10
     - -74.1 ps
     - ``u_stage/cur_page[4][5]``
     - 23
     - -32.6 ps
   * - ``u_queue/u_rows.u_cq_ram.g_flop.u_flop.mem[5][18]``
     - 10
     - -74.1 ps
     - ``u_stage/cur_page[6][5]``
     - 23
     - -32.6 ps

Depth counts the cells after the launching register or port.

The protection engine meets the clock with 384.6 ps (small) and 497.5 ps
(large) to spare.

Paths near the clock
--------------------

The table lists every unit whose worst path at an ideal clock has less than
100 ps to spare in either build. These are the paths to watch after layout.

.. list-table:: Worst path into each unit at an ideal clock
   :header-rows: 1

   * - Unit
     - Large
     - Small
     - Worst path in the build nearer the clock (start to end, cells)
   * - ``pln_queue``
     - -48.2 ps
     - -74.1 ps
     - ``p3_op`` to ``u_rows.u_cq_ram`` (small), 10
   * - ``pln_stage``
     - -51.1 ps
     - -21.2 ps
     - a channel's ``ctx`` to ``cur_page`` (large), 24
   * - ``pln_cpl``
     - -8.9 ps
     - 544.0 ps
     - ``app_cq`` to ``head`` (large), 21
   * - ``pln_dma``
     - 4.2 ps
     - 11.9 ps
     - ``u_wr.lane_lo`` to ``u_wr.next_lanes`` (large), 24
   * - ``pln_err``
     - 160.3 ps
     - 47.4 ps
     - ``u_decode/s4_cmd`` to ``u_err/entry`` (small), 24
   * - ``pln_xfer``
     - 63.5 ps
     - 68.6 ps
     - ``u_chan.rsv_cnt`` to another channel's ``u_chan.iss_cnt`` (large), 28
   * - ``pln_pi``
     - 85.4 ps
     - 191.9 ps
     - ``u_dma/u_wr.lane_lo`` to ``u_out.main_data`` (large), 24

Timing changes
--------------

On commit ``f6beb85`` the large build missed 533 MHz at an ideal clock by
109.9 ps, every failing endpoint in ``pln_xfer``, and met it by the layout
estimate with 12.6 ps. The small build had 21.4 ps and 8.4 ps. The items
below took the worst path of ``pln_xfer`` to 63.5 ps (large) and 68.6 ps
(small). They keep the behaviour at the unit's ports. The first four add a
cycle inside the unit, once per command, ring row or segment.

- The segment write port is picked from the walkers' requests of the cycle
  before and taken only while the walker still offers its segment. Before,
  the metadata flag of an SGL walker (``u_sgl.g_meta``, about 170 gate
  loads) passed the walker's segment select, the round robin pick and the
  79-bit write data select in one cycle (-109.9 ps into ``wq_data``), and
  the pick fed the ready of every other walker (-62.5 ps into a PRP walker's
  ``m_room``). An SGL walker now gets the port every third cycle at most,
  the rate at which its head register is refilled.
- The walkers are loaded a cycle after their channel, from a registered copy
  of the load fields (268 flops shared by the channels). The binder forms
  the load from the channels' busy bits, and the load select reaches several
  hundred flops in each walker (-83.4 ps from ``busy`` to a PRP walker's
  ``m_off``, -51.2 ps to an SGL walker's ``m_room``).
- The ring read port is picked from the requests of the cycle before, like
  the segment write port. Without it a run on the way measured -15.7 ps in
  the small build, from a PRP walker's ring row count to the macro's read
  address.
- The walkers are cleared a cycle after their channel's release, which keeps
  the event pick of the scheduler off their clear. Without it the small
  build kept 2.4 ps, from a channel's mailbox flag to a PRP walker's
  ``g_room``.
- A channel keeps its block count plus one in a register. The compare of the
  reserved blocks with it fed the cancel request after a 16-bit carry chain
  (31.6 ps in the large build on commit ``f6beb85``, from ``u_chan.nblk``
  into the cancel skid buffer).
- The SGL walker forms blocks x MS from two partial products of two bits of
  MS and adds MS[6] as a shifted copy in the sum. The product of three bits
  missed by 1.6 ps in a run on the way.

After these changes the ``io_*``, ``sgl_*``, ``pi_*``, ``abort_*``,
``cc_reset_*``, ``mbox_*``, ``meet_*`` and ``chan_*`` lines of
``dv/tests.list`` pass on both builds, and so do the three unit testbenches
of ``pln_xfer`` and the throughput tests of ``make perf``.

The items below came before those above.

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
- A mask written through the MSI-X window in the cycle a message is armed
  still returns the event to its pending bit. ``pln_bar`` now registers the
  window address at the grant, and ``pln_intr`` compares that write with the
  armed vector instead of reading the armed vector's bit out of the next
  mask. No cycle is added. The worst path into ``pln_intr`` in the large
  build went from -98 ps (``u_bar/win_is_write`` to ``pend``) to 242 ps
  (``fn_open`` to the read enable of the table RAM).

Before the three ``pln_dma`` items below the figures were -43.1 ps (large)
and 49.2 ps (small) at an ideal clock, and 24.1 ps and 16.5 ps by the
layout estimate. The ten worst endpoints of both builds were then in the
two realignments of ``pln_dma``, each of which computed its rotation in the
cycle that used it.
These items keep the behaviour and the latency at the ports.

- The W stage of ``pln_dma`` registers the first and last flags and lanes of
  the coming beat beside the beat counter, together with the rotation and
  the lanes taken from the host stream. With the rotation in one 4-bit
  register its fan-out to more than 250 select pins still cost about 900 ps
  (-44 ps), so it is kept as one-hot selects of two byte rotators in a row,
  with a copy for every four output lanes. The W slice then left the worst
  paths.
- The read realigner of ``pln_dma`` takes the return slice in front of it
  into its own module. The slice registers the carry count of the beat's
  channel and the rotation as the beat enters its head.
- The read split engine of ``pln_dma`` registers whether the next read ends
  the request, for both read size limits, so ``frd_ready`` no longer waits
  for the position compare. The worst path into ``pln_fetch`` went from
  77 ps to 290 ps in the large build.

On commit ``da3e7af``, after the items above, the figures were -54.7 ps
(large) and 57.9 ps (small) at an ideal clock, and 19.5 ps and 2.3 ps by the
layout estimate. The large build missed the clock in the P3 claim of
``pln_queue``. The items below followed.

- Arrays whose depth is not a power of two are read through copies padded to
  a power of two. This covers the RAMs and FIFOs built from flops, the
  per-queue flags of ``pln_queue``, the staging page links, the completion
  lists and the per-vector bits of ``pln_intr`` with the held group indexes
  of ``pln_group_pick``. A padded row copies a real row, so the mux levels it
  adds choose between equal words and drop out. Flags read by a queue, CQ or
  vector index are padded with zeros instead, and an id past the last queue
  reads as a queue that does not exist.
- ``pln_queue`` selects the operation of its pipeline by an AND-OR over the
  one-hot grant, which keeps the grant encoder off the P0 path.
- The completion list RAMs of ``pln_cpl`` are sized from the build's context
  counts (512 rows large, 64 small) rather than from the context index
  width. The small build's ``pln_cpl`` macros went from 3,956 um2 to 330 um2.
- In P3 the pending and drained bits of a claim come from the claim size
  against the entries available. A claim reaches the tail exactly when it
  takes every available entry, so ``sq_pend`` no longer waits for the fetch
  pointer adder and its compare with the tail. The worst path into
  ``pln_queue`` in the large build went from -55 ps to 140 ps.
- The staging reader walks the pages of a write block that was never
  started and frees them without a bank read, and the channel's write
  cursor follows them. Its stream position registers (``act_chan``,
  ``act_page``, ``act_beat``, ``act_left``) have no reset, which keeps
  ``rst_n`` off the page walk. They are used only while ``act``
  is set. The worst path into ``pln_stage`` in the large build went from
  54 ps to 191 ps.

Together these took the large build from -54.7 ps to 50.1 ps at an ideal
clock. The small build went from 57.9 ps to 42.7 ps, on a reset path into the
PRP walker (``pln_xfer_prp``), whose RTL did not change.

Context free list and wait queue
--------------------------------

The I/O context free list of ``pln_ctx`` and the channel wait queue of
``pln_xfer`` were flop FIFOs of ``NumIoCtx`` x 9 bits. Both now use
``pln_fifo_ram``, which packs four entries to a word of a register file
macro. We ran ``make synth`` on commit ``9b5a571`` before the change and on
commit ``6d4bc3b`` after it. The second commit also contains the split of
``pln_queue``, which keeps its behaviour at the ports (checked by the queue
tests and mutants, not proved equivalent), and a checker change of
``pln_cpl``, which synthesis does not read.

.. list-table:: Area in um2 and worst setup slack, before and after
   :header-rows: 1

   * - Figure
     - Large before
     - Large after
     - Small before
     - Small after
   * - Standard-cell area
     - 25,580
     - 23,180
     - 22,208
     - 21,974
   * - Macro area
     - 35,287
     - 35,616
     - 16,149
     - 16,314
   * - ``pln_ctx`` cells
     - 1,691
     - 493
     - 1,720
     - 1,586
   * - ``pln_ctx`` macros
     - 16,321
     - 16,486
     - 3,035
     - 3,117
   * - ``pln_xfer`` cells
     - 8,695
     - 7,470
     - 7,582
     - 7,473
   * - ``pln_xfer`` macros
     - 788
     - 953
     - 788
     - 871
   * - Slack by the layout estimate
     - 18.6 ps
     - 17.0 ps
     - 20.0 ps
     - 36.0 ps
   * - Slack at an ideal clock
     - 28.4 ps
     - 55.4 ps
     - 123.4 ps
     - 45.8 ps

The large build saves 2,400 um2 of standard cells for 330 um2 of macros
(two 32 x 46 register files per FIFO). The small build saves little,
because its FIFOs hold 32 entries, and it takes one register file per FIFO.
No worst path of either run touches the two FIFOs. In the large build it
ends at the segment write data of ``pln_xfer`` (``wq_data``) after the
change and at a channel issue count before it. In the small build it moved
from a reset path into the PRP walker to a channel count path (``rsv_cnt``
to ``iss_cnt``), whose RTL did not change, as the notes above describe for
runs of nearly the same RTL. The tables above this section still hold the
figures of commit ``1f16d17``.

Error unit
----------

We ran ``make synth`` on commit ``3c3eb85``, which adds ``pln_err`` and its
ports in decode, the queue, the completion unit and the channel binder, on
top of the queue split and the macro FIFOs (commit ``c04552d``, whose figures
are the "after" columns above).

.. list-table:: Area in um2 and worst setup slack with the error unit
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Standard-cell area
     - 25,456
     - 23,300
   * - ``pln_err`` cells
     - 2,144
     - 1,230
   * - Slack by the layout estimate
     - 26.8 ps
     - 39.4 ps
   * - Slack at an ideal clock
     - 14.6 ps
     - 69.4 ps

Most of the unit's area in the large build is the two per-SQ counts of
entries rung and taken by decode (65 x 12 bits each). The large build's
worst path at an ideal clock is the claim arithmetic of ``pln_queue_flow``
into the CQ credits, which now carry a sign bit. Two earlier runs on the way
to this commit failed at an ideal clock and were fixed at their cause:

- -30.2 ps at ``pln_cpl`` (``app_cq`` to ``head``, RTL unchanged) with the
  error log port driven combinationally from the post response. After the
  port was registered, that path had 102.6 ps in the next run and 96.3 ps in
  the run above.
- -24.8 ps from the doorbell event through one per-SQ count with a
  three-input add into the count rows. Splitting it into a doorbell count and
  a decode count, each with one adder, removed the path.
