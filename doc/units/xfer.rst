Transfer engine: wait queue, DMA channels and block scheduler
=============================================================

``pln_xfer`` moves the data of every I/O Read, Write and Compare. Dispatched
contexts wait in order until one of eight DMA channels is free. A bound channel
walks the command's PRP entries or SGL descriptors into host segments, reserves staging a block at
a time, starts the host reads (write direction) or backend credits (read
direction), and hands each block that is whole in staging to the block pipe as
a job. When every block has been through the pipe and every host write has
completed, the channel reports the data part to ``pln_ctx`` and is free again.

.. list-table::
   :header-rows: 1

   * - Module
     - File
     - Role
   * - ``pln_xfer``
     - ``rtl/xfer/pln_xfer.sv``
     - channel array, shared PRP ring and segment queues, init and idle
   * - ``pln_xfer_bind``
     - ``rtl/xfer/pln_xfer_bind.sv``
     - wait queue, entry read, derived command fields
   * - ``pln_xfer_prp``
     - ``rtl/xfer/pln_xfer_prp.sv``
     - PRP walker of one channel: list prefetch and segment generation
   * - ``pln_xfer_sgl``
     - ``rtl/xfer/pln_xfer_sgl.sv``
     - SGL walker of one channel: descriptor checks and segment generation
   * - ``pln_xfer_sgl_fetch``
     - ``rtl/xfer/pln_xfer_sgl_fetch.sv``
     - reads of the MPTR descriptor and of segments into the ring
   * - ``pln_xfer_chan``
     - ``rtl/xfer/pln_xfer_chan.sv``
     - block counters, error state and completion of one channel
   * - ``pln_xfer_sched``
     - ``rtl/xfer/pln_xfer_sched.sv``
     - reservation order, host requests, credits, jobs, events

Binding
-------

The wait queue is a ``pln_fifo_ram`` of ``NumIoCtx`` context indices filled
from ``xfer_if.cmd`` (one push and one pop a cycle, see ``pln_ctx`` for the
FIFO itself). The binder behind it is a pipeline that can start a bind every
cycle. A bind first becomes a request, which holds its channel from then
on. Once its entry read is granted it moves one stage a cycle to the load
and never stalls.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - request
     - 0
     - while ``halt`` is low, a channel is free and fewer than two requests
       are held, the queue head is popped (or a mailbox job taken) and
       queued as a request with the lowest free channel
   * - request
     - 1 or later
     - the oldest request is presented on ``ctx_if.xrd`` from registers
       until it is granted
   * - read
     - grant + 1
     - the entry arrives with ``xrd_rvalid`` and is registered with
       ``ns_fmt[nsid-1]``
   * - entry
     - grant + 2
     - direction, protection operation, tags, staging pages and stream bytes,
       and the carry-save tree of the PRP entry count
   * - field
     - grant + 3
     - the carry of the entry count, and the abort compare
   * - load
     - grant + 4
     - ``load`` pulses for the held channel, whose ``busy`` rises at the end
       of the cycle

The request is kept in registers because the arbiter of the entry RAM drives
the macro's address, and there is no room for the channel pick ahead of it.
Two requests are held, so the wait queue is popped from registers alone and
a bind can still start every cycle. A channel counts as free when it is not
busy and no stage holds it. The hazards of the pipeline are handled as
follows:

- Every stage holds the one-hot channel of its bind, or zero. A held channel
  stays out of the pick until ``busy`` rises on the edge that ends its load,
  so no channel is chosen twice.
- A channel that frees in the middle of a bind does not change that bind. It
  can be picked in the cycle after its event is taken, and it is loaded five
  cycles later when the entry port is free.
- Under ``halt`` no bind starts, and binds already requested finish and load
  their channels (see `Controller reset`_). ``init`` clears the stages and
  the queue.
- A mailbox job goes ahead of the queue head at the next request. Its fields
  are kept in the binder from the request to the load, and one job at most
  is in the stages because ``pln_mbox`` offers the next job only after the
  last one ended.
- The entry RAM port is shared round robin with the entry writes of decode
  and the metadata reads. A request that loses the grant is presented again
  in the next cycle. The entry is registered in the ``xrd_rvalid`` cycle,
  which is always the cycle after the grant, so the read stage needs no
  handshake.
- The abort compare is described below.

A channel is therefore idle for at least six cycles between two commands.
With decode writing entries at full rate, the shared port limits the binder
to a bind every second cycle.

Direction is to media for Write and Compare, and to host for Read. The block
count is NLB + 1. The protection operation follows the namespace format and
CDW12:

.. list-table::
   :header-rows: 1

   * - Format and command
     - Operation
     - Host metadata bytes
   * - PIT 0 or MS 0
     - ``PI_OP_NONE``
     - MS
   * - PRACT 0
     - ``PI_OP_CHECK``
     - MS
   * - Write, PRACT 1, MS 8
     - ``PI_OP_INSERT``
     - 0
   * - Write, PRACT 1, MS > 8
     - ``PI_OP_OVWR``
     - MS
   * - Read, PRACT 1, MS 8
     - ``PI_OP_STRIP``
     - 0
   * - Read, PRACT 1, MS > 8
     - ``PI_OP_CHECK``
     - MS

PRCHK is CDW12[28:26] (zero when the operation is ``PI_OP_NONE``), the initial
reference tag is CDW14 and LBAT and LBATM are CDW15[15:0] and CDW15[31:16]. The
reference tag of block i is ILBRT + i for types 1 and 2 (32-bit wrap) and
ILBRT for type 3.

A block holds data plus host metadata on the host side, and data plus MS in
media format. With extended LBAs (or without host metadata) the PRP stream
carries data and metadata of each block together. With a separate buffer the
PRP stream carries the data only, and block i's metadata is read or written at
MPTR + i x host metadata bytes as a request of its own right after the block's
data. Staging holds host format for writes and media format for reads, and a
block reserves ceil(bytes / 256) pages.

The binder also counts the PRP entries after PRP1: with T = PRP1 offset +
blocks x PRP stream bytes per block, the command uses ceil(T / 4096) pages.
One page uses PRP1 only, two pages use PRP2 as the second page, and more pages
make PRP2 a list pointer. The entry count ceil(T / 4096) - 1 is taken as
(T - 1) >> 12. T - 1 is the sum of NLB shifted by the data bytes, NLB shifted
by each set bit of the metadata bytes, the bytes of one block, the offset and
an all-ones word. A carry-save tree reduces these nine terms to two words in
the entry stage, and the field stage adds them.

Each channel holds both walkers. PSDT selects one of them at the load, and
the other stays cleared, so the channel's list reads, ring accesses and
segments are taken from the selected walker by a multiplexer per channel.
The walker is loaded a cycle after the channel, from registered copies of
the load fields, because its load select reaches several hundred flops and
must start from a register. For the same reason the walker is cleared a
cycle after the channel's release. The released channel
has already stopped its walker, and a channel bound again in the cycle after
its release loads its walker after the clear.
The binder compares the SQID (CDW2 of the stored entry) and the CID of the
command it binds with the armed aborts of ``pln_err``, from registers in the
field stage, which is the cycle before the load. A match pulses ``xfer_hit``
and loads the channel with ``ld_abort``. Such a channel reserves no block,
keeps its walker stopped, sends a cancel for the descriptor and reports its
data part with Command Abort Requested once the cancel is taken. pln_ctx then
completes the command after the backend's status.

``xfer_pop`` pulses with the load of a command from the wait queue, and not
for a mailbox job. The error unit counts a command out of the wait queue by
this pulse, so an Abort never ends its wait on a command that has not been
compared. An Abort armed after the compare of its target, and before the
load, ends its wait with that load and completes as not aborted. The target
is then treated as a command already moving data. ``abort_after_mbox`` runs
mailbox transfers before an Abort of a completed command, which must end as
not aborted. It hung when mailbox loads still counted as wait queue exits.

``pln_xfer_bind_chk`` checks that every stage holds one channel at most and
no two stages hold the same one, that a held channel is never busy, that a
bind loads the channel it picked four cycles after its grant, that the
oldest request is the one presented, and that ``xrd_rvalid`` comes exactly
for a bind in the read stage. It also checks that no bind starts under
``halt``, that a mailbox job wins the request and is alone in the stages,
that ``xfer_hit`` comes only from the field stage of a queue command and
agrees with ``ld_abort`` at the load, and that ``xfer_pop`` pulses exactly
with the load of a queue command.

Binder rate
~~~~~~~~~~~

The block pipe moves 16 bytes a cycle, so the shortest command, one block
of 512 bytes, holds it for 32 cycles. If every channel ended such a command
every 32 cycles, the eight channels together would need a bind every four
cycles, and the binder offers one a cycle (one every second cycle while
decode shares the entry port at full rate). The pipe therefore sets the rate
of short commands, and ``perf_short`` has the target of the 4 KiB streams,
85% of 16 bytes a cycle.

``perf_short`` runs 800 one-block Reads and Writes in random order over four
queues, with 20 cycles of host read latency, 10 cycles of write latency and
up to 64 commands in flight (32 in the small build). Data and statuses are
checked against the C model. The test also counts the cycles in which a
command waits at the head of the wait queue while a channel is not busy,
which is the time that binding costs.

.. list-table::
   :header-rows: 1

   * - ``perf_short``, seed 142
     - One bind at a time (``65246d1``)
     - Pipelined binder (``5f1844a``)
   * - large build, bytes a cycle
     - 15.13 (94.5% of 16)
     - 15.13 (94.6%)
   * - small build, bytes a cycle
     - 15.12 (94.5%)
     - 15.11 (94.5%)
   * - large build, cycles with a command waiting and a channel not busy
     - 7,207 (9.0 a command)
     - 4,760 (6.0 a command)
   * - small build, same count
     - 7,206 (9.0 a command)
     - 4,765 (6.0 a command)

Both designs stay at the pipe rate, so short commands gain no throughput
here. The pipeline cuts the time a free channel waits for its next command
by a third, and it keeps up with any mix that the pipe can carry.

Binder stress
~~~~~~~~~~~~~

The ``bind_stress_*`` tests drive the binder from the top with short
commands. These are Reads, Writes and Compares of one to four 512-byte
blocks over PRPs and SGLs, on a namespace without metadata, one with 8 bytes
of extended PI (type 1) and one with 16 bytes of separate PI (type 3, PI
first), over four queues. PRACT and PRCHK are random. Host read latency is 2
to 12 cycles, or one fixed value between 150 and 400 cycles for a whole
burst, and entries are rung in groups of up to 16. Every completion, host
buffer and media block is checked against the C model. After every round
the backend must have returned one status for every descriptor other than a
cancel, with no tag left live.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Own checks
   * - ``bind_stress_reset``
     - CC.EN cleared, then ``rst_n`` alone, then CC.EN again, each 0 to 300
       cycles after a burst of 40 to 80 commands, with traffic after each
     - the first BAR access after the reset ends within 4,000 cycles, CSTS
       is 0 right after ``rst_n``, nothing is written later than 8 cycles
       after the CC write
   * - ``bind_stress_abort``
     - eight 64-block Writes hold every channel, 10 to 16 commands wait
       behind them, and Aborts are armed inside the queue, right after a
       doorbell and at the head as the channels free
     - a target whose descriptor the backend holds stays in the queue and
       ends aborted, the Abort agrees with its target, one cancel at most
       for each Abort
   * - ``bind_stress_mbox``
     - Identify and Dataset Management in 508-byte firmware requests between
       bursts of short commands
     - the range list that reached firmware matches the host buffer
   * - ``bind_stress_delete``
     - Delete I/O SQ of 10 fetched commands that wait behind held channels
     - the Delete waits for them, succeeds, and they complete normally
   * - ``bind_stress_mix``
     - eight rounds drawn from all of the above and plain traffic
     - as above

Each test ran on both builds with seeds 201, 202 and 203 and with its
listed seed, against the binder with the request queue (``16bdba5``).

.. list-table::
   :header-rows: 1

   * - Test
     - Runs
     - Result
   * - ``bind_stress_reset``
     - 8
     - all pass
   * - ``bind_stress_abort``
     - 8
     - all pass
   * - ``bind_stress_mbox``
     - 8
     - all pass
   * - ``bind_stress_delete``
     - 8
     - all pass
   * - ``bind_stress_mix``
     - 8
     - all pass

The tests also print how many channel loads came one or two cycles after
the previous load. Because the block pipe frees a channel at most once per
block time, such close binds stay rare, and we do not check them. In these
runs we saw one load a cycle after another once (``bind_stress_mix``) and at
most seven loads two cycles apart in a run. The Abort and Delete tests, where
held channels free one at a time, saw none.

PRP walker
----------

Each channel has its own walker. The segment generator cuts the host byte
stream of each block at 4 KiB page boundaries and queues the segments (address,
bytes, end of block) in the channel's eight-entry segment queue. The metadata
of a separate buffer is cut the same way. PRP1 and MPTR are used with their low
two address bits cleared, and list entries with their page offset cleared.

List entries are prefetched into the channel's ring of eight 128-bit rows (two
entries a row). A list read covers up to four beats (64 bytes), starts at the
list address rounded down to 16 bytes and never crosses the end of a list
page. Ring rows are taken when the read is planned, so returned beats are
always accepted (``lrsp_ready`` is tied high). Each returned beat is sorted
qword by qword:

- the low qword of the first beat after a start or a chain is skipped when the
  list address is odd in qwords;
- a qword at offset 4088 is the next list pointer when more than one entry is
  still to come, and the walker resumes the prefetch there once it returns;
- qwords past the last entry are skipped;
- every other qword is an entry and is written to the ring.

Prefetching stops at the end of a list page until its pointer qword returns,
so a list page costs one host latency. A walker issues no list read and
queues no new segment once its channel has stopped after a data error.

The entry count that steers the sorting is compared only against the
constants 0, 1 and 2, and both possible decrements are formed beside the
compares, so the sorting and the count update fit one cycle.

SGL walker
----------

The SGL walker cuts the host byte stream of each block at 4 KiB pages and at
the ends of data blocks, in the same segment format as the PRP walker plus a
drop flag for Bit Bucket bytes. It keeps one current data descriptor (page
number, page offset and a 32-bit length kept as 13 low and 19 high bits) and
forms the next cut from compares that all work on flops. The segment leaves
in that cycle and the counts take off the cut in the next, so the generator
offers a segment every second cycle at most. The segment queue takes one
every third cycle (see `Shared storage`_), the rate at which the channel's
head register is refilled. A borrow into the high length bits or a page
step holds the generator for one or two more cycles.

- SGL1 is decoded the cycle after the load, like a descriptor read from a
  one-entry segment that is not a last segment. Its type and length checks
  are made as it is loaded, and the decode chooses between their results and
  those of the ring data. Choosing the descriptor ahead of the checks failed
  timing in the large build.
- A Segment or Last Segment descriptor loads the prefetch planner with the
  next segment. The planner reads its beats into the channel's ring rows in
  16-byte aligned reads of up to four beats that stop at the page end and the
  segment end. Ring rows are taken when a read is planned, as for PRP.
- Beats are stored as they arrive. A segment that starts on an odd qword
  places each descriptor across two beats, so the walker holds the high
  qword of every row it reads and joins it to the low qword of the next.
- The ring is read only when the generator needs the next descriptor for
  data bytes. The read data passes a register in ``pln_xfer`` before the
  decode, so the first segment of a descriptor can leave three cycles after
  its ring read is granted.
- With PSDT 10b and a separate metadata buffer, the MPTR descriptor is the
  first read after the load (one or two beats, which do not use the ring).
  Its type and length are checked against (NLB + 1) x metadata bytes, whose
  product is formed in a cycle of its own after the load.
- ``start_skip`` passes over that many bytes of the buffer before block 0,
  in steps of at most a page that emit no segment.
- A segment read is planned in one cycle and counted in the next. The
  segment's beat count is kept as a low part of 0 to 64 and a high part in
  units of 64 beats, which takes a borrow in a cycle of its own.
- The descriptor, address and filler registers are written before they are
  read and have no reset, so the reset and the channel clear stay off their
  load selects. Their control flags are reset.

A logical block can need any number of SGL pieces, more than the eight-entry
segment queue holds. An SGL block is therefore reserved once its first
segment is queued (``seg_open``), while a PRP block still waits for its last
one. A write block issues its reads and a read block waits for its host
writes segment by segment as the walker delivers them.

Errors are charged when the generator needs the bytes, so the failing block
is the one being cut. When that block has no segment queued yet, the failure
is handled like a lost PRP list page. When it already has segments, the
walker completes the block with filler segments at the address and length of
its last segment, so that staging and the pipe see a whole block. The channel
then flags a write block and stops reservations after it, and a read block is
delivered and followed by the backend cancel.

After a data error of a write the SGL walker keeps delivering segments while
a block is partway through its reads, because that block may have been
reserved before its last segment was known. The PRP walker stops at once.

Shared storage
--------------

The rings and the segment queues of all channels are two one-read one-write
RAMs in ``pln_xfer``, addressed by channel and row, so each maps onto register
file macros. The pointers and counts stay in flops per channel.

.. list-table::
   :header-rows: 1

   * - RAM
     - Rows x bits
     - Write port
     - Read port
   * - PRP and SGL ring
     - 64 x 128
     - list beats (one channel a cycle), a mask per qword
     - round robin over walkers that needed a row in the cycle before and
       still need it, data a cycle later
   * - Segment queues
     - 64 x 79
     - round robin over generators that had a segment and room in the cycle
       before and still have them, written a cycle later from a register
     - round robin over channels whose head register is empty

A walker reads the ring once per memory page, so waiting for the read port
costs nothing measurable. Both this read port and the write port of the
segment queues are picked from the requests of the cycle before, because
the walkers' request logic is too late for the pick and the address or
write data select in one cycle. A walker that offers a segment in two
cycles in a row can be taken in the second, so an SGL walker, which rests a
cycle after each segment, gets the write port every third cycle at most.
A ring read therefore waits at least a cycle for its grant, once per page
or descriptor row. Each channel shows its oldest segment from a head
register, which the scheduler and the write issue stage read directly. The
head is refilled only once it is empty, so one channel can give a segment
every third cycle. A segment carries at least one dword and usually a whole
page, and a 4 KiB block needs one to three of them. Segments still queued when
a channel finishes after a failure are counted by the queue, not by the head,
so the channel waits for all of them to be popped.

Block flow
----------

Every channel keeps counters of its blocks: segmented, reserved, issued
(write) or credited (read), whole in staging, sent as jobs, and results. The
rules between them are:

- a PRP block is reserved only after all its segments are queued, so it never
  lacks host addresses once it holds staging. An SGL block is reserved after
  its first segment (see `SGL walker`_);
- a channel has one reservation request pending at most, and at most 2
  (4 KiB format) or 8 (512-byte format) blocks reserved and not yet sent as
  jobs;
- requests of all channels enter one queue in the order they arose and are
  presented to ``stage_if.rsv`` in that order, so an old request that waits
  for pages blocks younger ones;
- a write block issues its host reads segment by segment once reserved, the
  last one with ``blk_last``; a read block gets one ``be_if.credit`` once
  reserved;
- a block is ready for the pipe when ``stage_if.blk`` has counted it.

The scheduler picks one ready channel a cycle by round robin and sends its
job. The round robin works on the channels' requests registered a cycle
earlier, and a pick is taken only while its channel still requests. This
keeps the pick off the channels' job counters, and a new request waits one
cycle longer. A read job also queues the channel for host writes, and the write issue
stage sends that block's segments to ``dma_if.xwr`` in job order. Job fields
are taken from the channel's registers and counters: ``first`` is block 0,
``last`` is block NLB (or a no-data frame), and ``reftag`` is kept per channel
and stepped at every job.

Host reads are one request a cycle over all channels. List reads go before
data reads. Requests to ``pln_dma``, the block pipe, the backend and
``pln_ctx`` each leave through a register slice, and reservations leave from
their queue.

Completion
----------

A channel is done when no more blocks will be reserved, every reserved block
has been sent as a job (plus the no-data frame after a list error of a write),
every job has its result, every host write has its ``wdone``, a pending cancel
has gone out and no list beat is outstanding. Segments left in the walker
after a failure are popped first. The channel then sends
``ctx_if.xev`` (``CTX_EV_XFER``, the first failing block's status or success,
and that block or zero) and is free once the event is taken.

``xfer_idle`` is high when no channel is bound, the binder is empty and every
job sent to the pipe has its result. ``init_req`` is registered once inside
the unit, because it fans out to every control flop. The wait queue, all
channels and queues are cleared by the second clock edge after ``init_req``.
``xfer_init_done`` falls with ``init_req``, rises three cycles after it and
stays high until the next ``init_req``.

Errors
------

The first failing block wins. Among failures of one block a Data Transfer Error
wins over a protection error. Failures are merged into the channel's first
error over four cycles, and the channel waits for the merge before it sends
its event.

.. list-table::
   :header-rows: 1

   * - Event
     - Failing block
     - Action
   * - ``stage_if.blk_err`` (write)
     - the block counted by the same ``stage_if.blk`` pulse
     - no new reservations, no new block's reads, the block in progress finishes
       its reads; the failing block's job has ``flag`` = 1; later reserved blocks
       are sent as jobs too and the pipe drops them (unstarted ones as
       ``discard`` jobs without waiting for staging)
   * - list read error (write)
     - the first block whose page is lost
     - earlier blocks complete; that block is sent as a job with ``nodata`` = 1
       and ``flag`` = 1, and nothing after it
   * - list read error (read)
     - the first block whose page is lost
     - ``be_if.cancel`` once every earlier block is credited and whole in
       staging, because the backend drops credited blocks that it has not
       started; those blocks complete normally
   * - SGL error before the block's first segment
     - the block being cut
     - as for a list read error, with the SGL status
   * - SGL error after the block's first segment
     - the block being cut
     - the walker fills the block; a write sends it with ``flag`` = 1 and
       nothing after it, a read delivers it and then cancels
   * - ``pi_if.res`` failure (write)
     - ``res.blk``
     - as for ``blk_err``, without the flag
   * - ``pi_if.res`` failure (read)
     - ``res.blk``
     - kept; every block still goes to the host
   * - ``wdone_err``
     - the block of the failing request
     - kept; the transfer continues

Mailbox transfers
-----------------

Firmware moves the data of a forwarded command with a mailbox job from
``mbox_if.xjob`` (context, direction, skip, length, buffer length). The
binder takes a waiting job ahead of the wait queue, reads the command's entry
through ``ctx_if.xrd`` as for I/O, and loads a free channel with one block:

- ``nblk`` 0, PRP stream bytes equal to the job length, no metadata,
  ``PI_OP_NONE`` and no staging pages;
- the PRP entry count from the buffer length in place of the block count;
- ``ld_skip``, the byte offset in the buffer, which the walker passes over
  page by page before its first segment (``start_skip``). The skipped pages
  use list entries like any other, so a skip across a chained list page
  needs no special case;
- ``ld_mbox``, which marks the channel for the rest of the job.

A mailbox channel requests no reservation. Its block counts as granted once
its segments are queued, because the mailbox region has fixed pages. From the
host (direction to the region) it issues its data reads as a write block
would, staging writes them into the region from its first beat, and the
channel is done when the block event arrives, with no pipe job. To the host,
it needs no credit, sends one pipe job at once with ``mbox_beats`` set to the
length in beats, and the write issue stage sends its segments. The pipe
streams that many beats unchanged, and staging reads them from the region
without freeing pages.

``stage_if.mbx_active`` and ``stage_if.mbx_chan`` tell staging which channel
is in the region, and ``stage_if.mbx_start`` returns its region cursor to
beat 0 at the load. A mailbox channel ends toward ``mbox_if.xres`` (an error
if its first failure is not success) instead of ``ctx_if.xev``. Only one job
runs at a time, because pln_mbox offers the next one only after the end.

Under ``halt`` a mailbox channel is quiet like any other, and ``init_req``
clears it. Its outstanding requests are covered by ``dma_idle``.

``pln_xfer_mbox_chk`` checks that at most one channel holds a mailbox job,
that the region channel shown to staging is that channel as of the cycle
before, that a job is taken only while no mailbox channel is busy, and that
an offered job stays offered until taken unless ``halt`` withdraws it.

Controller reset
----------------

While ``halt`` is high the unit starts no new work toward the host, staging,
the pipe or the backend, and keeps accepting every return, so its neighbours
can drain. Returns have no ready signal except ``lrsp``, which is always
ready. ``init_req`` clears what is left afterwards.

- The binder starts no new bind. Binds already in its stages finish and may
  load channels, which then stay quiet.
- Channels request no reservation, data read, credit, cancel or job, and the
  walkers issue no list read and emit no segment. The write issue stage sends
  no ``xwr``.
- Requests already in a register slice or in the reservation queue stay
  presented until they are taken or cleared by ``init_req``. ``pln_dma`` takes
  none of them during ``halt``, while ``pln_be`` and the pipe still take
  theirs.
- Counters keep following what returns (staging blocks and their errors, list
  beats, ``wdone``, results), and a channel that completes still sends its
  event.

During ``halt``, ``xfer_idle`` is high once the binder's stages are empty and
every job sent to the pipe has its result. Jobs are counted from the job
slice to ``pi_if.res``. Requests handed to ``pln_dma`` are not counted,
because ``pln_dma`` drops a request it is still splitting and sends no
``wdone``, ``lrsp_last`` or staging block for it. The bus side is covered by
``dma_idle``, which ``pln_ctrl`` waits for as well. Credited blocks and media
work are not waited for, because the backend drops them.

Rules for verification
----------------------

- A failed host read of a write is reported only with ``blk_err`` on the
  ``stage_if.blk`` pulse of its own block, because the channel charges the
  error to the block that this pulse counts. The error is therefore seen only
  once the failing block is whole in staging, and later blocks may have
  started their reads by then. They are sent as jobs and dropped by the pipe.
- The job of the first block reported with ``blk_err`` has ``flag`` = 1, and
  so does every ``nodata`` job. No other job of a write is flagged.
- A list beat with ``lrsp_err`` loses both its qwords. Entries in later beats
  are not used, because the walker stops at the first missing page.
- Blocks reserved after a write failure whose host reads never started are
  sent as ``discard`` jobs once every earlier block has its job. Staging frees
  their pages without reading them and moves the channel's write cursor past
  them, and the pipe sends nothing for them.
- A channel allows 16 host writes without ``wdone``; the write issue stage
  waits beyond that.
- A Bit Bucket segment goes to ``pln_dma`` with ``xwr_drop`` set, which takes
  its bytes from the host stream without a burst and sends no ``wdone``. The
  write issue stage therefore sends it only once every earlier host write of
  the channel has its ``wdone``, and counts it as done at once.
- The SGL error statuses take the place of a data transfer error of their
  block when failures are merged.
- Under ``halt`` no request toward ``pln_dma``, staging, the pipe or the
  backend becomes valid. The bound checker asserts it, and it allows the
  requests held in slices to fall one cycle after the registered
  ``init_req``.
- With 4 KiB blocks, eight blocks a command, 32 commands over eight channels
  and 300 cycles of host and backend latency, the unit testbench reaches 15.9
  bytes a cycle against a block pipe of 16 bytes a cycle.
- A walker raises a list failure only while its channel is busy, and the
  bound checker asserts it. ``chan_list_err`` fails the first PRP list page
  of a Read and of a Write on channels that were used before.
- The segment read port grants round robin. While a channel waits for it,
  no other channel is granted twice, which the bound checker asserts too.

Testbench
---------

``dv/unit/xfer/tb_xfer.sv`` drives the unit with behavioural host memory,
staging, block pipe and backend. It builds PRP lists (with chained list pages
and odd list offsets), predicts the exact segments of every command and checks
them, the job order, reference tags, the event of each command and the staging
pages at the end, and that exactly the failing block of a data read error is
flagged and every job without data is flagged. Error cases cover a lost list
beat in a read and in a write, a data read error, a data read error on a 4-byte
first read of a block (the block starts 4 bytes before a page end), a guard
error of a write, a reference tag error of a read and a host write error before
a protection error. After these checks the first fourteen commands run again
and ``halt`` rises part way through. The models then take no host request and
drop backend credits. The testbench checks that no request is raised under
``halt``, that ``xfer_idle`` rises once the models have answered, and that the
same commands complete correctly after ``init_req``. ``+perf`` runs the
throughput case above. It builds with the simulator and with Verilator
(``--binary --timing --assert``).

``dv/unit/xfer_sgl/tb_xfer_sgl.sv`` runs SGL commands on the same models. It
builds descriptors and segment chains in host memory and predicts the
segments, the status and failing block, the flagged block and the cancel of
every command from its own plain walk of the SGL rules. The cases cover data
blocks that cross pages and blocks, sixteen 256-byte data blocks per 4 KiB
block in odd and even segments, zero lengths, chained segments, PSDT 01b and
10b metadata (with the MPTR descriptor across a page), each descriptor error,
a lost beat inside and beyond the used part of a segment, an SGL longer than
the transfer, Bit Buckets in reads, random chains, and a start skip forced on
channel 0.

``dv/unit/xfer_fair/tb_xfer_fair.sv`` checks the share of host reads. Eight
writes and eight reads of 24 blocks of 512 bytes with separate metadata run
while host requests, credits and jobs are taken in every cycle. A write
channel that holds a reserved block with reads still to issue must get a
data read before 16 data reads of other channels pass it, because its
segment head and then its read each wait at most for one round of the
other seven channels. The segments, events and staging pages are checked
as in the main testbench.
