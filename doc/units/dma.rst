Host memory DMA
===============

``pln_dma`` is the only AXI4 master on host memory. It serves SQ fetch reads
(``pln_fetch``), data and PRP list reads (``pln_xfer``), data writes whose bytes
come from the block pipe, and CQE writes (``pln_cpl``). Reads and writes run
independently at one beat (16 bytes) a cycle in each direction.

.. list-table::
   :header-rows: 1

   * - Module
     - File
     - Role
   * - ``pln_dma``
     - ``rtl/dma/pln_dma.sv``
     - wiring, fixed AxSIZE and AxBURST, ``dma_idle``
   * - ``pln_dma_rd_issue``
     - ``rtl/dma/pln_dma_rd_issue.sv``
     - read arbitration, split into AXI reads, AR slice
   * - ``pln_dma_rd_track``
     - ``rtl/dma/pln_dma_rd_track.sv``
     - 32-entry read tracker, R matching, return FIFO and steering
   * - ``pln_dma_rd_align``
     - ``rtl/dma/pln_dma_rd_align.sv``
     - per-channel realignment of data returns into staging, ``dw_err``
   * - ``pln_dma_wr``
     - ``rtl/dma/pln_dma_wr.sv``
     - write arbitration, MPS split, AW slice, W realignment
   * - ``pln_dma_b``
     - ``rtl/dma/pln_dma_b.sv``
     - B matching, ``wdone`` and ``cdone``
   * - ``pln_dma_slice``
     - ``rtl/dma/pln_dma_slice.sv``
     - AR and AW register slice, spare entry dropped under halt
   * - ``pln_dma_chk``
     - ``rtl/chk/pln_dma_chk.sv``
     - AXI master rules and internal invariants (simulation only)

Reads
-----

A two-way round robin picks between ``frd`` and ``xrd`` whenever the split
engine is free or issues the last read of its current request, so requests
follow each other without a gap. The engine holds the page number of the
request, that page number plus one (computed in the cycle after the load),
and a 13-bit position and end counted from the start of that page. Each
cycle it cuts the next AXI read at the next multiple of the read size limit
(128 bytes when ``cfg_mrrs`` is 0, otherwise 256 bytes). The limit is decoded
from ``cfg_mrrs`` into a register, so a change reaches the split one cycle
later. Because 4 KiB is a multiple of both limits, no read crosses a page,
and a fetch that runs into the next page simply switches to the incremented
page number. The address
path is narrow: a 6-bit increment, a 13-bit compare and a 4-bit subtract for
ARLEN.

Whether the next read ends the request is kept in two flags, one for each
limit, and the registered limit selects between them. They are set at the
load from both clients ahead of the arbitration and updated at each issue
from the boundary that becomes the new position. ``frd_ready`` and
``xrd_ready`` therefore depend on flops and the tracker's free entries, not
on the position compare.

Each AXI read takes an entry of the read tracker when it enters the AR slice,
so at most 32 reads are outstanding. An entry keeps the ID, the client index
(fetch tag or channel), the first and last byte lanes, and whether the read
ends its client request and a data block.

Reads of one ID return in order, so the tracker links the entries of each ID
into a list with head and tail flags and a next pointer. There is no search
of a RAM: the entries are flops and the match is a compare against the 32
entry IDs.

- At allocation, the tail entry of the same ID (if any) gets the new entry as
  its successor. If that tail retires in the same cycle, the new entry becomes
  the head instead. An ID has at most one tail, so the one-hot tail match
  drives the link writes without being encoded.
- Stage 1 registers the R beat and matches its ID against the heads. Right
  after the head's last beat its successor is not yet marked, so a beat of
  the same ID in stage 1 takes the successor from stage 2 directly.
- Stage 2 reads the entry fields, marks the first beat seen, retires the entry
  on RLAST and moves the head flag to the successor.

The beats enter a six-entry return FIFO. RREADY is high while the FIFO has a
slot for every beat in the two stages plus one, so R runs at full rate and
only drops while a client holds its ready low. The FIFO head is steered by the
ID class: fetch beats go to ``frsp`` and list beats to ``lrsp`` unchanged,
data beats enter the realigner's own two-entry return slice, which keeps the
FIFO read and the realigner's rotate in different cycles.

Data realignment
~~~~~~~~~~~~~~~~

The realigner keeps a carry of up to 15 bytes per channel. A beat's valid
bytes (from the first lane on the first beat of an AXI read to the last lane
on its RLAST beat) are rotated so that they follow the carry, and a full beat
goes to ``stage_if.dw``. On the last beat of a request with ``blk_last`` the
remaining bytes are pushed with ``dw_last`` and the carry is emptied, so the
next block starts at lane 0. When the carry and the last beat together exceed
16 bytes, two beats leave and the input stalls for one cycle.

The return slice behaves like ``pln_skid``, with the same timing. When a beat
moves into its head, the slice also registers the carry count of the beat's
channel and the rotation (first lane less that count), so the rotator's
select lines come straight from flops. If the beat leaving the head in the
same cycle belongs to the same channel, the count that beat leaves behind is
used.

An error response still delivers its beats. The realigner keeps a sticky error
per channel for the block it is building and clears it at the block end. A
staging beat has ``dw_err`` set when any return of its block up to the one
that completes the beat failed, so the last beat of a block carries the error
of every read of the block. The error thus travels in order with the data, and
``pln_stage`` reports it with the block.

Writes
------

Data write requests are loaded into a split engine much like the read one,
cut at multiples of MPS (``cfg_mps`` 0 to 5, 128 to 4096 bytes). The MPS
mask is decoded into a register in the same way as the read limit. A two-way
round robin between the engine's next burst and a CQE write chooses the next
AW, so a CQE can be placed between the bursts of a long data request. Each AW
pushes a burst descriptor (first lane, last lane, length, block end, or the
CQE itself) into a four-entry FIFO, and W beats follow in that order. The W
stage works from a head register behind the FIFO, which is refilled in the
cycle its burst ends, so the FIFO's read multiplexer is kept off the
realignment path without a gap between bursts. A burst's first W beat waits
for its AW handshake, so W never leads AW on the bus.

The W stage realigns the host stream to host address lanes with a rotate of
two stream beats, the held beat and the head of ``hw``, by the difference
between the stream position and the host lane. WSTRB marks the request's
bytes, which may start and end mid-beat. At the end of a request with
``blk_last`` the unused lanes of the block's last stream beat are dropped and
the stream restarts at lane 0.

A request with ``xwr_drop`` (the bytes of an SGL Bit Bucket) is split the
same way, but its bursts issue no AW and push a descriptor marked as dropped.
The W stage consumes the stream bytes of such a burst one beat a cycle
without a W beat or an AW credit. The request takes no B tracking entry and
gives no ``wdone``.

The first and last flags of the coming beat, its first and last lanes and
its lane count (last lane less first lane) are registered beside the beat
counter. They are loaded from the FIFO head when a burst's descriptor enters
the head register and advanced at each beat. With the count in a register,
the stream position after a beat is one 5-bit add from flops.
The rotation is registered too, as one-hot selects of two byte rotators in a
row (by four lanes, then by one), with a copy for every four output lanes so
that no select drives more than 64 pins. Together with a registered mask of
the lanes taken from ``hw``, this lets the rotators and WSTRB start from
flops.

The next rotation and lane mask are formed for two cases, a stream position
that stays and the position after a data beat, each against the first lane
of the coming beat. That lane is the FIFO head's first lane when the head
register is empty or the beat is a burst's last, and lane 0 otherwise. The
fire of the beat only picks one of the two, so the subtract and the lane
decode sit ahead of it. The registers hold while no beat fires, because the
stream position and the first lane change only at a beat or a head load.

B tracking
~~~~~~~~~~

BREADY is always high and B is matched two cycles after arrival.

- Data: a channel carries one context at a time, so the ID index selects the
  channel. When a request's last burst is issued, its burst count is queued
  on the channel (up to four open requests per channel). The channel counts B
  responses and ORs their errors, and the B that completes the head request
  gives ``wdone`` with that error.
- CQE: every CQE write takes one of eight slots in request order. A B response
  marks the oldest waiting slot of its CQ, and ``cdone`` is given from the
  oldest slot once it is marked, so CQEs complete in request order even when
  responses of different CQs return out of order.

Control
-------

- ``halt`` stops new client requests and new AR and AW at once. A request
  being split is dropped. The AR and AW slices keep the request they already
  show, which stays until it is taken, and drop the one in their spare entry,
  so nothing new appears on AR or AW after the first cycle of ``halt``. A
  dropped read frees its tracker entry, which is the youngest one. A dropped
  AW leaves its burst descriptor behind as the youngest one, and the W stage
  discards it without a beat once every earlier AW has been taken. A dropped
  CQE write marks its slot done with an error, so ``cdone`` still follows,
  with ``cdone_err`` set. ``cwr_ready`` is low under halt, and pln_cpl may
  withdraw a shown CQE write then (see pln_cpl), which is safe because
  nothing of a CQE write is kept before its handshake. Bursts already issued finish, and R and B are always
  accepted. If the pipe stops supplying host data, a started data burst is
  finished with empty strobes, and every later data beat until ``init_req`` is
  sent empty too, because the stream position is lost.
- ``init_req`` clears the tracker, the return pipeline, the carries, the
  stream position, the write split and the B state.
- ``dma_idle`` (registered) is high when no AXI read or write is open and no
  beat is buffered. Carries and the held stream beat do not count.

AXI usage
---------

.. list-table::
   :header-rows: 1

   * - Item
     - Rule
   * - AxSIZE, AxBURST
     - always 4 (16 bytes) and INCR
   * - AxADDR
     - first byte address (dword aligned for data, may be mid-beat)
   * - AxLEN
     - beats covering ``addr[3:0]`` plus the burst's bytes, minus one
   * - ARID
     - ``{class, index}``: fetch ``{1, sqid}``, data ``{0, ctx}``, list ``{2, chan}``
   * - AWID
     - data ``{0, ctx}``, CQE ``{3, cqid}``
   * - Read split
     - at multiples of min(MRRS, 256) bytes, at most 8 or 16 beats
   * - Write split
     - at multiples of MPS, at most MPS / 16 beats, CQE one beat with all strobes
   * - 4 KiB
     - no burst crosses a 4 KiB boundary
   * - Reads outstanding
     - at most 32
   * - R
     - beats of different IDs may interleave; RREADY drops only under client backpressure
   * - W
     - beats in AW order, a burst starts after its AW handshake, WLAST on the last beat
   * - B
     - BREADY always high; responses of different IDs may come in any order
   * - Error
     - SLVERR and DECERR both count as an error

The client side relies on these rules:

- All outstanding data reads and writes of a channel use the same context.
- Data and list reads and data writes never cross 4 KiB, and every request
  has at least one byte.
- A fetch tag is reused only after its previous request has returned its
  last beat.
- ``hw_last`` marks the stream beat that holds the last byte of a block.

Assertions
----------

``pln_dma_chk`` is bound to ``pln_dma``. It checks that AR, AW and W are held
stable until accepted, that no AR or AW is shown for the first time after a
cycle with ``halt``, AxSIZE and AxBURST, the 4 KiB rule, ARLEN and AWLEN
limits, at most 32 open reads, WLAST placement and W after AW, the client
request limits, one context per channel, that every R and B beat matches an
open transaction, that the tracker holds at most one tail per ID, that the
block end of a write sits on ``hw_last``, that the W descriptor head is held
until its burst ends, and that at most five AW handshakes wait for their
first W beat.

From ``rst_n`` to the first ``init_req`` nothing is issued, so every R or B
response in that window belongs to a transaction from before the reset. The
checker neither matches nor counts these responses, and checks that no AR or
AW is shown in the window. ``pln_dma_flush_chk``
(``rtl/chk/pln_dma_flush_chk.sv``), bound to ``pln_top``, checks that no
response arrives from the cycle ``m_axi_flush_ack`` is high to that
``init_req``.

``pln_dma_chk`` also checks that the registered W beat flags, lanes, lane
count, rotation and ``hw`` lanes match the beat counter and the head
descriptor. The same file holds two smaller checkers, each bound to its module:

- ``pln_dma_rd_align_chk`` checks that the return slice holds its head until
  it is taken and that the head's count and rotation match the carry of its
  channel.
- ``pln_dma_rd_issue_chk`` checks that both last-read flags match the
  position and end of a busy split engine.

Unit testbench
--------------

``dv/unit/dma/tb_dma.sv`` (file list ``dv/unit/dma/files.f``, top ``tb_dma``)
drives the unit against an AXI slave model with random ready on every
channel, random read and write latency, R beats interleaved across IDs and B
out of order across IDs. Host read data is a function of the address, and
pages whose address bits 15:12 equal 7 answer with SLVERR. MRRS and MPS are
chosen from the seed.

The testbench checks every fetch and list beat, every staging beat per channel,
every written host byte (and that no other byte is written), the order and
error flag of ``wdone`` and ``cdone``, and ``dw_err`` on every staging beat. It
runs these phases:

- full traffic,
- a halt in the middle of traffic that must reach ``dma_idle`` with no
  transaction open,
- the same with ARREADY and AWREADY held low from 5 to 40 cycles before the
  halt until 100 cycles after it, so that both slices hold a spare request,
- ``rst_n`` low for 2 to 6 cycles while reads are open, after which the slave
  keeps returning responses from before the reset for 100 to 300 cycles and
  then drops the rest, as the bridge does before its acknowledgement,
- full traffic again after ``init_req``.

The testbench also checks that no AR or AW is shown for the first time after a
cycle with ``halt``. A CQE write whose AW the slave never took must end with
``cdone_err`` set. It ends with ``dma: N passed, N failed``.
