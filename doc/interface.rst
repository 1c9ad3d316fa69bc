Interface
=========

Carlingford-LDPC is seen from outside through five port groups on one clock:
an AXI4-Lite subordinate for software, a 256-bit AXI4 manager to the
controller's staging buffer, a sense request stream and a sense data stream
to the channel sequencers, and one interrupt. This page gives everything
visible at those ports. Field layouts are also defined as packed structs in
``cl_pkg`` and, for software, in ``sw/cl_regs.h``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk_i``
     - in
     - 1
     - the only clock, 384 MHz
   * - ``rst_ni``
     - in
     - 1
     - active-low reset, asserted asynchronously, released through the
       block's own two-flop synchronizer
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - 
     - addr 16, data 32
     - AXI4-Lite subordinate (``awaddr``, ``awprot``, ``wdata``, ``wstrb``,
       ``bresp``, ``araddr``, ``arprot``, ``rdata``, ``rresp`` and the
       valid/ready pairs)
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - 
     - addr 32, data 256, id 4
     - AXI4 manager (``awid``, ``awaddr``, ``awlen``, ``awsize``,
       ``awburst``, ``awcache``, ``awprot``, ``wdata``, ``wstrb``,
       ``wlast``, ``bid``, ``bresp``, ``arid``, ``araddr``, ``arlen``,
       ``arsize``, ``arburst``, ``arcache``, ``arprot``, ``rid``,
       ``rdata``, ``rresp``, ``rlast`` and the valid/ready pairs)
   * - ``sense_req_valid_o``, ``sense_req_ready_i``, ``sense_req_o``
     - out, in, out
     - 1, 1, 110
     - sense requests, one ``cl_sense_req_t`` per transfer
   * - ``sense_tvalid_i``, ``sense_tready_o``, ``sense_tdata_i``, ``sense_tlast_i``, ``sense_tuser_i``
     - in, out, in, in, in
     - 1, 1, 128, 1, 18
     - sense data, AXI4-Stream, ``tuser`` is ``cl_sense_user_t``
   * - ``irq_o``
     - out
     - 1
     - level interrupt

Reset
-----

While ``rst_ni`` is low, and in the first cycle after the synchronized
release, no port accepts a transfer: every ready output is low, no valid
output is high and ``irq_o`` is low. The synchronized release comes two
clock edges after ``rst_ni`` rises. Reset clears every job context, queue,
ring index, counter, the error log, the valid bits of the LLR table (so it
reads its defaults), the retry table and the history table. Transfers that
were in flight at the ports when reset was asserted are abandoned, so the
manager and subordinate on the other side must be reset with the block.

After the release the scheduler refills its free list of job contexts at
one context a cycle. In the first 64 cycles after the synchronized release,
STATUS idle reads 0 and no descriptor is taken from the ring (``DESC_HEAD``
stays put), although the registers and the ring can be written. A
descriptor that waits through them is taken in the 65th cycle at the
earliest.

Integration rule: the channel sequencers are reset together with the block.
A sense response that left a sequencer before the reset carries a tag the
block may have reused after it.

Register interface
------------------

Registers are 32 bits wide at word addresses. Only full-word writes
(``wstrb`` = 1111) take effect. A partial write and an access to an unmapped
address complete with SLVERR and change nothing. They set no ``REG_ERROR``
bit and log nothing. A write refused by a range or ownership check (a
``REG_ERROR`` bit) completes with OKAY. Fields not listed read as zero. A
write to a read-only register is ignored with OKAY, and a write-only
register reads zero. Accesses are served one at a time, reads and writes
alternate when both wait.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x434C4450
     - block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - [15:0] Z, [16] XOR built, [17] history built
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - [0] ENABLE: fetch descriptors
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - [6:0] active jobs, [14:8] quarantined contexts, [16] idle: no job
       active or quarantined and the free context list refilled after
       reset, [17] ABORT_WAITING: an ``ABORT`` request waits for the
       scheduler
   * - 0x010
     - ``IRQ_STATUS``
     - RO, W1C
     - 0
     - levels: [0] CPL: completion ring not empty, [1] ERRLOG: error log
       not empty, [2] REG_ERROR: any ``REG_ERROR`` bit set; sticky, write 1
       to clear: [3] TIMEOUT: a completion with status TIMEOUT was written,
       [4] MEMORY: a memory reported a double-bit error, [5] INJECTED: the
       armed error injection was applied
   * - 0x014
     - ``IRQ_MASK``
     - RW
     - 0
     - [5:0] enables for the ``IRQ_STATUS`` bits
   * - 0x018
     - ``REG_ERROR``
     - RW1C
     - 0
     - sticky: [0] descriptor entry write refused, [1] ``DESC_TAIL`` write
       refused, [2] ``CPL_HEAD`` write refused, [3] LLR table write refused,
       [4] configuration or ``ERR_INJECT`` write out of range refused,
       [5] ``ABORT`` write refused
   * - 0x01C
     - ``RELEASE``
     - RO
     - 0x00000100
     - [15:8] MAJOR and [7:0] MINOR of the release (1.0)
   * - 0x020
     - ``DESC_HEAD``
     - RO
     - 0
     - [6:0] next descriptor the block fetches
   * - 0x024
     - ``DESC_TAIL``
     - RW
     - 0
     - [6:0] doorbell: one past the last posted descriptor
   * - 0x028
     - ``CPL_HEAD``
     - RW
     - 0
     - [6:0] next completion software reads
   * - 0x02C
     - ``CPL_TAIL``
     - RO
     - 0
     - [6:0] one past the last completion written
   * - 0x040
     - ``STAGING_BASE``
     - RW
     - 0
     - [31:5] staging region base, 32-byte aligned ([4:0] read zero)
   * - 0x044
     - ``ERASED_THRESHOLD``
     - RW
     - 256
     - [15:0] a first hard read with fewer zero bits is an erased page
   * - 0x048
     - ``RETRY_LIMIT``
     - RW
     - 8
     - [5:0] retry reads per job, 1 to 32
   * - 0x04C
     - ``ITER_LIMIT``
     - RW
     - 20
     - [4:0] decoder iteration limit, 1 to 20
   * - 0x050
     - ``STEPS``
     - RW
     - 0x0204
     - [7:0] soft step, [15:8] valley sweep step, in offset units
   * - 0x054
     - ``RESTART_LIMIT``
     - RW
     - 2
     - [1:0] decode restarts after memory errors
   * - 0x058
     - ``WATCHDOG``
     - RW
     - 0
     - [23:0] job time limit in units of 1,024 cycles, 0 disables
   * - 0x05C
     - ``RETRY_LENGTH``
     - RW
     - 0x010101
     - [5:0] lower, [13:8] middle, [21:16] upper page retry table length,
       each 1 to 32
   * - 0x060
     - ``ABORT``
     - WO
     - 
     - [15:0] descriptor tag of the jobs to abort
   * - 0x064
     - ``ERR_INJECT``
     - RW
     - 0
     - [0] ARM: write 1 to arm, reads 1 until applied or missed, [3:1]
       memory (``cl_mem_e``), [4] engine, [5] DOUBLE: flip two bits, [6]
       AT_ITER, [7] MISSED (read only), [12:8] iteration, 0 to 19
   * - 0x080
     - ``JOBS_DONE``
     - RO
     - 0
     - completions written
   * - 0x084
     - ``MISCORRECTIONS``
     - RO
     - 0
     - decodes with zero syndrome and a bad CRC
   * - 0x088
     - ``SENSE_ERRORS``
     - RO
     - 0
     - failed senses and sense protocol errors
   * - 0x08C
     - ``AXI_ERRORS``
     - RO
     - 0
     - SLVERR and DECERR responses
   * - 0x090
     - ``DECODES``
     - RO
     - 0
     - decodes ended by the engines, those stopped by a double-bit error
       included, but not those stopped by an abort
   * - 0x094
     - ``STALL_CYCLES``
     - RO
     - 0
     - engine hazard stall cycles, both engines
   * - 0x098
     - ``TIMEOUTS``
     - RO
     - 0
     - completions with status TIMEOUT
   * - 0x09C
     - ``ABORTS``
     - RO
     - 0
     - completions with status ABORTED
   * - 0x0A0
     - ``ERRLOG_COUNT``
     - RO, W1C
     - 0
     - [6:0] entries held (up to 64), [31] overflow, sticky, write 1 to clear
   * - 0x0A4
     - ``ERRLOG_DATA``
     - RO
     - 0
     - reading pops the oldest entry: [31] valid, [30:14] info, [13:10]
       generation, [9:4] job, [3:0] code; an empty log reads 0
   * - 0x0A8
     - ``CORRECTED_BITS``
     - RO
     - 0
     - sum of the corrected bits of DELIVERED completions
   * - 0x0AC
     - ``RESTARTS``
     - RO
     - 0
     - sum of the restarts field of all completions
   * - 0x0C0 + 4m
     - ``MEM_CORRECTED``
     - RO
     - 0
     - memory m (``cl_mem_e``, 0 to 7): single-bit errors corrected
   * - 0x0E0 + 4m
     - ``MEM_UNCORRECTED``
     - RO
     - 0
     - memory m: double-bit errors detected
   * - 0x100 + 4s
     - ``DELIVERED_STEP``
     - RO
     - 0
     - step s (0 HARD to 5 XOR): DELIVERED completions whose last step is s
   * - 0x1000 + 32e + 4w
     - ``DESC_RING``
     - RW
     - 
     - descriptor entry e (0 to 63), word w (0 to 7)
   * - 0x1800 + 32e + 4w
     - ``CPL_RING``
     - RO
     - 
     - completion entry e, word w
   * - 0x2000 + 256t + 8e + 4w
     - ``RETRY_TABLE``
     - RW
     - 0
     - page type t, entry e (0 to 31): word 0 holds the offsets of levels
       0 to 3 (byte l is level l), word 1 [23:0] levels 4 to 6
   * - 0x3000 + 4((3d + t)*3 + m)
     - ``LLR_TABLE``
     - RW
     - defaults
     - die d, page type t, mode m: nibble i ([4i+3:4i]) is the signed LLR of
       soft index i
   * - 0x4000 + 4(3g + t)
     - ``HISTORY``
     - RW
     - 0
     - block group g (0 to 255), page type t: [4:0] retry entry of the last
       successful retry

A configuration write outside its range (``RETRY_LIMIT``, ``ITER_LIMIT``,
``RETRY_LENGTH``, ``ERR_INJECT``) is refused whole and sets
``REG_ERROR[4]``. A write to the retry table's word 0 is held and takes
effect together with the next write of word 1 of the same entry, so a job
never sees half an entry. An ``LLR_TABLE`` write with -8 in any nibble is
refused and sets ``REG_ERROR[3]``. In a build without the history table
the ``HISTORY`` window reads zero and ignores writes. Every refused write
also logs a code 11 entry.

Counters
^^^^^^^^

Every counter is 32 bits wide, starts from 0 at reset and wraps from
0xFFFFFFFF to 0 without any flag. The completion counters (``JOBS_DONE``,
``TIMEOUTS``, ``ABORTS``, ``CORRECTED_BITS``, ``RESTARTS`` and
``DELIVERED_STEP``) take their fields from the completion record as it is
written into the ring, so for example ``CORRECTED_BITS`` is the sum of word
2 [15:0] over the DELIVERED records. The LLR banks, the APP memory and
the XOR accumulators can read a word more than once between writes, so
there a word is counted at the first read that finds the error and not
again until it is written. A word with one flipped bit therefore adds
exactly 1 to ``MEM_CORRECTED`` however often it is read. The other
memories count every read that finds an error. What one count means
differs per memory:

.. list-table::
   :header-rows: 1

   * - memory
     - reads of a word between writes
     - one count is
   * - LLR
     - initialization, check sweep and output pass of the decode
     - a faulty LLR word of one decode (a restart loads the bank again, so
       it can count again)
   * - APP
     - the next phase-1 read, and in the last iteration the check sweep and
       the output pass
     - a faulty APP word as one iteration wrote it
   * - Q, SIGN, ROW
     - one read
     - a faulty word as one iteration wrote it
   * - SOFT
     - one read by each load from the slot
     - a faulty slot word read by one decode
   * - OUT
     - one read by data out
     - a faulty output word of one decode
   * - XOR
     - one read by the next accumulation, which writes it again, or two by
       the rebuild (its check pass and its stream pass)
     - a faulty accumulator word as one accumulation wrote it

A read by each engine in the same cycle counts two. ``MEM_CORRECTED`` and
``MEM_UNCORRECTED`` of CL_MEM_XOR stay 0 in a build without XOR.

A completion or memory event is counted at most two cycles after it
happens, and a read returns the counts of the cycle in which it is served.
Two reads are at least four cycles apart, so a counter read that follows a
``CPL_TAIL`` read includes every completion that ``CPL_TAIL`` showed.

Job counts
^^^^^^^^^^

The counts in ``STATUS`` follow the rings. A job counts as active from the
fetch that advances ``DESC_HEAD`` past its descriptor to the write that
advances ``CPL_TAIL`` past its completion. At that write its context either
becomes free or starts to count as quarantined, for one of the reasons
below, until the hold ends. A context is never counted twice, so the two
counts add up to at most 64.

.. list-table::
   :header-rows: 1

   * - hold at the completion write
     - reason
     - the hold ends
   * - none
     - no queue entry or sense refers to the context
     - at the write
   * - a sense request of the job is shown on the port or was taken by
       it, and its response has not been staged
     - a late response would carry the tag of the context's next job
     - once the request has been taken and the last such response has been
       staged, which is after its last beat and after the write responses
       of all its staging bursts
   * - a sense, decode or valley search request of the job is still queued
       inside the block
     - the queued request carries the context's tag
     - at the write, or once the requests queued before it have been sent,
       or dropped because their jobs ended
   * - the job waits for a soft slot or an XOR lane
     - the same, for the slot or lane queue
     - no later than 8 cycles after every job that waited for the same
       kind of slot or lane ahead of it has sent its first soft sense
       request of the step (for a lane, the first read of its stripe
       list) or has had its completion written. A job aborted at the head
       of the queue is free within 8 cycles of its completion write

``STATUS`` shows a fetch or a completion write at most 2 cycles after the
ring pointer changes, and the end of a sense hold at most 8 cycles after
the last write response or beat it waits for. A read returns the counts of
the cycle in which it is served. Because two reads are at least four cycles
apart, a ``STATUS`` read that follows a ``DESC_HEAD`` or ``CPL_TAIL`` read
counts every fetch and completion that read showed, and a ``STATUS`` read
that comes before one counts none that it did not show.

The end of a slot or lane hold is bounded but not fixed. We free the held
context a few cycles after the last job ahead of it has been given its slot
or lane, which the ports do not show, so the release can come a few cycles
before or after that job's first request. For a job with a waiting job
ahead of it, a testbench therefore checks that the context stays
quarantined while every slot (or lane) belongs to a job that still waits
for a sense response, and that it is free by the bound, and accepts any
cycle in between. For example, the four slots are held by SOFT2 jobs whose
responses are withheld, SOFT2 jobs A, B and C wait in that order, and B is
aborted. B's completion is written, and B's context stays quarantined until
a withheld response has been staged and its job's decode has ended, so that
A can be given the freed slot. It is free at the latest 8 cycles after A's
first soft sense request.

A descriptor that waits for a context is fetched once one is free, and its
job starts once the scheduler has a cycle with no other event to take. With
no more traffic than in the example, ``DESC_HEAD`` advances within 8 cycles
of ``STATUS`` showing the context free.

Abort
^^^^^

A write to ``ABORT`` asks the scheduler to abort every active job whose
descriptor tag matches [15:0] and whose outcome is not yet decided. The
request is held in the register block, with ``STATUS[17]`` set, until the
scheduler takes it, and it then ends each of those jobs as described in
:doc:`ladder`. The jobs complete ABORTED. A tag with no such job is
ignored without a log entry, and a job whose outcome is already decided
keeps it, even when its completion is still waiting for room in the ring.

The scheduler takes a request in the cycle after the write and marks every
matching job at once, so ``STATUS[17]`` is normally set for a single cycle.
Only one request waits at a time: a write to ``ABORT`` while ``STATUS[17]``
is set is refused, sets ``REG_ERROR[5]`` and logs a code 11 entry, and the
tag is not aborted.

Error injection
^^^^^^^^^^^^^^^

``ERR_INJECT`` plants one bit error in a protected memory so that firmware
and tests can exercise the SECDED path. A write with ARM set arms the
request. The unit that owns the named memory then flips data bit 0, and
bit 1 as well when DOUBLE is set, of the first 64-bit code word of exactly
one write into that memory, after the check bits were computed. The next
read of that word sees a corrected single-bit error or, with DOUBLE, an
uncorrectable one. The request is then applied: ARM clears and
``IRQ_STATUS[5]`` is set, in the cycle of that write for the LLR banks and
the output buffers and one or two cycles after it for the other memories,
whose units report the flip from a register. A report that arrives in the
cycle right after an accepted ``ERR_INJECT`` write belongs to the request
that write replaced, so it leaves the new request armed.

The write that takes the flip depends on the memory:

.. list-table::
   :header-rows: 1

   * - memory (``cl_mem_e``)
     - owner
     - write that takes the flip
   * - 0 LLR
     - cl_dmem
     - the next load write into an LLR bank of engine ENGINE
   * - 1 APP, 2 Q, 3 SIGN, 4 ROW
     - cl_dmem
     - with AT_ITER clear the next write on engine ENGINE; with AT_ITER
       set the first write of iteration ITER (0 is the first iteration) in
       the next codeword that engine ENGINE takes, counted only once the
       engine has decided to run that iteration
   * - 5 SOFT
     - cl_soft
     - the next soft slot write
   * - 6 OUT
     - cl_post
     - the next output buffer write
   * - 7 XOR
     - cl_xor
     - the next accumulator write

Every LLR bank belongs to one engine, and cl_dmem picks the bank, and with
it the engine, when it takes the decode request, before the load starts.
So ENGINE of an LLR request names the engine that will decode the
codeword, whether the load comes from the input address, the staging
buffer or a soft slot. Software cannot choose the engine of a job, so while
a request for LLR, APP, Q, SIGN or ROW is armed, cl_dmem gives the next
decode request a bank of engine ENGINE whenever that engine has a free
bank. A job run alone after the ``ERR_INJECT`` write therefore decodes on
engine ENGINE.

ENGINE is ignored for SOFT, OUT and XOR, and ITER and AT_ITER are ignored
outside APP, Q, SIGN and ROW. The flip lands in whatever job writes next,
which need not be the job under test, and a flipped word that is
overwritten before it is read is never reported.

With AT_ITER set, the request belongs to the first codeword that engine
ENGINE takes after the write, not to a codeword it is decoding at the time
of the write. The writes that initialize APP belong to no iteration and
never take the flip. The engine writes Q, SIGN and ROW words of the next
iteration before it decides whether to run it, so such a write takes the
flip only once that iteration is known to run, and a write of an iteration
the decode does not run never takes it. When the codeword's decode ends
(the engine takes its next codeword or the codeword's bank is released)
without a write of iteration ITER, the request is retired without a flip:
ARM clears and MISSED is set, and ``IRQ_STATUS[5]`` is not set. For
example, a request for iteration 11 with ``ITER_LIMIT`` at 12 is taken by
the first APP write of the twelfth iteration of a decode that runs to the
limit, and it is missed if that decode converges after 8 iterations.
MISSED reads 1 until the next accepted write of ``ERR_INJECT``.

A write replaces the request whole. With ARM set it arms the new fields,
even when an earlier request is still armed, and with ARM clear it
withdraws the armed request. A write with an iteration above 19, or with
memory XOR in a build without XOR, is refused, sets ``REG_ERROR[4]`` and
leaves the request as it was. The fields read back as last written, ARM
reads 1 only while a request is armed, and writes to MISSED are ignored.
A new request reaches the memories two cycles after the register write,
and no write into a memory takes it before then.

Interrupt
^^^^^^^^^

``irq_o`` is the OR of the ``IRQ_STATUS`` bits enabled in ``IRQ_MASK``,
registered, so it follows a status change by one cycle. Bits 0 to 2 are
levels that follow their cause, and a write of 1 to them has no effect.
Bits 3 to 5 are set by their event and held until software writes 1 to
them. The usual service loop reads ``IRQ_STATUS``, clears the sticky bits
it has seen, and then drains the completion ring and the error log.

Error log
^^^^^^^^^

The error log is a 64-entry FIFO of events that software may want to see
one by one. A unit with an event logs one entry, with a code
(``cl_log_code_e``), the job context and generation it concerns and an
info field. Reading ``ERRLOG_DATA`` pops the oldest entry.

Every log source has a one-entry holding register in front of the FIFO.
The sources are the ``CL_LOG_SOURCES`` unit sources on ``log_valid_i``,
``log_ready_o`` and ``log_i`` of cl_regs, and after them the register
block's own source of code 11 entries (source ``CL_LOG_SOURCES`` inside
cl_regs_log). A source sees a plain valid/ready handshake.
``log_ready_o[s]`` is high while the block is live and the holding register
of source s is empty, or is being written to the log in that cycle. It is
driven from registers only and never depends on a ``log_valid_i`` of the
same cycle. A handshake copies the entry into the holding register. Before
live, and in reset, every ready is low and every holding register is empty.

In every cycle the log takes at most one held entry. It picks round-robin by
source number among the sources whose holding register is full, starting
after the source it took last. The taken entry is written to the FIFO. When
the FIFO is full and no ``ERRLOG_DATA`` read pops an entry in that cycle,
the entry is dropped instead and sets the overflow bit
``ERRLOG_COUNT[31]``, which stays set until software writes 1 to it. Every
entry that completed its handshake is either written once or dropped once,
and a drop always sets the overflow bit.

An entry therefore reaches the FIFO one cycle after its handshake at the
earliest. With ``CL_LOG_SOURCES + 1`` sources, a held entry waits at most
``CL_LOG_SOURCES`` further cycles, because every other full register is
taken at most once before it. Entries of one source reach the log in the
order that source offered them. Entries of different sources can reach it
in another order, because the pick goes by source number and not by age.
For example, when sources 0 and 2 both hold an entry and the log took
source 1 last, the entry of source 2 is written first even if source 0
offered its own earlier.

A refused register write holds off the next access until its code 11 entry
has left the holding register, so a read of ``ERRLOG_COUNT`` or
``ERRLOG_DATA`` right after the write already sees that entry.

.. list-table::
   :header-rows: 1

   * - code
     - event
     - logged by
     - info
   * - 0
     - sense failure: the response ends with a status other than OK
     - cl_sense
     - [16:15] status of the last beat, [14:6] beats received (saturating
       at 511), [5:0] role
   * - 1
     - sense length error: an OK response with the wrong number of beats
     - cl_sense
     - as code 0
   * - 2
     - unknown sense tag: no job and generation waits for that role
     - cl_sense
     - as code 0, job and generation from the tag
   * - 3
     - AXI write error on a staging write
     - cl_sense
     - as code 0
   * - 3
     - AXI write error on data out, logged with the job's DELIVERY_ERROR
       result (a job stopped by an abort or expiry before its result logs
       none, and the error is only counted in ``AXI_ERRORS``)
     - cl_post
     - the bank as {engine, bank}
   * - 4
     - AXI read error on a decode input
     - cl_dmem
     - the bank as {engine, bank}
   * - 4
     - AXI read error on the stripe member list
     - cl_sched
     - [4:0] the member whose record the failed beat carried
   * - 5
     - miscorrection: zero syndrome and a bad CRC
     - cl_post
     - [16] a shortened bit set, [15:0] corrected bits
   * - 6
     - erased page
     - cl_dmem
     - zero count of the read
   * - 7
     - bad descriptor
     - cl_sched
     - one bit per failed check: [0] reserved bit set, [1] page type 3,
       [2] step mask zero, [3] output address misaligned, [4] HARD input
       address misaligned, [5] XOR list address or member count
   * - 8
     - corrected memory error
     - not used
     - 
   * - 9
     - uncorrected memory error that stopped a decode, a soft load, a
       readout or an accumulation
     - cl_sched
     - [2:0] the memory (``cl_mem_e``)
   * - 10
     - watchdog expiry
     - cl_sched
     - [2:0] the step the job was in (``cl_step_e``)
   * - 11
     - register write refused
     - cl_regs
     - [15:0] the byte address written; job and generation 0
   * - 12
     - internal error: a converged decode that cl_post finds with a
       non-zero syndrome
     - cl_post
     - iterations of the decode
   * - 12
     - internal error: an event of an ended job that cl_sched drops, one
       entry per dropped event, so an aborted job can log several
     - cl_sched
     - [16] 1, [3:0] the kind of the event

Single-bit errors are never logged, because a single flipped bit is
corrected at every read of its word and would fill the log. They are
counted in ``MEM_CORRECTED`` instead. Codes 13 to 15 are unused.

Rings
-----

Both rings have 64 entries of eight words and are indexed by 7-bit
pointers, the entry number plus a wrap bit. A ring holds (tail - head) mod
128 entries, at most 64.

Descriptors. Software writes the eight words of entry ``DESC_TAIL`` mod 64
and then advances ``DESC_TAIL``. The block fetches the entry at
``DESC_HEAD`` when the ring is not empty, ``CTRL.ENABLE`` is set and a job
context is free, copies it and advances ``DESC_HEAD``. Entries from
``DESC_HEAD`` up to ``DESC_TAIL`` belong to the block: a software write to
one of them is refused and sets ``REG_ERROR[0]``. A ``DESC_TAIL`` write is
refused, setting ``REG_ERROR[1]``, when it would make the ring hold more
than 64 entries or fewer entries than it holds now.

Completions. The block writes a completion into entry ``CPL_TAIL`` mod 64
and advances ``CPL_TAIL``, only while the ring holds fewer than 64 entries.
A job whose completion cannot be written waits, with its outcome fixed.
Software reads entries from ``CPL_HEAD`` up to ``CPL_TAIL`` and advances
``CPL_HEAD``. A ``CPL_HEAD`` write past ``CPL_TAIL`` is refused, setting
``REG_ERROR[2]``.

Jobs complete in any order, each exactly once.

Descriptor
^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [15:0]
     - tag, returned in the completion
   * - 0
     - [21:16]
     - step mask: [16] HARD, [17] RETRY, [18] VALLEY, [19] SOFT2, [20] SOFT3,
       [21] XOR
   * - 1
     - [5:0], [7:6], [9:8]
     - die, page type (0 lower, 1 middle, 2 upper), codeword in the page
   * - 2
     - [15:0], [27:16]
     - block, page
   * - 3
     - [31:0]
     - address of the failed read (the HARD input), 32-byte aligned
   * - 4
     - [31:0]
     - output address for the delivered payload, 32-byte aligned
   * - 5
     - [31:0]
     - stripe member list address, 32-byte aligned (XOR only)
   * - 6
     - [4:0]
     - stripe members other than the target, 1 to 31 (XOR only)

All other bits are reserved and must be zero. The block group of the
history table is block[11:4].

A descriptor is bad, and its job completes ``BAD_DESCRIPTOR`` without any
step, when a reserved bit is set, the page type is 3, the step mask is zero,
the output address is misaligned, HARD is enabled with a misaligned input
address, or XOR is enabled in a build with XOR and has a misaligned list
address or zero members. In a build without XOR the XOR bit is ignored by
these checks, so a step mask with only XOR set is not bad, and its job
completes UNCORRECTABLE with reason NO_STEP.

Completion record
^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [15:0], [21:16]
     - descriptor tag, job context
   * - 0
     - [26:24]
     - status: 0 DELIVERED, 1 UNCORRECTABLE, 2 ERASED, 3 BAD_DESCRIPTOR,
       4 TIMEOUT, 5 ABORTED, 6 DELIVERY_ERROR
   * - 0
     - [30:28]
     - last step that ran: 0 HARD, 1 RETRY, 2 VALLEY, 3 SOFT2, 4 SOFT3,
       5 XOR, 7 none
   * - 1
     - [3:0]
     - reason: 0 none, 1 iteration limit, 2 miscorrection, 3 sense, 4 AXI,
       5 memory, 6 stripe, 7 no step
   * - 1
     - [12:8], [23:16], [31:24]
     - iterations of the final decode, iterations in total (saturating at
       255), miscorrections (saturating at 255)
   * - 2
     - [15:0], [31:16]
     - corrected bits of the final decode, retry reads issued
   * - 3
     - [31:0]
     - ones disparity (ones minus zeros, signed) of the last hard read
       decoded or found erased, 0 when there is none
   * - 4, 5
     - 
     - offset vector of the last read decoded: byte l of words 4 and 5 is
       the signed offset of level l (0 to 6); zero for the HARD input, the
       best vector for the VALLEY read and the soft center for a soft decode
   * - 6
     - [7:0], [15:8]
     - retry table entry of the last read decoded (0 unless it was a retry
       read), decode restarts

The reason is that of the job's last failure and is 0 for DELIVERED,
ERASED and BAD_DESCRIPTOR. DELIVERY_ERROR carries reason AXI.

Sense interface
---------------

A sense request (``cl_sense_req_t``) carries a 16-bit tag {job[5:0],
role[5:0], generation[3:0]}, the die, block, page, page type, codeword index
and seven signed 8-bit offsets, one per TLC read level (level l is read
voltage V(l+1)). The lower page reads levels 0 and 4, the middle page 1, 3
and 5, and the upper page 2 and 6. The role names the sense within its
job: 0 a read to be decoded, 1 to 5 the soft senses (center, -1, +1, -2, +2
steps), 8 + 7l + p valley sweep position p of the page's l-th level, 32 + m
XOR member m.

.. list-table::
   :header-rows: 1

   * - step
     - roles
     - offsets
   * - RETRY
     - 0
     - retry table entry (h + n) mod length at walk position n
   * - VALLEY
     - 8 to 21 (lower and upper page) or 8 to 28 (middle page)
     - the valley center with the page's l-th level moved by (p - 3) x
       sweep step
   * - VALLEY
     - 0, once the search has ended
     - the best vector
   * - SOFT2
     - 1, 2, 3
     - the soft center with every level of the page moved by 0, -1 and +1
       soft steps
   * - SOFT3
     - 1 to 5, or 4 and 5 when the SOFT2 slot is reused
     - as SOFT2, and -2 and +2 soft steps
   * - XOR
     - 32 + m for member m (0 to 30)
     - zero, with the die, block, page, page type and codeword index of the
       member's list record

Every offset saturates to -128 and 127. The sweep senses of a job are all
requested at once in role order, and so are the senses of a soft step.

Every request gets exactly one response on the sense data stream. The beats
of one response are contiguous, and responses to different requests may
come in any order. ``tuser`` carries the request's tag and a status on every
beat; the status of the ``tlast`` beat decides. A good response is exactly
9Z/16 beats (288 at Z = 512) with status OK; beat j carries codeword bytes
16j to 16j+15, byte 0 in ``tdata[7:0]``. A failed sense ends with ``tlast``
and a non-OK status after any number of beats. A response with the wrong
length, or with a tag whose job and generation are not waiting for that
role, is a protocol error: the block drains it, logs it and, where its job
still waits for that sense, fails the sense.

The block holds ``sense_tready_o`` low only while it waits for room in the
staging path or in the soft slot memory, which both always drain.

Staging. Each sense is written to the staging buffer at
``STAGING_BASE`` + job x 72Z + slot x 9Z, as 9Z/32 beats of 256 bits. A read
to be decoded takes a free slot from 0 to 6, and the sweep and soft senses
of a job all go to slot 7, which is never read back. The block reports a
sense done only after every write response for it has returned. A failed
sense may leave its slot written in part. What the block stages past the
last whole 256-bit beat that the failed response delivered is undefined, and
the slot is not read for that sense.

Buffer interface
----------------

The AXI4 manager issues INCR bursts of 32-byte beats (size 5), at most 16
beats, never crossing a 4 KB boundary, with all write strobes set. Each
client has one ID, so each client's responses return in order: reads 0 the
decode input loader, 1 the stripe list and member reader; writes 0 sense
staging, 1 data out. At most 32 bursts are outstanding. A write burst is
issued only when all its data is held, and a read burst only when there is
room for all its data, so the block never stalls the W or R channel while
it has bursts outstanding. SLVERR and DECERR fail the transfer they belong
to. ``awcache``/``arcache`` are 0011 and ``awprot``/``arprot`` 000.

Decode inputs (the HARD input and staged reads) are read as 9Z/32 beats from
a 32-byte-aligned address. Data out writes the 65Z/8-byte payload (data and
metadata, 130 beats at Z = 512) to the descriptor's output address, in
bursts of at most 16 beats. Each burst is issued only once all of its beats
have been read out of the output buffer and checked.

Stripe list. Read client 1 reads the list of an XOR job from the
descriptor's list address, one 32-byte beat per member, in bursts of at
most 16 beats. Bits [31:0] of a record are laid out as descriptor word 1
(die, page type, codeword index) and bits [63:32] as descriptor word 2
(block, page). The other bits are ignored. A read error on a beat fails the
step with reason STRIPE when it reaches the scheduler, unless a member
failure has already failed the step. Members whose records came before the
failed beat may be sensed, and no member from the failed beat on is sensed.
The list of a 31-member stripe is two bursts, or three when it crosses a
4 KB boundary. While one XOR job has more than seven members sensed or
decoding that have not yet reached its accumulator, the member senses of
the other XOR job wait, and its list reads stop while 16 of its records
wait.

Aborts, timeouts and memory errors
----------------------------------

An abort, from the ``ABORT`` register or from the watchdog, is seen at the
ports as follows:

* Once the scheduler has taken the abort, no new sense request, decode
  input read, list read or data out burst is issued for the job, and
  staging writes go out only for the responses of senses already issued.
  The ports do not show when the abort is taken, so requests and bursts of
  the job can appear until its completion is written. After it, only a
  sense request already shown on the port and those staging writes can
  appear.
* No abort waits for ``sense_req_ready_i``. While the port stays low, the
  completion of an aborted or timed-out job is written anyway, and later
  aborts and expiries are carried out and complete as well. The completion
  does wait for a decode inside an engine to stop, for room in the
  completion ring, and for the write responses of every staging burst open
  when the abort is taken, of any job. Bursts already issued end normally,
  and every decode input read, list read and data out burst of the job has
  had its last response when the completion is written.
* Sense requests already issued stay outstanding. Their responses must
  still be sent, and the block accepts and stages them as usual, before or
  after the completion is written. A request that is already shown on the
  port (``sense_req_valid_o`` high) when the abort arrives stays valid
  until it is taken, because a valid is never withdrawn. It counts as
  issued, so the completion can be written before it is taken. The context
  stays quarantined (``STATUS``) until every issued request has been taken
  and its response staged, and only then takes a new descriptor.
* A sense request of the job that the port has not shown is withdrawn and
  never sent. Its context is either free at the completion write or stays
  quarantined until the requests queued before it have been sent or
  dropped because their jobs ended. A decode or valley search request
  still queued, and a place in the soft slot or XOR lane queue, hold the
  context in the same way, within the bounds given under Job counts. While
  ``sense_req_ready_i`` stays low, each job aborted with a sense request
  still queued can hold one more context, and descriptors are held back
  once all 64 are taken.
* Data out stops before its next burst, so the output address of an
  aborted job can hold any number of whole bursts of the payload. Software
  must ignore it, because the completion says ABORTED or TIMEOUT.

Whether an abort or a result ends a job is decided in the scheduler, which
takes the events of a job one at a time, results (decode results, load
events, sense results, valley results and XOR events) ahead of aborts. An
``ABORT`` request or a watchdog expiry marks the job in the cycle it
arrives, and the mark is taken as soon as no result waits, so a result that
has reached the scheduler by the cycle of the mark is always taken before
it. A result taken first latches the job's outcome when it decides it
(DELIVERED, ERASED, DELIVERY_ERROR, or a failure of the job's last step),
and from then on the job ignores aborts and the watchdog. An abort taken
first fixes the status at ABORTED or TIMEOUT, and no result of the job that
follows changes its completion. Aborts are carried out one at a time, so a
mark also waits while an earlier abort is carried out, and results of the
marked job are taken meanwhile. The cases where the watchdog meets another
event are listed below.

A double-bit memory error looks like a slower decode at the ports, with
three exceptions. A decode restart reads its staged input again from the
staging buffer (or the HARD input from the input address). A soft-slot
error repeats the step's soft senses with the same roles, so the sense
stream sees that set of requests twice. A double-bit error in the output
buffer during data out stops it before the next burst, and the restarted
decode writes the whole payload again from its first beat, so the output
address can be written more than once before a DELIVERED completion.
Single-bit errors change nothing at the ports and are only counted in
``MEM_CORRECTED``. Double-bit errors are counted in ``MEM_UNCORRECTED`` and
set ``IRQ_STATUS[4]``.

Ordering where requests meet
----------------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - software write to a descriptor entry the block owns, including the
       entry being fetched in that cycle
     - refused, ``REG_ERROR[0]``
   * - ``DESC_TAIL`` write in the cycle of a fetch
     - both take effect; the write is checked against the head before the
       fetch
   * - ``CPL_HEAD`` write in the cycle a completion is written
     - both take effect; the write is checked against the tail before the
       completion
   * - read of a completion entry outside ``CPL_HEAD`` to ``CPL_TAIL``
     - returns the ring's content, order free
   * - retry or LLR table write while jobs use the table
     - a job sees the value at the cycle of its lookup (the retry entry when
       its sense is issued, the LLR table when its load starts); order free
       between jobs
   * - history write by software and update by a successful retry, same
       entry and cycle
     - the hardware update is kept
   * - software write of a ``HISTORY`` entry and the update of a job that
       completes DELIVERED from a retry read of that entry
     - order free until ``CPL_TAIL`` shows that job's completion, because
       the update is written no later than the completion enters the ring
   * - history read by a job starting its walk and an update by another job
     - order free
   * - history read by software and an update of the same entry at about
       the same time
     - the read returns the entry before or after the update, order free
   * - ``ERRLOG_DATA`` read in the cycle a held entry is taken into the log
     - the read pops the oldest entry, the new entry is appended; with 64
       entries held the pop makes room and nothing is dropped, and an
       empty log reads 0 and keeps the new entry
   * - ``ERRLOG_COUNT`` write clearing the overflow in the cycle an entry
       is dropped
     - the overflow stays set
   * - counter read in the cycle the counter counts
     - the read returns the count before that event, the next read
       includes it
   * - ``IRQ_STATUS`` write of 1 in the cycle its sticky bit is set again
     - the bit stays set
   * - ``ABORT`` write in the cycle a job with that tag completes, or has
       its outcome decided
     - the job keeps its outcome; the request reaches the scheduler at
       least one cycle after the write, and the scheduler aborts only the
       jobs still undecided when it takes the request
   * - ``ABORT`` write while an earlier request waits, including the cycle
       the scheduler takes it
     - refused, ``REG_ERROR[5]``
   * - abort taken while the job's last data out burst waits for its
       response, or while its DELIVERED result is on its way to the
       scheduler
     - the job completes ABORTED, although the output address may hold
       the whole payload; the outcome is decided only when the scheduler
       takes the result
   * - decode result, load event, valley result or XOR event of a job that
       reaches the scheduler after its abort was taken
     - dropped as stale, because the job no longer waits for it, and
       logged as code 12; it changes no field of the completion
   * - sense response of an aborted job
     - staged as usual and counted as returned, without a log entry; the
       context leaves quarantine once the last such response is staged
   * - watchdog expiry in the cycle a decode result or load event of the
       job reaches the scheduler
     - the result is taken first. When it decides the outcome, the job
       completes with it and the expiry has no effect. Otherwise the ladder
       moves on, the abort is taken next, and the job completes TIMEOUT
       with a code 10 entry
   * - watchdog expiry in the cycle a sense result of the job reaches the
       scheduler
     - the same: the sense result is taken first, and the job completes
       TIMEOUT unless that result failed the job's last step (UNCORRECTABLE)
   * - watchdog expiry in the cycle an ``ABORT`` request for the job's tag
       reaches the scheduler
     - the job completes ABORTED, with no code 10 entry. At different
       cycles the first to mark the job decides, and only one abort is
       carried out
   * - watchdog expiry or abort of a job whose outcome is latched,
       including while its completion waits for room in the ring
     - no effect. The job completes once with its latched outcome, and
       nothing is logged or counted in ``TIMEOUTS`` or ``ABORTS``
   * - ``ERR_INJECT`` write in the cycle the armed request is applied
     - the flip belongs to the old request, which sets ``IRQ_STATUS[5]``;
       the write then replaces the request, so a new request with ARM set
       stays armed and waits for a write of its own
