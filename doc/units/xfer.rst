Transfer engine: wait queue, DMA channels and block scheduler
=============================================================

``pln_xfer`` moves the data of every I/O Read, Write and Compare, and the
range list of every Dataset Management command with AD set. Dispatched
contexts wait in order until one of eight DMA channels is free. A shared walk
engine cuts the PRP entries or SGL descriptors of every bound channel into host
segments. The channel reserves staging a block at a time, starts the host reads
(write direction) or backend credits (read direction), and hands each block
that is whole in staging to the block pipe as a job. When every block has
been through the pipe and every host write has completed, the channel
reports the data part to ``pln_ctx`` and is free again.

.. list-table::
   :header-rows: 1

   * - Module
     - File
     - Role
   * - ``pln_xfer``
     - ``rtl/xfer/pln_xfer.sv``
     - channel array, shared list ring and segment queues, init and idle
   * - ``pln_xfer_bind``
     - ``rtl/xfer/pln_xfer_bind.sv``
     - wait queue, entry read, derived command fields
   * - ``pln_xfer_walk``
     - ``rtl/xfer/pln_xfer_walk.sv``
     - walk engine: generator rows of every channel and the segment pipeline
   * - ``pln_xfer_walk_list``
     - ``rtl/xfer/pln_xfer_walk_list.sv``
     - list rows, list read planner, list returns into the ring, MPTR
       descriptor check
   * - ``pln_xfer_walk_desc``
     - ``rtl/xfer/pln_xfer_walk_desc.sv``
     - ring reads, descriptor decode and the next descriptor of every
       channel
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
     - direction, protection operation, tags, staging pages and stream bytes
       (or the sizes of a range list), and the carry-save tree of the PRP
       entry count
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

Direction is to media for Write, Compare and Zone Append, and to host for
Read. The block count is NLB + 1. The protection operation follows the namespace format and
CDW12. The PI size is 8 bytes for the 16-bit guard format and 16 bytes for the
64-bit guard format (``pi64`` in the format, ``pi_field_bytes`` in the
package):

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
   * - Zone Append, PRACT 0, PIREMAP 1, PIT 1 or 2
     - ``PI_OP_REMAP``
     - MS
   * - Write, PRACT 1, MS equal to the PI size
     - ``PI_OP_INSERT``
     - 0
   * - Write, PRACT 1, MS above the PI size
     - ``PI_OP_OVWR``
     - MS
   * - Read, PRACT 1, MS equal to the PI size
     - ``PI_OP_STRIP``
     - 0
   * - Read, PRACT 1, MS above the PI size
     - ``PI_OP_CHECK``
     - MS

A 16-bit guard namespace with MS 16 therefore overwrites on writes and passes
on reads, while a 64-bit guard namespace with MS 16 inserts and strips.

PRCHK is CDW12[28:26] and STC is CDW12[24], both zero when the operation is
``PI_OP_NONE``. LBAT and LBATM are CDW15[15:0] and CDW15[31:16]. The 48-bit
tag field (``srtag``) is CDW14 zero-extended for the 16-bit guard format, and
CDW3[15:0] above CDW14 for the 64-bit guard format. Decode keeps the SQID in
CDW2 of the stored entry and leaves CDW3 as the host wrote it.

The binder also forms ``ld_stag_mask``, the storage tag bits that the pipe
compares. It is LBSTM moved up by 48 - STS bits and cut to 48 bits when the
format is 64-bit guard, STS is above 0 and both STC and PRCHK bit 1 are set,
and zero otherwise. The variable shift is made in the entry stage, once per
command, so the block path only applies the mask.

The channel keeps ``pi64``, STS, the tag field and the storage tag mask of its
command and puts them in every job. For types 1 and 2 the tag field steps at
every job to (srtag and not M) or ((srtag + 1) and M), where M is
``pi_ref_mask(pi64, sts)``, the low R bits of the field (R is 32 for the
16-bit guard and 48 - STS for the 64-bit guard). The reference tag therefore
wraps modulo 2^R, and the storage tag bits above it never change. The mask
is decoded from the stored STS, beside the 48-bit increment. Type 3 keeps the
initial tag.

A block holds data plus host metadata on the host side, and data plus MS in
media format. With extended LBAs (or without host metadata) the PRP stream
carries data and metadata of each block together. With a separate buffer the
PRP stream carries the data only, and block i's metadata is read or written at
MPTR + i x host metadata bytes as a request of its own right after the block's
data. With no host metadata bytes MPTR is not used, for PRP and SGL alike, so
PSDT 10b reads no MPTR descriptor. Staging holds host format for writes and
media format for reads, and a block reserves ceil(bytes / 256) pages. A 4 KiB
block of a 64-bit guard namespace with MS 16 under ``PI_OP_INSERT`` or
``PI_OP_STRIP`` is 4,096 bytes at the host and 4,112 bytes in media format, so
it reserves 16 pages for a write and 17 for a read.

The binder also counts the PRP entries after PRP1: with T = PRP1 offset +
blocks x PRP stream bytes per block, the command uses ceil(T / 4096) pages.
One page uses PRP1 only, two pages use PRP2 as the second page, and more pages
make PRP2 a list pointer. The entry count ceil(T / 4096) - 1 is taken as
(T - 1) >> 12. T - 1 is the sum of NLB shifted by the data bytes, NLB shifted
by each set bit of the metadata bytes, the bytes of one block, the offset and
an all-ones word. A carry-save tree reduces these nine terms to two words in
the entry stage, and the field stage adds them.

The walk engine loads the channel's row from the binder's load stage in the
cycle of ``load``. PSDT chooses between the PRP and the SGL meaning of the
row's fields. A release clears the row a cycle later, from a register,
because the release comes from the event pick and the clear reaches every
flop of the row. A channel bound again right after its release is loaded
well after the clear, because its bind takes five cycles.

The binder compares the SQID (CDW2 of the stored entry) and the CID of the
command it binds with the armed aborts of ``pln_err``, from registers in the
field stage, which is the cycle before the load. A match pulses ``xfer_hit``
and loads the channel with ``ld_abort``. Such a channel reserves no block,
requests no walk step, sends a cancel for the descriptor and reports its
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
with the load of a queue command. At the load of a queue command it checks
that insert and strip come only with MS equal to the PI size and no host
metadata bytes, that ``ld_stag_mask`` holds exactly the LBSTM bits at the
storage tag positions when the storage tag is checked, and that the tag field
of a 16-bit guard command has its upper 16 bits clear. At the load of a
range list it checks that the block is one plain write block of whole
ranges, at most 4,096 bytes and one PRP entry after PRP1, in the pages that
its bytes need. ``pln_xfer_chan_chk`` checks that every job of a command
carries the loaded format and storage tag mask, the loaded storage tag bits,
and the reference tag of the load plus the job count modulo 2^R (types 1 and
2) or unchanged (type 3), and that a range list job is the first and last
block of a plain write with a nonzero frame.

Range lists
~~~~~~~~~~~

Decode dispatches a Dataset Management command to the wait queue only with
AD set, and the binder loads its channel as a write of one block (``nblk``
0) that holds the range list. The block is B = (NR + 1) x 16 bytes, with NR
in CDW10 bits 7:0. It has no metadata and no protection information,
whatever the namespace's format, so the format is loaded as zero, the
operation is ``PI_OP_NONE`` and the tags and storage tag mask are zero. The
PRP stream is B bytes from the offset of PRP1, and MPTR is not used. B is at
most 4,096 bytes, so PRP2 is at most the second page and never a list.
With PSDT 01b or 10b the list is walked by the SGL rules of a write, so a
Bit Bucket is SGL Descriptor Type Invalid. The block reserves ceil(B / 256)
staging pages, which is NR[7:4] + 1.

The entry stage forms these sizes beside those of a data command, with short
increments of NR, so a range list adds no cycle to the bind. The entry
count uses the same carry-save tree, with NR shifted by four and 16 in place
of the block terms. The abort compare takes the SQID from CDW2 of the
stored entry as for a Write, so an Abort that hits at the queue exit
cancels a range list like a Write.

The channel keeps ``dsm`` and the namespace index (NSID - 1) from the load,
and every job carries them. The index is loaded for every queue command and
is zero for a mailbox job. ``frame_beats`` is NR + 1 for a range list, the
job length in beats for a mailbox job and zero otherwise. Apart from these
fields the range list is a Write block, with ``first`` and ``last`` set. A
failed host read flags it, and an SGL error or a lost segment beat sends it
as a flagged one-beat frame or fills and flags it, as the table under
`Errors`_ gives. The block pipe checks the ranges against NSZE of the
namespace, flags the frame's last beat when one fails, and returns LBA Out
of Range in the block's result, which the channel merges like a protection
failure of block 0.

Zone Append
~~~~~~~~~~~

Opcode 7Dh on a namespace with ``zoned`` set binds as a Write of NLB + 1
blocks, with the Write's PRP, SGL, metadata and PI rules. Decode sends 7Dh on
other namespaces to firmware, so the binder never sees it there. With PI of
type 1 or 2 and PIREMAP (CDW12 bit 25) set, the PI of every block carries
the remapped reference tag. With PRACT 0 the operation is ``PI_OP_REMAP``,
and with PRACT 1 it is ``PI_OP_INSERT`` or ``PI_OP_OVWR`` with the remapped
tag as the generated one. Type 2 with PIREMAP clear, type 3 and namespaces
without PI run exactly as a Write.

The backend answers every append once with its ALBA or a zone status. The
answer reaches us in two ways:

- ``ctx_if.xrd_alloc`` comes with the entry and holds the answer if it came
  before the bind. It must hold every answer pulsed before the grant cycle of
  the entry read. An answer pulsed in the grant cycle may or may not be in it.
- ``ctx_if.alloc_*`` pulses once for every answer, for any context. The pulse
  is registered (``ans_*``) and then matched in the same cycle against the
  contexts of the eight channels and of the binder's read, entry, field and
  load stages.

An answer that meets its bind in the read or entry stage replaces the record
on its way to the field stage. With the record in at the field stage, the
binder adds the remap base over the field and load stages, and the channel
loads it with its command. An answer that meets a bind in the field or load
stage, or a bound channel, takes the pulse path, where the match is
registered before it sets the channel's bits. With the raw pulse in cycle t:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - t
     - ``pln_ctx`` writes the record and pulses ``alloc_*``
   * - t + 1
     - the answer is registered and compared (eight channels, four binder
       stages), or it replaces the binder's record
   * - t + 2
     - match registered: the channel's allocated and failed bits are set
       (a bind that was in the field stage loads with them now), and the low
       16 bits of the base are added
   * - t + 3
     - the high 32 bits are added as two 16-bit parts, the top one for
       either carry, and registered
   * - t + 4
     - the top part is selected and the channel's remapped tag field is
       written
   * - t + 5
     - the ready bit is set
   * - t + 6
     - the first job may be requested

A failed answer sets the ready bit at t + 2, since it needs no base. The
base is (ILBRT + (ALBA and the zone mask)) mod 2^R, where R is 32 for the
16-bit guard and 48 - STS for the 64-bit guard. It is added as a 48-bit sum
of the tag field and the masked ALBA, whose bits above R are replaced by the
storage tag bits of the tag field. Because no job leaves before the base is
in, the channel's tag field is still that of block 0 when the base is added.

Each channel keeps its own bits in flops: ``append``, ``alloc``,
``alloc_fail``, ``ready`` and the remapped tag field ``rtag``. ``ready`` is
set in the cycle after the load for every other command. Every job of the channel waits for
``ready``, so the scheduler picks only from precomputed job requests and a
waiting append never holds up another channel. Its host reads and staging
reservations go ahead while it waits. ``rtag`` steps beside the expected tag
field at every job, with the same wrap at 2^R. Both tags step their low 16
bits at a job, and the high 32 bits take a copy stepped one cycle earlier
when the low bits wrap, so no add feeds either tag. The copy is one cycle
late after a load or a base, which is why ``ready`` is set one cycle after
them. The low bits wrap at most once in a command of at most 256 blocks.
The binder likewise adds the base of a record that is in as three 16-bit
parts in its field stage, and the load only selects them. The block jobs
carry:

.. list-table::
   :header-rows: 1

   * - Command
     - ``srtag``
     - ``remap``
   * - ``PI_OP_REMAP``
     - the expected tag field of a Write
     - ``rtag``, the tag field with the remapped reference tag
   * - Append, PIREMAP, PRACT 1, type 1 or 2
     - ``rtag``
     - 0
   * - any other
     - as before
     - 0

After a failed answer the channel stops as after a data error. The block
whose reads are under way finishes them, and no more blocks are reserved.
Every block is then sent as a discard job. A block that is whole in staging
goes with ``flag`` set, which asks the pipe to read it from staging and drop
it. A reserved block without reads goes as a plain discard, whose pages are
freed unread. No nodata frame is sent, nothing of the command reaches
``be_wr``, and the data part reports success, because ``pln_ctx`` takes the
status from the answer. An append whose failed answer is in the record at
the field stage is no abort target, loads its channel with the failed bit
set, reads nothing from the host and reports at once. It holds the channel
only for the cycles of its event.

The cancel of an append waits for a successful answer. A failed answer
clears a pending cancel, so no cancel ever meets a failed allocation, also
not one that is still on its way to the backend. Because the backend answers
every append without waiting for data, a cancel after a successful answer is
the cancel of a Write. An Abort that hits in the field stage before a failed
answer arrives reports the command as aborted, and the channel reports
Command Abort Requested, which ``pln_ctx`` keeps over the failed
allocation.

``init`` clears the bits of every channel, and a release clears them too.
``pln_xfer_chan_chk`` checks that no job of an append leaves before
``alloc`` and ``ready``, that after a failed answer every job is a discard
flagged exactly when its block is in staging, that no cancel of an append
leaves without a successful answer, that one answer comes per command and
before the first job, that the bits are clear while the channel is not busy,
and the remapped tags of every job. ``pln_xfer_bind_chk`` checks the append
fields at the load, and that an answer meeting a bind after its entry read
finds the record empty. ``pln_xfer_chk`` checks that an answer meets one
place at most.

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
     - Identify and host data for firmware (Firmware Image Download or the
       vendor-specific write) in 508-byte firmware requests between bursts
       of short commands
     - the data that reached firmware matches the host buffer
   * - ``bind_stress_delete``
     - Delete I/O SQ of 10 fetched commands that wait behind held channels
     - the Delete waits for them, succeeds, and they complete normally
   * - ``bind_stress_mix``
     - eight rounds drawn from all of the above and plain traffic
     - as above

The tests also print how many channel loads came one or two cycles after
the previous load. Because the block pipe frees a channel at most once per
block time, such close binds stay rare, and we do not check them.

Walk engine
-----------

One walk engine cuts the PRP entries and SGL descriptors of all eight
channels into host segments. Each channel keeps only its walk state, as a
row of flops, and every piece of logic that works on that state is there
once. The engine has three parts:

- ``pln_xfer_walk`` holds the generator rows and the segment pipeline, which
  cuts one segment a cycle over all channels and writes it to the channel's
  segment queue;
- ``pln_xfer_walk_list`` holds the list rows, the list read planner, the
  sorting of returned list beats into the ring and the check of the MPTR
  descriptor;
- ``pln_xfer_walk_desc`` reads the ring, decodes descriptors and PRP
  entries, and keeps the next-descriptor register of each channel.

A segment is an address, a byte count, an end-of-block flag and a drop flag
for Bit Bucket bytes. PRP and SGL share the cut, because a PRP entry is
treated as a descriptor that runs from its offset to the end of its page.
The SGL-only logic is the descriptor decode, the Bit Bucket drop and the
MPTR descriptor.

Segment pipeline
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - request
     - t - 1
     - ``cut_req`` is registered for every channel that is active, not
       stopped, not in the pipeline, has room in its segment queue and can
       take a step: a filler segment, a metadata segment (or its failure), a
       data or skip step on its current or next descriptor, or a failure
   * - pick (P)
     - t
     - round robin over ``cut_req``
   * - read (R)
     - t + 1
     - the row, the next descriptor and the metadata state of the picked
       channel are registered; the descriptor to cut is the current one, or
       the next one once the current one is used up
   * - cut (C)
     - t + 2
     - the step is cut at the block part (or the skip), the page end and the
       descriptor end, or as a metadata, filler or failure step; a segment
       moves into the write stage and is counted in the queue (``emit``)
   * - write (W)
     - t + 3
     - the segment is written to the queue RAM, the row is written back, a
       used next descriptor is taken, and the pulses to the channel are
       registered
   * - request
     - t + 4
     - the channel's request is formed again from the written-back row and
       the queue count

A channel can therefore cut a segment every fifth cycle, and the engine one
a cycle. A 4 KiB block needs one to three segments. Sixteen 256-byte data
blocks in one 4 KiB block need a descriptor decode before each cut, about
nine cycles, which is still well within the 256 cycles that the pipe needs
for the block.

The data step is cut at the smallest of the bytes left in the block part,
the bytes to the page end and the bytes left in the descriptor. The
compares work on the registers of the cut stage. The next page number is
formed beside the cut as two 26-bit halves and the carry of the low half,
and the write stage only selects the high half. The subtracts of the
write-back are made in the write stage. The descriptor length is stepped
in its low 13 bits only, because a cut is at most a page, and a borrow
takes the high bits less one, which the cut stage forms. The metadata part
of a block with a separate buffer is cut at its page ends in the same way.

Walk rows
~~~~~~~~~

Apart from the load and the clear, every field of a row is written by one
stage only. The command fields are written by the load only.

.. list-table::
   :header-rows: 1

   * - Fields
     - Bits a channel
     - Written by
   * - ``sgl``, ``write``, ``prp_bytes``, ``meta_bytes``, ``prp_list``,
       ``md_mode``, ``md_two``
     - 25
     - load
   * - ``active``, ``failed``, ``in_meta``, ``open``, ``fill``, ``d_valid``,
       ``blk_left``, ``skip``, ``rem``, ``m_rem``, ``fill_rem``, ``last_len``
     - 104
     - write stage
   * - current descriptor ``d_page``, ``d_off``, ``d_len``, ``d_bucket``
     - 97
     - write stage (data and skip steps)
   * - metadata pointer ``m_page``, ``m_off``
     - 64
     - write stage (metadata steps); with PSDT 10b also the address beat of
       the MPTR descriptor, which returns before the metadata part may start
   * - list plan ``pl_state``, ``pl_md``, ``pl_inc``, ``pl_chain``,
       ``pl_page``, ``pl_beat``, ``pl_q``, ``pl_left``, ``lr_valid``,
       ``lr_beat``, ``lr_beats``
     - 107
     - plan stage; the scheduler's take clears ``lr_valid``; a PRP chain
       pointer restarts a plan that waits for it
   * - list returns ``r_beat``, ``r_left``, ``r_skip_low``, ``lerr``,
       ``wr_row``, ``md_left``, ``md_err``, and the setting of ``q_full``
       and ``q_tag``
     - 68
     - return stage
   * - ring reads ``rd_q``, ``dec_busy``, and the clearing of ``q_full``
     - 5
     - ring grant and decode stage
   * - decode state ``seg_left``, ``seg_one``, ``seg_odd``, ``seg_first``,
       ``seg_last``, ``done``, ``held``, ``held_err``
     - 98
     - decode stage
   * - MPTR descriptor check ``m_ready``, ``m_fail``, ``m_code``
     - 4
     - check stage
   * - counts ``rows_used``, ``outstanding``
     - 8
     - plan stage and ring reads; scheduler take and return stage

The next descriptor of a channel (``nd_valid``, ``nd_seg``, ``nd_err`` with
its failure code, ``nd_bucket``, ``nd_addr`` and ``nd_len``) is kept apart
from the row. Only the decode stage sets it, and only while it is empty.
Only the write stage takes a data descriptor or an error from it, and only
the planner takes a segment pointer from it.

Hazards
~~~~~~~

- A channel is kept out of ``cut_req`` from its pick until its write stage
  has ended (``in_pipe``). It is never in two stages, and every request is
  formed from a written-back row, so no stage forwards to another.
- A segment is counted in ``seg_count`` as it enters the write stage, and a
  request needs ``seg_count`` below eight. The count that a request sees
  already holds the channel's last segment, so a queue never overflows.
- A release is registered into ``row_clear`` (with ``init``), which keeps the
  event pick off the row flops. The release and ``row_clear`` both drop the
  channel's entry at every stage boundary, and ``row_clear`` wins over a
  write-back in the same cycle, so a write-back never lands on a row that
  was cleared or loaded after its pick. A load always follows the clear.
- An entry whose channel is stopped is dropped at the read and cut stage
  boundaries, so a stopped channel queues nothing more. The step is taken
  again if the stop falls.
- List beats are registered at the engine's input, because their channel
  comes straight from the return FIFO of ``pln_dma``. Each beat is sorted
  with the counts of its row and the row is written in the same cycle, so
  four beats of one list read in four cycles each see the count that the
  previous beat left. The entry count of every channel is compared with 0,
  1 and 2 on its own flops, and its decrements are formed there too, so the
  beat's channel selects only results.
- The planner's pick works on registered requests and registered read
  sizes. A channel is kept out of them from its pick until its plan is
  written. A ring row that frees in between only makes the read shorter than
  it could be. The next counts of a plan are formed from each channel's own
  flops, and the plan stage only selects them.
- A load takes the decode slot two cycles later for SGL1 (or PRP2 when it is
  the second page), so no ring read is granted in a load cycle.
- A ring read is granted to a channel only while its next descriptor is
  empty and no read of the channel is on its way to the decode
  (``dec_busy``), so the decode never overwrites a descriptor.

Lists and descriptors
~~~~~~~~~~~~~~~~~~~~~

PRP1 is loaded as the current descriptor, with its low two address bits
cleared, and MPTR as the metadata pointer, also dword aligned. When the
command has two pages, PRP2 is decoded as the next descriptor through the
load's decode slot. With more pages PRP2 points to a list, which the
planner reads into the channel's ring:

- a list page is measured once: its entries end at the list offset plus the
  entry count, or at the page end, where the last qword is then the next
  list pointer;
- a read covers up to four beats (64 bytes), starts at the list address
  rounded down to 16 bytes, never crosses the end of a list page, and takes
  its ring rows when it is planned, so every returned beat has a row
  (``lrsp_ready`` is tied high);
- returned beats are sorted qword by qword: the low qword of the first beat
  after a start or a chain is skipped when the list address is odd in
  qwords, a qword at offset 4088 is the next list pointer when more than one
  entry is still to come, qwords past the last entry are skipped, and every
  other qword is an entry;
- the planner waits at the end of a list page until its pointer returns, so
  a list page costs one host latency, and then measures the next page with
  the entries that the returns have not yet sorted.

The ring is read for a PRP channel whenever its next descriptor is empty
and the head qword is an entry, so the next page is normally decoded before
the cut needs it. A beat with ``lrsp_err`` loses both its qwords, and no
later list read is planned.

SGL1 is decoded in the load's decode slot. A data descriptor there is the
channel's only descriptor. A Segment or Last Segment descriptor becomes the
next descriptor, and the planner takes it and reads the segment into the
ring in reads of up to four beats that stop at the page end and at the end
of the segment. With PSDT 10b and a separate metadata buffer, the planner
reads the MPTR descriptor first (one or two beats, which do not use the
ring). Its type and length are checked against (NLB + 1) x metadata bytes
over the three cycles after the beat with the length: the block count and
metadata bytes of the channel are registered with the beat, two partial
products and then their sum are formed, and the compare is made last.

An SGL channel reads the ring only when it needs the next descriptor for
data bytes, so no descriptor past the data is decoded. The decode checks the
type and the subtype, places Segment descriptors (last in a segment that is
not a last segment, length a nonzero multiple of 16) and drops zero-length
data descriptors. A Bit Bucket is valid in a read only, and its segments
carry the drop flag. A segment that starts on an odd qword places each
descriptor across two rows, so the decode holds the high qword of every row
of the channel and joins it to the low qword of the next.

``ld_skip``, the start skip of a mailbox job, is passed over in skip steps
that are cut like data steps and queue no segment.

Stops and failures
~~~~~~~~~~~~~~~~~~

The engine works on ``list_stop`` for a PRP channel and on ``sgl_stop`` for
an SGL channel. A stopped channel requests no step and no list read:

- a PRP channel stops at once after a data error, because a PRP block is
  reserved only once all its segments are queued;
- an SGL write keeps cutting after a data error while a block is partway
  through its reads, because that block was reserved at its first segment
  and must become whole in staging;
- a channel whose SGL has failed after the first segment of its block stays
  in the pick until the filler segments of that block are cut.

A write can meet an earlier failure while the engine still owes a failed
block its fillers. When the reads of that block are under way, the engine
cuts the fillers and the block goes to the pipe whole and flagged. When none
of its reads has started, the stop holds, no read of the block is issued and
its queued segments are popped at the end. The block is then a plain discard.
``pln_xfer_walk_chk`` asserts that the fillers are cut in every other case
but ``halt``.

Both stops are also high while the channel is not busy, from the cycle after
its release through the cycle of its next load. The engine relies on this,
because a list read planned in the release cycle is still requested in the
cycle of the row clear. Taken there, its beats would be sorted into the ring
of the next command on the channel. ``init`` comes under ``halt``, which
stops every channel as well. ``pln_xfer_walk_chk`` asserts that no list read
is planned or offered, and no segment pointer taken, for a channel in a
cycle in which its row is cleared by a release or by ``init``.

A failure is charged when the cut needs the bytes: a descriptor error held
in the next descriptor, a lost PRP list page, the end of the SGL (Data SGL
Length Invalid), or a failed MPTR descriptor when the metadata part starts.
The failing block is therefore the one being cut. When it has no segment
queued, the channel fails like a lost PRP list page. When it has, the engine
completes the block with filler segments of at most the last data segment's
length at that segment's address, and the channel is told with
``list_partial``. The current descriptor is left at the end of the last data
segment, so the filler address is formed from it and ``last_len``.
``list_fail`` pulses in the cycle after the write stage, and
``list_status`` and ``list_partial`` are shared registers that are valid
with the pulse, because one channel fails in a cycle at most.

Rates, area and timing
~~~~~~~~~~~~~~~~~~~~~~

The engine is held to the throughput rows of ``make perf`` and to
``perf_short``, each at least 85% of 16 bytes a cycle, with PRPs and with
SGLs. Its area goal is at most 7,000 um2 of standard cells for ``pln_xfer``
in the small build. The release figures of both are in the README
(Measured results) and in ``doc/synthesis.rst``.

The deepest paths of the engine are the descriptor decode, the cut and the
row write-back. The decode reads the channel state that it needs (segment
placement, held qword, direction) from copies registered with the ring
data, so no channel select stands in front of the type and length checks.
A channel has no second ring read granted until its decode is done, and a
load or a clear cancels a decode in flight, so the copies cannot be stale.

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
   * - list ring
     - 64 x 128
     - registered list beats (one channel a cycle), a mask per qword
     - round robin over channels that needed a row in the cycle before and
       still need it, none in a load cycle, data a cycle later
   * - segment queues
     - 64 x 79
     - the engine's write stage
     - round robin over channels whose head register is empty

A channel reads the ring once per PRP page or SGL descriptor row, so waiting
for the read port costs little. Each channel shows its oldest segment from
a head register, which the scheduler and the write issue stage read
directly. The head is refilled only once it is empty, so one channel can give
a segment every third cycle. A segment carries at least one dword and
usually a whole page. Segments still queued when a channel finishes after a
failure are counted by the queue, not by the head, so the channel waits for
all of them to be popped.

Block flow
----------

Every channel keeps counters of its blocks: segmented, reserved, issued
(write) or credited (read), whole in staging, sent as jobs, and results. The
rules between them are:

- a PRP block is reserved only after all its segments are queued, so it never
  lacks host addresses once it holds staging. An SGL block is reserved after
  its first segment (see `Stops and failures`_);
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
``last`` is block NLB (or a no-data frame), and ``srtag`` is kept per channel
and stepped at every job. ``frame_beats``, ``dsm`` and ``ns`` are kept from
the load.

Host reads are one request a cycle over all channels. List reads go before
data reads. Requests to ``pln_dma``, the block pipe, the backend and
``pln_ctx`` each leave through a register slice, and reservations leave from
their queue.

Completion
----------

A channel is done when no more blocks will be reserved, every reserved block
has been sent as a job (plus the no-data frame after a list error of a write,
once it has been sent), every job has its result, every host write has its ``wdone``, a pending cancel
has gone out and no list beat is outstanding. Segments left in the queue
after a failure are popped first. The channel then sends
``ctx_if.xev`` (``CTX_EV_XFER``, the first failing block's status or success,
and that block or zero) and is free once the event is taken.

``xfer_idle`` is high when no channel is bound, the binder is empty and every
job sent to the pipe has its result. ``init_req`` is registered once inside
the unit, because it fans out to every control flop. The wait queue, all
channels and queues are cleared by the second clock edge after ``init_req``.
``pln_mbox`` and ``pln_ctx`` clear on ``init_req`` itself, so the unit
presents no ``mbox_if.xres`` and no ``ctx_if.xev`` while the registered init
is high. A channel that ends in that cycle is cleared without a result.
``xfer_init_done`` falls with ``init_req``, rises three cycles after it and
stays high until the next ``init_req``.

Errors
------

The first failing block wins. Among failures of one block the lower
``status_rank`` of the package wins, so an SGL error goes first, then a Data
Transfer Error, then the media and protection errors, and LBA Out of Range
of a range list last. Failures are merged into the channel's first error
over four cycles, and the channel waits for the merge before it sends its
event.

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
     - ``be_if.cancel`` once every earlier block is reserved, credited and
       whole in staging, because the backend drops credited blocks that it has
       not started; those blocks complete normally
   * - SGL error before the block's first segment
     - the block being cut
     - as for a list read error, with the SGL status
   * - SGL error after the block's first segment
     - the block being cut
     - the engine fills the block; a write sends it with ``flag`` = 1 and
       nothing after it, a read delivers it and then cancels. After an
       earlier write failure a block without reads is a plain ``discard``
   * - ``pi_if.res`` failure (write)
     - ``res.blk``
     - as for ``blk_err``, without the flag
   * - ``pi_if.res`` failure (read)
     - ``res.blk``
     - kept; every block still goes to the host
   * - ``wdone_err``
     - the block of the failing request
     - kept; the transfer continues

After a list or SGL error the channel still reserves every block before the
failing one, and the failing block too when the engine fills it. Reservations
end there, and the cancel of a read waits for them. Once every block of a read
is credited the backend ends the command by itself and may return its status
at any time, so the channel drops a pending cancel at the last credit and the
read completes with the error's status. A write that has sent its no-data
frame counts that frame as a job even when an earlier block then fails its
protection check.

Mailbox transfers
-----------------

Firmware moves the data of a forwarded command with a mailbox job from
``mbox_if.xjob`` (context, direction, skip, length, buffer length). The
binder takes a waiting job ahead of the wait queue, reads the command's entry
through ``ctx_if.xrd`` as for I/O, and loads a free channel with one block:

- ``nblk`` 0, PRP stream bytes equal to the job length, no metadata,
  ``PI_OP_NONE`` and no staging pages;
- the PRP entry count from the buffer length in place of the block count;
- ``ld_skip``, the byte offset in the buffer, which the engine passes over
  in skip steps of at most a page before the first segment. The skipped
  pages use list entries like any other, so a skip across a chained list
  page needs no special case;
- ``ld_mbox``, which marks the channel for the rest of the job.

A mailbox channel requests no reservation. Its block counts as granted once
its segments are queued, because the mailbox region has fixed pages. From the
host (direction to the region) it issues its data reads as a write block
would, staging writes them into the region from its first beat, and the
channel is done when the block event arrives, with no pipe job. To the host,
it needs no credit, sends one pipe job at once with ``frame_beats`` set to the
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
  engine issues no list read and cuts no segment for them. The write issue
  stage sends no ``xwr``.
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
  so do every ``nodata`` job, the staged block that an SGL error filled and
  every staged block of a failed append. No other job of a write is flagged.
  The pipe reads a flagged block whole from staging, so a ``discard`` job is
  flagged only once its block is whole there, which ``pln_xfer_chan_chk``
  asserts.
- A list beat with ``lrsp_err`` loses both its qwords. Entries in later beats
  are not used, because the engine stops at the first missing page.
- Blocks reserved after a write failure whose host reads never started are
  sent as ``discard`` jobs once every earlier block has its job, also a block
  that the SGL fails inside. Staging frees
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
- The engine raises a list failure only while its channel is busy, and the
  bound checker asserts it. ``chan_list_err`` fails the first PRP list page
  of a Read and of a Write on channels that were used before.
- A channel is in one stage of the segment pipeline at most and is picked
  at most every fifth cycle. Its segment queue never holds more than eight
  segments, which ``pln_xfer_chk`` asserts.
- A descriptor error is charged to the block whose bytes need that
  descriptor. With a separate metadata buffer, an SGL descriptor that follows
  the last data bytes of a block is decoded only once that block's metadata
  part is cut, so its error goes to the next block.
- Four list beats of one channel in four cycles are sorted one after another,
  so the last entry of a list page is told from a chain pointer by the count
  of the beats before it.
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
a protection error. The backend model drops and reports a credit that comes
after the cancel of its command, and reports the cancel of a read whose every
block is credited. After these checks the first fourteen commands run again
and ``halt`` rises part way through. The models then take no host request and
drop backend credits. The testbench checks that no request is raised under
``halt``, that ``xfer_idle`` rises once the models have answered, and that the
same commands complete correctly after ``init_req``. A last round runs
twelve commands, ten of them on 64-bit guard namespaces (4 KiB blocks with 16
or 32 bytes of separate or extended metadata and 512-byte blocks with 16
extended bytes, types 1 to 3, STS 0, 16, 40 and 48), including the two-block
Read and Write with PRACT 1 that fit two pages. Reference tags wrap at 2^8
and at 2^32 in three of them. Every job's operation, format, tag field and
storage tag mask are checked against the testbench's own reference, which
also takes CDW3 bits that must be ignored. A range list round runs eight
Dataset Management commands beside a Write and a Read, with one to 256
ranges on namespaces of every format, lists within a page, across a page
(PRP2 with junk in its low bits) and with a partial staging page, and the
fields that a Write would use (NLB, PRINFO, tags and MPTR) set. It adds a
failed host read of a list, a list that the pipe model fails with LBA Out of
Range, and both in one list. Every job of a range list is checked for
``dsm``, ``ns``, ``frame_beats`` and a plain write block, and its segments,
event, flag and staging pages as for any command. A round of list failures
follows: a Write whose block 0 fails its guard check after the no-data job of
block 1 has gone to the pipe, and a Read of 4 KiB blocks that loses the list
page of block 9 while the pipe model takes no job, which must credit blocks 0
to 8 before its cancel. ``+perf`` runs the
throughput case above. It builds with the simulator and with Verilator
(``--binary --timing --assert``).

The last round runs 27 Zone Appends beside Writes and Reads, on zoned
namespaces of every PI case (both guard formats, R of 0, 8 and 32, zone
sizes of 2^4 to 2^48 blocks). The testbench models the allocation record and
pulses each answer at a set delay from the grant of its entry read, so
answers meet the bind in every binder stage, right after the load and long
after all data is staged. It checks that no append job comes before its
answer, the remapped tags against its own reference, that after a failed
answer every job is a discard flagged exactly for the staged blocks, and the
events, segments and cancels. The failed answers include one in the record
(no host read), one in the grant cycle and one after a lost list page. Aborts
hit appends waiting for a successful and a failed answer and must miss one
whose failed answer is in. Two Writes and two Reads must finish before the
answer of an append that waits 3,000 cycles, and the round fails if an answer
window was not met.

``dv/unit/xfer_sgl/tb_xfer_sgl.sv`` runs SGL commands on the same models. It
builds descriptors and segment chains in host memory and predicts the
segments, the status and failing block, the flagged block and the cancel of
every command from its own plain walk of the SGL rules. The cases cover data
blocks that cross pages and blocks, sixteen 256-byte data blocks per 4 KiB
block in odd and even segments, zero lengths, chained segments, PSDT 01b and
10b metadata (with the MPTR descriptor across a page, and a bad one that a
64-bit guard Read and Write with PRACT 1 and 16 bytes of metadata must not
read), each descriptor error,
a lost beat inside and beyond the used part of a segment, an SGL longer than
the transfer, Bit Buckets in reads, random chains, and a start skip forced on
the engine's load input (``u_walk.ld_skip``) while channel 0 alone is loaded.
A Read whose SGL fails inside its last block runs with a fast backend and
must not be cancelled, and a Write whose block 0 fails its guard check after
the no-data job of block 1 (a failed last segment read) must end with the
guard status.
Range lists run over SGL1 as one data block across a page and one longer
than the list, as pieces in a chained segment, and with PSDT 10b and a bad
MPTR descriptor that must not be read. Their errors are those of a write:
a Bit Bucket, an SGL that ends after part of the list or at its start, a
Keyed Data Block and a lost segment beat. A last round runs six Writes of
8 to 12 blocks on an extended 4 KiB + 8 namespace of type 1, whose SGL ends
in one invalid descriptor inside block 5, 6 or 7. The pipe model fails the PI
check of one of the two blocks before it, and the staging model grants
nothing from the grant of the block before the failing one until long after
that failure. The partly described block must then go as a plain discard,
no block may be flagged, and the command must end with the PI status. The
round fails if no such discard was sent.

``dv/unit/xfer_walk/tb_xfer_walk.sv`` drives ``pln_xfer_walk`` alone, with
the walk checker instantiated on it, a behavioural list ring, list reads
answered after a random latency and segment queues emptied at random. It
loads PRP commands (one page, two pages and lists without a chain) and
SGL commands whose SGL1 is one data block, with and without a separate
metadata buffer, raises stops at random (and holds them while a channel is
not busy), and predicts every segment from its own walk of the cut rules. A
third of the commands are released while their channel is in the pipeline,
at the write stage or before it, and ``init`` falls at random while no list
beat is on its way, under ``halt`` with every stop held as in pln_xfer. The testbench checks that no segment of a released or
initialised channel is written after the cycle of the release, and fails
when no release met a channel at the write stage or before it.

``dv/unit/xfer_fair/tb_xfer_fair.sv`` checks the share of host reads. Eight
writes and eight reads of 24 blocks of 512 bytes with separate metadata run
while host requests, credits and jobs are taken in every cycle. A write
channel that holds a reserved block with reads still to issue must get a
data read before 16 data reads of other channels pass it, because its
segment head and then its read each wait at most for one round of the
other seven channels. The segments, events and staging pages are checked
as in the main testbench.
