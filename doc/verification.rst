Verification
============

We verify the controller at the top level against a C reference model, and
the transfer engine, the DMA engine, the block pipe and the RAM FIFO also in
unit testbenches of their own. Bound checkers with concurrent assertions sit
on the units and run in every simulation. Formal proofs cover the ownership
and completion invariants of the context and completion units, two Murphi
models cover the queue protocol and the completion pipeline, and a mutation
check shows that the tests catch planted faults.

The top-level testbench puts ``pln_top`` between SystemVerilog models of its
peers and a host driver, and checks every outcome against the reference
model. The same testbench runs in the simulator and in Verilator, which
measures line and branch coverage. There is no UVM. Each model is a plain
module with its own state and a few tasks or functions that the host driver
and the tests call hierarchically.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/tb/tb.sv``
     - top module ``tb``: clock, resets, the ``pln_top`` instance, the models,
       the reset-value check and the watchdog
   * - ``dv/tb/tb_pkg.sv``
     - random number generator, register offsets, SQE helpers, T10-DIF CRC
   * - ``dv/tb/tb_axi_mem.sv``
     - AXI4 slave memory on ``m_axi``
   * - ``dv/tb/tb_axil_master.sv``
     - AXI4-Lite master, one instance for BAR0 and one for the firmware port
   * - ``dv/tb/tb_msix_sink.sv``
     - MSI-X message sink on ``m_msix``
   * - ``dv/tb/tb_backend.sv``
     - backend model on ``be_*``
   * - ``dv/tb/tb_host.svh``
     - host driver, register access servers and the final checks
   * - ``dv/tb/tb_err.svh``
     - Abort and AER submission, firmware events, invalid doorbells, the
       error log check and the hook that settles order-free Abort outcomes
   * - ``dv/tb/tb_dsm.svh``
     - Dataset Management range lists through PRP or SGL, their submission,
       and watches of the Deallocate frame on ``be_wr`` and of list reads
   * - ``dv/tb/tb_firmware.svh``
     - firmware model on ``s_fw`` and ``fw_irq``
   * - ``dv/tb/tb_cover.svh``
     - covergroups and their sampling
   * - ``dv/tb/tb_calls.svh``
     - class ``host_calls``, which holds the bodies of the large host
       helpers (see `Verilator builds`_)
   * - ``dv/tb/tb_tests.svh``
     - test selection by ``+test=NAME``
   * - ``dv/tests/test_*.svh``
     - the tests, one task each
   * - ``dv/tb/tb.f``
     - file list of the testbench, used after ``rtl/pln_<build>.f``

``tb`` takes the parameters of ``pln_top`` (``NumIoq``, ``NumIoCtx``,
``NumAdmCtx``, ``NumVec``, ``NumNs``, ``CoalTick``) and passes them on, so
the ``-G`` lines of ``rtl/pln_small.f`` set the small build.

``rst_n`` resets the block and a second reset resets the models, so a test
can reset the block in mid-traffic while its peers keep their state.

Models
------

Host memory
~~~~~~~~~~~

The AXI4 slave keeps host memory as a sparse array of 16-byte lines. Every
byte that the host driver writes also goes to the reference model through
``pm_host_write32``. Its behaviour:

- Read data returns after a random latency (``read_latency_min`` to
  ``read_latency_max``, 20 to 120 cycles by default, fixed at 300 for the
  performance tests). Beats of different IDs are interleaved beat by beat in
  random order, and the order within one ID is kept.
- AR, AW and W ready and R and B valid are random (``ready_percent``,
  ``valid_percent``).
- Write data may arrive before its address. Responses of one ID keep their
  order.
- An error window (``err_window``, also given to the model through
  ``pm_host_err_window``) answers every burst that touches it with SLVERR,
  or with DECERR when the window was set so or ``err_decode`` is set. A
  failing write does not change memory.
- After ``m_axi_flush_req`` every open transaction is dropped and
  ``m_axi_flush_ack`` is raised after a random delay, or held for as long as
  a test asks.
- A test can hold ``m_axi_arready`` or ``m_axi_awready`` low
  (``ar_hold``, ``aw_hold``). With ``stale_return`` set the memory keeps
  returning R beats and B responses of transactions from before ``rst_n``
  during the flush, stops offering them 8 cycles before the acknowledgement
  and raises ``m_axi_flush_ack`` 300 to 400 cycles after
  ``m_axi_flush_req``, with no response on the bus.

Protocol checks on every burst: AxSIZE 4, INCR, dword-aligned address (any byte
for command data, 16-byte aligned for list and descriptor reads), no
4 KiB crossing, reads of at most min(MRRS, 256) bytes and writes of at most
MPS bytes (counted from the start address to the end of the last beat),
WLAST on exactly the last beat, no strobes below the start address of the
first beat, at most 32 reads outstanding, and no AR or AW during a flush.

The memory also watches BAR0 for the write of CC.EN 0 that starts a
controller reset. From then until the next write of CC.EN 1 or ``rst_n``, an
AR or AW on ``m_axi`` or an AW on ``m_msix`` that is presented more than 8
cycles after the edge at which both halves of the CC write were taken fails
the test. A request already presented and held by a low ready may be taken
later. We apply this limit to every AR, so data and list reads are held to
it as well as fetches.

The memory also logs every CQE write (class 3 IDs) for the host driver's
posting check and records, for each CQ, the testbench cycle of the last
OKAY write response of a CQE, which the interrupt check uses.

AXI4-Lite masters
~~~~~~~~~~~~~~~~~

One master drives BAR0 and one the firmware port. A write raises AW and W
in random order with random gaps, and BREADY is random until both have been
accepted. Host threads hand their accesses to one server process per port,
which serializes them. The server also keeps the Verilator build small,
because Verilator expands every task call in place and the handshake code
then appears once.

MSI-X sink
~~~~~~~~~~

The sink takes messages with random ready and checks each against the
table as the host programmed it (address and data, where the data is unique
per vector), WSTRB 1111b, no message while MSI-X is disabled, none on a
masked vector and none under the function mask. Each is judged at the edge
at which the message's AW rose, because a message whose AW was already
issued may complete. A table mask counts from a few cycles after the
response to its BAR write, and the function mask and MSI-X Enable from two
edges after they change. Messages are counted per vector, and the sink
keeps the testbench cycle at which the AW of the last one rose.

Backend
~~~~~~~

The backend model holds its own media image per namespace (the actual
image, compared with the model's expected image at the end) and executes
descriptors:

- Read: each credit queues one block, which is sent after a random media
  latency. Blocks of one command go in LBA order, blocks of different
  commands in any order, and a block is never interleaved with another tag.
  Each block is framed as data then metadata with ``be_rd_last`` on its
  final beat. A block marked with an unrecovered read error is still
  delivered, with a recognisable pattern, and the status reports the first
  such block.
- Write and Compare: beats are collected into blocks and checked for
  framing (the beat count of data plus metadata, or a single flagged beat,
  ``be_wr_err`` only with ``be_wr_last``, no beat of another tag inside a
  block). A flagged block is not written and ends the command, so a fault
  marked on it or after it is never reported. Write faults stop the writing
  at the marked block, and Compare reports the first block that differs.
- Write Zeroes writes zero data and, with PRACT on a PI namespace, the
  generated PI of the descriptor's format. The 16-bit guard of zero bytes is
  0000h. The 64-bit guard is the CRC-64 of the zero bytes ahead of the PI,
  computed once per length through the reference model's CRC calls. The
  space holds the storage tag bits of ``be_desc_srtag`` above the reference
  tag, which steps modulo 2^(48 - ``be_desc_sts``). A write fault stops it at
  the marked block, which is reported as Write Fault. Flush and flush-all
  return success.
- Compare reports a block marked with an unrecovered read error as
  Unrecovered Read Error. Each block holds data or is deallocated, and a
  block that was never written is deallocated. A deallocated block reads as
  zero data and metadata with the PI field all FFh on a PI namespace.
- Deallocate takes one range list frame of NR + 1 beats, or a single flagged
  beat, and returns success after its last beat. Only a whole unflagged
  frame deallocates its ranges. A range past NSZE in an unflagged frame, a
  cancel after the frame started and a beat of a cancelled Deallocate fail
  the test.
- Cancel drops blocks not yet on the wire, lets a block on the wire finish,
  and returns the aborted status once, with a random ``be_status_blk``
  because that field is don't care. A cancel of a command whose status
  was returned is ignored.
- While ``be_abort_req`` is high every command is dropped, and
  ``be_abort_ack`` rises once the wire is quiet, unless a test holds it. In
  half of the aborts the backend first finishes the block on ``be_rd`` and
  offers every queued status, which the controller must take and drop.
- A test can hold every status back (``status_hold``) except during an abort.
  The tags whose descriptor was accepted and whose status was not yet taken
  (``active_count``) are then the commands that hold a context, because a
  context is freed only after the command's status.
- ``ready_percent`` sets the descriptor ready and ``wr_ready_percent`` the
  write data ready, so a test can slow the write path alone.

Checks: one descriptor per tag until its status, a Deallocate with every
field but its tag, namespace and NR at 0, ``be_desc_pif`` and
``be_desc_sts`` of a Read, Write, Compare or Write Zeroes equal to the
namespace's format (both 0 without PI), no tag bits above bit 31 on a
16-bit guard namespace, no credit beyond the
command's blocks or for a tag without a read, no write data for a tag
without a write, after its last block or after a cancel, no cancel
presented for a tag from the edge that takes its status until a new
descriptor reuses the tag, and nothing on the descriptor, credit or write
ports during an abort.

Firmware
~~~~~~~~

The firmware model programs the namespace table through ``s_fw`` (NSZE, FMT
and, for a 64-bit guard format or a nonzero mask, the two LBSTM dwords of
each namespace). The same format goes to the backend and to the reference
model (``pm_set_ns``, ``pm_set_ns_pi``), and a format that the model's
``pm_ns_fmt_readback`` would refuse fails the test. One process then serves the mailbox as
firmware would. It enables the FWD and RESET interrupts, and on ``fw_irq``
(or a poll every 200 cycles) it clears IRQ_STATUS, answers a reset cause,
and pops forwarded commands (FWD_HEAD, the 16 dwords of FWD_SQE, FWD_POP).
Each command is answered from the model's own tables (see the firmware part
of the reference model): Identify data is written to DATA and sent to the
host, the data of a Firmware Image Download or of vendor opcode 81h is
fetched into the region and read back (into the image, or summed into DW0),
and the command is completed through CPL_TAG, CPL_DW0 and CPL_STATUS. A
Dataset Management command that reaches firmware fails the test.
A transfer is a set of requests of at most ``fw_chunk`` bytes, each started
by XFER_CTRL and polled on XFER_STATUS, and the first request that ends with
ERROR or REFUSED makes the command complete with Data Transfer Error.

A reset cause with EN set drops every held command and writes RESET_ACK.
The tests change the firmware through these settings:

.. list-table::
   :header-rows: 1

   * - Setting
     - Effect
   * - ``fw_serve``
     - 0 leaves every command in the forward queue
   * - ``fw_hold``
     - 1 pops commands and holds them until it is cleared
   * - ``fw_batch``
     - number of commands popped before any is served, which are then
       served in random order
   * - ``fw_delay_min``, ``fw_delay_max``
     - random delay before each command is served
   * - ``fw_chunk``, ``fw_sgls``
     - request size and the SGLS value, set with ``fw_configure`` so that
       the reference model agrees
   * - ``fw_ack_mode``, ``fw_ack_delay``
     - acknowledge at once, after a delay, or never
   * - ``fw_keep_stale``
     - commands held at a reset are kept, so a test can complete them late
       with their old epoch

A test that drives the mailbox itself takes the firmware's turn with
``fw_lock``, so that no register sequence of the model is split.
``firmware_restart`` starts the model again after ``rst_n`` with nothing
held.

The error unit tests also write AER_EVENT and AER_UNMASK and read
ERROR_COUNT and ERROR_LOG through ``s_fw``, each time telling the model
first.

Host driver
~~~~~~~~~~~

The host driver enables the controller (AQA, ASQ, ACQ, CC.EN, then polls
CSTS.RDY), programs the MSI-X table with one vector per CQ, creates and
deletes I/O queues, and submits commands:

- Before a submission it waits for a free slot. A slot is free only when a
  CQE has reported an SQ head past it, so an entry is never overwritten
  while the controller may still be fetching it.
- It writes the entry, calls ``pm_submit`` for the expected status and DW0
  (and ``pm_alt_status`` for a second status that the specification allows),
  and rings the tail doorbell.
- One reaper per CQ wakes on its vector's message (with a slow poll as a
  fall-back, so a lost message is reported by the final check rather than a
  hang) or polls every 40 cycles, consumes entries by phase tag and writes
  the CQ head doorbell once per batch.
- Data buffers start at a random dword offset in a scattered page. PRP2 is a
  page or a PRP list at a random entry position, and a test can ask for the
  list to run into a second list page through its last entry. Every page of
  a buffer or list is filled with random bytes and checked whole, so a stray
  write anywhere in it is found.
- SGL commands (``dv/tb/tb_sgl.svh``) are built from a plan: the data blocks
  and bit buckets in transfer order and the number of them in each segment.
  Data blocks are packed into runs of random pages at random byte gaps, so
  they start at any byte and cross pages, and every page of a run is checked
  whole. Segments go to qword addresses, across a 4 KiB boundary when a
  test asks. Every segment but the last ends in a descriptor that points to
  the next, of type Last Segment when the next one is the last. The random
  plan mixes pieces of 1 byte to 9,000 bytes with data blocks of length 0,
  bit buckets on reads, a last data block longer than the transfer, random
  segment breaks and bad descriptors after the end of the transfer, which
  the controller must never use. A test breaks a built SGL by rewriting one
  descriptor or placing an error window on it.
- PI that the host buffer or the media must hold (``host_stream_pi``,
  ``sgl_host_pi``, ``media_fill_pi``) is built in the namespace's format
  from the command's tag field, which is CDW14 with CDW3 bits 15:0 above it
  for the 64-bit guard. ``io_command`` and ``sgl_io`` take CDW3 as ``cdw3``
  and STC in ``cdw12_extra``. The 16-bit guard CRC is the testbench's own,
  and the 64-bit guard CRC comes from the reference model's byte-serial
  calls, so the testbench holds no second CRC-64.

Reference model
---------------

The C reference model executes each command at submission, on its own
images of host memory and media, and returns the status and DW0 that the
controller must post. The host driver writes every host byte to it as well,
the firmware model gives it the namespace formats, and the error tests tell
it of every invalid doorbell, event and unmask before the register write.
At the end of a test the host pages and media blocks are compared with its
images, except bytes it marks as don't care. Where the specification leaves
an outcome to timing, the model gives a second status through
``pm_alt_status``, and the error part settles Abort outcomes when the CQEs
arrive (``pm_err_cqe``). The model knows no cycles, so the tests keep
commands on overlapping LBAs or host buffers apart.

The model, its functions and its self-test are described in the reference
model notes. The regression compiles it from ``dv/model`` with every run.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - every command gets exactly one CQE, on the CQ of its SQ, with its CID
       and SQID
     - ``check_cqe``
   * - status and DW0 equal the model's, DW1 is 0
     - ``check_cqe``
   * - an Abort and its target agree (Abort DW0 bit 0 is clear exactly when
       the target completed with Command Abort Requested), and an AER carries
       the event the model assigned to it
     - ``err_resolve`` with ``pm_err_cqe``
   * - ERROR_COUNT equals the number of error completions and invalid
       doorbells, every written slot holds the newest count that maps to it
       and an error the model has seen, and unwritten slots read 0
     - ``err_check_log``
   * - the reported SQ head only moves forward, stays within the submitted
       entries and has passed the command's own entry
     - ``check_cqe``
   * - each CQE lands in the next slot with the current phase and never in a
       full CQ (as seen by the last head doorbell the block has taken, where
       head doorbells from the taken write of CC.EN = 0 until the CQ is
       created again do not count, as in the controller)
     - ``drain_cqe_log``
   * - host pages and media blocks equal the model, except bytes the model
       marks as don't care
     - ``check_host_memory``, ``check_media``
   * - every CQ with IEN that received CQEs got a message on its vector whose
       AW rose after the write response of its last CQE, or the vector's PBA
       bit is set while the vector is masked, the function is masked or MSI-X
       is disabled (events that arrive before a message is issued share it, so
       the number of messages is not checked)
     - ``check_interrupts``
   * - no PBA bit is set on a vector that can deliver (vector and function
       unmasked, MSI-X enabled) at the end of the test
     - ``check_interrupts``
   * - every command submitted has completed at the end of the test
     - ``final_checks``
   * - no AR, AW or message AW is presented more than 8 cycles after a write
       of CC.EN 0, until the next enable
     - ``tb_axi_mem``
   * - every valid and ready output is low in reset and in the cycle after it
     - ``tb.sv``
   * - the bus, backend and MSI-X rules above
     - each model
   * - the test ends within ``+timeout`` cycles
     - watchdog

A test passes when the simulator exits with 0 and the log holds the line
``tb: TEST PASSED <name>``. Any ``$error``, from the testbench or from an
assertion in the design, fails the run. Under Verilator the log must also
hold no ``%Error`` line, because Verilator goes on after a failed assertion
under its error limit and exits with 0. A unit testbench passes when it
prints ``<unit>: N passed, 0 failed`` or ``PASS tb_<unit>``.

Rules
-----

- Self-checking. Every test compares its completions, host memory and media
  with the model and adds the checks of its own row below. A test passes
  only as stated under `Checks`_, and no verdict depends on a person
  reading the log.
- Seeds. Every model draws its random numbers from its own xorshift
  generator seeded from ``+seed=N``, so a run repeats exactly and does not
  depend on how a simulator seeds ``$urandom``. Each line of
  ``dv/tests.list`` names a test, a build and a seed, so the regression runs
  the same stimulus every time. A test runs on both builds, usually with one
  seed. A seed is never changed to make a run pass.
- Watchdog. A test fails when it has not ended within ``+timeout`` cycles
  (2,000,000 by default). The regression also stops a run after 900 s of
  wall clock (``SIM_TIMEOUT`` changes it for the simulator), and such a run
  fails.
- Random start. The regression starts the block from a random two-state
  value drawn from the seed (``SIM_RANDOM_INIT_FMT`` for the simulator,
  ``+verilator+rand+reset+2`` under Verilator). A design that relies on an
  initial value instead of its reset therefore fails some seeds.
- Assertions. The bound checkers of ``rtl/chk`` (file list
  ``rtl/pln_chk.f``) are compiled into the top-level testbench and into the
  unit testbenches of their units. Handshakes, FIFOs and the invariants
  named in the unit notes are concurrent assertions there, and a failing
  assertion fails the run.
- Known issues. ``dv/known_issues.list`` holds one failing run a line, with
  the test name (``formal_<proof>`` for a proof) and the reason. A listed run
  that fails is reported with its reason and does not fail its target, and a
  listed run that passes is reported so that its line can be removed. A new
  test that fails stays in the regression and gets a line here. The
  regression, ``make formal`` and ``make coverage`` read the list through
  ``dv/known_issues.sh``, and a line without a reason or a name listed
  twice stops each of them.

Test plan
---------

Top-level tests run as ``+test=NAME`` in ``dv/tests/test_*.svh``, and a unit
testbench runs as ``unit_<unit>``. Every test below runs on both builds in
``dv/tests.list`` unless its row says otherwise.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``reg_reset``
     - reset values of every BAR0 register, the MSI-X table and PBA, and the
       firmware ID and CFG registers, starting in the first cycle after reset
   * - ``reg_access``
     - read back of AQA, ASQ and ACQ with reserved bits, byte enables,
       read-only registers, CC stored while disabled, MSI-X table read back,
       a doorbell while disabled is ignored
   * - ``enable_disable``
     - enable, traffic, CC.EN cleared, enable again with new admin queues,
       CC.MPS 1 sets CSTS.CFS and the next reset clears it
   * - ``admin_queues``
     - Create and Delete I/O CQ and SQ with every error status in check
       order, two SQs on one CQ, the highest queue identifier, a recreated
       pair of two entries
   * - ``features``
     - Set and Get Features 01h, 07h, 08h and 09h, invalid values, the save
       bit, SEL, and forwarded admin commands
   * - ``admin_fw_abort``
     - firmware completes a forwarded admin command with Command Abort
       Requested, which the controller itself never gives on the admin queue,
       and the CQE must carry it
   * - ``io_basic``, ``io_basic_4k``
     - Write then Read of 1 block up to 128 KiB over two queues, with PRP1
       only, PRP1 and PRP2, lists and chained lists, 512 and 4096-byte blocks
   * - ``io_prp``
     - long reads and writes through lists that chain at their last entry
   * - ``io_other``
     - Flush, Write Zeroes, Compare that matches and that fails
   * - ``opcode_formats``
     - Flush and an unknown opcode on each block size, metadata layout and
       PI type
   * - ``compare_layouts``
     - Compare with PRP1 on a page boundary in each PRP layout, and Compare
       with only SGL1 under PSDT 01b and 10b
   * - ``io_errors``
     - invalid namespace, inactive namespace, LBA out of range and overflow,
       MDTS, unknown opcode, PRP1 not dword aligned, FUSE, PSDT
   * - ``cq_wrap``
     - admin and I/O CQs of 4 and 3 entries that wrap many times
   * - ``wrap_large``
     - admin and I/O queue pairs of 128 entries, each wrapped twice
   * - ``io_random``
     - random mix of all I/O commands over 4 queues of random size, both
       block sizes, random backpressure everywhere, two queues completed by
       interrupt and two by polling
   * - ``slverr_data``
     - SLVERR on a data read (Write) and a data write (Read)
   * - ``list_err_read``, ``list_err_write``
     - SLVERR on the second page of a chained PRP list of a 200-block Read or
       Write, after earlier blocks are under way, and on the first list page.
       Later commands reuse the contexts, so a lost or late backend status
       shows
   * - ``chan_list_err``
     - short reads bind and release every channel, then a Read and a Write
       each lose their first PRP list page on a channel used before. Each
       must complete with the model's status within a bound well below the
       watchdog
   * - ``slverr_fetch``, ``slverr_cqe``
     - SLVERR on an SQ fetch and on a CQE write set CSTS.CFS, and the
       controller reset clears it
   * - ``media_errors``
     - unrecovered read error, write fault and compare failure
   * - ``msix``
     - vector mask, function mask, PBA, one message on unmask for several
       events, changed message data while pending
   * - ``msix_states``
     - CQE events with both masks set and with MSI-X disabled, then exactly
       one message once the vector is deliverable
   * - ``msix_window_edges``
     - writes of all ones past the last table entry, past the last PBA dword
       and at the end of the window read back 0, and the last entry and the
       PBA keep their values
   * - ``sq_full_head``
     - an SQ of 8 kept full at 300 cycles of host latency with 120 commands
       that finish at once (Flush, and Reads that fail their checks). The host
       reuses a slot only once a CQE reports a head past it, so a head that
       moves before the fetch data returns gets an entry overwritten while it
       is read. At least 30 submissions must find the SQ full
   * - ``sq_delete_full``
     - Delete I/O SQ while its CQ of 4 entries is full: the Delete waits
       until the host frees room and completes after all 20 CQEs of its SQ,
       each command completing normally or as aborted by the deletion
   * - ``io_wrr``
     - CC.AMS 001b, feature 01h weights and burst, SQs of all four classes
       under random traffic
   * - ``msix_coalesce``
     - feature 08h with THR 3 and TIME 1, and feature 09h CD on a second
       vector: no message is lost, and a coalesced vector sends no more
       messages than CQEs
   * - ``cq_unreaped``
     - a CQ of 4 entries is not reaped while three other queues run. The
       others must finish and the CQ must hold exactly 3 entries, then it is
       released
   * - ``batch_head``
     - six pairs of entries, each pair fetched by one read whose beats come
       2% of the cycles, the first a Read that fails at decode. Its CQE must
       report a head past its own entry (finding M1 under `Findings`_)
   * - ``cqe_after_data``
     - 12 Reads, one at a time, with write responses after 150 to 300
       cycles. Host memory fails a CQE write that starts while a data write
       waits for its B
   * - ``reset_admin_cq_full``
     - two event completions meet the one free entry of an unreaped 2-entry
       admin CQ, with 0 to 15 cycles between the events, and CC.EN is
       cleared. The reset must finish every time
   * - ``pi_type1``, ``pi_type2``, ``pi_type3``
     - insert, strip, overwrite, check and pass, wrong reference tag,
       masked application tag, check disable, Compare and Write Zeroes with
       PRACT, over PI first and last, 8, 16 and 20-byte metadata, extended
       and separate
   * - ``pi_corner``
     - Type 2 write with a mismatching reference tag and LBATM clearing bits,
       Type 1 ILBRT not equal to SLBA, guard over metadata before a last PI
   * - ``pi64_smoke``
     - one 64-bit guard Type 1 namespace of 4 KiB blocks with 16 bytes of
       extended metadata and STS 16: Write with PRACT, Read with PRACT and
       without it under PRCHK 7 and STC, and Write Zeroes with PRACT read back
       with every check
   * - ``cc_reset_traffic``
     - CC.EN cleared while the backend holds every status, with at least 200
       commands holding a context in the large build and all 32 in the small
       one (the test fails below that). They are counted on the backend port
       as descriptors accepted minus statuses returned. Fetched entries minus
       CQEs would also count entries that wait for a context. No CQE, data
       write or message starts after both halves of the write are accepted,
       the backend is aborted, CSTS.RDY falls, and traffic runs again after a
       new enable
   * - ``reset_enable_early``
     - CC.EN 1 written during a controller reset while the backend holds its
       abort acknowledgement for 1,200 cycles. The write is taken 3 to 2,100
       cycles after the write of CC.EN 0, from back to back through the hold
       and the release to the clearing of the units and past the end of the
       reset. CC must read back as written, and CSTS must read RDY 1 and CFS 0
       1,020 cycles after the acknowledgement (or 20 cycles after the write,
       if later). The new admin queues must serve, and I/O queue 1 must be
       created again. At least 6 of the 16 writes must be taken before the
       acknowledgement or right after a read of RDY 1, so during the reset
   * - ``block_reset``
     - ``rst_n`` alone in mid-traffic while the peers keep their state, the
       flush and abort handshakes, a register read in the first cycle after
       the reset, and traffic after a new enable
   * - ``shutdown``
     - CC.SHN 01b under traffic: SHST goes 01b then 10b, every fetched
       command completes, one flush-all descriptor, SHN 00b clears SHST
   * - ``shutdown_delete_sq``
     - SQ 1 holds 10 unfetched Flushes behind 3 Reads that fill its CQ of 4.
       Delete I/O SQ 1 must wait, then CC.SHN 01b is written. The Delete must
       complete with Command Sequence Error (0h/0Ch, DNR either way) before
       SHST reaches 10b, exactly one flush-all is sent, and after the host
       frees the CQ the 10 entries stay unfetched, because the SQ was kept
   * - ``reset_first_access``
     - BAR0 accesses that start 0, 1, 2 and 3 cycles after ``rst_n`` rises
       (CAP, VS, a write and read back of AQA, the firmware ID and CSTS). Then
       two controller resets on a running controller: as soon as CSTS.RDY
       reads 0, doorbells of the admin SQ, SQ 1 and CQ 1 are written (first
       reset only) and CC.EN is set at once with new admin queues, whose
       entries carry CID FFFFh. RDY must be 1 twenty cycles after the enable,
       no entry may be fetched because of the old doorbells, and traffic
       runs again
   * - ``stage_starvation``
     - seven queues keep two writes of 16 blocks of 512 + 8 bytes each in
       flight while the backend takes write data in a quarter of the cycles.
       After 4,000 cycles an eighth queue writes 4,096 + 8 byte blocks, two a
       command, one command at a time. Each such write must complete within
       36,784 cycles of its submission (see below), and every command must
       complete
   * - ``ns_format_sweep``
     - 8 rounds, each giving four namespaces a new format (512 or 4,096 data
       bytes, metadata 0 or 8 to 64 bytes, extended or separate, PI type 0
       to 3, first or last), then 24 random Reads, Writes, Compares and
       Write Zeroes with random PRACT, PRCHK, tags and buffers. In 60% of
       the 4,096-byte formats the guard is 64 bits, with 16 to 64 bytes of
       metadata, STS 0 to 48, a random LBSTM, random STC and storage tags,
       and random CDW3 bits that the format ignores. Some host
       blocks and media blocks are spoiled, some carry another storage tag,
       some commands reach the transfer limit, and FMT writes with a size,
       PIF or STS that is not allowed, or with the 64-bit guard on 512-byte
       blocks, must be ignored. LBSTM must read back
       as written. Host memory and media are checked after every round
   * - ``meet_sq_doorbell``, ``meet_cq_doorbell``, ``meet_msix_table``,
       ``meet_msix_function``, ``meet_delete_sq``, ``meet_fw_cpl_reset``,
       ``meet_fw_cpl_delete_sq``, ``meet_fw_xfer_reset``, ``mbox_xfer_init``
     - requests that meet on one queue, vector or firmware completion, see
       below
   * - ``reset_cc_sweep``, ``reset_rst_hold``, ``reset_shutdown_idle``
     - resets that meet traffic or an early access, see below
   * - ``reset_held_port``
     - nine rounds, each ended by CC.EN cleared and a new enable: 12 Reads of
       16 blocks with ``m_axi_awready`` held low, 12 Writes of 16 blocks with
       ``m_axi_arready`` held low, or a 4 KiB firmware transfer started 30
       cycles before the CC write with both held low. The hold starts 5 to 40
       cycles before the CC write and ends 100 cycles after it, and every mode
       must have a request held at the write. The memory's reset check must
       stay quiet, no host transaction or message may be open when RDY reads
       0, and the held transfer must read BUSY 0 and ERROR 1
   * - ``rst_stale_resp``
     - ``rst_n`` low for 2 to 6 cycles in four rounds, alternately while 8 or
       more reads of 16 Writes are open (200 to 400 cycles of read latency)
       and while 4 or more writes of Reads of 32 blocks are open (200 to 400
       cycles of write response latency). The memory returns responses of
       those transactions after ``rst_n`` rises and raises
       ``m_axi_flush_ack`` 300 to 400 cycles later. At least one such
       response must be taken in each round, the block must drop them, and
       traffic runs after each new enable
   * - ``mbox_xfer_reset_end``
     - 24 rounds of a 4 KiB transfer of a forwarded command with a 64 KiB
       PRP or SGL buffer, at a random offset, and CC.EN cleared 0 to 200
       cycles after the start. Two rounds in three go to the host with 300 to
       600 cycles of write response latency and the rest come from it with
       300 to 600 cycles of read latency. Firmware acknowledges at once or up
       to 800 cycles later. Once RDY reads 0, BUSY must be 0, and ERROR clear
       needs IRQ_STATUS.XFER and, from the host, the data in the region.
       XFER_STATUS must read the same 1,000 cycles later and after the next
       enable, and at least one transfer must be cut short
   * - ``payload_sizes``
     - writes and reads under each ``cfg_mps`` and ``cfg_mrrs`` from 0 to 5,
       each set while the controller is disabled, over 512-byte blocks and
       4,096-byte blocks with 8 bytes of extended metadata
   * - ``ns_table``
     - NSZE and FMT of every namespace read back through ``s_fw``, FMT writes
       with MS 4, 13 or 68 or with PIT set and MS 0 are ignored, and commands
       after an ignored write keep the earlier format
   * - ``doorbell_invalid``
     - SQ tail doorbells of the queue size or more leave the entry unfetched
       until a valid tail, CQ head doorbells of the queue size or more or past
       the last posted entry and doorbells of queues that do not exist are
       ignored, then 40 commands wrap the CQ of 8 entries
   * - ``shutdown_cancel``
     - CC.SHN 01b then 00b while fetched commands run: SHST reads 00b at
       once, the fetched commands complete and no other entry is fetched.
       Then the same while the backend holds the flush-all, and traffic after
       a new enable
   * - ``abort_states``
     - Abort of a Read not yet fetched (behind a full CQ), fetched but not yet
       at decode (300 cycles of host latency), a Write waiting for a channel
       while eight long writes hold every channel, a Read moving data, a
       command already completed, a CID not in use, an SQ that does not exist
       and one above ``NumIoq``. The first three must be aborted (0h/07h,
       Abort DW0 0, one cancel for the Write and none of its data), the rest
       not (DW0 1)
   * - ``abort_limit``
     - four Aborts armed on unfetched Reads, a fifth gets Abort Command Limit
       Exceeded and its target completes normally, the four targets are
       aborted once fetched, and a new Abort can be armed afterwards
   * - ``abort_admin``
     - four AERs outstanding and three rounds of four Aborts with SQID 0
       aimed at them: each completes at once as not aborted, and admin
       commands still run (plan review case C4)
   * - ``abort_meet``
     - an Abort against the doorbell of its target, see below
   * - ``abort_delete_sq``
     - Delete I/O SQ of the SQ of an armed Abort whose Flush target waits
       behind a full CQ: the target completes with Command Aborted due to SQ
       Deletion, the Abort as not aborted, and the Delete with Success
   * - ``abort_write_cancel``
     - a Write waiting for a channel is aborted while the backend returns
       statuses 3,000 cycles late and 40 Flushes claim contexts. One cancel,
       no data of the Write, no descriptor on its tag before its status, and
       the Write completes with 0h/07h only after that status (plan review
       case R2). Only the small build, with 32 contexts, is sure to hand the
       Write's context to a Flush if it were freed early
   * - ``aer_limit``
     - four AERs wait, a fifth gets Asynchronous Event Request Limit
       Exceeded, events of four types complete the four in order
   * - ``aer_doorbell``
     - events from a doorbell of a queue that does not exist and from an SQ
       tail and CQ head of the queue size or more or past the last posted
       entry, masking until AER_UNMASK, the first event kept while no AER
       waits, then the error log
   * - ``aer_firmware``
     - AER_EVENT of every type with junk in the reserved bits, masking, the
       first event of a type kept, the lowest pending type first, and an
       unmask of a type that is not masked
   * - ``aer_admin_cq``
     - admin CQs of 2 and 4 entries with four AERs outstanding: Create and
       Delete I/O queues still run, and event completions and a Get Features
       wait while the host does not reap the admin CQ (plan review case C1)
   * - ``aer_grant_race``
     - an AER completion against an admin pick with an admin CQ of 2
       entries, at 49 offsets, which reaches ``c_grant_zero`` (see
       `Cover points`_)
   * - ``shutdown_err``
     - CC.SHN 01b with three AERs and two Aborts armed on unfetched Reads:
       SHST reaches 10b, one flush-all, the Aborts complete as not aborted,
       and neither the AERs nor the Reads complete, even after an event
       (plan review case R4)
   * - ``error_log``
     - ERROR_COUNT and all 16 entries after enable, after 10 errors one at a
       time (logged in completion order), after 70 random errors and invalid
       doorbell registers and values from two queues (the ring wraps), and
       across a controller reset, which keeps the log
   * - ``error_log_fields``
     - NSID, LBA and location of errors one at a time on a namespace of 2^40
       blocks: failing blocks that carry into the upper half of the LBA or
       lie past block 255, an SLBA with upper bits set, checks failed at
       decode, a Flush with NSID FFFF_FFFFh, firmware's I/O command, an
       admin check and an invalid doorbell
   * - ``err_reset``
     - CC.EN cleared and then ``rst_n`` alone with four AERs and four Aborts
       outstanding: no completion after either reset, four new AERs and four
       new Aborts fit, no event or mask survives, the first access after
       ``rst_n`` is accepted, and ``rst_n`` clears the error log
   * - ``error_log_random``
     - 24 batches of 4 to 11 errors over three queues, each batch checked
       entry by entry against the model with every field (count, SQID, CID,
       status and phase, location, LBA, namespace, specific information and
       the reserved dwords). The mix holds guard, application tag and
       reference tag errors at block k of Reads and Writes of a Type 1
       namespace, unrecovered reads and write faults at block k, PRP data
       and list faults, SGL faults of every kind, every row of the
       Parameter Error Location table, firmware-completed errors and invalid
       doorbells. Some batches add Reads and Writes aborted at decode or
       aborted by the deletion of their SQ, which wait behind a full CQ
   * - ``abort_sgl``
     - SGL Reads and Writes aborted before they are fetched (no backend
       descriptor), and an SGL Write and Read aborted while eight long writes
       hold every channel: one cancel each, no data or credit, the status
       taken before the completion, and no backend command left without its
       status
   * - ``sgl_rst_n``
     - ``rst_n`` alone with up to 100 SGL commands in flight, the first
       access in one of the three cycles after the release, then 40 SGL
       commands. No read or write may reach a buffer, segment or queue page
       of the old traffic after the release
   * - ``abort_write_cancel_pool``
     - ``abort_write_cancel`` with statuses 12,000 cycles late and
       ``NumIoCtx`` + 32 Flushes over four queues, so the backend must hold
       exactly ``NumIoCtx`` commands at once in both builds, which would hand
       out the Write's context again if it were freed early
   * - ``abort_sgl_meet``
     - ``abort_meet`` with a Read or Write of one to four blocks through a
       random SGL as the target, swept over 100 offsets, and both outcomes
       seen for each kind
   * - ``abort_after_mbox``
     - mailbox transfers, then an Abort of a command that has completed,
       which must end as not aborted
   * - ``mbox_identify``
     - Identify CNS 00h for every NSID from 0 to ``NumNs`` + 1 and
       FFFF_FFFFh, CNS 01h and 02h, CNS 02h at FFFF_FFFEh and CNS 03h, each
       into a 4 KiB buffer at a random dword offset. MDTS, ACL, AERL, NN and
       SGLS are also read back from host memory
   * - ``mbox_get_log``
     - three I/O commands fail, then the Error Information log is read
       whole, in part at an offset and past its end, and an unserved log
       page is asked for. The log bytes in host memory must equal what
       firmware read from ERROR_LOG, and each failed command must have an
       entry with its SQID, CID and status
   * - ``mbox_h2c``
     - host data for firmware of 4 bytes to 4 KiB at random offsets, as
       Firmware Image Download on the admin queue at random image offsets
       and as the vendor-specific write (opcode 81h) on two I/O queues, then
       an SGL refused while SGLS is 0 and two unknown I/O opcodes. The bytes
       that reached firmware must equal what the host wrote, and the
       vendor-specific write must return the sum of its dwords in DW0
   * - ``mbox_h2c_sgl``
     - the vendor-specific write through an SGL data block or a last segment
       of up to three blocks, with SGLS 000F_0001h
   * - ``mbox_xfer_split``
     - Identify, the vendor-specific write and Firmware Image Download moved
       in requests of 1,000 and 508 bytes, which end inside pages and beats.
       Each command must take exactly the number of requests its length
       needs
   * - ``mbox_xfer_slverr``
     - one 16-byte line of the buffer answers with SLVERR, on Identify to the
       host and on the vendor-specific write and Firmware Image Download from
       it, in requests of 1,024 bytes
   * - ``mbox_out_of_order``
     - 40 commands, most of them forwarded, which firmware takes eight at a
       time and completes in random order after random delays. The order of
       completion must differ from the order of submission
   * - ``mbox_fwd_stall``
     - firmware stops serving while a quarter of the I/O contexts and 4
       admin contexts wait in the forward queue (FWD_COUNT must show them).
       64 reads on the same SQ and on another must take at most 1.25 times
       the cycles they took with nothing waiting, plus 500
   * - ``mbox_irq``
     - the test plays firmware: FWD, XFER, DROP and RESET set whatever the
       enable, ``fw_irq`` follows the enabled bits, write one to clear, the
       forwarded entry equals the host's, pops of an empty queue, refused
       transfers (stale epoch, length 0, past the buffer, a second start
       while BUSY, which leaves the running one alone), dropped
       completions (stale epoch, tag not waiting, second completion),
       RESET_CAUSE and EPOCH across a reset
   * - ``mbox_ack_timeout``
     - firmware never writes RESET_ACK. RDY must fall 65,536 cycles after
       the reset starts and not before, with RESET_CAUSE.TIMEOUT set
   * - ``mbox_reset_late``
     - plan review case R5, see below
   * - ``mbox_block_reset``
     - ``rst_n`` alone while firmware moves data for 16 commands. The first
       ``s_fw`` access starts with the release or one cycle after it, and
       IRQ_STATUS, IRQ_ENABLE, EPOCH, RESET_CAUSE, FWD_COUNT, FWD_HEAD,
       XFER_STATUS, CPL_TAG, XFER_TAG and XFER_LEN read 0. No host write may
       start after the reset, and firmware and traffic start again after the
       next enable
   * - ``mbox_shutdown``
     - CC.SHN while firmware holds five forwarded commands. SHST stays 01b
       until firmware completes them, and RESET_CAUSE.SHN is set
   * - ``mbox_fwd``
     - a directed test in which the test plays firmware and rejects every
       opcode
   * - ``mbox_xfer``
     - the test plays firmware and moves data of a forwarded command over a
       PRP list of scattered pages in both directions, checked against host
       memory, and makes refused starts
   * - ``perf_latency``
     - doorbell to first backend descriptor on an idle controller, one-block
       Reads and Writes of 512 and 4,096 bytes at 10, 50 and 300 cycles of
       host read latency, counted at the ports from the later of the AW and
       W handshakes of the tail doorbell to the descriptor's handshake, less
       the cycles from the fetch's AR handshake to its first R beat
   * - ``perf_read``, ``perf_write``, ``perf_read_pi``, ``perf_write_pi``
     - 4 KiB commands, 32 in flight over 4 queues, 300 cycles of host
       latency; the PI variants strip Type 1 PI on reads and check and pass
       it on writes
   * - ``perf_append``
     - ``perf_write_pi`` as Zone Appends: 4 KiB blocks with 8 bytes of Type 1
       PI, PRCHK 111b and PIREMAP set, each queue filling a zone of 4,096
       blocks of its own, every allocation answered after 0 to 200 cycles.
       Every append must succeed, and the stream must keep 85% of 16 bytes a
       cycle
   * - ``sgl_types``
     - SGL1 as a data block, one last segment of many data blocks, segments
       chained to a last segment, a last segment of one descriptor alone and
       at the end of a chain, data blocks of length 0, bit buckets and an SGL
       longer than the transfer, on 512 and 4,096-byte blocks, with Write,
       Read and a Compare that matches
   * - ``sgl_chain_pages``
     - chains of 2 to 9 descriptors a segment, every segment across a 4 KiB
       boundary, a segment of 256 descriptors and one data block a segment
   * - ``sgl_bucket``
     - bit buckets at the start, middle and end of a read, several inside
       one block and one covering the whole read, and a Type 1 read whose
       block with a bad guard lies wholly in a bucket, which must still fail
       with Guard Check Error
   * - ``sgl_meta``
     - PSDT 01b and 10b with separate metadata (16 bytes, no PI), extended
       Type 1, separate Type 2 on 4,096-byte blocks, separate Type 3 with 16
       bytes and separate Type 1 with PI first, each written with host PI or
       PRACT 1, read back with checks, and compared
   * - ``sgl_err_read``, ``sgl_err_write``
     - one 8-block command over four or more segments for each of these
       faults: Keyed, Transport, reserved and vendor types, nonzero subtypes
       of a data block and of a segment descriptor, a segment descriptor that
       is not last, a segment descriptor in a last segment, segment lengths
       of 0 and not a multiple of 16, an SGL too short, a bit bucket in a
       Write and in a Compare, a bad MPTR descriptor type, a short MPTR
       descriptor, SLVERR and DECERR on a segment read, SLVERR on the MPTR
       descriptor, SGL1 of a bad type, a Keyed data block of length 0, an
       error response on the last descriptor of the last segment, a bad type
       there, and an error response inside a data block. Faults in the third
       segment fail a block in the middle, so the blocks before it must
       reach the media or the host. A clean command follows
   * - ``sgl_random``
     - 100 random SGL and PRP Reads, Writes and Compares over 4 queues and
       four namespaces (512 and 4,096 bytes, separate metadata, extended
       Type 1 with PRACT), random plans with both PSDTs, random page
       crossing, host latency of 10 to 400 cycles and backpressure
       everywhere. Half the seeds draw MPS and MRRS from 128 to 4,096 bytes,
       and so do those of ``sgl_err_random``
   * - ``sgl_err_random``
     - 80 Reads and Writes over 4 queues, 40% of them with a random SGL fault
       of the list above, on 512 and 4,096-byte blocks and separate
       metadata, with host latency, backpressure and SLVERR or DECERR by seed
   * - ``sgl_data_window``
     - an error response 76 bytes before the end of block 3 of an 8-block
       Read and Write, with data blocks of 374, 416 and 512 bytes, three a
       segment and all in one segment
   * - ``sgl_prec``
     - 32 alternating 8-block Reads and Writes, each with an error response
       inside a data block of block 1 to 6 and a descriptor type fault in a
       later data block that starts in the same block, with data blocks of
       96 to 160 bytes, 1 to 6 a segment and random host latency. The SGL
       status must win whichever comes first (interface specification,
       Status precedence)
   * - ``xfer_fail_order``
     - a Write, Compare and Zone Append with PRCHK 111b whose block 0 fails
       its PI check, with block 0 and maybe a few more in PRP1's page and the
       rest behind a PRP list page that answers SLVERR or DECERR, on 512 +
       16 separate Type 2 (NLB 12 at page offset 3,324, then random) and 4
       KiB + 16 with the 64-bit guard. The same as SGL Writes and Compares on
       extended Type 1 namespaces (4 KiB + 8, NLB 6, block 0 alone in the
       first segment, then random), where the last segment's read fails.
       Each must complete with block 0's PI status within 20,000 cycles
   * - ``sgl_cancel_done``
     - Reads of 2 to 8 blocks on extended 4 KiB + 8 whose last block starts
       in a data block and ends in a Transport Data Block of the last
       segment, 1 to 4,103 bytes long, against a backend that answers in 1
       to 4 cycles and is always ready, then six with a backend of 300 to
       600 cycles. The backend's late cancel check must stay quiet, and
       every Read must complete with SGL Descriptor Type Invalid
   * - ``sgl_cc_reset``
     - CC.EN cleared with up to 100 SGL Reads and Writes in flight on chains
       of short data blocks at 100 to 400 cycles of host latency, checked as
       in ``cc_reset_traffic``, then 40 SGL commands after the new enable,
       each checked in full
   * - ``sgl_tiny``
     - logical blocks cut into data blocks of 1 to 16 bytes, with bit buckets
       on the reads, plain and with extended Type 1 metadata
   * - ``sgl_r3``
     - plan review case R3, see below
   * - ``perf_sgl_read``, ``perf_sgl_write``
     - ``perf_read`` and ``perf_write`` with SGL1 a data block of 4 KiB
   * - ``perf_short``
     - 800 one-block Reads and Writes over four queues at 20 cycles of host
       read latency, checked against the model, at least 85% of 16 bytes a
       cycle, and one channel load per command (transfer engine notes,
       Binder rate)
   * - ``bind_stress_reset``, ``bind_stress_abort``, ``bind_stress_mbox``,
       ``bind_stress_delete``, ``bind_stress_mix``
     - short PRP and SGL commands that drive the channel binder against
       resets, Aborts, mailbox transfers and Delete I/O SQ (transfer engine
       notes, Binder stress)
   * - ``queue_16m_cross``
     - an I/O CQ and an I/O SQ across 16 MiB boundaries in host memory, where
       the queue address must carry into the upper bits
   * - ``fetch_rr_group``
     - SQ 2 kept busy, then SQ 6 of the same arbitration group rung, which
       must be fetched before SQ 2 runs dry
   * - ``be_flush_fields``
     - Flush mixed with Reads and Writes, and every Flush descriptor has 0 in
       the fields that Flush does not use
   * - ``chan_reload``
     - a read on SQ 1 and a second read on SQ 2 rung a cycle later each
       round, so that channel 0 is loaded again soon after its release
   * - ``sgl_meta_page_end``
     - separate metadata of SGL Reads and Writes placed so that the metadata
       of one block ends exactly on a 4 KiB boundary
   * - ``unit_dma``, ``unit_pi``, ``unit_fifo_ram``
     - the unit testbenches of ``pln_dma``, the block pipe and
       ``pln_fifo_ram``, seeds 1 and 2 (DMA, data path and command path
       notes)
   * - ``unit_xfer``, ``unit_xfer_sgl``, ``unit_xfer_fair``
     - the unit testbenches of ``pln_xfer``: PRP commands, SGL commands and
       the share of host reads among channels, seeds 1 and 2 (transfer engine
       notes)
   * - ``unit_xfer_walk``
     - the unit testbench of the walk engine alone, with channels released
       and initialised while they are in its pipeline, seeds 1 and 2
       (transfer engine notes)
   * - ``walk_w1_write``, ``walk_w1_read``
     - walk engine case W1, see below
   * - ``walk_w2_r3_held``
     - R3 Reads and Writes (4 KiB blocks in sixteen 256-byte data blocks,
       512-byte blocks in sixteen 32-byte ones) on two queues, four at a
       time, while 128 KiB PRP transfers on a third queue hold the block
       pipe, at 10 to 40 cycles of host latency
   * - ``walk_w2_many``
     - 120 SGL Reads and Writes over 8 queues, 16 in flight, in data blocks
       of 8 to 96 bytes with some of length 0, bit buckets in the reads and
       2 to 40 descriptors a segment, on 512 and 4,096-byte blocks and
       separate metadata with both PSDTs. Every third group of 20 commands
       runs with slow backend write data and media reads, so staging fills
       and the walks fill their segment queues
   * - ``walk_w2_reload``
     - 600 Reads and Writes of one or two 512-byte blocks over 4 queues, 16
       in flight, at 0 to 2 cycles of host latency, PRP and SGL with and
       without separate metadata, a fifth of them with a bad SGL1 or first
       descriptor, so channels are released and loaded again quickly
   * - ``walk_w3_list_end``
     - PRP lists whose last entries sit in qwords 480 to 511 of a list page,
       ending at qword 511 or chaining there, Reads and Writes at 0 and 300
       cycles of host latency with every beat offered at once, one at a time
       and then four at a time on four queues. A list read of any page that
       is not a list page fails the test, and at least one list read must
       cover qwords 504 to 511 in one burst
   * - ``walk_w4_meta``
     - walk engine case W4, see below
   * - ``list_err_grant``
     - 220 PRP Reads and Writes of up to 64 blocks of 512 bytes or 32 of
       4 KiB over four queues, 48 in flight (20 in the small build), with
       slow backend write data and media reads, so staging is busy and a
       Read gets its blocks granted one at a time. A fifth of the Reads and
       a fifth of the Writes with a PRP list lose one used list entry to
       SLVERR or DECERR, mostly from the second 64-byte group of entries on
       (``+read_fail`` and ``+write_fail`` set the percentages, and
       ``+inflight`` the number in flight). Every command must complete
       within 20,000 cycles plus 4 cycles for every beat of host data that
       the open commands hold at the last submission, because the slow
       models keep the pipe well below a beat a cycle
   * - ``sgl_fail_later``
     - SGL Writes on an extended 4 KiB + 8 Type 1 namespace whose SGL goes
       bad inside block 5 to 7 of 8 to 12 blocks: SGL1 a Segment to a data
       block that ends inside that block and a Segment or Last Segment
       pointer, then one descriptor of type 4h, 5h, 6h or Fh, a nonzero
       subtype, a segment descriptor in a last segment, or a data block
       that still ends inside the block. Each kind runs alone, after a guard
       error in block 0 and after one in a later block before it, beside
       correct PRP and SGL Writes and Reads. Then 120 Writes of 1 to 32
       blocks on two queues, 12 in flight, half of them such SGL Writes with
       random pieces and half of those with an earlier guard error. Each
       Write must deliver exactly the blocks before its first failing block,
       that block flagged, and nothing after it

The names ``slverr_list_read``, ``slverr_list_write`` and ``sq_full`` also
select ``list_err_read``, ``list_err_write`` and ``sq_full_head``.

``walk_w1_write`` fails block k of an SGL Write of 3 to 8 blocks in data
blocks of an eighth or a sixteenth of a block, at a piece after the block's
first one: SLVERR on a data line, a guard error (extended and separate
Type 1), a bad descriptor type, an SGL that ends inside the block, a segment
descriptor in mid-segment and SLVERR on the descriptor. Each kind runs at
three host latencies, alone and beside 128 KiB transfers on another queue.
The testbench watches ``be_wr`` and requires blocks 0 to k-1, block k with
``be_wr_err`` and nothing after it (for a descriptor read error block k or
an earlier block that the failed read also described). At least one failing
write must have had reads of a later block started. ``walk_w1_read`` runs
the descriptor faults on Reads. Both end with sixteen 4 KiB-block commands
on every channel, which need more staging pages than there are and so stall
if a failed command kept pages. Every command has 100,000 cycles to complete.
After every round, once the controller is idle, all 112 data pages of
staging must be back in the free list of ``pln_stage`` within 2,000 cycles.
No port shows the free pages, so the testbench reads the list's count.
On a copy of ``pln_stage`` that keeps the pages of discarded blocks out of
the free list, ``walk_w1_write`` (small build, seed 231) failed this check
from round 30 on, with 110 of 112 pages free, while the test without it
passed.

``walk_w4_meta`` places a bad descriptor (Keyed, Transport, reserved,
vendor, a nonzero subtype, a Bit Bucket in a Write, or a segment
descriptor) right after the data block that ends block k-1, in the same
segment, with separate metadata at MPTR (PSDT 01b, and PSDT 10b in a
quarter of the commands). The status must be SGL Descriptor Type Invalid or
SGL Segment Descriptor Invalid at block k, which the test asserts against
the model first, and the error log is read after every dozen failures. In
one round of seven k is the block count and the command must succeed.
Writes are watched on ``be_wr`` as in W1.

64-bit guard format
~~~~~~~~~~~~~~~~~~~

These tests build their host and media PI with their own CRC-64/NVME and tag
rules, in ``dv/tests/test_pi64.svh``. Every directed command also states the
status that its case needs, and the test fails when the model expects another
one, so a case that stops reaching its check is seen. PI that the controller
generates (PRACT 1 and Write Zeroes) is read from the backend media and
compared with the same rules, and a directed Read that passes must leave the
media bytes of each block in the host buffer, without the PI when it was
stripped. Host memory and media are compared with the model after every
format change.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``pi64_formats``
     - 13 rounds of metadata sizes 16 to 64 bytes in steps of 4, each on four
       namespaces of 4,096-byte blocks with the PI first and last, extended
       and separate, Types 1 to 3 and STS 0, 8, 16 and 40: Write, Read,
       Compare and Write Zeroes with PRACT 0 and 1, a Compare with one wrong
       byte, and a read of Write Zeroes without PI that must fail its guard
   * - ``pi64_g1``
     - plan review case G1: Type 1 Writes and Reads with PRACT 1 on 4 KiB
       blocks and 16 bytes of metadata, extended and separate, 64-bit guard
       namespaces (insert and strip) beside 16-bit guard ones (overwrite and
       pass), two to eight blocks through PRP2 as a page, a PRP list, a
       chained list and SGLs with PSDT 01b and 10b, on two queues at once.
       Then 32 blocks with their metadata pass the transfer limit and 33 do
       not, and Write Zeroes of 40 blocks passes it but not the Type 1 tag
       check
   * - ``pi64_prchk``
     - every PRCHK value with STC 0 and 1 against a wrong guard, application
       tag, reference tag, storage tag and all four, on reads and writes of
       four formats of 4,096-byte blocks (STS 8 to 47), differences inside
       and outside LBATM and
       LBSTM, a Type 2 write whose first reference tag is wrong while LBATM
       hides a wrong application tag, and a later check in an earlier block
       that wins over a guard error in the next one
   * - ``pi64_sts``
     - STS 0, 1, 16, 32, 47 and 48 with generated and host storage tags
       checked under LBSTM, STC 0 and PRCHK 101b that skip the check, a
       reference tag that wraps to 0 inside a command (Type 1 from SLBA
       2^R - 2, Type 2 from all ones), and the Type 1 decode check on the low
       R bits of SLBA only
   * - ``pi64_disable``
     - application tag FFFFh on Types 1 and 2, and on Type 3 with the
       reference bits all ones and a storage tag that is not, or one bit
       short, with STS 0, 16 and 48 and a 16-bit guard Type 3 beside them,
       reads and writes under PRCHK 0 and 7
   * - ``pi64_mixed``
     - four rounds of 60 random commands on one queue over namespaces of both
       guard formats, random metadata, PI position, STS and LBSTM, with
       random PRACT, PRCHK, STC, masks, Type 2 reference tags that wrap, one
       wrong field in a quarter of the commands, PRP and SGL layouts, and
       random CDW2 and CDW3 bits that must be ignored, seeds 306 and 309
   * - ``pi64_check_errors``
     - guard, application tag, reference tag and storage tag errors alone in
       the first, a middle and the last block of Reads and Writes on four
       64-bit guard formats of 4,096-byte blocks (Types 1 to 3, STS 8 to
       40), then two, three or
       four wrong fields in one block, where the first in check order must
       win
   * - ``pi64_straddle``
     - a guard error in every block of Reads and Writes with the PI at dword
       0, 1, 2 and 3 of a media beat (placed last in 16 to 28 bytes) and
       moving across host beats (placed first in 20 to 32 bytes of extended
       metadata), with the wrong bit in either half of the guard
   * - ``pi64_fmt_limits``
     - plan review case G2: FMT writes at and past each limit read back
       against ``pm_ns_fmt_readback`` (STS 0, 1, 47 and 48 taken, 49, 64 and
       127 ignored, STS 1 and 8 on the 16-bit guard, PIF 01b and 11b,
       metadata of 8, 12 and 16 bytes under the 64-bit guard, PIF 10b on
       512-byte blocks ignored with and without PI, and the metadata rules
       of the first release), each followed by a Write and a checked Read on
       the format the namespace holds
   * - ``pi64_lbstm_regs``
     - plan review case G3: NSZE, FMT and both LBSTM dwords of every
       namespace read back after reset, after random formats with bits that
       are not listed, and after each LBSTM dword is written, with bits 31:16
       of LBSTM high reading 0 and the spare dword of each namespace and
       offset 0x880 reading 0
   * - ``pi64_wz``
     - plan review case G4: Write Zeroes with PRACT 1 on Types 1 and 2 with
       STS 0, 16, 32 and 48, the PI first and last, 16 and 32 bytes of
       metadata, then Reads with PRCHK 7, with and without STC, with another
       LBAT, storage tag or reference tag, and a Write Zeroes whose reference
       tag wraps to 0
   * - ``pi64_ref_location``
     - the Type 1 decode check of the initial reference tag with STS 0, 4,
       8, 16, 32 and 48 on 4,096-byte blocks and on a 16-bit guard
       namespace, for Reads, Writes, Compares and Write Zeroes at SLBAs with
       bits 47:32 set: a wrong bit in tag field bits 47:32 alone must log
       location 000Ch, one in bits 31:0 or in both halves 0038h, a CDW3 of 0
       fails where bits 47:32 hold reference tag bits, and storage tag bits,
       PRCHK bit 0 clear, STS 48, a Type 2 namespace and the CDW3 of a
       16-bit guard command must pass decode
   * - ``pi64_write_fault``
     - Writes whose block k fails one check while the media has a write
       fault at block k, at a block before k or after it, on two 64-bit and
       two 16-bit guard formats: a fault at or after k must give the check
       status and leave block k and the later ones as they were, and a
       fault at j < k must give Write Fault at block j. Block k must come
       flagged and last on ``be_wr`` either way
   * - ``pi64_modes``
     - each guard format, PI type and PI position with an insert, a strip,
       an overwrite, check and pass and plain pass, a Compare, every PRCHK
       value with STC on STS 8, 40 and 48, and each check error in block 1
       of a Read
   * - ``perf_read_pi64``, ``perf_write_pi64``
     - ``perf_read_pi`` and ``perf_write_pi`` on a 64-bit guard namespace
       with 16 bytes of Type 1 PI, stripped on reads and checked and passed
       on writes, at least 85% of 16 bytes a cycle

The tests from ``pi64_check_errors`` to ``pi64_wz`` are in
``dv/tests/test_pi64_err.svh``, and the three after them in
``dv/tests/test_pi64_rules.svh``. They use the same PI helpers. In
``pi64_check_errors`` and ``pi64_straddle`` the model must fail the block
that the case spoiled, and the CQE must carry the check status with DNR
clear. The newest error log entry
must hold the command's SQ, CID, status, NSID and the LBA of that block. A
failing Write must put exactly the blocks before it on ``be_wr``, then that
block with ``be_wr_err``. The media must then hold the host blocks before it
and keep the failing block and every later one as they were filled.
``pi64_write_fault`` makes the same checks, with the LBA of the block that
decided the status and, after a Write Fault, no check of the blocks from the
faulty one on. ``pi64_ref_location`` checks the newest error log entry of
each decode failure, the location field included, and every test here
compares the whole log with the model after each namespace or round.

Dataset Management
~~~~~~~~~~~~~~~~~~

The tests in ``dv/tests/test_dsm.svh`` build each range list in host memory
with the helpers of ``dv/tb/tb_dsm.svh``. Except in ``dsm_mix`` they run one
command at a time, so the testbench can tie what it sees on the backend port
to that command.
Each case states its status, and the test fails when the model expects
another one. A command that reaches the backend must send exactly one
Deallocate descriptor with the namespace, NR in ``be_desc_nlb`` and every
other field 0, and a frame of NR + 1 beats equal to the ranges in list
order with ``be_wr_last`` on beat NR. A failing range flags that last beat.
A list read error or an SGL error flags the last beat too, of NR + 1 beats
or of a single beat, and the frame must be a single beat when the error
comes before any of the list is read (SGL1 a Bit Bucket, an error response
on the first descriptor of the only segment). A command that fails at
decode or has AD clear must send no descriptor and read no byte of the pages
that hold its list or its segments.

The blocks that a list names, and the blocks around them, are filled first
and read back afterwards. Each host byte is checked against the fill while
no successful Deallocate has named the block, and otherwise against the
deallocated pattern of the interface specification (zero data and metadata,
the PI field all FFh where it reaches the host). These checks do not use the
model, so a model that agrees with the design on a wrong pattern is still
caught. Random context attributes, IDR and IDW, and random bits in CDW2 to
CDW5 and CDW12 to CDW15 go with every command, because the controller must
ignore them.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``dsm_ad_clear``
     - AD clear with 16 ranges, a range past NSZE, a range whose sum carries
       out, SLVERR on the list, 256 ranges across PRP2, an SGL list and a
       Type 1 namespace: success, no descriptor, no list read, and every
       block keeps its data
   * - ``dsm_ranges``
     - AD set with 1, 2, 255 and 256 ranges over filled blocks with gaps
       between them, one list on a Type 1 namespace, and NR 24 of a list of
       40, whose last 15 ranges must stay allocated
   * - ``dsm_prp_cross``
     - lists of 1, 64, 256 and 200 ranges from page offsets 4,088, 3,584, 4
       and 1,028, which cross into the PRP2 page
   * - ``dsm_sgl``
     - the list in SGL1 alone, in one last segment of data blocks cut at
       random bytes, in chained segments across 4 KiB boundaries (up to 256
       ranges) and in data blocks of a few bytes. A Bit Bucket as SGL1, over
       a range inside the list and over the last range must fail with SGL
       Descriptor Type Invalid (0h/11h, DNR) and deallocate nothing
   * - ``dsm_field_checks``
     - plan review case D1, see below, and FUSE 01b and 10b, NSID 0,
       ``NumNs`` + 1 and FFFF_FFFFh, an inactive namespace and PSDT 11b,
       alone and two or three at a time, each with its status, DNR and
       location (0001h, 0004h, 0601h, 0018h) in the newest error log entry
   * - ``dsm_range_errors``
     - one failing range first, in the middle or last of 3 to 256 ranges
       (one block past NSZE, an SLBA of all ones, a length of NSZE + 1),
       through PRP and SGL: LBA Out of Range with DNR, location FFFFh, and
       no block of the good ranges deallocated
   * - ``dsm_nsze``
     - plan review case D2, see below
   * - ``dsm_slverr``
     - SLVERR on the PRP1 page and on the PRP2 page of the list, on an SGL
       data block, on the first descriptor of the only segment and on the
       second of chained segments: Data Transfer Error, the last beat flagged
       (a single beat for the only segment), nothing deallocated
   * - ``dsm_rewrite``
     - written blocks deallocated and read back as the pattern with PRACT 0
       and 1, the blocks between the ranges still holding their data, the
       deallocated blocks written again and read back, and blocks
       deallocated before they were ever written, on a plain and a Type 1
       namespace
   * - ``dsm_pi_read``
     - plan review case D3, see below
   * - ``dsm_mix``
     - Deallocates of 1 to 12 ranges, up to three in flight on two queues
       through PRP and SGL, while 120 Reads and Writes of other blocks run on
       two more queues at 10 to 300 cycles of host latency. The deallocated
       region is read back at the end

``dsm_field_checks`` runs plan review case D1. PRP1 of a one-range list is 1,
2 or 3 bytes past a dword, with AD set and clear. The dword-aligned 16 bytes
below PRP1 hold a range of blocks 1 to 4, and the same bytes read from PRP1
name 2^24, 2^16 or 2^8 blocks from LBA 0, all on a namespace of 2^32 blocks.
Every command must complete with PRP Offset Invalid (0h/13h, DNR) and
location 0018h, and blocks 0 to 15 must read back as filled, so a list read
from either address shows.

``dsm_nsze`` runs plan review case D2 on the namespace of 1,000 blocks, one
range a command with up to four ranges of length 0 around it. SLBA 992 with
8 blocks, 999 with 1 and 0 with 1,000 must pass, 993 with 8, 1,000 with 1,
0 with 1,001 and 0 with 10001h (1 in 16 bits) must fail, and so must SLBAs
FFFF_FFFF_FFFF_FFFCh with 8 blocks and all ones with 1 block, whose sums
carry out. Length 0 passes at SLBA 5,000 and at all ones. On the namespace
of 2^32 blocks, ranges of 65,536 and 70,000 blocks and of FFFF_FFFFh blocks
from LBA 1 end exactly at NSZE and must pass, and the same lengths one block
further must fail. The blocks at and around the end of each range are read
back.

``dsm_pi_read`` runs plan review case D3. On Types 1, 2 and 3, with the PI
first and last, it takes 512-byte blocks with 8 and 16 bytes of extended
metadata and 4 KiB blocks with 8 bytes of separate metadata under the 16-bit
guard, and 4 KiB blocks with 16 bytes (extended and separate) and 32 bytes
of metadata under the 64-bit guard with STS 0, 16 and 40. Four blocks are
filled and deallocated, and two of them and two blocks that were never
written are read with PRCHK 111b, STC and a Type 1 reference tag equal to
SLBA, with PRACT 0 and 1. Every read must succeed and return zero data,
zero metadata and the PI field all FFh, which PRACT 1 strips when the
metadata is exactly the PI size.

Zone Append
~~~~~~~~~~~

The directed Zone Append tests are in ``dv/tests/test_zone.svh``,
``dv/tests/test_zone_checks.svh`` and ``dv/tests/test_zone_timing.svh``. They
build each append with their own helpers on top of the PI helpers of
``dv/tests/test_pi64.svh`` and the zone helpers of ``dv/tb/tb_zone.svh``, and
run one append at a time unless a row says otherwise. Every case states its
status, and the test fails when the model, once it has settled the append from
the backend's answer, expects another one.

A watch on the backend ports logs every Append descriptor with the answer,
frame and status of its tag. Beside the model, each append is checked against
what the test itself knows:

- On success DW0 and DW1 must hold the ALBA that the backend gave on
  ``be_alloc``, and on any other status both must be 0. A command that fails
  at decode must send no descriptor, and its newest error log entry must hold
  its status, the location of the failed check, ZSLBA as the LBA and the NSID.
- The descriptor must carry ZSLBA, NLB, FUA, PRACT, PRCHK, the tag field
  (not remapped), LBAT and LBATM as a Write of the same entry would.
- No beat of an append may reach ``be_wr`` before its answer or after a
  failed one, and ``be_alloc_ready`` must stay high from its first high
  cycle after ``rst_n``. A successful append must send NLB + 1 blocks, and
  one that fails at block k exactly k + 1 blocks with block k flagged.
- A successful ALBA range must lie in its zone and overlap no earlier append
  of the test on that namespace.
- The media at ALBA + i must hold host block i, with the PI that the test
  computes itself: the reference tag replaced by (ILBRT + (ALBA & zone mask)
  + i) mod 2^R under PIREMAP on Types 1 and 2, or a generated PI with that
  reference tag under PRACT. Blocks that were not written must read as never
  written (zero data and metadata, the PI field all FFh).
- The blocks are read back with every PI check on (PRACT 0 and, where the
  metadata is the PI alone, PRACT 1), and the host must receive the media
  bytes.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``zone_basic``
     - appends of 1 block, 2 blocks, a random size and the ZASL limit with
       ZASL 0, 2 and 5, on namespaces of 512 and 4,096-byte blocks without
       metadata and with 8 to 64 bytes of extended or separate metadata,
       through PRP1 alone, PRP2, PRP lists (one that chains into a second
       list page), SGLs of equal data blocks two to a segment and random
       SGLs with PSDT 01b and 10b, then six appends of different sizes in
       flight to one zone from two queues, and appends through the shared
       helpers, whose ALBA must equal the backend's answer
   * - ``zone_pi``
     - 24 namespaces in six rounds of four run at once: eight formats
       (512-byte blocks with 8 or 16 bytes of 16-bit guard PI, 4,096-byte
       blocks with 8 bytes, and 64-bit guard PI with STS 0, 8, 16 and 40, the
       PI first and last, extended and separate) each with Types 1, 2 and 3.
       Each namespace takes one append of every legal PIREMAP and PRACT pair
       (Type 1 PIREMAP set, Type 2 both, Type 3 clear) at growing offsets of
       one zone, with random PRCHK and STC, and reads the last one back with
       every PRCHK value
   * - ``zone_remap``
     - plan review case Z4: Type 1 and Type 2 appends with PIREMAP at ALBA
       offsets 0, 1, 9, 40h, F8h, 1F8h, 321h, 3F0h, 7FFh, ABCh and 1234h,
       PRACT 0 and 1, on 16-bit and 64-bit guard formats with STS 0, 32, 40
       (8-bit reference tags that wrap), 47 and 48 (no reference tag), a Type
       1 ZSLBA above 2^32 and Type 2 tags that wrap past FFFF_FFFFh. The reference tag of
       each block is read from the media and compared with a value the case
       states, among them the example of the specification (Type 2, ZSLBA
       1000h, ILBRT 1000h, ALBA 1040h, 8 blocks, tags 1040h to 1047h). Reads
       with the remapped tags must pass with PRCHK 111b and 001b, and a Type
       2 read with the tags a Write would have written must fail with
       Reference Tag Check Error. A Type 1 append with PRCHK 110b and an
       ILBRT that is not ZSLBA must pass and remap from that ILBRT
   * - ``zone_checks``
     - each decode failure alone and two to four at a time, with its status,
       DNR and location: FUSE (0001h), PSDT 11b (0601h), PRP1 offset
       (0018h), LBA range at NSZE, past it and with a sum that carries out
       (0028h), above 128 KiB with ZASL 0 (0030h), the Type 1 initial tag
       against ZSLBA in both guard formats (0038h, and 000Ch for bits 47:32
       alone), ZSLBA inside a zone (0028h), ZASL 1 to 5 on both block sizes
       one block above the limit (0030h) and at it, and PIREMAP clear on
       Type 1 and set on Type 3 (0133h). Metadata does not count towards
       either limit, storage tag bits and PRCHK bit 0 clear must pass, and
       PIREMAP without PI is ignored. 7Dh on a namespace that is not zoned,
       on one whose ZONED was cleared, on an inactive zoned namespace, with
       NSID 0, ``NumNs`` + 1 and FFFF_FFFFh, and on the admin queue must reach
       firmware, send no descriptor and log Namespace 0 and LBA 0
   * - ``zone_status``
     - Zone Boundary Error, Zone Is Full, Zone Is Read Only, Zone Is Offline,
       Too Many Active Zones and Too Many Open Zones from the zone state and
       forced on an empty zone, each answered at once and after 300 to 400
       cycles, on a plain and a Type 1 namespace: the status with its DNR,
       DW0 and DW1 0, no beat on ``be_wr``, no block written and the zone's
       state and write pointer kept. Writes and Write Zeroes off the write
       pointer must fail with Zone Invalid Write, one across the zone end
       with Zone Boundary Error and ones to full, read only and offline
       zones with their statuses, all writing nothing, and reads across and
       above the write pointer must return never-written blocks there
   * - ``zone_errors``
     - a guard error and an SLVERR on host data in the first, a middle and
       the last block of an append, and a reference tag error in a middle
       block, on four namespaces (16-bit and 64-bit guard, Types 1 and 2,
       and no PI for the SLVERR alone): the status, the blocks before the
       failing one written with their remapped tags, the rest never written,
       the write pointer past the whole append, and the next append of the
       zone right behind it
   * - ``zone_alloc_timing``
     - plan review case Z1: one 4 KiB Type 1 append with PIREMAP and PRCHK
       111b on an idle controller, on a 16-bit and a 64-bit guard namespace
       in turn, with the answer every delay from 0 to 60 cycles after the
       descriptor, then after 80, 120, 200 and 400 cycles, and twice held until
       every host read of the append has returned, with no beat on
       ``be_wr`` meanwhile. Each time the ALBA and the media reference tag
       (the low R bits of the ALBA) are checked, and a Write, a Read and
       another append must then complete
   * - ``zone_frame_order``
     - plan review case Z3: appends A and B (4 blocks) to one zone, A
       answered first, while every host read that A starts takes 6,000
       cycles. A of 24 blocks has its data late on a Type 2 namespace, and
       its PRP list (block 0 crossing into the first list entry) or its SGL
       segments late on namespaces with and without PI. A of one 4 KiB block
       has its data late on a 64-bit guard Type 1 namespace. B must complete
       while A still waits, with its frame on ``be_wr`` before A's, and both
       must then succeed at their ALBAs. A of 24 blocks of 4 KiB holds every
       one of the 32 host reads the controller can have out, so there only
       the completion of both is checked

Dataset Management in the system
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests in ``dv/tests/test_dsm_sys.svh`` run Dataset Management among
other traffic, resets, Aborts and queue deletion. Every command states the
status that its range list gives (LBA Out of Range when a range fails, else
success), and the test fails when the model expects another. A watch on the
backend port checks each Deallocate descriptor and frame against the list
that the host wrote: the fields other than tag, namespace and NR are 0, the
frame has NR + 1 beats holding the ranges in list order, its last beat is
flagged exactly when a range fails, no beat of another tag comes inside it,
and a cancel never follows a beat. Each command with AD set that was not
aborted must have had exactly one frame, and one with AD clear none. No host
read may touch the PRP pages of a list with AD clear.

The tests keep blocks that a Dataset Management command names out of flight
with Reads and Writes of the same blocks. Each namespace is cut into slots of
8 blocks, and a command holds its slots until it completes. Reads, Writes and
Write Zeroes use the first LBA of their slot as the tag field and
application tag 1234h, so blocks that were filled or written with PI pass
every check when they are read again, and deallocated blocks pass by their
all-ones PI.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``dsm_abort_shutdown``
     - plan review case D5: a command with AD set over 64 blocks of data
       waits for a channel behind eight held writes and is aborted there once
       they free. Its status returns 3,000 cycles late, and CC.SHN 01b is
       written after the Abort completes. The Abort must report aborted, the
       command must complete with Command Abort Requested after its backend
       status (aborted) and with one cancel and no frame, the flush-all must
       follow that status, SHST must reach 10b, and the 64 blocks must hold
       their data. Traffic with Dataset Management runs again after a
       controller reset
   * - ``dsm_delete_sq``
     - Delete I/O SQ with commands of the SQ queued. Ten commands behind a
       full CQ must all complete with Command Aborted due to SQ Deletion and
       send no descriptor. Six that wait for channels must all complete
       normally before the Delete. Three behind a full CQ whose head doorbell
       is taken from 120 cycles before to 120 cycles after the Delete's
       doorbell, in steps of 6, must each complete once, either way, with
       both outcomes seen and every CQE of the SQ written before the
       Delete's. The model undoes the aborted ones, and the media must agree
   * - ``dsm_cc_reset``
     - CC.EN cleared with 60 random commands in flight, Dataset Management
       among them, first with every backend status held and then with the
       backend taking write data at 2% of the cycles, so frames are cut.
       The reset is checked as in ``cc_reset_traffic``, and after each
       reset the traffic runs on fresh blocks
   * - ``dsm_random``
     - 240 random commands over four queues and four namespaces (512 bytes
       without metadata, 512 + 8 bytes with 16-bit guard Type 1, 4,096 + 16
       bytes with 64-bit guard Type 2 and STS 16, 4,096 + 32 bytes with
       64-bit guard Type 3 and STS 8, extended or separate and the PI first
       or last by seed): Dataset Management with AD set over 1 to 4 slots and
       with AD clear, 1 to 256 ranges with some of length 0 anywhere, some
       ending exactly at NSZE and one failing range in 15% of the commands
       (past NSZE or a sum that carries out), through PRP and SGL with junk
       in MPTR and the PI fields, among Reads, Writes and Write Zeroes with
       random PRACT and PRCHK, never-written and deallocated blocks read back,
       and random host latency and backend pace. The count of Deallocate
       descriptors must equal the commands with AD set. Every slot used is
       read back with PRCHK 111b at the end, seeds 444 to 446

Zone Append in the system
~~~~~~~~~~~~~~~~~~~~~~~~~

These tests in ``dv/tests/test_zone_sys.svh`` run Zone Append among held
channels, Aborts, queue deletion, controller resets, shutdowns and other
traffic, with the zone helpers of ``dv/tb/tb_zone.svh``. The model gives
each append's status and ALBA from the backend's answer, and the tests check
what they can without it:

- A watch on the backend ports (in ``dv/tb/tb_cover.svh``) follows every
  append descriptor until its status. No beat of an append may reach
  ``be_wr`` before its allocation answer or after a failed one, no cancel
  may follow a failed answer, and every append status must come after
  exactly one answer. Answers taken while ``be_abort_req`` is high are
  counted apart.
- A successful append's ALBA must lie in its zone. On a namespace with PI
  every block at ALBA + i must carry a guard that matches the media bytes
  ahead of it, application tag 1234h and the reference tag that the
  remapping rule gives from the tag field and the ALBA (the tag field plus
  i where no remapping applies). For a PRP buffer the data bytes of every
  block must equal the host's.

Appends use a legal tag field and PIREMAP value for their format unless the
case says otherwise: PIREMAP set on Type 1, clear on Type 3 and random on
Type 2, and a tag field equal to ZSLBA on Type 1 and on half of the Type 2
appends. Namespace 1 is a plain namespace whose long writes hold every
channel where a case needs an append to wait for one. Namespaces 2 to 4 are
zoned, with 512-byte blocks and no metadata, with 4,096 + 8 bytes and 16-bit
guard Type 1, and with 4,096 + 16 bytes and 64-bit guard Type 2 (STS 16).

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``zone_abort_failed``
     - plan review case Z2: the zone is full, and Append X waits for a
       channel behind held writes. Its Zone Is Full answer comes before the
       Abort of X is submitted, and in a second round is held until the
       Abort has armed. In both rounds X must complete with Zone Is Full
       once the channels free, the Abort must report not aborted, no cancel
       and no data of X may reach the backend, and the zone's state and
       write pointer must not change. Delete I/O SQ and CQ and a shutdown
       must then complete
   * - ``zone_reset_alloc``
     - plan review case Z5: CC.EN cleared while 12 appends over three zoned
       namespaces wait for their held answers (in the second round a third
       of them hold their answer and move data at 2% of the cycles). Each
       round starts from a controller reset, so the contexts are handed out
       in the same order before and after the reset under test. The
       backend keeps ``be_abort_ack`` low and presents an answer for every
       waiting tag, at an ALBA that no later append gets and a quarter with
       Zone Is Full, and the controller must take each within a few cycles.
       After the controller is enabled again the same appends are sent in
       the same order, at least one of them in a context of the first
       batch, with their answers held for 600 cycles. None may complete or
       move data before its answer, and each must succeed with its own ALBA
   * - ``zone_abort_sys``
     - an append treated as a Write. Aborts of an append in the channel
       wait queue whose answer is held until after the channels free (a
       success, and Zone Is Full on a full zone), and of one whose success
       is in before the Abort. None may complete before its answer or send
       data. The successful ones must send exactly one cancel, complete as
       aborted, move the write pointer past the whole append and leave its
       blocks unwritten. The failed one may send a cancel only before its
       answer and must complete with Zone Is Full, and the Abort must agree
       with it. An Abort of an append that moves data does not abort it. Appends behind
       a full CQ complete as deleted without a descriptor when their SQ is
       deleted, and appends that wait for answers or move data keep the
       Delete waiting and complete normally before it. CC.EN cleared with
       appends waiting and moving must leave each allocated append a run of
       whole blocks equal to its data from the ALBA on and nothing after it,
       and the next append of each zone must land at the write pointer.
       CC.SHN written while appends wait for answers must leave SHST at 01b
       until they complete, with the flush-all after their statuses
   * - ``zone_many``
     - 48 appends to one zone from four queues, rung together and answered
       in random order after 0 to 200 cycles, on each zoned namespace, and
       a fourth round with answers after 0 to 10 cycles. Every append must
       succeed with an ALBA that one answer gave, no two with the same ALBA.
       The answers, in the order taken, must tile the zone from its start,
       and the write pointer must end past the last. At least 8 appends must
       have been in flight at once, and some answers must have come out of
       descriptor order
   * - ``zone_random``
     - four rounds of 120 random commands over four queues: appends of 1 to
       16 blocks with random PRACT, PRCHK and Type 2 PIREMAP through PRP or
       SGL, beside Reads anywhere in a zone, Writes and Write Zeroes at the
       write pointer and now and then off it, Dataset Management and Zone
       Management Send (Reset, Finish) on three zoned namespaces, and Reads,
       Writes, Write Zeroes and Dataset Management on namespace 1. The
       zoned formats change each round, so that both guard formats, every
       PI type, the PI first and last, and metadata of the PI size and
       larger occur. Each round starts with one append of each decode
       failure, each stating its status, and holds a zone near its end, a
       read only or offline zone, and a forced Too Many Active Zones and
       Too Many Open Zones answer. Any number of appends may share a zone,
       and every other command holds its zone alone. Random host latency,
       backend pace and answer delays, seeds 465 to 467

Bounds of the directed tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sgl_r3`` streams 4 KiB PRP reads on three queues and puts a 4 KiB read
described by sixteen 256-byte data blocks in one last segment on the fourth,
32 commands in flight at 300 cycles of host latency. Every R3 read must
complete, the whole mix must keep 85% of 16 bytes a cycle, and no streaming
queue with commands outstanding may go more than 4,000 cycles without a
completion. A queue with 8 commands in flight completes one about every
1,000 cycles at the full rate, so 4,000 cycles allows a stall of a few
blocks and no more.

The bound of ``stage_starvation`` assumes that staging pages are granted in
the order they were requested. A 4,104-byte block then waits at most for the
112 staging pages of 16 beats ahead of it and for its own 257 beats, which
the backend takes at 0.25 beats a cycle. We allow twice that for each of the
two blocks, plus 4,000 cycles for the fetch, the host reads and the status.

The walk tests were each run against a copy of the model with one fault.
``walk_w4_meta`` failed when the model charged every SGL fault one byte
earlier, which moves a fault at a block boundary to block k-1, and its
check of the model's expectation, the flagged block on ``be_wr``, the media
and the error log all reported it. ``walk_w3_list_end`` failed on host
bytes when the model took qword 511 as a chain pointer with a single entry
left.

``error_log_random`` takes the LBA of a Read or Write whose PRP list or SGL
descriptor read fails as any block from the first one that the failed read
may hold entries for up to the exact one, because the controller may read
list entries and descriptors in groups of up to 64 bytes. An Abort at the
channel wait queue is not part of its mix, so the LBA of that entry is not
checked.

``ns_format_sweep`` takes ``+rounds=N`` and ``+commands=N`` (per round).
For debugging, ``+sweep_combo=N`` fixes the format (bit 0 for 4,096-byte
data, bits 2:1 for the PI type, bit 3 for extended LBAs, bit 4 for PI first),
``+sweep_ms=N`` the metadata size, ``+sweep_pif=N`` the PI format (0 or 2),
``+sweep_sts=N`` the STS and ``+sweep_opcode=N`` the opcode, and
``+sweep_no_wr_err`` clears PRCHK on Writes and Compares without PRACT, so
that no block fails its check on the way to the media.

The performance tests print a line starting with ``measure:`` and fail when
the target is missed (40 cycles beyond the host latency, and 85% of 16 bytes
a cycle). The 4 KiB tests run 200 commands in the regression and 2,000 in
``dv/tests_long.list`` (``+commands=2000``), which ``make perf`` runs.

Requests that meet
------------------

Where two requests reach one queue, vector or the controller state at
about the same time, the specification either gives the outcome or leaves
the order free. We test each such rule with a sweep of the relative timing,
mostly one step a cycle, so that the exact collision cycle is among the
steps.
A BAR write counts from the edge at which both its address and its data
have been taken, and a fetch, CQE write or message from the edge at which
its valid is first seen. Every sweep also checks its own reach, so a change
of latency that moves the collision out of the sweep fails the test
rather than passing it unexercised.

.. list-table::
   :header-rows: 1

   * - Requests
     - Test
     - What is checked
   * - SQ tail doorbell and a fetch of that SQ
     - ``meet_sq_doorbell``
     - A second doorbell is taken 0 to 47 cycles after a first one, which
       must reach from at least 4 cycles before the first one's fetch AR to
       2 cycles after it. No fetch reads past the tail taken before its AR
       rose or past the end of the queue, every entry is read exactly once
       and every command completes.
   * - CQ head doorbell and a post to that CQ
     - ``meet_cq_doorbell``
     - A CQ of 3 entries is reaped 0 to 23 cycles after each post. Every
       CQE AW finds room by the head taken before it, and a post held by a
       full CQ goes after the doorbell. At least 10 posts must fall within
       3 cycles of a head doorbell.
   * - MSI-X table write or unmask and a message for that vector
     - ``meet_msix_table``
     - Message data is written and the vector masked 0 to 15 cycles after a
       CQE's write response, and a masked vector is unmasked 0 to 23 cycles
       after a CQE's AW. A message whose AW rose at
       or before the edge the table write was taken carries the old entry,
       and one whose AW rose after the write response carries the new one.
       A held event is pending in the PBA and gives exactly one message on
       unmask. A second event 0 to 31 cycles after the first still gets a
       message when it comes after the AW of the first one's.
   * - Function mask or MSI-X disable and a message
     - ``meet_msix_function``
     - Either input changes 0 to 15 cycles after a CQE's write response. No
       message AW rises 3 or more edges after the change, a held event is
       pending and is sent once the function is deliverable again.
   * - CC.EN cleared and work in flight
     - ``cc_reset_traffic``, ``reset_cc_sweep``
     - The write of CC.EN 0 is taken 0 to 3 cycles after a fetch AR, a host
       write AW or a message AW. No fetch, host write or message starts
       more than 8 cycles after it, and no host transaction is open when
       RDY falls.
   * - Firmware completion and CC.EN cleared
     - ``meet_fw_cpl_reset``, ``mbox_reset_late``
     - CPL_STATUS is started from 96 cycles before to 12 cycles after the
       write of CC.EN 0, one cycle apart from 12 cycles before on. A
       completion taken two or more cycles after the CC write must be
       dropped with DROP, and one taken earlier must not be dropped, with
       its CQE written within 8 cycles of the CC write or not at all. Both
       posted and dropped completions must occur.
   * - Firmware completion and Delete I/O SQ
     - ``meet_fw_cpl_delete_sq``
     - The admin doorbell of a Delete I/O SQ 1 is taken from 40 cycles before
       to 40 cycles after the CPL_STATUS of a forwarded command of SQ 1, in
       steps of 4. The command gets exactly one CQE, and its AW rises before
       the AW of the Delete's CQE.
   * - Transfer running and CC.EN cleared
     - ``meet_fw_xfer_reset``
     - A 4 KiB transfer to the host is started and CC.EN is written 0 to
       114 cycles later in steps of 6, then up to 540 in steps of 60. No
       host write may start more than 8 cycles after the CC write, BUSY
       must be 0 once RDY reads 0, and ERROR tells a transfer cut short
       from one that finished. Both must occur.
   * - Transfer ending at the clearing step of a controller reset
     - ``mbox_xfer_init``
     - A 4 KiB transfer in a 64 KiB buffer (one SGL data block, or PRP1 on a
       page boundary with a PRP list), in either direction, with host answers
       300 to 600 cycles late. CC.EN is written 0 to 200 cycles after the
       start in steps of 5, and firmware acknowledges the reset at once.
       BUSY must be 0 once RDY reads 0, XFER_STATUS and IRQ_STATUS.XFER must
       not change afterwards, and ``pln_mbox_chk`` checks that the transfer
       ends once. At least one transfer must be cut short.
   * - Abort and the completion of its target
     - ``abort_meet``
     - The doorbell of the target is taken from 120 cycles before to 118
       cycles after the admin doorbell of its Abort, in steps of 2 cycles, at
       40 cycles of host latency. The target is a one-block Read, a Flush, or
       a Read past the end of the namespace that completes at decode. Each
       target and each Abort completes exactly once, the Abort's DW0 bit 0 is
       clear exactly when the target completed with 0h/07h, and the Read and
       the Flush must each see both outcomes.
   * - Delete I/O SQ and that SQ's commands
     - ``sq_delete_full``, ``shutdown_delete_sq``, ``meet_delete_sq``
     - The doorbell of three waiting entries is taken 0 to 159 cycles after
       the admin doorbell of the Delete, in steps of 3 cycles. Either all three complete before
       the Delete's CQE or none ever does, and both outcomes must occur.
   * - Two commands on overlapping LBAs or host buffers, a namespace table
       write and commands to that namespace
     - none
     - The order is free. The model executes a command at submission, so
       the tests keep such requests apart.

For a table write we take the new entry to be in force from some edge
between the one at which the write was taken and its write response, and a
message may carry either entry in that window but never a mix of the two.
The function mask and MSI-X Enable act one cycle after they change, and an
AW that was already driven from the old value may rise one edge later, so
the testbench allows two edges. We apply the 8-cycle limit of a controller
reset to fetches as well as to CQEs, data writes and messages.

Each reset is tested alone, in mid-traffic and with an access right after
it ends:

.. list-table::
   :header-rows: 1

   * - Reset
     - Alone
     - In mid-traffic
     - Access right after
   * - ``rst_n``
     - ``reset_first_access``
     - ``block_reset``, ``reset_rst_hold``
     - ``reset_first_access``, ``block_reset``, ``reset_rst_hold``
   * - CC.EN cleared
     - ``enable_disable``, ``reset_enable_early``
     - ``cc_reset_traffic``, ``reset_cc_sweep``
     - ``reset_first_access``, ``reset_cc_sweep``, ``reset_enable_early``
   * - CC.SHN 01b
     - ``reset_shutdown_idle``
     - ``shutdown``, ``shutdown_delete_sq``
     - ``reset_shutdown_idle``

``reset_rst_hold`` writes the admin queues, CC.EN 1 and two doorbells in
the first cycles after ``rst_n`` rises, while the bridge, the MSI-X path and
the backend hold their acknowledgements. RDY must stay 0 and CC must read
back as written until all three have answered, and RDY must rise within 620
cycles of the last answer. The new admin entries carry CID FFFFh, so a fetch
caused by the early doorbells shows. ``reset_cc_sweep`` writes doorbells of
the old admin and I/O queues back to back until RDY reads 0, then sets
CC.EN at once. RDY must be 1 twenty cycles later, and a new SQ must not be
fetched before its first doorbell. ``reset_shutdown_idle`` rings a doorbell
as soon as SHST reads 10b and again after SHN 00b, and neither may start a
fetch.

``mbox_reset_late`` is plan review case R5. Firmware holds an Identify and a
vendor-specific write when CC.EN is cleared, and acknowledges 500 to 3,000
cycles late. No host write or message may start more than 8 cycles after the
CC write. Firmware then starts a transfer and sends a completion for each
held command with its old epoch, once while the controller is disabled and
once after the next enable, when a new Identify and vendor-specific write hold
contexts (the log says how many took an old tag). Each transfer must be
refused, each completion dropped, DROP must be set after both, the new
commands must stay outstanding, and neither the old nor the new buffers may
change until firmware serves the new commands.

Cover points
------------

The test plan's cover points are every bin of the covergroups below and
every cover property of the bound checkers (``rtl/chk``). ``make coverage``
merges them over the regression and fails when one of them was not hit (see
`Coverage`_), unless it stands in ``dv/known_issues.list`` as
``cover_<checker>.<name>`` with its reason, which the report prints. A bin that cannot occur is declared with ``ignore_bins`` and a
comment that gives the reason, and the script counts it for nothing. Removing
a bin or a cover property needs its reason in this section.

The covergroups in ``dv/tb/tb_cover.svh`` and ``dv/tb/tb_sgl.svh`` use plain
coverpoints and crosses, so they compile in both simulators. Verilator 5.052
ignores the explicit bins of a cross (``binsof``), so a pair that cannot occur
is kept out of a cross by sampling the queue-specific values in coverpoints of
their own, with ``iff``. Each run prints one line per group starting with
``cover:`` with its coverage in percent.

.. list-table::
   :header-rows: 1

   * - Group
     - Sampled
     - Bins and crosses
   * - ``cg_io_command``
     - every I/O submission to a valid NSID
     - opcode (Flush, Write, Read, Compare, Write Zeroes, unknown) crossed
       with block size (512, 4096) and metadata (none, extended,
       separate), and opcode crossed with PI type (0 to 3)
   * - ``cg_admin_command``
     - every admin submission
     - each admin opcode the block serves (Abort and Asynchronous Event
       Request among them), and the rest
   * - ``cg_prp``
     - every Read, Write and Compare with a PRP data buffer
     - layout (PRP1 only, PRP1 and PRP2, a list, a list chained at its
       last entry) crossed with opcode and with PRP1 offset (0 or not)
   * - ``cg_status``
     - every CQE
     - each status the block can return (DNR and M removed) on the admin
       queue and on an I/O queue, each queue with only the statuses that
       its commands can return
   * - ``cg_wrap``
     - every SQ tail and CQ head wrap of the host
     - SQ or CQ crossed with admin or I/O and with size (2 to 4, 5 to 64,
       65 to 4,096 entries)
   * - ``cg_msix_event``
     - every OKAY write response of a CQE on a CQ with interrupts
     - vector mask crossed with function mask, MSI-X enable
   * - ``cg_msix_unmask``
     - every unmask of a masked vector
     - with and without events that arrived while it was masked
   * - ``cg_sgl``
     - every SGL Read, Write and Compare
     - opcode crossed with PSDT (01b, 10b) and with the number of segments
       (SGL1 only, 1, 2, more)
   * - ``cg_pi_mode``
     - every Read, Write and Compare on a namespace with PI that completes
       with success
     - guard format crossed with PI type (1 to 3), PI position (first,
       last) and action (insert, strip, overwrite, check and pass, plain
       pass), taken from PRACT, the metadata size and PRCHK as the
       End-to-end protection table of the specification gives them
   * - ``cg_pi64_tags``
     - every Read, Write and Compare on a 64-bit guard namespace with PI
       that completes with success or an SCT 2h status
     - STS (0, 1 to 31, 32 to 47, 48), and each PRCHK value of a command
       with STC set on a namespace with a storage tag, where the command
       checks its PI (an insert or an overwrite is left out)
   * - ``cg_pi_error``
     - every I/O completion of a Read, Write, Compare or Write Zeroes on a
       namespace with PI
     - guard, application tag and reference tag check errors of each guard
       format, and the storage tag check error of the 64-bit guard
   * - ``cg_dsm``
     - every Dataset Management completion with PSDT 00b, 01b or 10b
     - AD (clear, set), NR (0, 1 to 254, 255), PRP or SGL, and outcome
       (success, LBA Out of Range, Data Transfer Error, an SGL error,
       Command Abort Requested or Aborted due to SQ Deletion)
   * - ``cg_zone``
     - every Zone Append completion on an active zoned namespace, a cycle
       after its CQE, so that DW0 and DW1 are known
     - outcome (success, each zone status an allocation can give, and each
       decode failure: FUSE, PSDT, PRP offset, LBA range, above 128 KiB,
       Type 1 reference tag, ZSLBA inside a zone, above ZASL, PIREMAP), and
       for a success the PI action (none, remap, insert with remap,
       overwrite with remap, as a Write), when the answer was taken against
       the host reads of the data (before the first, between the first and
       the last, after the last; PRP buffers only), and the most appends to
       the zone in flight together (1, 2 to 3, 4 or more)
   * - ``cg_zone_pi``
     - every successful Zone Append on a namespace with PI
     - PI action (remap, insert with remap, overwrite with remap, as a
       Write) crossed with guard format and PI position
   * - ``cg_zone_event``
     - an Abort, Delete I/O SQ, CC.EN cleared or CC.SHN written by the Zone
       Append tests, at the moment it is issued
     - Abort of an append that waits for its answer, holds a successful one
       or holds a failed one, and Delete I/O SQ, CC.EN cleared and CC.SHN
       each with appends that wait for their answers and with appends that
       hold one

Each of these groups takes the namespace format that the host had given
when it submitted the command, so a later format change does not move a
sample. ``pi64_modes`` hits every bin of ``cg_pi_mode``, ``cg_pi64_tags``
and ``cg_pi_error``. The bins of ``cg_dsm`` are left to the Dataset
Management tests.

The decode failure of a Zone Append is worked out from its fields at
submission, except the ZASL check, which is taken from an Invalid Field in
Command status that no earlier check explains. The Zone Append tests hit
the bins of the three zone groups as follows. Every run of ``zone_random``
hits every outcome, every PI action and answer timing of ``cg_zone`` and
one and two to three appends in flight to a zone, and its seeds together
hit every bin of ``cg_zone_pi``.
``zone_many`` and ``perf_append`` hit four or more appends in flight and the
answer timings. ``zone_abort_failed`` hits the Abort of an append that waits
for its answer and of one with a failed answer, ``zone_abort_sys`` every
event but the Abort with a failed answer, and ``zone_reset_alloc`` the reset
with appends that wait for their answers and with appends that hold one.

The block pipe checkers add eight cover properties of the 64-bit guard
format. ``pln_pi_engine_chk`` covers a guard check failure
(``c_guard64_fail``), a storage tag check failure (``c_stag_fail``), a 16-byte
PI split over two beats from dword 1, 2 and 3 (``c_pi64_split_dw1`` to
``c_pi64_split_dw3``) and a type 3 check disable (``c_type3_pi64_disable``).
``pln_pi_chk`` covers an insert and a strip of a 16-byte PI
(``c_insert_pi64``, ``c_strip_pi64``). ``unit_pi`` hits all eight. At the top
level ``pi64_formats`` and ``pi64_mixed`` hit the splits and the guard
failure, ``pi64_sts`` and ``pi64_prchk`` the storage tag failure,
``pi64_disable`` the type 3 disable, and ``pi64_g1`` the insert and the strip.

The walk engine's checker adds seven cover properties, which the Walk
engine part of `Formal`_ lists. ``c_clear_at_write`` and ``c_kill_in_pipe``
are hit only by ``unit_xfer_walk``, which releases and initialises channels
in the pipeline, and ``c_sgl_open_stopped`` by ``walk_w1_write``. The other
three cover properties are these. ``c_back_to_back`` of
``pln_xfer_bind_chk`` is a channel load in two cycles in a row, and
``c_free_reuse`` a channel picked in the cycle after it was busy.
``c_grant_zero`` of ``pln_fetch_chk`` is a grant of no entries from
``pln_queue``. ``pln_fetch`` drops such a grant without a read,
and the drop has no line or branch point of its own, so the cover property is
its only evidence. The pick is made at least two cycles
after the previous grant, and with one claim outstanding the SQ's entries and
an I/O CQ's credit cannot fall before the claim reaches stage 3 of
``pln_queue_flow``. An SQ is invalidated only after it has drained, so it is no
longer picked. The admin limit is the exception: an AER that reaches the error
unit between an admin pick and its claim raises ``aer_out`` and can take the
admin CQ's last free entry, so the claim is granted zero entries.
``aer_grant_race`` builds this race with an admin CQ of 2 entries, one AER
outstanding and the host not reaping. It writes AER_EVENT and the admin SQ
doorbell with offsets from -24 to +24 cycles, and for some of them the claim
is granted zero entries.

Besides the covergroups, the tests are written to reach these events:

- 512 and 4096-byte blocks with metadata of 8, 16, 20 and 32 bytes, PI
  first and last, and each PI action (insert, strip, overwrite, check and
  pass, check disable)
- a CQ wrap on the admin and on an I/O CQ, a full CQ that stalls its SQ
- SLVERR on data read, data write, list read, SQ fetch and CQE write
- read beats of two IDs interleaved, write data before its address

Make targets
------------

.. list-table::
   :header-rows: 1

   * - Target
     - Runs and checks
     - Fails when
   * - ``make test``
     - ``dv/regress.sh`` on ``dv/tests.list``, the top-level tests on both
       builds and the unit testbenches, from a random start state, with the
       checks of every test and every bound checker
     - a run that is not a known issue fails, times out or cannot start, or a
       build fails
   * - ``make perf``
     - ``dv/regress.sh`` on ``dv/tests_long.list``, the 4 KiB performance
       tests with 2,000 commands against their throughput targets, outside
       CI
     - as ``make test``
   * - ``make coverage``
     - the regression under Verilator, with line, branch and cover point
       coverage merged over every run
     - as under `Coverage`_
   * - ``make formal``
     - every proof of ``dv/formal/proofs.list`` with SymbiYosys
     - as under `Formal`_
   * - ``make mutants``
     - every row of ``dv/mutants/table.rst``, each on its own copy of the
       tree, with the test named in the row
     - a row survives, its baseline fails, its test does not start or times
       out, a proved row is no longer proved, or more than two rows are
       waived (see the mutation check notes)
   * - ``make model``
     - the Murphi models of the queue protocol and the completion
       pipeline, with their fault runs, outside CI
     - as under `Model checks`_

Regression
~~~~~~~~~~

``dv/regress.sh [LIST]`` runs ``dv/tests.list`` (or LIST), one run per line
``name build seed``, optionally followed by plusargs, up to ``nproc`` at a
time. ``SIM`` holds the simulator
command, as set by the make include in ``tools/``. ``SIM_RANDOM_INIT_FMT``,
if set, gives the options for a random start state of the block with ``%s``
for the seed. When ``SIM`` names Verilator, the script builds each build
once in ``build/tb/regress`` and runs the binary (see `Verilator builds`_).
Logs are kept in ``build/tb/regress``. ``VL_BUILD_OPTS`` adds options to the
Verilator builds, and a build is redone when they or any source change.

Each run prints one line, and the last line is ``N passed, N failed``. The
script exits non-zero when a run that is not a known issue fails or a run
cannot start.

``FILELIST_DIR`` and ``TB_FILELIST`` change where the design and testbench
file lists are read from, which is useful for a local variant of either.
``REGRESS_OUT`` moves the logs, so that two regressions can run in one tree,
and ``JOBS`` limits the number of runs at a time and the number of
compilers of the Verilator builds. With ``REGRESS_BUILD_ONLY`` set, a
Verilator regression stops once its builds are ready, and a later one with
the same options reuses them.

A single test is run by hand with ``+test=NAME +seed=N``, plus ``+verbose``
for every submission and completion, ``+axi_trace`` for every burst and
``+timeout=CYCLES``.

Verilator builds
~~~~~~~~~~~~~~~~

Verilator expands every call of a module task or function in place, and
the host helpers call one another, so with plain module tasks each test
would carry its own copy of every helper it reaches, and the build would
not compile in reasonable time. We keep the build small in three ways:

- The large host helpers (``access``, ``set_namespace``,
  ``controller_enable``, ``submit``, ``reap``, ``admin``, ``create_pair``,
  ``bring_up``, ``build_prp``, ``io_command``, ``sgl_arena``, ``sgl_build``
  and ``sgl_io``) are static methods of the class ``host_calls`` in
  ``dv/tb/tb_calls.svh``. Verilator builds a class method once and calls
  it. The module tasks of the same names forward to it, so the tests call
  them as before. A class declared in ``tb`` reaches the variables, tasks
  and instances of the module, and both simulators take it.
- ``tb_tests.svh`` starts each test in a ``fork`` ... ``join`` of its own,
  which Verilator builds as a function of its own, so the tests spread
  over files that compile in parallel.
- The builds are verilated side by side, and one make then compiles all of
  them, so ``JOBS`` compilers stay busy until the last build is linked.

A helper that the tests call often belongs in ``host_calls``, and a new test
goes into the ``case`` of ``tb_tests.svh`` with a ``fork`` ... ``join`` of
its own.

The C++ is compiled at ``-O0``, because the test coroutines compile several
times slower at ``-Os``.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL and merges the
cover points under Verilator. It builds both builds and the unit testbenches
with ``--coverage-line --coverage-user`` and ``dv/coverage.vlt``, which turns
the line points of the testbench off, runs every line of ``dv/tests.list``
and merges the runs with ``verilator_coverage``. The figures per unit, per
covergroup and per cover property go to ``build/cov/report.txt``, every line,
branch, bin and cover property not hit to ``missed.txt`` and the annotated
sources to ``annotate/`` (``COVERAGE_OUT`` moves the folder). The target
fails in any of these cases:

- a run fails or leaves no data
- an exclusion holds no point
- the total of lines or of branches is below 90%
- a covergroup bin (other than an ignore bin) or a cover property was not hit

``dv/coverage.sh --build`` makes the builds and runs nothing. ``.ci/run``
does this beside the regression and the mutants, together with lint,
elaboration and the proofs, which leave most cores free, and starts
``make coverage`` once both groups are done. The three merges of the data
run side by side.

We count the files of ``rtl/`` except the bound checkers (``rtl/chk``) and
the models of the SRAM macros (``rtl/macros``). A point counts once however
many instances and runs hold it, and is hit when any of them hit it.

- A line is a source line named by a line or branch point, and it is hit
  when one of those points was hit.
- A branch is an arm of an ``if``, a ``case`` or a ``?:``. Verilator 5.052
  reports the arms of an ``if`` with statements on both sides and the items
  of a ``case`` as line points (kind ``if``, ``elsif``, ``else`` or
  ``case``), and only an ``if`` with an empty side and the ``?:`` arms as
  branch points, so the script counts both. A ``case`` without ``default``
  has no point for the missing default.
- Continuous assignments without ``?:`` carry no point, and neither does
  code in a generate branch that neither build elaborates.

Verilator does not count the taken side of an ``if`` that ends in
``return`` inside a function, so those lines read as not hit even when the
tests reach them (``area_of`` in ``pln_bar``, ``status_rank`` in
``pln_pkg``). We leave them in, so the figures are slightly low.

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions`` holds one range a line with its reason. Only code
that never runs in simulation is excluded.

.. list-table::
   :header-rows: 1

   * - Lines
     - Reason
   * - ``rtl/common/pln_ram_1rw_tiles.sv`` 22 to 40
     - ``tiles()`` and ``best_kind()`` only compute the ``Kind`` parameter
   * - ``rtl/common/pln_ram_1r1w_tiles.sv`` 24 to 42
     - ``tiles()`` and ``best_kind()`` only compute the ``Kind`` parameter
   * - ``rtl/pi/pln_pi_crc.sv`` 28 to 32
     - ``reverse()`` only computes the polynomial parameter
   * - ``rtl/pi/pln_pi_crc.sv`` 44 to 77
     - ``beat_masks()`` and ``zero_masks()`` only compute the CRC mask
       parameters

Formal
------

We prove the units that own the ownership and completion invariants with
SymbiYosys, at the formal size of the interface specification where it
elaborates. Each harness (``dv/formal/fv_<unit>.sv``) instantiates one unit,
drives its peers as free inputs under the assumptions below and checks
immediate assertions. The harness keeps its own shadow of every context, so
the design provides none of the expected values. ``make formal`` runs every
line of ``dv/formal/proofs.list`` through ``dv/formal/run.sh`` and prints one
line per proof. It fails when a proof fails, is undecided or runs out of
time (240 s each, ``FORMAL_TIMEOUT``), or when a tool is missing. A failing
proof listed in ``dv/known_issues.list`` (as ``formal_<name>``) is reported
and does not fail the target. ``JOBS`` sets the proofs run at a time (3 by
default). The steps named below for ``pln_cpl`` are those that ``cpl_reach``
reaches.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit and size
     - Method
     - What holds
   * - ``fifo_ram_depth8``, ``fifo_ram_depth16``
     - ``pln_fifo_ram``, Depth 8 and 16, 3-bit entries four to a RAM word
     - k-induction, unbounded
     - every entry leaves once and in push order, ``count`` and ``in_ready``
       agree with the reference queue, and ``out_valid`` is high exactly
       while ``count`` is not 0
   * - ``ctx_state_safety``
     - ``pln_ctx_state``, 6 contexts
     - k-induction, unbounded
     - one completion request per arm, only after every part the arm needs
       was taken, with the SQ id and CID of that arm, an error status and
       the error log flag exactly when a part failed, and dw0 0 unless it
       carries a failing block for the log
   * - ``ctx_state_progress``
     - ``pln_ctx_state``, 6 contexts
     - k-induction, unbounded
     - the completion request is taken within 17 cycles of the last part
       taken, while ``cpl_ready`` is low for at most 3 cycles in a row
       (the bound that ``cpl_intake`` proves)
   * - ``ctx_lists``
     - ``pln_ctx`` free lists, 4 I/O and 2 admin contexts
     - k-induction, unbounded
     - no context is handed out twice without its release, each list hands
       out only its own range, handed-out and free contexts add up to all of
       them after the fill, ``avail`` only with a free count, and the fill
       ends within 9 cycles of ``init_req``
   * - ``cpl_safety`` (four tasks, see below)
     - ``pln_cpl``, 1 I/O queue, 4 I/O and 2 admin contexts, CQs of 4
       entries
     - bounded, 19 steps
     - every CQE write names a context in flight that has no CQE yet, on the
       CQ of its SQ and next in that CQ's request order, with its CID, SQ id,
       status and DW0. It goes to the next slot of that CQ with the phase tag
       of the slot's pass, into a slot that the host's head doorbell has
       freed. A release follows the cdone of its context's CQE, once
   * - ``cpl_intake``
     - as ``cpl_safety``
     - k-induction, unbounded
     - a source offering a request sees its ready low for at most 3 cycles
       in a row
   * - ``cpl_progress``
     - as ``cpl_safety``, with every peer answering at once
     - bounded, 74 steps
     - a CQ with requests in its list is popped within 11 cycles, a popped
       request gets its CQE write within 4 cycles, and the release comes
       in the cycle after the cdone of the CQE. A 72-cycle bound from a
       request taken to its CQE write (2 to its list, 11 for each of up to
       6 pops of its CQ, 4 after its own pop) is asserted but not reached
   * - ``pi_crc64_bytes4`` to ``pi_crc64_bytes16``
     - ``pln_pi_crc`` as the CRC-64/NVME of the engine, both stages joined,
       4, 8, 12 and 16 covered bytes
     - ABC's pdr after a BDD collapse of each output bit, unbounded
     - every bit of the updated CRC-64 register equals the bit-serial
       reflected CRC-64 over the covered bytes, from any register value or
       from the all-ones start of a block, and any data. The guard output is
       the register inverted
   * - ``pi_crc16_bytes4`` to ``pi_crc16_bytes16``
     - ``pln_pi_crc`` as the CRC-16 of the engine, both stages joined, 4, 8,
       12 and 16 covered bytes
     - as ``pi_crc64``
     - the same for the CRC-16 (8BB7h, most significant bit first), from any
       register value or from the zero start of a block, with the guard
       equal to the register
   * - ``ctx_state_reach``, ``ctx_lists_reach``, ``cpl_reach``
     - as above
     - cover, 8, 16 and 17 steps
     - reached under the same assumptions: a completion with an error status
       and one that needed both parts (with the ``cpl_ready`` bound), a
       release and a pop of each list in one cycle after the fill, and a CQE
       write, a release, a second CQE of one CQ and a source that waits 3
       cycles

The k-induction proofs run at depth 2 with bitwuzla. Their harnesses also
assert how the unit's own registers match the shadow, which makes the
induction step hold: the RAM lanes and output buffer of ``pln_fifo_ram``,
the state RAM rows, pipeline, forwarding registers and completion queue of
``pln_ctx_state``, and for the free lists that every context is either
handed out or held exactly once by its list (during the fill, exactly the
contexts below the fill index). The progress bound is counted the same way:
two cycles in the pipeline, then each of the three entries that can be ahead
in the completion queue leaves within 4 cycles, and the last 3 cycles are
the request's own wait.

``cpl_safety`` is a bounded proof with ABC's bmc3. After reset the first CQE
write comes in step 12, its release in step 14 and the second CQE of the
same CQ in step 16 (``cpl_reach``), so the 19 steps cover the order, slots
and phase tags of two CQEs of one CQ and both releases. They do not reach a
CQ wrap or a full CQ. The simulator checks the same rules in every run
through ``pln_cpl_chk``.

``cpl_safety`` runs as four tasks of ``dv/formal/cpl.sby``, with the same
harness, assumptions, engine and depth, each asserting a share of the
properties (the ``Checks`` parameter of the harness):

- ``cpl_safety_rules``: the owner, CQ and order of every CQE write, its
  slot address and phase tag, the room rule, the release rule and the
  3-cycle intake wait
- ``cpl_safety_ids``: CID, SQ id and DW0 of every CQE
- ``cpl_safety_sc``: the status code of every CQE
- ``cpl_safety_flags``: SCT, M and DNR of every CQE

All of them in one run took 105 s of the 240 s limit on a quiet host and
about 200 s on a loaded one. The four tasks run side by side, and the
longest takes about 60 s (see `Run times`_). Elsewhere in these notes
``cpl_safety`` names the four tasks together.

The harness also holds an unbounded proof in two parts that is not in
``proofs.list``. The ``order`` task ties every stage, list and FIFO slot of
``pln_cpl`` to the shadow (the request order of each CQ and the pop order
over all CQs) and proves the order and ownership rules by k-induction of
depth 1. The ``fields`` task assumes those rules and proves the CQE fields.
Neither task closed. k-induction with yices and bitwuzla and ABC's pdr
each ran past ten minutes undecided, so both stay in ``dv/formal/cpl.sby``
and out of the list, and the bounded proof leaves the alignment assertions
out.

``cpl_progress`` drives every peer as fast as it can go: ``cq_room`` is
high, ``pln_queue`` takes each post and answers it in the next cycle, the
DMA takes each CQE write and answers the oldest open one in the next cycle,
and the release and event ports are ready, with ``run`` high and no
``halt``. The host is taken to free slots as fast as they are written, so
the room rule of ``pln_queue`` is left out of this task. The three stage
bounds are tight: the pick and CQE write bounds fail at 10 and 3 cycles,
and a release cannot come sooner. The 72-cycle end-to-end bound is
asserted in the same run, but within 74 steps no request can stay open
that long, so it rests on the stage bounds and on the list order. The harness counts from the handshake at the
source, and the runs that failed at smaller bounds show that the
assumptions leave CQE writes and releases reachable.

The cover proofs show that the assumptions leave the events that the
proofs are about reachable, so that no proof passes on an empty set of runs.

Assumptions of the peers:

- Every harness starts in reset, and offers are held with their payload
  until taken.
- ``pln_ctx_state``: an arm names a free context, and an XFER or MEDIA event
  names an armed context that needs that part and has not reported it. The
  CID and SQ id of an arm equal its context, so that a completion shows which
  row it came from, and block numbers are below 4. ``clr`` is free. The
  progress proof adds no ``clr`` and the ``cpl_ready`` bound.
- ``pln_ctx``: contexts are popped only while offered and released only
  while handed out, and ``init_req`` comes once after reset.
- ``pln_cpl``: a request names a free context and an existing SQ, two sources
  never offer one context, the CID equals the context and DW0 is made from
  it. The SQ to CQ map is fixed, and ``halt`` stays high until ``init_req``,
  as ``pln_ctrl`` drives it. ``pln_queue`` takes one post at a time, only
  while the next slot of its CQ is free, and answers it with that slot and
  the phase tag of the slot's pass. The host moves a CQ head only over
  written entries, and a ``cdone`` answers an open CQE write. ``run``,
  ``cq_room`` and every ready are free, apart from ``cpl_progress`` as
  described above.

The producer rules above and every property are also concurrent assertions
in the bound checkers, so the simulator checks them in each regression run
at both builds:

.. list-table::
   :header-rows: 1

   * - Checker
     - Assertions
   * - ``pln_fifo_ram_chk``
     - ``a_out_order``, ``a_none_lost``, ``a_count_bound``, ``a_no_push_full``,
       ``a_no_bubble``
   * - ``pln_ctx_chk``
     - ``a_io_once``, ``a_adm_once``, ``a_rel_taken``, ``a_none_lost``,
       ``a_cpl_free``
   * - ``pln_ctx_state_chk``
     - ``a_arm_free``, ``a_xev_needed``, ``a_mev_needed``, ``a_cpl_parts``,
       ``a_cpl_ids``, ``a_cpl_status``, ``a_cpl_latency``
   * - ``pln_cpl_chk``
     - ``a_acc_free``, ``a_cwr_owner``, ``a_cwr_cq``, ``a_cwr_order``,
       ``a_rel_owner``, ``a_pick_progress``, ``a_post_progress``,
       ``a_cwr_progress``, ``a_rel_progress``
   * - ``pln_queue_chk``
     - ``a_post_one``, ``a_post_rsp_slot``, ``a_post_free``, ``a_sq_cq_fixed``
   * - ``pln_dma_chk``
     - ``a_cdone_open``

``a_cpl_latency`` uses 17 cycles, because ``pln_cpl`` grants ``ctx_ready``
within 3 cycles among its four sources, so each queue entry leaves within 4.
``a_cwr_order`` numbers the intakes and CQE writes of each CQ, which is the
same rule as the harness's request order. The four progress assertions
count only the cycles in which no peer holds ``pln_cpl`` up (a CQ with
requests and no room, a post or CQE write not taken, a post response not
yet given, a release or event not taken, ``run`` low or ``halt``). The
pick bound follows the pick of the build, one offer every 4 cycles over at
most 8 CQs in each group, so 11 cycles at 2 queues and 291 at the 65 of
the large build. The CQE write bound is built from it as in the harness,
and the release bound adds the 8 writes that a hold-up can leave behind. ``pln_queue_chk`` follows each CQ
from its creation with its own base, size, tail, phase tag and head, so
``a_post_rsp_slot`` compares the full host address where the harness
compares the CQ and slot index.

We checked that the proofs and the new assertions can fail with five
deliberate faults on a copy of the tree. The phase tag fault, and the
release fault for ``cpl_safety`` alone, were run again on commit b309be4. A fault that the induction step
catches before the two-cycle base case reaches it leaves the proof
undecided, which fails ``make formal`` all the same.

.. list-table::
   :header-rows: 1

   * - Fault
     - Proof
     - Simulator, ``io_basic`` small seed 6
   * - ``pln_ctx_state`` completes when the data part alone is done
     - ``ctx_state_safety`` undecided (induction fails), so ``make formal``
       fails
     - fails on ``a_cpl_parts``, ``a_mev_needed`` and ``a_acc_free``
   * - ``pln_fifo_ram`` bypasses the RAM while a read is in flight
     - ``fifo_ram_depth8`` fails
     - not run
   * - ``pln_ctx`` returns the first admin context to the I/O list
     - ``ctx_lists`` undecided (induction fails)
     - not run
   * - ``pln_cpl`` releases again while the event waits
     - ``cpl_safety`` fails in step 15 (it passed at 14 steps)
     - passes (the event port is never slow there)
   * - ``pln_cpl`` writes the inverted phase tag
     - ``cpl_safety`` fails in step 12, at the first CQE write
     - not run

Run times
~~~~~~~~~

Every proof must finish within the 240 s limit with a margin of at least
twice its own run time, so that ``make formal`` also passes on a host that
runs other jobs. The times below are wall times on a quiet host (load below
4), measured on the release RTL with ``JOBS=4``. The four ``cpl_safety``
tasks, run on the release RTL, and the ``pi_crc64`` and ``pi_crc16``
proofs, run on the RTL with the shared CRC module, are given as CPU time
instead (the time that SymbiYosys reports for the run and its engines),
because no quiet host was free when they were measured. On a loaded host the CPU time of a proof
is up to about 1.9 times its quiet wall time (190 s against 105 s for
all ``cpl_safety`` properties in one run), so those figures are high.

.. list-table::
   :header-rows: 1

   * - Proof
     - Time
     - Margin to the limit
   * - ``fifo_ram_depth8``
     - 2 s
     - 119 times the run time
   * - ``fifo_ram_depth16``
     - 9 s
     - 26 times the run time
   * - ``ctx_state_safety``
     - 6 s
     - 39 times the run time
   * - ``ctx_state_progress``
     - 6 s
     - 39 times the run time
   * - ``ctx_state_reach``
     - 4 s
     - 59 times the run time
   * - ``ctx_lists``
     - 1 s
     - 239 times the run time
   * - ``ctx_lists_reach``
     - 1 s
     - 239 times the run time
   * - ``cpl_safety_rules``
     - 50 s (CPU)
     - 3.8 times the run time
   * - ``cpl_safety_ids``
     - 61 s (CPU)
     - 2.9 times the run time
   * - ``cpl_safety_sc``
     - 39 s (CPU)
     - 5.2 times the run time
   * - ``cpl_safety_flags``
     - 35 s (CPU)
     - 5.9 times the run time
   * - ``cpl_intake``
     - 4 s
     - 59 times the run time
   * - ``cpl_progress``
     - 47 s
     - 4.1 times the run time
   * - ``cpl_reach``
     - 8 s
     - 29 times the run time
   * - ``xfer_walk_hazard``
     - 30 s
     - 7.0 times the run time
   * - ``xfer_walk_order``
     - 31 s
     - 6.7 times the run time
   * - ``xfer_walk_reach``
     - 13 s
     - 17 times the run time
   * - ``pi_crc64_bytes4``
     - 2 s (CPU)
     - 119 times the run time
   * - ``pi_crc64_bytes8``
     - 3 s (CPU)
     - 79 times the run time
   * - ``pi_crc64_bytes12``
     - 4 s (CPU)
     - 59 times the run time
   * - ``pi_crc64_bytes16``
     - 5 s (CPU)
     - 47 times the run time
   * - ``pi_crc16_bytes4`` to ``pi_crc16_bytes16``
     - under 1 s to 1 s (CPU)
     - at least 239 times the run time

The longest proof keeps a margin of 2.9 times its run time. With about 12
runnable processes per core, every proof took 5 to 30 times as long as on a
quiet host, and ``cpl_progress`` and three of the ``cpl_safety`` tasks ran
out of time, so ``make formal`` is not meant for such a host.

Not proved
~~~~~~~~~~


- Completion progress through ``pln_cpl`` without bound on the steps, and
  under slower peers. ``cpl_progress`` is bounded, and its 74 steps end
  before its end-to-end bound can be reached. The stage bounds compose into
  it through the list order, which ``cpl_safety`` proves for 19 steps.
- The slot, phase tag and room rules inside ``pln_queue``. ``cpl_safety``
  assumes them, and the simulator checks them (``a_post_rsp_slot``,
  ``a_post_free`` and ``drain_cqe_log``).
- The rules of ``pln_cpl`` beyond 19 steps, among them a CQ wrap, a full CQ
  and a third CQE of one CQ, and the intake latency of ``pln_ctx_state``
  (how long an arm or event waits to be taken).
- The link from the last part of a command to its CQE as one proof.
  ``ctx_state_progress`` assumes the 3-cycle ``cpl_ready`` gap that
  ``cpl_intake`` proves, and ``cpl_progress`` continues from the handshake.
  The decode, error and mailbox sources are assumed to follow the same rules
  and are checked only by ``a_acc_free`` in simulation.
- ``pln_top`` as a whole, and every unit not named in the table.

Walk engine
~~~~~~~~~~~

The shared walk engine of ``pln_xfer`` has its own bound checker,
``pln_xfer_walk_chk``. It is bound to ``pln_xfer``, because it needs the
channel state next to the engine's stage signals, and it runs in every
top-level and ``xfer`` unit testbench run. The checker keeps its own model
of each channel: which stage holds it, whether its pick was overtaken by a
load, release or clear, where its data and metadata streams continue, the
address of its last data segment, and which segments of its open block
have gone to host reads.

.. list-table::
   :header-rows: 1

   * - Hazard
     - Assertions
   * - a channel holds one stage of pick, state read, cut and write, and is
       requested again only from its written-back row and queue count
     - ``a_one_stage``, ``a_req_after_write``, ``a_req_with_room``,
       ``a_pick_granted``, ``a_pick_onehot``, ``a_pick_idle``,
       ``a_plan_granted``
   * - a release, ``init`` or load wins over a write-back of a pick made
       before it
     - ``a_write_fresh``, ``a_queue_fresh``, ``a_emit_fresh``,
       ``a_cleared_idle``
   * - no load and row clear of one channel in one cycle, and the row's
       block count still the loaded one when the MPTR length is checked
     - ``a_load_not_clear``, ``a_meta_blocks_loaded``
   * - no segment queue overflows, and every counted segment is written
     - ``a_emit_room``, ``a_count_bound``, ``a_emit_written``,
       ``a_written_counted``, ``a_segment_shape``
   * - the segments of a channel leave in walk order
     - ``a_data_order``, ``a_meta_order``, ``a_fill_address``
   * - stop rules (W1)
     - ``a_prp_stop``, ``a_stop_no_cut``, ``a_sgl_open_kept``,
       ``a_sgl_fill_kept``
   * - held offers
     - ``a_lrd_held``, ``a_nd_take``, ``a_nd_held``, ``a_ring_write``

Walk order is checked step by step. Every data or skip step starts where
the channel's last one ended unless it takes the next descriptor, every
metadata step continues the metadata stream until an MPTR descriptor loads
a new address, and a filler repeats the address of the last data segment.
``a_sgl_open_kept`` asserts that an SGL write whose open block has sent a
segment to a host read is not stopped, and ``a_sgl_fill_kept`` that a
failed SGL with fillers owed is not stopped, both except under ``halt``.
A block that has only queued segments may still stop, because its pages
are freed as a discarded block. Cover properties mark back-to-back picks of
different channels, four picks in a row, a full segment queue, a clear in
the cycle of a write-back, a release while the channel is in the pipeline,
an SGL write that cuts its open block under a data stop, and a filler.
The data stop is seen as ``list_stop`` without ``sgl_stop``, because the two
stops differ in nothing else.

``xfer_walk_hazard`` and ``xfer_walk_order`` prove the same hazards on
``pln_xfer_walk`` alone with SymbiYosys (``dv/formal/fv_xfer_walk.sv``).
They run at eight channels, the only count that elaborates, because
``NumChan`` is a package constant. The harness loads a free channel at most
once a cycle and never in the two cycles after its release or an ``init``,
answers only list reads that were taken, models each segment queue from
the emits and free pops, and leaves the stops, the ring data and the list
data free. Because the stops are free, the proofs assert only that a
stopped channel cuts nothing, and the W1 rules of when a stop may rise are
left to the checker.

.. list-table::
   :header-rows: 1

   * - Proof
     - Method
     - What holds
   * - ``xfer_walk_hazard``
     - bounded, 24 steps (ABC bmc3)
     - one stage a channel, requests from written-back rows and counts, one
       granted pick a cycle, clear and load win over write-backs, no queue
       overflow, a stopped channel cuts nothing
   * - ``xfer_walk_order``
     - bounded, 10 steps (ABC bmc3)
     - walk order of data, metadata and filler steps, non-empty segments,
       held next descriptors and list reads
   * - ``xfer_walk_reach``
     - cover, 9 steps
     - a segment queue write, all four stages busy, a clear in the cycle of a
       write-back, and picks of two channels back to back

After reset the first load can come in step 3 and reach the write stage in
step 8, and the same channel is requested again from its written-back row
in step 10. The order proof is held to 10 steps because it carries the
address paths, which make every further step slower. A second write-back
of one channel cannot come before step 13, so the order proof checks the
held offers and the segment sizes of first steps, and walk order across
steps is checked by the simulator only. Two attempts at an
unbounded proof did not close. ABC's pdr proved 41 of the 311 assertion
outputs and had not settled the others after ten minutes, and k-induction
of depth 4 with yices failed its induction step on a state that reset
cannot reach (a request of a cleared row).

Model checks
------------

The queue protocol and the completion pipeline are also checked by two
small Murphi models in ``dv/model_check``. The protocol model is written
from the specification. The pipeline model follows ``doc/units/tail.rst``,
with its tables, stalls and bypasses taken from ``rtl/cpl`` and
``rtl/queue``. ``make model`` turns each into a verifier with rumur (the
Debian package of that name), compiles it with ``gcc -O2 -mcx16`` and runs
it. A run fails when its
verifier reports an error or crashes, or when it takes more than five
minutes (``MODEL_LIMIT``, in seconds). The target is not part of CI.

``dv/model_check/pln_queue_proto.m`` is the protocol seen at the ports. It
holds the host driver with its SQ and CQ rings in host memory, the fetch with
its entry returns, hardware commands with a data write, firmware commands
(pop, transfer, CPL_STATUS), the pending list, the CQE writes, the MSI-X
message, both doorbells, and a controller reset with the firmware's
acknowledgement or its timeout and the enable epoch. A message that a state
does not expect fails an assertion. We made these choices where the
specification leaves the model free:

- An entry and its tail doorbell are one step, because PCIe keeps the
  host's posted writes in order.
- Host memory takes a write and answers it in one step, because the data is
  visible before its B response.
- CQE writes of one CQ share an AXI ID, so host memory takes them in order.
  Data writes and CQE writes are not ordered with each other.
- The entries of a read reach their commands when its last beat returns, as
  the head moves (finding M1 under `Findings`_).
- The firmware keeps its records per epoch, so after an acknowledgement
  timeout it can still send a completion or a transfer start for a tag that
  a new command already holds.

``dv/model_check/pln_cpl_pipe.m`` is ``pln_cpl`` cycle by cycle, with the
post side of ``pln_queue``. One rule fires per clock. It holds the intake
and append stages, the list flops, the next-context and record RAMs with
their one-cycle read, the four-phase group pick, the pop and post registers,
the wait, CQE, write and done FIFOs, the release and event flags, and on the
queue side the post slot, the wait for the arbiter's grant, stages RD to P3,
``cq_room_r``, ``post_held`` and ``post_rsp``. The environment may present
one request a cycle, any pattern of ``cwr_ready``, ``cdone``, release and
event readies, a grant after any wait, and a head doorbell that frees every
written entry of a CQ while no post to it is between RD and P3. CC.EN
cleared raises halt, and ``init_req`` follows once the unit is idle. A RAM
row of a released context is undefined, so a read of it before it is written
again stops the verifier.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Model
   * - a fetch reads only published SQ slots, and no slot goes back to the
       host while a fetch still reads it
     - protocol
   * - a CQE is never written to a CQ slot that the host has not read
     - protocol
   * - a CQE is never visible before its command's data, and an MSI-X message
       never before the CQEs it covers
     - protocol
   * - every CQE is for an outstanding command, is new when its phase
       matches, and reports an SQ head between the host's head and tail that
       has passed the command's own entry
     - protocol
   * - every command in flight has a free CQ entry, and the credit counts the
       free entries less those commands
     - protocol
   * - host memory is idle when CSTS.RDY falls (a completion of an earlier
       epoch shows as a CQE before its data)
     - protocol
   * - from every state, every outstanding command can still complete
     - protocol
   * - a pop takes the oldest context of its list, the lists match the
       append order, and a post carries the record of its own context
     - pipeline
   * - a shown post never waits for CQ room, no post reaches a full CQ, and
       the FIFOs have room for every post and ``cdone``
     - pipeline
   * - no ``init_req`` while a CQE write is open, and from every state every
       context can be released
     - pipeline

Runs
~~~~

``make model`` runs the models at the sizes below. A run that changes the
model's constants names them.

.. list-table::
   :header-rows: 1

   * - Run
     - Sizes
   * - ``proto_reset``
     - one SQ of 3 entries, a CQ of 3, 3 CIDs, 3 contexts, reads of up to 2
       entries, firmware commands, one controller reset
   * - ``proto_shared``
     - two SQs of 3 entries sharing a CQ of 3, 2 CIDs each, 3 contexts,
       reads of up to 2 entries, hardware commands only, one controller
       reset (``NumSq=2 NumCid=2 FwCommands=false``)
   * - ``proto_two_fw``
     - as ``proto_shared`` with one CID per SQ and firmware commands
       (``NumSq=2 NumCid=1``)
   * - ``cpl_pipe``
     - two CQs of 2 entries (CQ 0 with IEN), 3 contexts, FIFOs of 4 and 8 as
       in the RTL, one controller reset

A fault run breaks one rule of the design in a copy of the model, and its
verifier must report an error, or ``make model`` fails. The property that
catches each fault is named below.

.. list-table::
   :header-rows: 1

   * - Run
     - Rule broken
     - Caught by
     - Top-level test of the rule
   * - ``proto_fault1``
     - the head moves when the fetch is issued (plan review row R1)
     - SQ slot handed back while its fetch is still reading it
     - ``sq_full_head``
   * - ``proto_fault2``
     - a completion is requested before the data write's B response
     - CQE visible before the command's data
     - ``cqe_after_data``
   * - ``proto_fault3``
     - the MSI-X event is raised at the post, not at the CQE's B response
     - MSI-X message seen before the CQE it covers
     - ``check_interrupts`` in every test
   * - ``proto_fault4``
     - no CQ credit (row R6)
     - every command in flight has a free CQ entry
     - ``cq_unreaped``
   * - ``proto_fault5``
     - CPL_STATUS without the epoch check (row R5)
     - CQE visible before the command's data
     - ``mbox_reset_late``, ``meet_fw_cpl_reset``
   * - ``proto_fault6``
     - entries go to their commands as their beats return (finding M1)
     - SQ head in a CQE has not passed the command's own entry
     - ``batch_head``
   * - ``pipe_fault1``
     - no ``post_held``
     - a shown post never waits for CQ room
     - ``reset_admin_cq_full``
   * - ``pipe_fault2``
     - no link skip when a pop empties the list that an append joins
     - lists hold their contexts in append order
     - none
   * - ``pipe_deadlock``
     - fault 1 with the room invariant off (``PostRoomCheck=false``)
     - the liveness property, because the reset drain waits for a post that
       waits for a head doorbell
     - ``reset_admin_cq_full``

Not modeled
~~~~~~~~~~~

- One CQ in the protocol model. A run with two SQs of two CIDs each,
  firmware commands and a reset does not finish within the time limit, so
  the runs split these as the table shows.
- Error responses and CSTS.CFS, Delete I/O SQ and CQ, shutdown, Abort, AERs
  and their loan of admin CQ credit, WRR arbitration, coalescing, masking,
  and more than one data write per command.
- One controller reset per run, so the epoch does not wrap.
- In the pipeline model, three contexts and CQs of two entries, so the wait
  and CQE FIFOs (4) and the write FIFO (8) never fill and the post room check
  never stalls a pop. The source arbiter is replaced by one request a cycle,
  ``cdone`` never carries an error, and the error log port is left out. Run
  falls and halt rises in the same cycle.

Findings
--------

These are the bugs that a test, a proof or a model run found in the RTL or
in the specification, each with what found it and the fix.

.. list-table::
   :header-rows: 1

   * - Finding
     - Found by
     - Fix
   * - M1. A command that completes at decode could be posted before the
       last beat of the read that fetched it, and its CQE then reported an SQ
       head that had not passed its own entry.
     - protocol model (``proto_fault6``), then ``batch_head``
     - ``pln_fetch`` sends a batch's entries to decode only after the head
       has moved past them, and the specification states the rule (SQ head
       reporting).
   * - The specification had no word on host memory after a controller
       reset.
     - protocol model
     - The specification lets the host rewrite its queues and buffers once
       CSTS.RDY reads 0, and the protocol model checks it.
   * - ``pln_fifo_ram`` could hold ``out_valid`` low for one cycle with
       entries in it, when a push met a RAM read in flight and the buffer
       drained before that word was read. No entry was lost or reordered.
     - ``fifo_ram_depth8``
     - Such a push takes the buffer slot behind the arriving word, and
       ``a_no_bubble`` holds ``out_valid`` to ``count != 0``.
   * - ``pln_ctx`` did not elaborate at the formal size, because a
       ``pln_fifo_ram`` of Depth 4 got 4 lanes a word.
     - ``ctx_lists``
     - A shallow ``pln_fifo_ram`` packs fewer lanes a word.
   * - An aborted Write that waited for a channel completed normally.
     - ``abort_states``, ``abort_write_cancel``
     - The binder compares the armed aborts as a command leaves the wait
       queue, cancels its descriptor and holds the context until the
       backend's status.
   * - Create I/O CQ hung with AERs outstanding on an admin CQ of 2 entries.
     - ``aer_admin_cq``
     - Outstanding AERs are lent back to the admin CQ's credit
       (``aer_out``, ``adm_limit``).
   * - A refused Abort reported a DW0 other than the model's.
     - ``abort_limit``
     - A refused Abort reports not aborted (DW0 bit 0 set).
   * - An Abort of a completed command hung after mailbox transfers, because
       mailbox loads counted as wait queue exits.
     - ``abort_after_mbox``
     - ``xfer_pop`` pulses only for commands of the wait queue.
   * - A window read past the MSI-X table read the table RAM out of range.
     - ``msix_window_edges`` (table RAM checker)
     - The table RAM is read only for window reads inside the table.

Figures
-------

The figures are kept here and nowhere else in the verification notes. Each
names the make target that measured it and the commit it was measured on.
Commit ``0b10b6e`` has the RTL of ``565f071``, with Dataset Management, Zone
Append and the port-level mends. Its regression, coverage, proof and mutant
figures come from one clean-clone CI run. ``make coverage`` writes the
figures of each unit to ``build/cov/report.txt``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Make target
     - Commit
   * - Regression under the simulator, runs of ``dv/tests.list`` passed
     - 419 of 419
     - ``make test``
     - ``0b10b6e``
   * - Regression under Verilator with coverage, runs passed
     - 419 of 419
     - ``make coverage``
     - ``0b10b6e``
   * - Model self-test
     - 736 of 736 checks
     - ``make test``
     - ``0b10b6e``
   * - Line and branch coverage of the RTL, both builds and the unit
       testbenches merged
     - 98.6% of lines (4,489 of 4,553), 97.1% of branches (2,174 of 2,238)
     - ``make coverage``
     - ``0b10b6e``
   * - Covergroup bins and cover properties hit
     - 382 of 382 bins, 31 of 31 cover properties
     - ``make coverage``
     - ``0b10b6e``
   * - Proofs passed
     - 25 of 25
     - ``make formal``
     - ``0b10b6e``
   * - Mutant rows killed, proved, waived and failed
     - 53, 4 (rows 9, 30, 46 and 73), 1 (row 59), 0 of 58
     - ``make mutants``
     - ``0b10b6e``
   * - Model check runs that ended as expected, and the states of the pass
       runs ``proto_reset``, ``proto_shared``, ``proto_two_fw`` and
       ``cpl_pipe``
     - 13 of 13, with 358,928, 321,464, 191,160 and 103,780 states (not
       rerun, the protocol models do not cover the protection engine or
       the allocation port)
     - ``make model``
     - ``763a56f``

The throughput and latency figures below are per build, against the targets
of the requirements.

.. list-table::
   :header-rows: 1

   * - Measure
     - Large build
     - Small build
     - Target
     - Make target
     - Commit
   * - ``perf_read``, 4 KiB reads without metadata
     - 99.5%
     - 99.5%
     - at least 85% of 16 bytes a cycle
     - ``make perf``
     - ``565f071``
   * - ``perf_write``, 4 KiB writes without metadata
     - 90.1%
     - 90.2%
     - at least 85%
     - ``make perf``
     - ``565f071``
   * - ``perf_read_pi``, Type 1 PI stripped
     - 99.1%
     - 99.1%
     - at least 85%
     - ``make perf``
     - ``565f071``
   * - ``perf_write_pi``, PI checked and passed
     - 90.6%
     - 90.3%
     - at least 85%
     - ``make perf``
     - ``565f071``
   * - ``perf_read_pi64``, 64-bit guard, Type 1, 16-byte PI stripped
     - 99.1%
     - 99.1%
     - at least 85%
     - ``make perf``
     - ``565f071``
   * - ``perf_write_pi64``, 64-bit guard, 16 bytes checked and passed
     - 90.5%
     - 90.5%
     - at least 85%
     - ``make perf``
     - ``565f071``
   * - ``perf_sgl_read``
     - 99.5%
     - 99.5%
     - at least 85%
     - ``make perf``
     - ``565f071``
   * - ``perf_sgl_write``
     - 90.1%
     - 90.1%
     - at least 85%
     - ``make perf``
     - ``565f071``
   * - ``perf_append``, 4 KiB Zone Append, Type 1, PIREMAP, 8 bytes remapped, answers after 0 to 200 cycles
     - 90.5%
     - 90.6%
     - at least 85%
     - ``make perf``
     - ``565f071``
   * - ``perf_short``, 800 one-block commands
     - 94.5%
     - 94.4%
     - at least 85%
     - ``make test``
     - ``0ae2c92``
   * - ``perf_latency``, doorbell to first backend descriptor
     - 39 cycles beyond host latency
     - 39 cycles beyond host latency
     - at most 40
     - ``make test``
     - ``e207aad``

Not covered
-----------

- ``mbox_get_log`` checks the error log entries it reads only for the queue,
  identifier, status and parameter error location of the failed commands.
  The error unit's own tests cover the rest of each entry.
- The specification gives Command Sequence Error of a Delete I/O SQ during a
  shutdown with DNR set, and ``shutdown_delete_sq`` still accepts either
  value.
- Two commands on overlapping LBAs or host buffers, and a namespace table
  write against commands to that namespace, are kept apart by the tests
  (see `Requests that meet`_).
- What the proofs and the model checks leave out is listed under
  `Not proved`_ and `Not modeled`_.
