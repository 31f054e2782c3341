Synthesis
=========

We synthesize ``pln_top`` in both builds on ASAP7 to check the area budgets
and the 533 MHz clock before layout. The standard cells are the platform's
RVT cells at the slow corner (SS libraries), less the cells that the platform
bars from its own flow. Every RAM over 4,096 bits is one of the platform's
SRAM or register file macros, whose models are in ``rtl/macros``.
``make synth`` runs both builds and writes the netlist and reports of each
to ``build/syn/large`` and ``build/syn/small``. The figures that this note
quotes are collected in ``summary.txt`` there. The commands and settings of
synthesis are in ``tools/``.

Setup
-----

- Each unit below ``pln_top`` is kept as a module of its own, and so is
  ``pln_pi_engine`` inside ``pln_pi``. Logic is not moved across these
  borders, so the area of each unit is its own.
- Registers keep the polarity of the RTL, which the equivalence proofs of
  layout need.
- Nets that reach eight or more register or macro pins get their buffer
  trees in synthesis and keep them. Without the trees the path reports show
  such a net as one small cell that arrives nanoseconds late.
- The parameters of a build are those of its file list (``rtl/pln_large.f``
  or ``rtl/pln_small.f``).

The constraints are in ``syn/constraints.sdc`` and are shared with layout.
They hold no timing exceptions.

.. list-table:: Constraints
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 1,876 ps (533 MHz)
   * - Input delay, every input but ``clk``
     - 375 ps late, 30 ps early
   * - Output delay, every output
     - 375 ps late, -20 ps early
   * - Input drive
     - BUFx2 of the RVT library
   * - Output load
     - 2 fF

The late side of a port takes a fifth of the period. The early side of
every port and the late side of the inputs are counted from the clock at a
state register of ``u_ctrl``, because the neighbours of the block see the
clock after a tree like our own, and the late side of the outputs from the
ideal edge. Synthesis has no clock tree, so that pin sees the ideal edge
and only the late side matters there. ``rst_n`` is synchronous and is timed
as a data input like any other.

Timing views
------------

Synthesis gives two views of setup timing at 1,876 ps, and we quote both:

- The layout estimate adds wires from a rough placement, the clock tree and
  the buffers at the ports. Synthesis steers by this figure and trades the
  time it leaves spare for area.
- The ideal-clock figure is static timing of the netlist with an ideal clock
  and wires by fan-out alone. It gives the ten worst endpoints and the worst
  path into each unit.

Neither replaces timing after layout, which is the sign-off figure (see the
layout notes). Synthesis writes the same netlist for the same sources, but
an edit in one unit can move the slack of paths in units that did not change
by tens of ps in either view.

Counting rules
--------------

- The standard-cell area of a unit is the Liberty area of the cells below
  its instance (``u_<unit>``). The cells below ``u_pi/u_engine`` count to
  ``pln_pi_engine`` and not to ``pln_pi``. Cells outside every unit count to
  ``pln_top`` itself.
- Macro area is listed apart and is never counted in the standard-cell area.
- The cell ratio is the large build's standard-cell area over the small
  build's, macros excluded. It must be at most 1.6.
- The engine share is the standard-cell area of ``pln_pi_engine`` over the
  standard-cell area of the whole small build. It must be at most 10%.
- The clock is met in a view when the worst setup slack of that view is at
  least 0 ps.
- The depth of a path counts the cells after the launching register or port.

Release figures
---------------

The figures of this section were measured by ``make synth`` on commit
``a4e7ffb``. The tables are filled from ``summary.txt`` of the two builds,
and the worst path by the layout estimate from ``estimate.txt``.

.. list-table:: Standard-cell and macro area per unit in um2, ``make synth``, commit ``a4e7ffb``
   :header-rows: 1

   * - Unit
     - Small cells
     - Small share
     - Small macros
     - Large cells
     - Large macros
   * - ``pln_xfer``
     - 13,860
     - 43.0%
     - 871
     - 13,877
     - 953
   * - ``pln_dma``
     - 3,530
     - 10.9%
     - 0
     - 3,560
     - 0
   * - ``pln_err``
     - 2,313
     - 7.2%
     - 0
     - 3,231
     - 0
   * - ``pln_stage``
     - 2,186
     - 6.8%
     - 11,008
     - 2,193
     - 11,008
   * - ``pln_queue``
     - 2,130
     - 6.6%
     - 0
     - 2,331
     - 1,483
   * - ``pln_ctx``
     - 1,637
     - 5.1%
     - 3,117
     - 604
     - 16,486
   * - ``pln_mbox``
     - 1,474
     - 4.6%
     - 0
     - 1,394
     - 1,483
   * - ``pln_decode``
     - 1,177
     - 3.6%
     - 0
     - 1,242
     - 0
   * - ``pln_cpl``
     - 1,130
     - 3.5%
     - 330
     - 1,861
     - 3,956
   * - ``pln_intr``
     - 813
     - 2.5%
     - 0
     - 1,259
     - 742
   * - ``pln_pi`` without the engine
     - 574
     - 1.8%
     - 0
     - 576
     - 0
   * - ``pln_pi_engine``
     - 427
     - 1.3%
     - 0
     - 424
     - 0
   * - ``pln_be``
     - 382
     - 1.2%
     - 0
     - 382
     - 0
   * - ``pln_fetch``
     - 347
     - 1.1%
     - 989
     - 515
     - 989
   * - ``pln_bar``
     - 180
     - 0.6%
     - 0
     - 177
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

.. list-table:: Totals and targets, ``make synth``, commit ``a4e7ffb``
   :header-rows: 1

   * - Figure
     - Large
     - Small
     - Target
     - Result
   * - Standard-cell area
     - 33,704 um2
     - 32,237 um2
     -
     -
   * - Macro area
     - 37,100 um2
     - 16,314 um2
     -
     -
   * - Cell ratio, large over small
     - 1.05
     -
     - at most 1.6
     - met
   * - Engine share of the small build
     -
     - 1.3%
     - at most 10%
     - met

.. list-table:: Worst setup slack at 1,876 ps, ``make synth``, commit ``a4e7ffb``
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Slack by the layout estimate
     - 30.5 ps (met)
     - 8.3 ps (met)
   * - Worst path by the layout estimate
     - ``u_xfer/init`` to ``c_seg_left`` of a channel's SGL walker
     - ``u_dma/u_wr.lane_lo`` to ``u_dma/u_wr.next_lanes``
   * - Slack at an ideal clock
     - 4.9 ps (met)
     - -45.3 ps (missed)
   * - Worst path at an ideal clock, depth
     - a channel's ``busy`` in ``u_xfer`` to ``u_stage/cur_page``, 26
     - ``u_dma/u_wr.lane_lo`` to ``u_dma/u_wr.next_lanes``, 25
   * - Next unit at an ideal clock
     - ``pln_dma``, 66.6 ps (``lane_lo`` to ``next_lanes``)
     - ``pln_queue``, 40.5 ps (``p3_op`` to ``rd_op``)
   * - Protection engine at an ideal clock
     - 388.6 ps
     - 480.7 ps

In the small build at an ideal clock, seven endpoints of the write lane
select of ``pln_dma`` miss the clock, by 1.5 to 45.3 ps. No other unit has a
negative slack in either build.

Design notes for timing
-----------------------

These choices in the RTL were made for the clock. Each keeps the behaviour
at the unit's ports, and an item that adds a cycle says so.

- The scheduler of ``pln_xfer`` picks jobs from the requests of the cycle
  before, and so do the segment write port and the ring read port of the
  walkers. A pick made in the same cycle passed the walker selects, the
  round robin and the wide write data select, and fed the ready of every
  other walker. An SGL walker gets the segment port every third cycle at
  most, which is the rate at which its head register is refilled.
- The walkers of ``pln_xfer`` are loaded a cycle after their channel, from a
  registered copy of the load fields shared by the channels, and are cleared
  a cycle after their channel's release. The load select reaches several
  hundred flops in each walker, and the clear is kept off the event pick of
  the scheduler. Together with the picks above, these add a cycle inside
  the unit once per command, ring row or segment.
- A channel of ``pln_xfer`` keeps its block count plus one in a register, to
  keep a 16-bit carry chain off the cancel request.
- The SGL walker forms blocks times MS from two partial products of two bits
  of MS and adds MS[6] as a shifted copy in the sum. A product of three bits
  does not fit the cycle.
- The pipeline of ``pln_queue`` registers its pick before the SQ and CQ RAM
  reads and selects its operation by an AND-OR over the one-hot grant, which
  keeps the grant encoder off the P0 path. The registered pick adds a cycle,
  which ``doc/units/front.rst`` gives.
- In P3 of ``pln_queue`` the pending and drained bits of a claim come from
  the claim size against the entries available. A claim reaches the tail
  exactly when it takes every available entry, so ``sq_pend`` does not wait
  for the fetch pointer adder and its compare with the tail.
- ``pln_fetch`` moves the oldest issued tag into a head register and decides
  per tag, which adds a cycle (``doc/units/cmd.rst``). It holds the receive and send counts of a
  free tag at zero instead of clearing them at issue, because ``frd_ready``
  arrives late. Only the busy bit waits for it.
- The read split engine of ``pln_dma`` registers whether the next read ends
  the request, for both read size limits, so ``frd_ready`` does not wait for
  the position compare.
- The W stage of ``pln_dma`` registers the first and last flags and the
  lanes of the coming beat beside the beat counter, with the rotation and
  the lanes taken from the host stream. The rotation drives more than 250
  select pins, so it is kept as one-hot selects of two byte rotators in a
  row, with a copy for every four output lanes. The read realigner takes the
  return slice in front of it into its own module, and the slice registers
  the carry count and the rotation as a beat enters its head.
- ``pln_stage`` advances a write cursor from the channel's own page and beat
  rather than from the page that the writer port selected. The staging
  reader walks the pages of a write block that was never started and frees
  them without a bank read. Its stream position registers (``act_chan``,
  ``act_page``, ``act_beat``, ``act_left``) have no reset, which keeps
  ``rst_n`` off the page walk. They are read only while ``act`` is set.
- ``pln_cpl`` compares the list ends at the append's registered CQ when a
  pop and an append meet on one list, so the row reads of an offer do not
  drive the head enables of every CQ. Its completion list RAMs have one row
  for every context of the build, rounded up to a power of two (512 rows
  large, 64 small).
- ``pln_group_pick`` resets only its phase and valid bits, which keeps
  ``rst_n`` and its clear (``clr``) off the 72-bit snapshots of the
  interrupt and completion picks.
- ``pln_bar`` registers the MSI-X window address at the grant, and
  ``pln_intr`` compares a mask write with the armed vector instead of
  reading the armed vector's bit out of the next mask. A mask written in the
  cycle a message is armed still returns the event to its pending bit.
- ``pln_err`` keeps a doorbell count and a decode count per SQ, each with
  one adder, because a single count with a three-input add did not fit the
  cycle. The error log port is registered rather than driven from the post
  response.
- Arrays whose depth is not a power of two are read through copies padded
  to a power of two. A padded row copies a real row, so the mux levels that
  it adds choose between equal words and drop out. Flags read by a queue,
  CQ or vector index are padded with zeros instead, and an id past the last
  queue reads as a queue that does not exist.

Area notes
----------

The cell ratio stays low because the state that grows with the build
(context entries and context state) sits in macros, while the eight DMA
channels, the protection pipe and the DMA engine are the same in both
builds.

``pln_xfer`` is the largest unit. Each of its eight channels has an SGL
walker with its own descriptor decode and prefetch beside the PRP walker.
The PRP rings and the segment FIFOs of the channels are each one RAM shared
by the channels, on register file macros.

The I/O context free list of ``pln_ctx`` and the channel wait queue of
``pln_xfer`` use ``pln_fifo_ram``, which packs four entries to a word of a
register file macro. This saves standard cells in the large build. The
small build's FIFOs hold 32 entries and gain little from it.

Most of the area of ``pln_err`` in the large build is the two per-SQ counts
of entries rung and taken by decode (65 entries of 12 bits each).
