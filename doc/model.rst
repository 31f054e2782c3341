Reference model
===============

The reference model is a transaction-level C model of the controller's
command behaviour, written from doc/interface.rst and the NVMe Base
Specification. The testbench calls it over DPI-C. Each command is executed
at once on the model's own images of host memory and media, and the model
returns the completion status and DW0 that the controller must post. The
testbench then compares the CQE, host memory and the backend's media image
against the model, skipping bytes that the model marks as don't care.

The model knows nothing of cycles, queues in flight or arbitration. The
testbench only runs commands concurrently when they touch disjoint host
buffers and LBAs, so the order in which the model executes them does not
matter.

Structure
---------

All state sits in one ``struct pm_model``. Host memory is a hash of 4 KiB
pages and media is a hash of blocks keyed by NSID and LBA, each with a
don't-care bit per byte. Unwritten host bytes read as 0. A media block either
holds data or is deallocated, and a block that was never written counts as
deallocated. A deallocated block reads as zero data and metadata with the PI
field all FFh on a namespace with PI, in the namespace's format at the time
of the read. The first ``pm_media_write32`` to such a block starts from that
pattern.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/model/pln_model.h``
     - the API, status codes and switches
   * - ``dv/model/pln_model_dpi.svh``
     - the DPI-C import lines for the testbench
   * - ``dv/model/pln_model.c``
     - model state, host memory, media, queue queries
   * - ``dv/model/pln_model_admin.c``
     - queue management, features, firmware commands
   * - ``dv/model/pln_model_io.c``
     - NVM command set, PRP walk, protection information
   * - ``dv/model/pln_model_sgl.c``
     - SGL walks of the data buffer and of MPTR
   * - ``dv/model/pln_model_crc.c``
     - CRC-64 guard of the 64-bit guard format
   * - ``dv/model/pln_model_err.c``, ``dv/model/pln_model_err.h``
     - Abort, asynchronous events and the error log
   * - ``dv/model/pln_model_err_dpi.svh``
     - the DPI-C import lines of the error part, included by
       ``pln_model_dpi.svh``
   * - ``dv/model/pln_model_fw.c``
     - the firmware model's answers to forwarded commands
   * - ``dv/model/pln_model_zone.c``
     - zones, Zone Append completions, Zone Management Send and Receive
   * - ``dv/model/pln_model_selftest.c``
     - stand-alone self-test

The model sources are plain C99 and are given to the simulator on its
command line next to the testbench file list. The include path must hold
``dv/model`` for ``pln_model_dpi.svh``.

Functions
---------

.. list-table::
   :header-rows: 1

   * - Function
     - Use
   * - ``pm_reset()``
     - clear every image, queue, namespace, feature and switch; call first
   * - ``pm_controller_reset()``
     - CC.EN cleared: delete the I/O queues and return features to reset values
   * - ``pm_config(num_ioq, num_io_ctx, num_vec, num_ns)``
     - build parameters, large build by default, kept by ``pm_reset``
   * - ``pm_feature(name, value)``
     - model switch (table below)
   * - ``pm_set_ns(nsid, nsze, lba4k, ms, ext, pit, pi_first, active)``
     - namespace format, as written to the mailbox FMT register, with PIF and
       STS 0
   * - ``pm_set_ns_pi(nsid, pif, sts, lbstm)``
     - PI format (0 16-bit guard, 2 64-bit guard), STS and LBSTM of a
       namespace, called after ``pm_set_ns``, which keeps LBSTM. A format
       that the FMT register ignores puts back the format that ``pm_set_ns``
       replaced
   * - ``pm_ns_fmt_readback(old_value, written_value)``
     - the FMT value read after a write, which is ``old_value`` when the
       write is ignored
   * - ``pm_crc64_start()``, ``pm_crc64_byte(crc, data)``,
       ``pm_crc64_final(crc)``
     - the CRC-64 register after init, after one more byte, and with the
       final XOR, for the backend model's generated PI
   * - ``pm_host_write32/8(addr, data)``, ``pm_host_read32/8(addr)``
     - host memory image, little endian; a write clears the don't-care mark
   * - ``pm_host_err_window(addr, len, on)``
     - host accesses touching the window get an error response
   * - ``pm_host_dontcare(addr)``, ``pm_host_clear_dontcare()``
     - don't-care marks of host bytes
   * - ``pm_media_write32(nsid, lba, offset, data)``, ``pm_media_read32(...)``
     - media image; offset counts data bytes, then metadata bytes, and a
       deallocated block reads as its pattern
   * - ``pm_media_error(nsid, lba, kind)``
     - 1 unrecovered read, 2 write fault, 0 clears
   * - ``pm_media_written(nsid, lba)``
     - 1 while the block holds data written by a command or the testbench,
       0 once it is deallocated
   * - ``pm_media_dontcare(nsid, lba, offset)``, ``pm_media_clear_dontcare()``
     - don't-care marks of media bytes
   * - ``pm_submit(sqid, sqe[16], status, dw0)``
     - execute one entry, return status (15 bits) and DW0
   * - ``pm_alt_status()``
     - a second status the controller may return for the last command, or -1
   * - ``pm_last_fail_block()``
     - the block that decided the last status, or -1
   * - ``pm_sq_exists``, ``pm_cq_exists``, ``pm_cq_of_sq``, ``pm_sq_size``,
       ``pm_cq_size``, ``pm_sq_base``, ``pm_cq_base``
     - queue table after the commands so far
   * - ``pm_vector_of_cq(cqid)``, ``pm_cq_ien(cqid)``
     - interrupt vector and IEN of a CQ
   * - ``pm_admin_queues(asqs, acqs, asq, acq)``
     - record the admin pair from AQA, ASQ and ACQ
   * - ``pm_feature_value(fid, vector)``
     - current Get Features DW0 of FID 01h, 07h, 08h or 09h
   * - ``pm_err_cqe(sqid, cid, status, dw0, phase, expect_status, expect_dw0)``
     - report a CQE, get the expected status and DW0 of an order-free outcome
   * - ``pm_err_journal(on)``
     - keep the bytes each command changes, so an aborted target can be undone
   * - ``pm_err_doorbell(qid, cq, value_error)``, ``pm_err_event(dw0)``,
       ``pm_err_unmask(type)``
     - an invalid doorbell write, a write to AER_EVENT, a write to AER_UNMASK
   * - ``pm_err_shutdown()``
     - CC.SHN written, so armed Aborts end as not aborted and no event completes
   * - ``pm_err_aborts_armed``, ``pm_err_aers_waiting``, ``pm_err_events_pending``
     - counts for placing stimulus
   * - ``pm_err_log_count``, ``pm_err_log_match(entry[16])``,
       ``pm_err_log_unmatch``, ``pm_err_log_text``
     - expected ERROR_COUNT, check of one ERROR_LOG entry, start of a new
       reading, text of the last mismatch
   * - ``pm_fw_config(chunk, sgls)``
     - largest transfer request of the firmware model in bytes, and the SGLS
       value it reports and accepts
   * - ``pm_fw_image_read32(offset)``
     - dword of the firmware model's image at a byte offset, 0 where nothing
       was downloaded since ``pm_reset``
   * - ``pm_set_ns_zone(nsid, zoned, zse)``, ``pm_ns_zone_readback(nsid)``
     - a write of the namespace's ZONE register, and what it reads back
   * - ``pm_zone_zasl(zasl)``, ``pm_zone_zasl_readback()``
     - a write of ZASL, and what it reads back
   * - ``pm_zone_limits(nsid, max_active, max_open)``
     - active and open resource limits, 0 for none
   * - ``pm_zone_set(nsid, zslba, state, wp)``, ``pm_zone_state``,
       ``pm_zone_wp``
     - force and read a zone's state and write pointer
   * - ``pm_zone_alloc(nsid, zslba, nblk, code, alba, forced)``
     - an allocation answer of the backend, checked against the zone state
   * - ``pm_zone_cqe(sqid, cid, status, dw0, dw1, expect_status, expect_dw0,
       expect_dw1)``
     - the CQE of an append, before ``pm_err_cqe``
   * - ``pm_zone_unclaimed(nsid)``, ``pm_zone_pending()``, ``pm_zone_text()``
     - allocations no completion claimed, appends not completed, text of the
       last zone mismatch

The status is the 15-bit field of CQE DW3 bits 31:17 (DNR [14], M [13], CRD
[12:11], SCT [10:8], SC [7:0]). ``pm_submit`` returns -1 for a command that
stays outstanding (an Asynchronous Event Request with no event for it, an
armed Abort, and firmware commands when the ``mbox`` switch is set).

Every switch is 0 after ``pm_reset`` except ``sgl``, which starts at 1.

.. list-table::
   :header-rows: 1

   * - Switch
     - 0
     - 1
   * - ``sgl``
     - PSDT 01b and 10b complete with Invalid Field in Command
     - SGL transfers are executed
   * - ``mdts_meta``
     - MDTS counts data bytes only
     - MDTS counts extended metadata as well, as in the NVMe Base
       Specification
   * - ``mbox``
     - firmware commands are answered from the firmware tables
     - firmware commands get no completion from the model
   * - ``fw_reject``
     - firmware commands are answered from the firmware tables
     - firmware commands complete with Invalid Command Opcode, for a test
       that plays firmware itself

Commands
--------

Admin commands follow the check order of doc/interface.rst. Create I/O CQ and
SQ record the queue, Delete I/O SQ and CQ remove it. Set and Get Features
handle FID 01h, 07h, 08h and 09h with SEL 000b, and everything else goes to
the firmware (see `Firmware commands`_). Abort and
Asynchronous Event Request follow the next section.

I/O commands are checked in the order of doc/interface.rst: FUSE, NSID,
PSDT, PRP1 alignment, LBA range, MDTS and then the type 1 initial reference
tag check. Flush
checks the NSID alone. Read, Write and Compare then walk their host buffer and
run block by block in LBA order. Dataset Management makes the first four
checks and goes on as described below.

Dataset Management
~~~~~~~~~~~~~~~~~~

Dataset Management runs in the model as the hardware runs it, and the
firmware part never sees it.

- With AD clear the command succeeds after the four checks. Its range list
  is not read, so an error window on it or a bad range changes nothing.
- With AD set the list of (NR + 1) x 16 bytes is mapped like the data of a
  Write of one block, through PRP1 and PRP2 or SGL1, and takes the same Data
  Transfer Error and SGL statuses. A Bit Bucket is SGL Descriptor Type
  Invalid, as in a Write.
- A range fails when its length is not 0 and SLBA + length is above NSZE or
  carries out of 64 bits. One failing range gives LBA Out of Range with DNR,
  and nothing is deallocated.
- Otherwise every block of every range is deallocated. Only stored blocks
  are visited, so a range of 2^32 blocks costs no more than the image.
- A list read that may or may not fail (the same cases as for a Write) gives
  Data Transfer Error as the alternative status, and the deallocated blocks
  are marked as don't care.

An aborted command is undone through the journal like a Write (see `Abort,
events and the error log`_), so its blocks keep their data.

Data path
~~~~~~~~~

We turn the host buffer into one address per byte, for the data stream and
for the separate metadata buffer. PRP1 keeps its offset. PRP2 as a page
pointer and every list entry lose their low 12 bits. PRP2 as a list pointer
keeps its offset, as the NVMe Base Specification allows, so a list may start
inside a page. A list entry at offset 4,088 chains to the next list page when
more than one page is still needed.

SGL walks
~~~~~~~~~

With ``sgl`` set, PSDT 01b and 10b are walked by ``pln_model_sgl.c`` into the
same one-address-per-byte streams. Bytes of a bit bucket get no address, so
a read moves them through the checks and writes nothing to the host.

- SGL1 comes from DW6 to DW9. Segment and Last Segment descriptors lose the
  low 3 bits of their address. Data blocks keep every bit of theirs.
- The walk stops as soon as the transfer is described. Descriptors after
  that point, and the unused end of a longer data block, are never looked at.
- PSDT 01b takes MPTR as the byte address of the metadata buffer. PSDT 10b
  reads one descriptor at MPTR with the low 3 bits cleared, which must be a
  Data Block of at least (NLB + 1) x ms bytes, and takes its address.

An SGL error does not end the command at once. The walk records the stream
position at which the bad descriptor was needed, and the bytes from there on
get no address. The block holding that position fails with the SGL status,
in the same way as a block whose PRP list read failed. A fault of the MPTR
descriptor fails block 0. Within a block a data SGL fault decides ahead of a
metadata fault, as doc/interface.rst orders them.

.. list-table::
   :header-rows: 1

   * - Fault met by the walk
     - Status
   * - a type other than Data Block, Bit Bucket, Segment and Last Segment,
       a nonzero subtype, a Bit Bucket in a Write or Compare
     - SGL Descriptor Type Invalid (0h/11h)
   * - a segment descriptor that is not the last of its segment or lies in
       a last segment, a segment length of 0 or not a multiple of 16
     - SGL Segment Descriptor Invalid (0h/0Dh)
   * - the SGL ends before the transfer
     - Data SGL Length Invalid (0h/0Fh)
   * - the MPTR descriptor is not a Data Block, or is too short
     - SGL Descriptor Type Invalid (0h/11h), Metadata SGL Length Invalid
       (0h/10h)
   * - an error window on the 16-byte beats that hold a needed descriptor
     - Data Transfer Error (0h/04h)

Descriptors are read in 16-byte aligned reads of up to 64 bytes, so an error
window within 48 bytes of a needed descriptor's beats, inside the segment
rounded out to beats and inside the same 4 KiB page, may fail that
descriptor too. The model then allows Data Transfer Error from that block on
as the second status, as for PRP list reads. Reads of descriptors that the
transfer never needs do not count.

The host format of a block is data then metadata, with the metadata either in
the data stream (extended) or at MPTR + i x ms. With PRACT 1, PI and metadata
of exactly the PI size (8 or 16 bytes), the host block is the data alone.

Protection information
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Command
     - PRACT 0
     - PRACT 1
   * - Write
     - check the host PI per PRCHK, write as is
     - generate the PI and insert it (ms equal to the PI size) or overwrite it
       (ms above)
   * - Compare
     - check the host PI, compare the whole media block
     - generate the PI as for Write, then compare
   * - Read
     - check the media PI, pass
     - check the media PI, strip it (ms equal to the PI size) or pass it
   * - Write Zeroes
     - zero data and metadata
     - zero data, PI generated over the zero bytes

Both formats run through the same code. The 16-bit guard format is taken as
a PI of 8 bytes with a 2-byte guard, a 32-bit space and STS 0, and the 64-bit
guard format as 16 bytes with an 8-byte guard and a 48-bit space. The
reference tag width R is 32 or 48 - STS.

- The guard is the T10-DIF CRC or CRC-64/NVME over the data bytes, plus the
  metadata before the PI when the PI is last.
- The command's tag field is CDW14, or for the 64-bit guard CDW3[15:0] above
  CDW14. Its low R bits are the initial reference tag and the bits above them
  the storage tag.
- The reference tag of block i is the initial tag + i modulo 2^R for types 1
  and 2 and the initial tag for type 3. Nothing is compared when R is 0.
- The storage tag is compared under STC and PRCHK bit 1, on the bits set in
  the low STS bits of LBSTM.
- The application tag FFFFh turns off every check of that block for types 1
  and 2, and for type 3 when the low R bits of the space are all ones too.
- A 16-bit guard namespace ignores CDW3 and STC. The namespace's PIF and STS
  take effect only with PI, so a PIT 0 namespace moves its metadata as is.

Errors
~~~~~~

The first failing block in LBA order decides the status. Within a block the
order is Data Transfer Error, the media error (Unrecovered Read Error, Write
Fault, Compare Failure), then the guard, application tag, reference tag and
storage tag (2h/88h).

- A Data Transfer Error comes from an error window touching a host byte that
  the block moves, or a list entry that the block needs. Each run of
  contiguous host bytes is taken to extend to the next 16-byte boundary,
  because bursts end on whole beats.
- Write, Compare and Write Zeroes stop at the failing block. The media holds
  the blocks before it and is unchanged from it on, except after a Write
  Fault, where the failing block and every later one are don't care.
- A Write or Compare block that fails its PI check or a transfer goes to the
  backend flagged and is neither written nor compared. A Write Fault,
  Unrecovered Read Error or Compare Failure marked on it is never reported,
  so the block gets its PI or transfer status. A fault marked on an earlier
  block still ends the command there with Write Fault.
- A Read delivers every block. A block with an Unrecovered Read Error or a
  failed host write is don't care in host memory, and the other blocks hold
  their media data. A failed list read leaves the whole host buffer don't care,
  because blocks already granted may or may not have been delivered. After
  an SGL fault the bytes past the fault position have no address and must
  stay untouched.

Some outcomes depend on timing or on burst shapes that the specification
leaves free. The model then returns the status it predicts from LBA order and
sets ``pm_alt_status`` to the other status the controller may give, and it
marks the affected bytes as don't care.

- A list read fails for an entry the command needs only because the
  controller read that entry together with the failing one. A list read is
  16-byte aligned and holds up to 64 bytes, from the beat of the first entry
  of its list page to the end of the 64-byte group of the last one, so it
  need not start on a 64-byte boundary (alternative Data Transfer Error).
- An error window lies in the beat below the first host byte of a run, which
  a burst with an aligned start address would touch (alternative Data
  Transfer Error).

Zones and Zone Append
---------------------

A namespace becomes zoned through its ZONE register. Its zones have 2^ZSE
blocks each, and a zone's capacity is its size, except that the last zone
ends at NSZE. The model keeps a table of the zones that left their reset
state, so a zone that is not in it is empty with its write pointer at its
ZSLBA. A write of ZONED or ZSE that changes either empties every zone of the
namespace, and a write with ZONED 1 and ZSE outside 4 to 48 is ignored.

Zone states use the Zone State values (1h empty, 2h and 3h implicitly and
explicitly opened, 4h closed, Dh read only, Eh full, Fh offline), and zone
failures are given as the backend's codes 5 to 11. A zone counts as active
when it is opened or closed, and as open when it is opened.

.. list-table::
   :header-rows: 1

   * - Event
     - Checks, first failure wins
     - Success
   * - Write or Write Zeroes
     - offline (8), read only (7), full (6), SLBA + NLB + 1 past the zone's
       end (5), SLBA not the write pointer (9), active limit (10), open limit
       (11)
     - the write pointer moves past the blocks, and the zone is full at its
       end
   * - allocation of an append
     - offline, read only, full, write pointer + NLB + 1 past the zone's end,
       active limit, open limit
     - ALBA is the write pointer, which moves past the blocks
   * - Open action
     - offline, read only, full (Invalid Zone State Transition, 1h/BFh),
       active limit, open limit
     - explicitly opened

Opening an empty or closed zone when the open limit is reached closes the
implicitly opened zone with the lowest ZSLBA, and fails with Too Many Open
Zones when there is none. A zone that is closed with nothing written goes
back to empty. The backend model uses the same rules, so the two stay equal
when a test does not submit a command that depends on an earlier one that
is still in flight.

A Write or Write Zeroes that its zone refuses fails at block 0 with the
zone's status and writes nothing. A failure of its own data can come first,
so a data status of the dry run becomes the alternative status. Reads run
anywhere, and blocks at or above a write pointer read as never written.

Zone Append
~~~~~~~~~~~

An append whose NSID does not name an active zoned namespace goes to
firmware and gets Invalid Command Opcode. The others are checked in the
order of the Write (FUSE, PSDT, PRP1 offset, LBA range, MDTS, the Type 1
initial reference tag against ZSLBA), then ZSLBA not the first LBA of its
zone (Invalid Field in Command, 0028h), the ZASL limit (Invalid Field in
Command, 0030h) and the PIREMAP rule (Invalid Protection Information, 0133h:
Type 1 with PIREMAP 0, Type 3 with PIREMAP 1, ignored without PI). A
failure completes as any decode failure, with the NSID and ZSLBA logged.

An append that passes can only complete once the backend has answered it,
so ``pm_submit`` returns the host side alone: the status of the blocks as a
Write would check them, without write faults. The model keeps the entry
until its CQE.

The backend model reports every answer with ``pm_zone_alloc`` when it offers
it, so the model sees the answers in the backend's order. A successful
answer must carry the zone's write pointer as ALBA and a failed one the code
the zone state gives, unless the test forced the code. The model then moves
its write pointer as well and marks the blocks of the allocation as don't
care, because a cancel may leave any part of them written.

The testbench hands every CQE to ``pm_zone_cqe`` before ``pm_err_cqe``. The
candidates are the unclaimed answers given after the append's submission to
the same zone with the same NLB, oldest first.

- A zone status in the CQE takes the first failed answer with that code. The
  expected status is that code's, with DW0 and DW1 0.
- Success takes the successful answer whose ALBA is DW1:DW0.
- Any other status takes the first successful answer whose outcome gives
  that status.
- Without such a candidate the oldest one decides, so the mismatch is
  reported, and without any candidate the host side status stands.
- Command Abort Requested and Command Aborted due to SQ Deletion claim
  nothing, so that allocation stays don't care.

The claimed answer is run as a Write of NLB + 1 blocks at ALBA, now with
write faults, and its blocks go to the media image. A failed answer is the
status whatever else failed, and writes nothing. Blocks from a flagged block
on read as never written, and after a write fault they stay don't care.
Success expects DW0 = ALBA[31:0] and DW1 = ALBA[63:32]. The error log entry
of such an append may carry any LBA of its zone, with the NSID.

For Types 1 and 2 with PIREMAP set, block i is checked with the reference
tag ILBRT + i and then written with remap_i = (ILBRT + (ALBA - ZSLBA) + i)
modulo 2^R in its R reference tag bits, the guard, application tag and
storage tag kept. This holds for blocks whose checks are off too, and with
R = 0 nothing changes. PRACT 1 generates remap_i. Without PIREMAP, and for
Type 3, the tags are those of a Write.

Zone Management Send and Receive go to firmware and are answered as the
firmware model answers them (see `Firmware commands`_).

Zones in the testbench
~~~~~~~~~~~~~~~~~~~~~~

The backend model (``dv/tb/tb_backend.sv``) keeps its own zones with the
rules above, and the helpers of ``dv/tb/tb_zone.svh`` set both it and the
model.

- Every Append descriptor is answered exactly once on be_alloc, a random 0
  to 200 cycles after it (``zone_alloc_delay`` sets the range, equal bounds
  give a fixed delay), or when ``zone_alloc_release`` frees it while
  ``zone_alloc_hold`` is set. Due answers go out in random order, one at a
  time, held until be_alloc_ready. The zone moves when the answer is
  offered, so ALBAs follow the order of the answers.
- ``zone_alloc_force`` makes the next answers of a zone fail with a given
  code and leaves the zone alone.
- A failed answer is followed by the same code on be_status, with no frame.
  A successful one takes its frame from be_wr as a Write does, writes block
  i at ALBA + i and returns its status after the last or the flagged block.
  Write data before the answer, after a failed one, or for a cancelled
  append is an error.
- A cancel before the answer keeps the answer, and Aborted (4) follows it.
  A cancel after a failed answer is an error.
- During an abort, held answers are dropped. Half of the aborts offer the
  other queued answers before be_abort_ack and half drop them, and none
  follows the acknowledgement. ``zone_inject_answer`` offers an answer that
  no descriptor asked for, at once and whatever the state, and
  ``u_be.inject_taken`` counts the ones the controller took.
- be_alloc_ready low for 64 cycles with an answer offered is an error.
- A Write or Write Zeroes that its zone refuses takes its frame, writes
  nothing and returns the zone's code with block 0.
- The firmware model serves Zone Management Send and Receive from the
  backend's zones, and fails the test when a Zone Append to a zoned
  namespace reaches it (``fw_zone_appends`` counts every one that does).

``check_cqe`` compares DW1 of every CQE with the expectation, which is 0 for
every command but a successful append. At the end of a test that made a
namespace zoned, ``zone_check_invariants`` requires every Append
descriptor answered, every append completion seen by the model, the
backend's zones equal to the model's with each write pointer inside its
zone, and no block written at or above a write pointer.

Abort, events and the error log
-------------------------------

The error part keeps a record of every command from ``pm_submit`` until the
testbench reports its CQE through ``pm_err_cqe``, which it does for every CQE
in the order the host reaps them. The model still executes each command at
once, so it cannot know where a command is when an Abort arrives. It follows
the specification where the outcome does not depend on timing and accepts
both outcomes where it does.

- An Abort with SQID 0, with an SQ that does not exist, or after
  ``pm_err_shutdown`` completes at once as not aborted. With 4 Aborts armed it
  gets Abort Command Limit Exceeded (1h/03h, DNR). Otherwise it is armed and
  ``pm_submit`` returns -1.
- An armed Abort whose target is not outstanding must report not aborted
  (DW0 1). Otherwise the first of the Abort and its target to complete
  decides. A target that completes with Command Abort Requested (0h/07h)
  binds its Abort to DW0 0, a target that completes normally binds it to DW0
  1, and an Abort that completes first binds its target the same way. A
  second Abort on the same target reports not aborted.
- ``pm_err_cqe`` returns 1 with the expected status and DW0 when it made such
  a decision, and the testbench then compares the CQE with them. For every
  other command it returns 0 and the testbench keeps its own expectation.
- With ``pm_err_journal(1)`` every command keeps the host and media bytes it
  changed, and a target that turns out aborted has them restored, so the
  final memory checks hold for both outcomes.
- Up to 4 AERs wait, and a fifth gets Asynchronous Event Request Limit
  Exceeded (1h/05h, DNR). Events come from ``pm_err_doorbell`` and
  ``pm_err_event``. An event waits as the pending one of its type (the first
  is kept) until its type is unmasked and a request waits, and the lowest
  pending type goes first. A reported type is masked until
  ``pm_err_unmask``. After ``pm_err_shutdown`` no request completes.
- The error log gets one record for every CQE whose status is not Successful
  Completion, with the phase tag of that CQE, and one for every invalid
  doorbell. Dataset Management logs the NSID as written and LBA 0, with the
  location of a failed decode check and FFFFh for a failed range. A type 1
  initial reference tag that differs from SLBA only in bits 47:32 of the
  64-bit guard tag field logs 000Ch (CDW3), and any other difference logs
  0038h. ``pm_err_log_match`` takes an entry read from ERROR_LOG and finds
  an unmatched record with the same fields, so the ring is checked without
  assuming an order between CQs. ``pm_err_log_count`` gives the expected
  ERROR_COUNT.
- ``pm_controller_reset`` drops armed Aborts, waiting AERs, pending events
  and masks and keeps the log. ``pm_reset`` clears the log as well.

The testbench tells the model of an event or unmask just before it writes
the register, so a request that the controller completes at once is already
expected when its CQE lands.

Firmware commands
-----------------

Commands that the hardware forwards get the answer that the testbench's
firmware model (``dv/tb/tb_firmware.svh``) gives. Both are written from the
same tables, one in C and one in SystemVerilog, and neither reads anything
from the design.

.. list-table::
   :header-rows: 1

   * - Command
     - Answer
   * - Identify CNS 01h
     - controller data with MDTS 5, ACL 3, AERL 3, ELPE 15, SQES 66h, CQES
       44h, NN ``NumNs``, ONCS 000Dh, VER 1.3 and the configured SGLS
   * - Identify CNS 00h
     - NSZE, NCAP and NUSE, FLBAS, MC, DPC, DPS and LBA format 0 of the
       namespace, all zero for an inactive one, Invalid Namespace or Format
       for NSID 0 or above ``NumNs``
   * - Identify CNS 02h
     - active NSIDs above the command's NSID, Invalid Namespace or Format for
       FFFF_FFFEh and FFFF_FFFFh
   * - Identify, other CNS
     - Invalid Field in Command
   * - Get Log Page, LID 01h
     - NUMD dwords from LPO of the 16 error log entries, zeros past them
   * - Get Log Page, other LID
     - Invalid Log Page (1h/09h)
   * - Set and Get Features not served by hardware
     - Invalid Field in Command
   * - Firmware Image Download (admin 11h)
     - NUMD + 1 dwords (CDW10, zero based) read from the host into the image
       at dword OFST (CDW11), then success with DW0 0
   * - vendor specific I/O opcode 81h
     - NUMD + 1 dwords (CDW10, zero based) read from the host, then success
       with DW0 the sum of the dwords modulo 2^32
   * - Zone Management Send (79h)
     - on a zoned namespace, Close (1h), Finish (2h), Open (3h) or Reset (4h)
       of the zone at SLBA (CDW10 and CDW11), or of every zone the action
       can move with Select All (CDW13 bit 8). LBA Out of Range for SLBA at
       or above NSZE, Invalid Field in Command for any other action or an
       SLBA that starts no zone, Zone Is Read Only, Zone Is Offline and
       Invalid Zone State Transition (1h/BFh) from the zone's state
   * - Zone Management Receive (7Ah)
     - Report Zones (action 00h) of NUMD + 1 dwords (CDW12) from the zone
       holding SLBA, filtered by state (CDW13 bits 15:8, 0 every zone, 1 to
       7 one state), with the partial flag in bit 16. Each 64-byte
       descriptor carries type 2h, the state, the capacity, ZSLBA and the
       write pointer
   * - 79h, 7Ah and a forwarded Zone Append (7Dh)
     - Invalid Namespace or Format for a NSID that names no active
       namespace, Invalid Command Opcode on a namespace that is not zoned
   * - every other opcode
     - Invalid Command Opcode

Both commands with host data complete with Invalid Field in Command, before
any data moves, when PSDT is 11b, when PSDT is 01b or 10b while SGLS is 0,
or when their length is out of bounds. The bounds are 128 KiB a download in
an image of 1 MiB, and 4 KiB for opcode 81h. The image changes only when a
download has read all of its data, and ``pm_reset`` clears it. Tests use
opcode 81h to check that every byte arrived, and the image to check where the
bytes went.

Data moves in requests of ``chunk`` bytes from the start of the buffer, and
the firmware stops at the first request that reports an error and completes
with Data Transfer Error and DW0 0. The model therefore writes the requests before a
failing one, marks the failing one as don't care and leaves the rest as it
was. An error window in the beat below a run makes Data Transfer Error the
alternative status and marks that request and every later one as don't care.
The bytes of the error log come from the error unit, so the model marks them
as don't care and the test compares them with what firmware read from
ERROR_LOG. A read from the host takes the same alternative, and then the
expected DW0 of opcode 81h holds only for the model's status, so a test that
places such a window must not compare DW0. ``pm_map_buffer`` in ``pln_model_io.c`` gives the firmware model
the same PRP and SGL walk as the I/O commands.

Not covered
-----------

- Queue flow: SQ head, phase tags, CQ fullness, which doorbell writes are
  invalid, Command Aborted due to SQ Deletion and shutdown ordering are
  checked by the testbench's host driver.
- Interrupt timing and coalescing. The model only stores features 08h and 09h
  and reports each CQ's vector and IEN.
- The Error Count going from FFFF_FFFFh back to 1, which no test reaches.
- Where an Abort's target is at a given moment. A test that deletes the SQ
  of an armed Abort sets the target's status itself.
- The mailbox registers, the reset handshake and the epoch. The model
  answers a forwarded command as if firmware always served it, and tests
  that hold or drop forwarded commands take them out of the scoreboard.
- Controller registers, CSTS.CFS after fetch or CQE errors, and controller
  reset.
- The PI format in the firmware model's Identify data. CNS 00h reports the
  16-bit guard fields alone, and the NVM command set Identify Namespace with
  ELBAF is not served.
- Zoned Namespace Command Set Identify data (CSI 02h), zone descriptor
  extensions, the Offline action and the Extended Report Zones action.
- A command that depends on the zone state left by a command still in
  flight: the model applies a Write's move of the write pointer and a
  management action when they are submitted, and the backend when they
  reach it.
- A Write on a zoned namespace that fails before its descriptor reaches the
  backend: the model has moved the write pointer at submission.

Self-test
---------

``pln_model_selftest.c`` checks the 16-bit guard CRC against the T10
reference codewords, and the 64-bit guard CRC against its check value and the
4 KiB test cases of the NVM Command Set Specification (section 5.3.1.3.5). It
then runs hand-worked cases of every command, check and error above in both
PI formats, including both outcomes of an Abort, the limits, event masking,
the log matching and the FMT write rule. The 64-bit guard cases use the
specification's guards of 4 KiB blocks as known answers for an inserted PI
and for Write Zeroes, and run on 4 KiB blocks only.

The Dataset Management cases cover the decode checks, AD clear, ranges that
end exactly at NSZE or one block past it, length 0 past NSZE, 64-bit carries,
256 ranges across a page, SGL and Bit Bucket lists, list errors, the log
entries and an aborted command. Further cases read never-written and
deallocated blocks in both PI formats with the PI first and last, compare
against them, place write faults at and before a flagged block, check the
CDW3 location and the refused 64-bit guard format on 512-byte blocks, and
run both firmware commands with host data.

The zone cases run every append decode check with all later checks failing
too, with their locations, and the ZONE and ZASL register rules. They work
the Type 2 example by hand (ZSLBA 1000h, ILBRT 1000h, ALBA 1040h, so blocks
0 to 7 carry reference tags 1040h to 1047h), PRACT 1 with ILBRT 5 at ALBA
ZSLBA + 10h (tags 15h on), Type 1, an escaped block, the 64-bit guard with
STS 16 and 48, and an ALBA above 2^32 in DW1. Further cases answer two
appends in the reverse order, refuse an overlapping answer, let a full zone
decide over a bad guard, flag a block, place a write fault at ALBA + 1,
abort an append, and run writes, resource limits, every management action
and two reports.

It is built and run by ``make model-selftest``, which ``make test`` runs ahead
of the regression, and prints ``model: N passed, N failed``. The exit code is
0 only when nothing failed.
