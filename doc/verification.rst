Verification
============

The block is checked against one transaction-level reference model written
in C from this specification (``dv/model``). The model holds the
fixed-point decoder bit for bit, the LLR mapping, the descrambler, CRC-32,
erased detection, the valley search, the XOR rebuild and the ladder's
decisions, and a threshold-voltage NAND model with eight states supplies the
sense data. Two testbenches use it over DPI: one for the decoder core, the
hardest unit, and one for the whole block. Expected values come from the
model, zlib's crc32 or the NumPy and galois code script, never from the RTL.

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - testbench
     - device under test
     - what stands around it
   * - engine (``dv/tb/engine``, ``make tb-engine``)
     - cl_dmem and cl_ldpc
     - a scheduler player that posts decode requests, a loader player that
       fills the banks at a random rate, and a post player with random
       back-pressure and late bank releases; every decode is compared with
       ``cl_decode`` (decoded bits, channel bits, iterations, converged flag)
   * - scheduler (``dv/tb/sched``, ``make tb-sched``)
     - cl_sched
     - directed drivers of descriptors, aborts, sense results and list
       errors that keep the other inputs idle, hold the sense, decode,
       valley search or completion port where a test stalls that unit and
       keep every other output ready, and acknowledge each abort two cycles
       after it goes out. The watchdog is built with a 3-bit age of
       256-cycle units, so its age count wraps every 2,048 cycles
   * - top level (``dv/tb/top``, ``make tb-top``)
     - cl_top
     - a channel sequencer model driven by the NAND model (per-die queues,
       scaled sense times, out-of-order responses, status failures, wrong
       lengths, unknown tags, withheld responses), an AXI4 buffer model with
       random back-pressure on every channel and SLVERR injection, an
       AXI4-Lite driver, a completion-ring reader and a scoreboard that runs
       the ladder model for every job

All three start from a random initial state (``+verilator+rand+reset+2``), run
with assertions on and stop on a cycle watchdog. Each run ends with a line
``N passed, N failed``. In the top-level testbench each test sets a cycle
budget of about twice what a passing run at Z = 256 uses, a quarter more
at Z = 512 (``xor``, ``abort`` and ``watchdog`` used 6 to 14% more cycles
there), so a run that waits for something that never comes fails within a
few minutes of wall time and names the jobs still live. A wait for one
job's completion has its own, shorter limit, and the long waits print a
progress line with the cycle count (``cycle N: ...``). The run also prints
the cycles it used beside its budget. ``+fail_fast`` ends a run at its
first failed check, which the planted-fault runs use.

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - engine ``random``
     - 160 decodes per seed at raw BER 0.2% to 2%, hard and soft modes, both
       engines busy, bit-exact with the model
   * - engine ``limit``, ``wrong``, ``saturate``, ``early_stop``
     - decodes at the iteration limit (1, 5, 20), decodes converging to a
       wrong codeword, APP and Q saturation at both ends, early stops with a
       zero syndrome and with sign(Q) different from the old APP
   * - engine ``erased``, ``load_error``
     - ERASED and LOAD_ERROR events, banks freed without a decode
   * - engine ``perf``
     - cycles per iteration and cycles per codeword at 10 iterations with
       loading overlapped, printed beside the targets
   * - top ``smoke``, ``hard_retry``
     - a HARD delivery; a HARD failure followed by a retry walk that delivers
       at entry k, the history write-back and a later walk starting there
   * - top ``erased``
     - erased pages with HARD enabled, with HARD disabled, and with an AXI
       error on the HARD input
   * - top ``errors``
     - sense failures, wrong lengths, unknown tags, SLVERR on staging writes,
       decode input reads and data out, a miscorrection, every kind of bad
       descriptor, a job with only unbuilt steps, and every error log entry
       field by field
   * - top ``ring_full``, ``retry_long_sense``
     - a full completion ring with more jobs finishing; long senses with many
       walks at once and the staged content checked at load time
   * - top ``random``
     - 300 jobs, up to 64 in flight, random back-pressure and errors, random
       soft and sweep steps, and about one job in seven on a stressed
       wordline with a random subset of the steps (the full ladder in 40%
       of them), a quarter of these with a fault on one of their first 31
       senses (failed status, wrong length, staging or load error, or a
       stale copy sent at the end of the run)
   * - top ``reset_mid``
     - reset in mid-traffic, an AXI4-Lite access in the first cycle after
       the release, a sense response of an unknown tag waiting at the port
       when the reset ends, traffic resuming
   * - top ``reset_edges``
     - a reset pulse that ends between two clock edges and resets that come
       1 to 40 cycles after a release, each followed by every register at
       its reset value, STATUS idle and 64 held jobs that take all 64
       contexts. A register read and a register write whose response is
       not taken when reset comes, after which no response may appear.
       Every input driven through a reset: a stray B and R response with
       SLVERR and every AXI4 ready high up to the third edge after the
       release, and a sense response of an unknown tag shown from the reset
       on, which must be drained afterwards and logged with its tag's job,
       generation and role, 9Z/16 beats and status OK. The first accesses
       after the release are descriptor writes, and the job delivers
   * - top ``abort_edges``
     - aborts of tags that are not in flight: descriptors posted with
       fetching off (not jobs yet, so they run as the model says), a tag
       that completed a moment ago while a new job takes its context (the
       other 63 contexts quarantined, the abort before, with or up to 40
       cycles after the new job's doorbell), and tags that no job has.
       Four live jobs that share one tag, each held on a withheld sense,
       must all complete ABORTED, and a fifth with another tag must not.
       Every third job that takes a freed context reads an erased page
   * - top ``abort_erased`` (``make tb-top-extra``)
     - erased pages (HARD and RETRY, and RETRY alone) beside an abort of a
       tag that no job has, swept across the first read; an erased job that
       takes the context of a job whose tag is aborted just after its
       completion; and an erased job waiting for ring room beside an abort
       of an unknown tag and of its own tag. Every one must complete ERASED
   * - top ``abort_slots``
     - SOFT2 and SOFT3 jobs aborted 0 to 4,500 cycles after their first
       soft sense request, and five-member stripes aborted as long after
       their first member sense, each either ABORTED or as the model says.
       Afterwards six soft jobs on long senses must hold all four soft
       slots at once, and of two stripes on long senses the second must
       sense a member while the first still holds the other accumulator,
       so a slot or accumulator that an abort did not give back fails
   * - top ``abort_reuse`` (``make tb-top-extra``)
     - a HARD job aborted while it loads, with its bank loaded behind two
       20-iteration decodes and inside an engine, twice each, with the
       other 61 contexts quarantined. The job posted right after each
       abort must take the aborted context and complete as the model says
   * - top ``abort_port``
     - aborts and expiries with ``sense_req_ready_i`` held low, RETRY-only
       jobs and a retry limit of 1: the job whose request is shown aborted
       and then a queued one, the shown job aborted and the other expired,
       one ``ABORT`` that matches 64 jobs, the last of ten posted jobs
       aborted, and a job queued behind a shown request aborted (2 active
       and 0 quarantined after its completion). Each completion must come
       within 2,000 cycles for every abort ahead of it while the port stays
       low, the shown request must be taken once the port opens, its
       context must stay quarantined until that response is staged, and no
       request may be shown first after its job's completion
   * - top ``list_error``
     - a stripe list with SLVERR and then DECERR on beat 5 of 8 records, and
       SLVERR on member 17 of 20 (two bursts). The code 4 entry must name
       the member of the failed record, the job must complete with reason
       STRIPE, and no member from the failed beat on may be sensed
   * - top ``stall_abort``
     - random stalls of the sense request port of 3,000 to 12,000 cycles
       meeting random ``ABORT`` writes and low ``WATCHDOG`` settings over
       the HARD, RETRY, VALLEY, soft and XOR mix with the testbench's
       faults, and 64 jobs of one tag aborted at once. Every abort or
       expiry of a job waiting for a sense must complete while the port is
       low, within 2,000 cycles for each open job, no request may be shown
       first after its job's completion, and every episode must drain to
       no active and no quarantined context. Jobs posted after the port
       opens must complete within a bound taken from the backlog: the
       model's iterations of every live job at 350 cycles each and 1,000
       cycles a decode, shared by the two engines, plus the longest job
       whole and every sense in series
   * - top ``xor_abort``
     - two stripes of 31 and 4 members with ``sense_req_ready_i`` held low
       once the long one shows a member request, aborted short first and
       long first, and both expired with ``WATCHDOG`` at 1 (one code 10
       entry each, step XOR). Then two more stripes wait for an
       accumulator and are aborted behind them. Each completion must come
       within 2,000 cycles for every abort ahead of it while the port stays
       low, the short stripe may show no member, the shown request must be
       taken once the port opens and keep its context quarantined until
       staged, no list read may follow a completion, and a stripe posted
       afterwards must be delivered as the model says
   * - top ``stale_generation``
     - six RETRY jobs wait for a withheld read while copies of each job's
       tag go out with the previous, the next and a far generation, and
       with the right generation and a role the job does not await. Every
       copy must be counted in ``SENSE_ERRORS`` and logged, no job may
       stage, sense again or complete, and each completes as the model
       says once its read is released
   * - top ``soft_first``
     - four 20-iteration HARD decodes hold all four banks, the first
       starting 2,500 cycles ahead of the second, and two HARD jobs wait
       without a bank when a SOFT3 job's last sense ends. Neither HARD job
       may start its load until 1,000 cycles before the second bank frees
       (taken as the fourth engine start), so the first freed bank goes to
       the SOFT3 job
   * - top ``status_counts`` (``make tb-top-extra``)
     - ``STATUS`` read between two reads of ``DESC_HEAD`` and ``CPL_TAIL``
       while jobs are fetched, complete and hold senses back, checked
       against the job-count rule of the interface page: the active count
       against the fetches and completions, the quarantined count against
       the withheld senses, and a context free within 8 cycles of its
       sense being staged
   * - top ``soft_hold``
     - four SOFT2 jobs hold the four soft slots on withheld senses, three
       more wait and the middle one is aborted. Its context must stay
       quarantined until the job ahead has sent its first soft sense
       request, be free within 8 cycles of that, and take the next
       descriptor, with every other context held
   * - top ``xor_hold``
     - the same case for the XOR lanes, the release measured against the
       stripe list read of the job ahead
   * - top ``storm`` (``make tb-top-extra``)
     - 120 jobs or more of the ``random`` mix with up to 64 in flight and
       faults on a quarter of them, random back-pressure, DECERR and noisy
       sense status, stripes of 1 to 6 members in the second half (some
       with a failed member sense, a list error or a member staging
       error), one job in five aborted at a random time (before its fetch,
       in flight or after its completion), the tag of one completion in
       seven aborted as soon as it is read, and flips armed every third job
       (double-bit ones only in the first half, where no stripe runs). An
       aborted job may complete ABORTED even where the model's stop point
       is never reached, because an erased page or a bad descriptor is
       decided only when the scheduler takes its result. A
       second process reads and writes registers meanwhile: ID and BUILD,
       STATUS, counters that must never go back, JOBS_DONE between the
       completions read and the jobs posted, table and configuration
       read-back, refused writes, SLVERR on unmapped and partial writes,
       ring pointer bounds and error log entries popped as units log
       them. The completion ring is held until it is full now and then,
       and once the descriptor ring is filled to 64 with fetching off, a
       65th entry, a tail that shrinks the ring and a write to an owned
       entry are refused, and two waiting descriptors' tags are aborted.
       Jobs that no abort targets are checked in full
   * - top ``regs``
     - reset values, field masks, range refusals including an LLR table
       write with -8, ring pointer refusals, retry table word staging, the
       error log: each code 11 entry with its address in the order of the
       writes, ``ERRLOG_COUNT`` read right after every refusal, 71 refusals
       of which the first 64 are kept and the rest dropped, and the
       overflow bit set again by a drop after it was cleared
   * - top ``errlog``
     - every log source at once: bad descriptors fetched back to back,
       failed, short and long responses and unknown tags on the sense
       stream, AXI errors on HARD inputs and data out, a miscorrection,
       erased pages and refused writes, some timed to the failed responses
       and error responses at the ports. Double-bit errors in LLR, APP, Q
       and OUT one after the other beside refusals. A log filled by
       refusals that every source then logs into, and a nearly full log
       that every source meets at once. Every entry is checked field by
       field and in the order of its source, with the count, the drops and
       the overflow bit
   * - top ``soft``
     - SOFT2 and SOFT3 deliveries on wordlines with retention (170 and
       185 mV) and read-disturb (600 and 700 mV) shifts that HARD and RETRY
       cannot correct: SOFT3 added to the SOFT2 slot after a failed SOFT2
       decode, SOFT3 alone into a fresh slot, SOFT2 alone, and a soft
       delivery after a failed VALLEY step
   * - top ``valley``
     - VALLEY at sweep step 6 on 250 mV retention: the center taken from a
       three-read walk, VALLEY without RETRY centered on the history entry,
       a center of +124 that saturates the sweep and the best vector, a
       search that picks the wrong side followed by soft steps centered on
       its result, and the full ladder with every step in order
   * - top ``soft_errors``
     - a failed status in mid-stream on every soft role (SOFT2 with and
       without SOFT3 after it, SOFT3 into a fresh slot, SOFT3 added to the
       SOFT2 slot), failures at the first and last beat, a short and a long
       response, staging write errors on soft senses, and a sweep sense that
       fails or hits a staging write error with SOFT2 after it. A SOFT3
       sense that fails in mid-stream is also followed by XOR, once in a
       fresh slot (SOFT3 alone, a random role) and once in the SOFT2 slot
       (role -2), and the rebuild must deliver with the model's completion
   * - top ``soft_slots``
     - twelve soft jobs on long senses, more than the four slots, and a
       stale copy of a finished job's soft response sent while its slot
       belongs to another job
   * - top ``soft_wrong``
     - soft decodes that converge to a codeword with a wrong CRC (SOFT2 and
       SOFT3 both miscorrect, nothing is written out) and an all-zero SOFT2
       table whose miscorrection is followed by a SOFT3 delivery
   * - top ``latency``
     - last beat of a SOFT3 read to decoder start at full AXI bandwidth,
       six reads with an engine free (fails above 700 cycles) and one with
       both engines busy with 20-iteration decodes (printed)
   * - top ``retry_exhausted``
     - retry walks that run past a three-entry table to a limit of five
       reads with no entry correcting the shift, with HARD and RETRY only,
       with the XOR bit set and a valid stripe list, and with RETRY and XOR
       alone, each started from a history entry written by software; the
       first sense must carry the offsets of that entry (entry 0 without the
       history table), and a zero-member stripe list is refused only when
       XOR is built
   * - top ``xor``
     - stripes of 2, 3, 31 and 32 codewords (1, 2, 30 and 31 members, so K
       is added for 2 and 30), a rebuild after a failed HARD, a last member
       that does not decode (STRIPE), fails to sense (SENSE), hits a staging
       write error or a load error (AXI), and three stripes started at once
       so that one waits for an accumulator. Read errors on the stripe list
       (STRIPE) fail one beat or every beat of a burst, in any burst of the
       list: a 5-member list, a 31-member list that starts five records
       below a 4 KB boundary (bursts of 5, 16 and 10 records), and a
       20-member list whose member 1 also fails to sense, which gives
       SENSE or STRIPE as either failure reaches the scheduler first. A
       member's staging error fails the write burst that
       carries a chosen beat of that member's own data, and its load error
       is placed on the staging slot that member was staged into, because
       members are sensed ahead in any order and share their job's slots
   * - top ``abort``
     - an ABORT by tag with the job queued behind a sense port that takes
       nothing, with its sense outstanding, while it is staged, while it is
       loaded, with its bank queued behind two 20-iteration decodes, inside
       an engine (300 to 1,500 cycles after the engine start), and eight
       times near the end of a decode and in data out; each followed at once
       by a new job. Ten HARD jobs are then aborted at offsets spread from
       96 cycles before the first data-out burst of an undisturbed job to
       64 cycles past its last data-out response, timed from the start of
       the engine's output pass, with the other 63 contexts quarantined so
       that the new job posted at once must take the aborted job's
       context. Each must complete DELIVERED as the model
       says, or ABORTED with every field as it stood before the decode
       result and only whole bursts of the correct payload written, and the
       run prints how many ended each way. A delivered job waiting for ring
       room, with its decode counted and its whole payload written and
       answered, is aborted and its watchdog expires, and it still completes
       DELIVERED (R2)
   * - top ``watchdog``
     - ``WATCHDOG`` = 1 with the job queued (its request shown on the port
       is taken once the port opens after the expiry), with a sense withheld
       while three rounds of 64 jobs take and free the other contexts (R4),
       and in a 20-iteration decode. Expiry with the job's bank queued
       behind two 20-iteration decodes, while staging (write responses
       held), loading (read data held), in data out (write responses held
       after the first burst) and while waiting for ring room with the whole
       payload written and answered, each followed
       by a new job. For staging, loading and data out the other 63
       contexts are held in quarantine by aborted jobs with a withheld
       sense, so the new job must take the expired job's context. Then
       twelve expiries near a decode result, a sense result or an ABORT
       write
   * - top ``memory``
     - a single-bit error in LLR, APP, Q, SIGN, ROW, OUT, a soft slot and an
       XOR accumulator (clean result, ``MEM_CORRECTED``), a double-bit error
       in each of the same memories (a restart, or MEMORY for the
       accumulator), APP at the first and the last iteration, a restarted
       retry read loading its staging slot again, an LLR error in a member
       decode of a four-member stripe, and a double-bit error in the output
       buffer at ``RESTART_LIMIT`` = 0, where HARD fails with MEMORY and
       RETRY delivers. A double-bit error in a later column of the output
       buffer, armed 20 columns into the engine's output pass, stops data
       out after some bursts were written; the job must still deliver the
       clean payload with one restart and more than one payload's worth of
       data-out beats. A single-bit and a double-bit error in the
       accumulator of a one-member stripe, which the rebuild reads in its
       check pass and again in its stream pass, must each add exactly 1 to
       ``MEM_CORRECTED`` or ``MEM_UNCORRECTED`` of the XOR accumulators.
       Last, the testbench flips two bits of the last accumulator word of a
       one-member stripe in the array once the stream pass has begun, which
       ``ERR_INJECT`` cannot do. The step must fail with reason MEMORY and
       the word must count once
   * - top ``random_stops``
     - the ``random`` mix with 200 jobs, a 3-unit watchdog over its middle
       third, ABORT writes to one job in ten after a random delay, and
       flips armed in random memories throughout, three in ten of them
       double-bit (engine memories and the output buffer). A completed job
       with one restart more than the model is matched to an open
       double-bit flip by running the model with that flip in each of the
       job's decodes in turn; the run that gives the completion's status,
       step, reason, iterations and corrected bits is then checked in full.
       A job with two restarts more is matched in the same way to two open
       flips in one of its decodes, as when one long decode is left near
       the end of the run and takes two flips in a row
   * - top ``staging_wrong_job`` (``make coverage``)
     - the staging monitor against a planted fault. After a three-member
       stripe has delivered, a twelve-member stripe on slow senses is
       aborted once six member senses are out, so their responses are
       staged while the context is in quarantine. The testbench overwrites
       the first slot filled after the abort with the sense data of the
       first stripe's last member, as it arrives in the buffer model. The
       run passes only when the monitor flags that slot exactly once and no
       other check fails, and that one expected failure is then taken back
   * - top ``staging_failed_sense`` and ``staging_failed_sense_clean``
     - the staging monitor behind a failed sense. After a three-member
       stripe has delivered, member 0 of a six-member stripe fails on its
       first beat while the responses of the other members are withheld, so
       the step fails with reason SENSE. The withheld members are then
       released and staged while the context is in quarantine, and each of
       their fills starts while the failed response is still the oldest
       pending one of the context. ``staging_failed_sense`` overwrites the
       first of those fills with the sense data of the first stripe's last
       member and passes only when the monitor flags that slot exactly once
       and no other check fails. ``staging_failed_sense_clean`` runs the
       same sequence without the fault, in which at least one fill must
       start behind the failed response and be tied by its data
   * - top ``staging_hold``
     - staging slots held until the decode result. Three stripes with only
       the XOR step (31 members on fast senses, 20 to 30 on the default
       senses and 12 to 20 on slow ones) run one at a time while the
       testbench polls ``DECODES``. A member sense needs a free slot of its
       job, and a slot is freed only at the result of the decode that read
       it, so the member senses requested before a poll may exceed the
       member decodes it returns by at most seven. The run fails when no
       member sense reused a slot, or when no poll found a member waiting
       while a loaded member was still decoding (the state in which a slot
       freed at the end of its load would let that member in early)
   * - top ``smoke``, ``hard_retry`` and ``retry_exhausted`` in the builds
       without XOR and without the history table (``make tb-top-options``,
       Z = 256)
     - the same checks with the model told which options are built, so a
       walk starts at entry 0 without history and the XOR bit is ignored
       without XOR
   * - scheduler ``soft_wrap``, ``xor_wrap``
     - every soft slot (or XOR lane) held, three jobs waiting for one and
       the middle one aborted, then up to 1,088 bad descriptors one at a time, so
       that a freed context would be reused 16 times and its next job would
       carry the aborted job's generation. The waiting jobs must get their
       slots (lanes) in the order in which they asked, the aborted job's
       context must be quarantined until the queue has passed its entry,
       and the block must end idle with nothing quarantined
   * - scheduler ``sense_wrap``, ``decode_wrap``, ``valley_wrap``
     - the same sequence with the sense, decode or valley search port held
       and RETRY, HARD or VALLEY jobs (the VALLEY jobs' sweep senses are
       answered) waiting in its queue. Once the port is released, every
       waiting job must send its command exactly once and in order, and the
       aborted job none
   * - scheduler ``cpl_wrap``
     - the completion port held while two bad descriptors and an aborted
       HARD job wait in the completion queue. The four contexts must stay
       allocated and none quarantined, the completions must come out once
       each and in order, and the aborted job's context is then reused 16
       times
   * - scheduler ``sense_fill``
     - the sense port held by a first RETRY job's read, and further RETRY
       jobs aborted one after another while their reads wait. Exactly 63
       of them must be taken, the next descriptor must
       be held back with 63 contexts quarantined, and once the port is
       released every context must come back and the held-back job must
       send its read
   * - scheduler ``reset_offer``
     - a HARD descriptor offered from the first cycle after each of three
       resets: one cut short by a second reset 20 cycles into the free list
       refill, one after that second reset, and one after a reset with the
       previous job's decode out. ``desc_ready_o`` and ``idle_o`` must stay
       low for the whole refill given in the interface's Reset section, and
       the descriptor must be taken in the next cycle, with ``idle_o`` high,
       and send its decode
   * - scheduler ``watchdog_age``
     - HARD jobs left waiting for their decode result. With ``WATCHDOG`` = 3
       set first, every job must complete TIMEOUT after more than 3 units
       and within 4 units and 96 cycles. Then, for limits of 1, 2 and 3, 16
       jobs are started one unit apart with the watchdog off, so that when
       it is turned on their ages run from more than one unit past the
       limit to beyond two wraps of the age count. Every job must complete TIMEOUT
       after more than the limit. Counted from one unit after the watchdog
       came on, each completion must follow the one before within 32
       cycles, because the aborts run one at a time. Without the old flag of
       ``cl_sched_abort`` the test fails, because a job whose wrapped age is
       at most the limit times out up to W + 1 units late. In every build
       with assertions, ``cl_sched_abort`` also holds each check of a job
       against a shadow of its age that cannot wrap
       (``cl_sched_abort_due_expires`` and ``cl_sched_abort_expires_due``)
   * - model tests (``make model-test``)
     - CRC against zlib, encoder against the code script's codewords, LFSR
       matrices against the bit-serial recurrence, decoder cases, NAND
       model, valley search, XOR rebuild, ladder decisions for every step

Soft path checks
----------------

The top-level scoreboard runs ``cl_ladder_run`` for every job with the
registers as they are at launch, so VALLEY, SOFT2 and SOFT3 are checked the
way HARD and RETRY are. Every sense request is compared in order with the
model's list (role and all seven offsets), which checks the step order, the
sweep vectors and the soft vectors at the port. The completion is compared
field by field, so a VALLEY delivery checks the chosen vector and a soft
decode its iterations, corrected bits and center vector, and a delivered
payload is compared byte for byte.

Faults are injected by the index of a sense within its job, counted at the
channel model, and the model takes the same indices (``sense_fail_seq``,
``stage_error_seq`` and ``load_error_seq`` of ``cl_ladder_faults_t``). A
test that wants a fault on, say, the +1 sense of SOFT2 runs the model once
without faults to find the index and again with the fault.

A few checks are specific to the soft path:

* Sweep and soft senses must be staged into slot 7 of their job, and a
  read to be decoded never goes there. The monitor that fails a write to a
  staged, unloaded slot stays on for slots 0 to 6.
* At no time may more than four jobs have soft senses requested and not yet
  answered at the port, because a job issues soft senses only into a slot
  it holds. ``soft_slots`` also checks that four is reached.
* A stale copy of an answered soft response (``SENSE_DUPLICATE``) is sent
  once the job has completed and its slot has been reused. It must be
  drained and counted as an unknown tag, and every later job must still
  match the model. The RTL's own owner check in the soft slots (design
  review R3) sits behind cl_sense's tag match, so from the ports it can
  only be shown that such a response changes nothing.
* The soft read latency runs from the handshake of the last beat of the
  job's last SOFT3 response to the next engine start handshake. The engine
  start is taken from cl_top's internal nets ``eng_start_valid`` and
  ``eng_start_ready`` by a hierarchical reference. The ``abort`` and
  ``abort_reuse`` tests time their aborts inside an engine from the same
  nets, ``soft_first`` takes the moments the banks free from them, and
  these are the only places where the testbench looks inside the block. Only the measured job decodes at that
  time, so the next start is its own. With both engines busy, two HARD-only
  jobs with 20-iteration decodes are launched during the SOFT3 senses, and
  the test checks that both started before the last beat.

Every run prints a ``bit-exact`` line: the completions equal to the model
in every field, the decodes behind them per step, and the payloads compared
per delivering step. ``make tb-top-ci`` adds these up for each part of the
CI list.

The CI list runs in two parts (``dv/tb/top/tb_top.mk``). ``random`` with
seed 1, ``abort``, ``memory``, ``errors``, ``soft``, ``latency`` and ``regs``
run at Z = 512, the shipped size. There ``random`` gives the 300 completions
of the bit-exact requirement and ``latency`` measures its target. A column
takes two 256-bit beats in the loader and in data out only at Z = 512, and
``abort``, ``memory`` and ``errors`` stop or fail loads and data out part way
while ``soft`` loads from the soft slots. ``regs`` reads the size back from
``BUILD``. The other 30 runs go at Z = 256. Before ``soft_first``,
``stale_generation`` and ``staging_hold`` joined it, the whole list took 651 s
of CPU time there against 1,614 s at Z = 512 (both builds at ``-O1``, on the
shared machine). The first two add about 5 s each at Z = 256,
``staging_hold`` about 23 s and ``errlog`` about 5 s. They run on the
coverage build, and a run that the coverage list also holds is run only
once. ``make tb-top`` still runs the
whole list at one size (``TB_TOP_Z``).

``make tb-top-options`` builds the testbench without XOR and without the
history table at Z = 256, each in its own folder (``TB_TOP_BUILD=no_xor``
or ``no_history``), and runs ``smoke``, ``hard_retry``, ``retry_exhausted``
and ``errors`` on each. ``make test`` runs it as ``make tb-top-reduced``,
with the testbench C++ compiled at ``-Og``, because for four short runs the
two builds cost far more than the runs.

Measured figures
----------------

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
     - make target
   * - last beat of a SOFT3 read to decoder start, an engine free, full
       AXI bandwidth (Z = 512)
     - at most 700 cycles
     - 190 cycles, each of six reads
     - ``make tb-top-ci`` (``latency``, seed 1)
   * - the same with both engines in 20-iteration decodes (Z = 512)
     - reported only
     - 4,542 cycles
     - ``make tb-top-ci`` (``latency``, seed 1)
   * - completions equal to the model in every field over the Z = 512
       part of the CI list
     - every one
     - 464 of 464, with 355 HARD, 301 RETRY, 7 VALLEY, 18 SOFT2, 15 SOFT3
       and 8 XOR member decodes behind them, and 238 HARD, 89 RETRY, 4
       VALLEY, 8 SOFT2, 9 SOFT3 and 2 XOR payloads compared byte for byte
     - ``make tb-top-ci``

The busy figure is the remaining time of the decode ahead of the soft one,
because soft decodes are queued ahead of hard ones but do not stop a decode
that has started (design review R12).

Abort, watchdog and memory checks
---------------------------------

The ladder model takes the same stops and errors as the block. An abort or
expiry lands while a given sense or decode of the job is pending
(``abort_at`` in ``cl_ladder_faults_t``), and the completion keeps the step
reached and the reason of the last failure so far. Where a stop lands is
set by the testbench, not measured, so an aborted completion is checked for
its status, step, reason, restarts and miscorrections and at most the model's
senses. The offsets, ones disparity and iteration fields are left out
because they change at points inside a step that the ports do not show,
except in the data-out sweep of ``abort``, where the job has no result yet
and every field must be as the model's stopped run leaves it.

Data out writes a burst only once its beats were read out and checked, so
every data-out burst that is answered OKAY must carry the payload's bytes,
whatever the job's outcome, and no data-out burst of a job may be open
when its completion is read. An ABORTED or TIMEOUT job may have written any
number of whole bursts, up to the whole payload.

Where an abort or expiry can come just before or just after the outcome is
decided, the job carries both model runs and the completion must match one
of them in full. In ``random_stops`` any job may be stopped, so a stopped
completion is held to a step of its own mask that the whole run reaches,
with no more restarts or miscorrections than that run.

A memory error is armed through ``ERR_INJECT`` before a job that runs alone.
Once the job's completion is in the ring, and before it is read, ``ARM``
tells whether the flip went into that job, and only then is the model told
of the double-bit error. If the decode ran on the other engine, another job
is tried, four at most. A request for an iteration that the decode does not
reach is retired by the block with ``MISSED`` set, so the request is armed
again for every job tried. A double-bit error restarts the decode, so the
completion has restarts 1 and the clean result, with the iterations the
stopped attempt had started added to the total. An APP or Q word written in
iteration i is read again in the same iteration, so that attempt had
started i + 1 iterations; a SIGN or ROW word is read in iteration i + 1, so
i + 2; an LLR word is read during the initialization, so none. In the
output buffer the stopped decode had run all of its iterations. A flipped
word may be read more than once before it is rewritten (an LLR word three
times), so ``MEM_CORRECTED`` must lie between one and four per flip,
``MEM_UNCORRECTED`` between one and two per double-bit error, and
``DECODES`` may include the stopped decodes.

A restarted retry read loads its staging slot a second time. The monitor
then compares the slot with the sense data it was staged from. The job
senses nothing else between the two loads, because a walk senses its next
read only after the decode's final result, so the run shows that the
reload reads the staged read, not that the slot stays held (design review
S3). We found no case at the ports that stages another read of the job in
between.

The staging monitor ties each slot fill to the sense response it came
from, not to the newest response of the context. The members of an aborted
stripe that were already sent are staged while the context stays in
quarantine, and their staging writes often end after the next member's
response has started, which is why the newest response cannot be used.
The block stages responses in stream order and stages every good one, so
the responses of a context that have started on the sense stream are
queued, and a write at beat 0 of a slot takes the oldest of them. A failed
response may stage nothing, so when the oldest one failed, the fill goes to
the first response in stream order whose sense data the first burst holds
on every beat that the response had completed on the stream by the time the
burst was written. That must be every beat of the burst for a good response
and at least one for a failed one. A first burst that holds the data of
none of them is a failure, so a wrong write behind a failed sense is caught
like any other. The channel model counts the beats of every response as the
port takes them.

A fully written slot is then compared beat by beat with its response's
sense data. A fill that is never loaded, which is that of a failed response
or of a sweep or soft sense in the scratch slot, is compared burst by burst
as it is written, because a later fill can overwrite it. A failed response
ends after any number of stream beats, and the interface does not say what
the block writes in place of the 256-bit beats that the response never
completed. On this tree the rest of such a burst holds zeros (seen in
``errors`` at Z = 256). Those beats are counted and not compared, so a
wrong write there is not caught, and neither is one in a fill whose first
burst got SLVERR behind a failed response, because it leaves no data to
tie.

In a stripe the member decode that takes an LLR flip depends on the engine
it runs on, so that case is checked for status, step XOR and reason MEMORY
only.

A stripe list read error is placed at launch on one record, and the
reader's split of the list (at most 16 records a burst, never across a
4 KB boundary) lets the draw pick any burst. Either that beat alone fails,
with SLVERR or DECERR, or every beat of its burst does, and then the record
is the burst's first. The block may take the error before it senses any
member listed ahead of the record or after it has decoded all of them, so
the model runs those members as usual and its senses are the most the block
may issue. No member from the failed record on may be sensed, and the
others must be among the model's. The testbench also runs the model with
the error moved to each earlier record. Because members are decoded in list
order, the completion's fields and reason must be those of one of these
runs, or of the planned run, and every member that run senses must have
been sensed. For example, with the error on member 26 of a 31-member list
and 25 members sensed, the completion may be that of the run with the error
on member 20 (20 members decoded, reason STRIPE). Only the planned run can
give the reason of a member failure ahead of the record. When the burst
holding the failed record was never requested before the completion, the
block cannot have seen the error, so the completion must equal the planned
run with every one of its members sensed, and that run must not need the
record. No CI run reaches this case yet, because every list-error job in
them requested that burst before completing. The code 4 entry must name the
member of the failed record when the log is read.

The error log must hold one code 9 entry per double-bit error, one code 10
entry per TIMEOUT and no code 8 entry, since corrected errors are counted
and not logged. In ``random_stops`` a double-bit flip that no completed job shows was
overwritten before it was read or hit a stopped job, so it widens the
``MEM_UNCORRECTED``, code 9 and ``DECODES`` ranges instead. The model tells
a decode memory only from the output buffer, so when open flips in
different memories each explain a restart, the restart is checked against
the sum of ``MEM_UNCORRECTED`` over all memories and only widens the range
of each of those memories. Soft slots get
only single-bit flips there, because a soft slot restart repeats senses
that the sequencer compares with the model as they are issued, and the
mix has no stripe to take an accumulator flip.
The history entry of a stopped job's slot stays as it was, because the
block writes it back only for a DELIVERED completion, even where the
model's whole run of that job delivers from a retry read.
Code 12 entries are not counted in the tests with stops,
because late results of a stopped job are dropped and logged as they come.
A sense request of a stopped job that reaches the port after its
completion fails the test, because its queued senses must have been
withdrawn. The completion write is dated by the rise of ``irq_o`` when
``IRQ_MASK`` holds CPL alone and the ring was empty. Otherwise no port
shows it, and the ``CPL_TAIL`` read that first showed the entry is taken
instead, so a request first shown between the write and that read passes.

In ``regs``, ``errors`` and ``errlog`` the log is also checked entry by
entry. The testbench keeps the entries it expects in streams whose order
the ports show: refused writes in the order of their responses, the ends
of failed, wrong-length and unknown-tag responses in stream order, and bad
descriptors in ring order. An entry read from the log must be the next one
of its stream, or any entry of the rest, because the order between sources
is free and the other events of a source (AXI errors, erased pages,
miscorrections, memory errors) have no order at the ports. A job's context
comes from its completion and its generation from its sense tags, so the
generation of a job that never sensed is not compared. Neither is the bank
of an AXI error on a decode input or data out, the shortened bit of a
miscorrection, the corrected bits of one that did not end its job, nor the
status and beat count of a staging write error, whose burst can fail before
the response has ended. The zero count of an erased page is taken from the
ones disparity of its completion. The log is read only once its sources
are quiet, so with more than 64 entries expected it must hold 64 with the
overflow bit set, and the entries left over are the ones dropped.

The engine start used to time an abort inside an engine is taken from
cl_top's ``eng_start_valid`` and ``eng_start_ready``, the same nets as the
soft read latency. The late output buffer error is armed after 20 columns
of the engines' output pass have crossed cl_top's ``dec_out_valid`` and
``dec_out_ready``, because the ports show nothing of that pass. These
nets, with the reset synchronizer that is forced at time zero, are the
only places where the testbench looks inside the block.

A watchdog expiry is placed by holding the job where it stands from the
ports (no write response, no read data, a sense port that takes nothing)
and turning ``WATCHDOG`` on once the job has run more than two units, so
it expires at the next unit boundary. The hold is lifted once the expiry
is due, because the completion waits for the bursts already issued.

Runs at Z = 256
---------------

The CI list was run at Z = 256 with the testbench built by the command of
``tb_top.mk`` at ``-O1``, on the RTL of integ 84b2517 with branch ``ecc``
(bff4c0b, which adds ``ERR_INJECT.MISSED``) merged and the two wires that
connect ``MISSED`` in cl_top. Every run passed with no failed check, and
1,407 completions were equal to the model in every field. Two runs went
side by side on the shared machine, so the wall times are only a guide.
The budgets are those set in the tests from these cycle counts.

.. list-table::
   :header-rows: 1

   * - test, seed
     - cycles used
     - budget
     - checks passed
     - wall time (s)
   * - ``random``, 2
     - 674,718
     - 1,370,000
     - 19,605
     - 317
   * - ``random``, 1
     - 512,650
     - 1,370,000
     - 20,424
     - 213
   * - ``random_stops``, 3
     - 304,227
     - 560,000
     - 11,604
     - 184
   * - ``retry_long_sense``, 1
     - 195,032
     - 394,000
     - 5,367
     - 156
   * - ``watchdog``, 1
     - 220,099
     - 400,000
     - 20,557
     - 151
   * - ``valley``, 1
     - 104,636
     - 210,000
     - 5,809
     - 62
   * - ``abort``, 1
     - 143,449
     - 300,000
     - 10,823 (7 failed)
     - 37
   * - ``soft``, 1
     - 70,118
     - 140,000
     - 3,546
     - 41
   * - ``xor``, 1
     - 120,769
     - 245,000
     - 5,544
     - 40
   * - ``latency``, 1
     - 73,056
     - 150,000
     - 2,943
     - 36
   * - ``hard_retry``, 1
     - 66,627
     - 135,000
     - 2,360
     - 30
   * - ``ring_full``, 1
     - 58,678
     - 120,000
     - 4,214
     - 26
   * - ``reset_mid``, 1
     - 50,345
     - 104,000
     - 3,641
     - 25
   * - ``memory``, 1
     - 83,113
     - 235,000
     - 2,956
     - 23
   * - ``soft_slots``, 1
     - 52,035
     - 105,000
     - 2,753
     - 22
   * - ``soft_errors``, 1
     - 47,037
     - 95,000
     - 4,834
     - 16
   * - ``soft_wrong``, 1
     - 25,292
     - 55,000
     - 1,492
     - 14
   * - ``erased``, 1
     - 28,348
     - 60,000
     - 1,224
     - 13
   * - ``errors``, 1
     - 23,107
     - 50,000
     - 1,915
     - 11
   * - ``regs``, 1
     - 3,291
     - 7,000
     - 623
     - 2
   * - ``smoke``, 1
     - 2,217
     - 5,000
     - 187
     - 1

The rows of ``watchdog``, ``abort``, ``memory`` and ``soft_errors`` were
measured again on a later tree, once the data-out abort sweep, the SOFT3
failures followed by XOR and the accumulator counts had been added, with
the testbench of ``make tb-top-build`` run with the arguments that
``make tb-top`` gives it, two or three runs side by side. ``abort`` then
failed seven checks, each the ones disparity of a job aborted in data out,
until the field was defined as that of the last hard read decoded, after
which it passes 10,830 checks. On the same tree at Z = 512, ``abort`` used
164,400 cycles of 375,000 (12,084 checks, all passing after the same
change, 113 s), ``watchdog`` 238,632 of 500,000 (22,499 passed, 165 s), ``memory``
87,978 of 293,750 (3,193 passed, 44 s) and ``soft_errors`` 57,541 of
118,750 (5,815 passed, 31 s).

The runs added later for reset edges, aborts and the storm were measured
on this tree at Z = 256 in the same way, with ``reset_mid`` again once its
sense response at the release was really sent. The times are CPU times of
single runs, two side by side on the shared machine.

.. list-table::
   :header-rows: 1

   * - test, seed
     - cycles used
     - budget
     - checks passed
     - CPU time (s)
   * - ``storm``, 2
     - 243,589
     - 520,000
     - 14,126
     - 64
   * - ``storm``, 1
     - 192,533
     - 520,000
     - 13,151
     - 57
   * - ``abort_erased``, 1
     - 98,387
     - 200,000
     - 9,064
     - 32
   * - ``abort_edges``, 1
     - 94,962
     - 200,000
     - 7,301
     - 22
   * - ``reset_edges``, 1
     - 66,073
     - 150,000
     - 6,853
     - 21
   * - ``abort_slots``, 1
     - 53,837
     - 110,000
     - 3,410
     - 16
   * - ``reset_mid``, 1
     - 50,804
     - 104,000
     - 3,886
     - 15

``random_stops`` with seed 3 failed two checks at Z = 512 on this tree,
a VALLEY job with two restarts that its single-flip matching could not
explain, until the matching took two flips in one decode. At Z = 256 it
then used 323,465 cycles of 560,000 (12,359 checks, 95 s).

At Z = 512 on this tree, with the testbench of ``make tb-top-build``, every
one of these runs passed: ``abort_edges`` used 112,964 cycles of 250,000
(8,346 checks, 50 s), ``reset_edges`` 69,935 of 187,500 (7,580, 40 s),
``abort_slots`` 56,760 of 137,500 (3,854, 32 s), ``reset_mid`` 53,131 of
130,000 (4,189, 33 s), ``abort_erased`` 115,459 of 250,000 (10,115, 60 s),
``random_stops`` with seed 3 306,046 of 700,000 (12,523, 159 s), and
``storm`` 214,289 and 237,128 of 650,000 with seeds 1 and 2 (15,291 and
14,593 checks, 108 and 125 s).

``soft_first``, ``stale_generation`` and ``abort_reuse`` were added later
and run at Z = 256 with seed 1 beside the whole CI list, every run of which
passed at that size. ``soft_first`` used 18,982 cycles of 45,000 (1,005
checks, 6 s), ``stale_generation`` 18,771 of 40,000 (1,380, 5 s) and
``abort_reuse`` 72,915 of 150,000 (5,585, 18 s). In ``soft_first`` the last
soft beat came at cycle 6,585, the two banks freed at about 8,269 and
10,985, and the waiting HARD jobs loaded at 11,262 and 14,460. With seed 2
all three passed as well. They were not run at Z = 512.

Seed sweep
----------

``make tb-top-seeds`` runs the random and stress tests with other seeds
than CI, at Z = 256 unless ``TB_TOP_SEEDS_Z`` says otherwise. Every test of
``TB_TOP_SEEDS_TESTS`` (``random``, ``random_stops``, ``stall_abort``,
``watchdog``, ``storm``, ``valley``, ``xor``, ``abort_erased``,
``ring_full``, ``abort_edges``, ``reset_edges``, ``soft_slots``,
``reset_mid``, ``abort_reuse``, ``abort_slots``, ``soft_errors``,
``erased``, ``status_counts``, ``xor_abort``, ``abort`` and
``list_error``) runs with every seed in ``SEEDS`` (2 to 8 unless given).
A failed run does not stop the others. The target ends with one line per
run that gives its result, the completions read, the completions equal to
the model, the checks passed and failed, and the cycles used against the
budget, and it fails when a run fails that ``TB_TOP_SEEDS_KNOWN_FAIL``
does not list. Arguments in ``TB_TOP_ARGS``
(``+jobs=300``, say) go to every run, and such runs keep their logs in a
folder of their own (``seeds_jobs300``). The sweep is not part of
``make ci``.

The abort and stripe list tests were swept on the release tree with one
build at Z = 256 and ``-O1``: ``stall_abort`` with seeds 2 to 30,
``xor_abort`` 3 to 30, ``abort_port`` and ``list_error`` 2 to 12, ``abort``
2 to 16, ``random_stops`` 1 to 6, ``xor`` 3 to 8, ``watchdog`` 2 to 5,
``storm`` 1 and 2, and ``abort_edges``, ``abort_reuse``, ``xor_hold``,
``staging_hold``, ``cov_xor`` and ``cov_stops`` 1 to 4. Of the 136 runs,
128 passed, and the eight failures came from the testbench. Six
``stall_abort`` runs waited a fixed 60,000 cycles for the jobs posted after
the port opened, which the backlog can exceed, and the bound is now taken
from the backlog. ``abort`` with seed 4 went on to its expiry while another
job's data out had only begun, so that job timed out, and the wait now
covers every payload still open. ``stall_abort`` with seed 29 met a
data-out write error of a job that expired with the burst out, which the
block counts but does not log. The interface now states that, and the log
check allows it. With these changes ``stall_abort`` with seeds 1, 7, 11,
14, 18, 19, 22 and 29, ``abort`` 1 to 8, ``watchdog`` 1 to 3, and
``ring_full``, ``errors``, ``random`` and ``random_stops`` with one seed
each pass. The sweep was not repeated in full after them.

The sweep of the whole list was run once on an earlier tree at Z = 256,
before the two testbench changes described below, with the testbench built at ``-O1`` and two runs
at a time on the shared machine. Every test ran with seeds 2 to 8, except
``random`` and ``storm``, whose seeds 1 and 2 are already in CI or in
``make tb-top-extra``, and ``random_stops``, whose seed 3 is in CI. These
three ran with seeds 4 to 8, and ``random_stops`` was not run with seed 2.
Of the 113 runs, 111 passed, in 62 CPU minutes. The completions read are
those since the last reset, which is why ``reset_edges`` and ``reset_mid``
show fewer of them than completions equal to the model.

.. list-table::
   :header-rows: 1

   * - test
     - seeds
     - runs passed
     - completions read
     - completions equal to the model
   * - ``random``
     - 4 to 8
     - 5 of 5
     - 1,500
     - 1,500
   * - ``random_stops``
     - 4 to 8
     - 3 of 5
     - 1,000
     - 602
   * - ``watchdog``
     - 2 to 8
     - 7 of 7
     - 2,429
     - 1,849
   * - ``storm``
     - 4 to 8
     - 5 of 5
     - 674
     - 612
   * - ``valley``
     - 2 to 8
     - 7 of 7
     - 56
     - 56
   * - ``xor``
     - 2 to 8
     - 7 of 7
     - 91
     - 91
   * - ``abort_erased``
     - 2 to 8
     - 7 of 7
     - 1,120
     - 679
   * - ``ring_full``
     - 2 to 8
     - 7 of 7
     - 700
     - 700
   * - ``abort_edges``
     - 2 to 8
     - 7 of 7
     - 658
     - 189
   * - ``reset_edges``
     - 2 to 8
     - 7 of 7
     - 7
     - 525
   * - ``soft_slots``
     - 2 to 8
     - 7 of 7
     - 84
     - 84
   * - ``reset_mid``
     - 2 to 8
     - 7 of 7
     - 112
     - 293
   * - ``abort_reuse``
     - 2 to 8
     - 7 of 7
     - 609
     - 140
   * - ``abort_slots``
     - 2 to 8
     - 7 of 7
     - 140
     - 56
   * - ``soft_errors``
     - 2 to 8
     - 7 of 7
     - 161
     - 161
   * - ``erased``
     - 2 to 8
     - 7 of 7
     - 42
     - 42
   * - ``status_counts``
     - 2 to 8
     - 7 of 7
     - 119
     - 112

Three runs with heavier settings passed as well. ``storm`` with ``+jobs=300``
and seed 3 read 300 completions, 283 of them equal to the model, in
508,241 cycles of 1,240,000 (31,782 checks), and ``random`` with
``+fresh_ber=0.003`` and seed 3 read 300, all equal to the model, in
693,041 cycles of 1,370,000 (19,555 checks). ``random`` with
``+jobs=600`` and seed 3 read 600, all equal to the model, in 1,106,659
cycles of 2,720,000 (38,018 checks). These three ran the same testbench
binary with the arguments that the target would give.

Two runs of ``random_stops`` failed, both from the testbench. With the
changes below, both pass.

* Seed 8 failed six checks, all on job 179, which had RETRY alone. Its
  first sense (at 186,796 ns) carried offset 0 at levels 2 and 6 where the
  testbench expected -15 and -40, and its walk then took two reads where
  the model took one. Job 39 used the same history slot (block group 0,
  page type 2), had HARD and RETRY, and completed TIMEOUT at 46,345 ns
  under the 3-unit watchdog. Because the testbench checks a stopped job of
  this mix against the model's whole run, it had copied that run's history
  write-back into its copy of the table. The ladder page says the entry is
  written back only when the job completes DELIVERED, so the block was
  right and the testbench wrong. The testbench now updates its copy only
  for a DELIVERED completion.
* Seed 7 failed one check at the end of the run. ``MEM_UNCORRECTED`` of the
  output buffer read 0 where 1 to 2 were expected. Four double-bit flips
  were taken, two were matched to restarted jobs, one to a stopped job,
  and one was left open. The matching tried the open flips oldest first,
  and the model gives the same completion for a flip in a decode memory
  and one in the output buffer. We think a restart caused by a decode
  memory flip was put down to an older output buffer flip that no decode
  read. The matching now tries every open flip and, when flips in different
  memories fit, checks the restart against the sum over all memories. A
  restart from an output buffer error that no counter records would still
  fail that sum. With ``+verbose`` the testbench prints the memories that
  fit each matched job and every ``MEM_UNCORRECTED`` count.

With the changed testbench, ``random_stops`` passed with seed 7 (9,566
checks) and seed 8 (12,092 checks), as did ``random_stops`` seed 3,
``memory``, ``staging_hold`` and ``smoke`` (``make tb-top TB_TOP_Z=256``).

Known gaps
----------

The reset tests drive a stray B and R response only up to the third edge
after the release and then withdraw it, because the interface requires the
subordinate to be reset with the block, so a response that stays valid past
the release is not a legal input. A reset pulse that ends between two
clock edges is tested although the interface gives no minimum width. The
storm accepts either outcome for every job it aborts, so it checks that
an abort hits only its own tag but not where in the job it lands.

The ``abort`` test forces the new job into the aborted job's context only
in its data-out sweep, where the other 63 contexts are quarantined. In its
other cases it counts how often the new job lands there, because the
block's free list decides, and with seed 1 at Z = 256 it landed there in
none of them. ``abort_reuse`` forces it for aborts while loading, with the
bank queued and inside an engine, but it runs outside CI. The ``watchdog`` test forces it for three
of its five stages in the same way. An expiry on
exactly the cycle of a decode result, a sense result or an abort cannot be
placed from the ports. The ``watchdog`` test sweeps the expiry across those
events, accepts either outcome the interface allows, and prints how many
expiries stopped the job.

Proofs
------

``make formal`` runs SymbiYosys proofs, each on a small harness in
``dv/formal`` around one unit, and then runs the same properties as
concurrent assertions in Verilator for 200,000 cycles of random stimulus
(``fv_sim`` for the first three harnesses, ``fv_sim_block`` for the rest).
A proof that ends UNKNOWN, FAIL, ERROR or in its time-out fails the target,
and so does a failed assertion in either simulation. ``make formal`` is part
of ``make ci``, and ``make fv-vref`` runs the valley search proofs alone.

A harness drives the unit from free inputs and keeps them to the unit's
rules itself, for example by passing a claim only for a free slot, so the
same harness runs under random stimulus without a constrained driver. The
RTL's own assertions are compiled out in ``fv_sim_block``, because its
drivers keep only to what the harnesses require. Data properties follow one
item picked by a free input that is fixed after reset (push number k), with
counters of pushes and pops and 4-bit data. Where a harness needs the
unit's internal state to make the induction go through, it asserts that
state against its own counters, so those lines are checked too. The
request queue harness, for example, asserts that pushes minus pops equal
the entries in the head, the RAM read in flight and the RAM, and where the
picked entry sits with its data, key and alive bit, which lets a
k-induction of depth 4 prove the queue at its full 64 entries. Every
harness takes its reset from ``fv_reset``, which holds reset in the first
cycle and whenever the harness's restart input is high.

Most proofs are unbounded: k-induction with smtbmc and Yices, or PDR in ABC
where the induction would need the tracked item's place in the storage. The
depth given for a k-induction is that of its base case and induction step.
The valley search proofs are BMCs that end with the checked search's
response, so their depths cover the whole search: 32 cycles for a search
alone after reset, and 52 for a search taken right behind another, while
the one ahead is still in the smoothing stages and its response is on its
way. The harness also asserts every pipeline stage against the same step
of the reference (each bin, each smoothed bin, the running minimum and its
bin, and the best bin of each level). smtbmc assumes an assertion in the later cycles once it has been
proven, so each cycle's check only relates one stage to the next. With the
best vector compared alone, Yices had not finished after 30 minutes and
Bitwuzla not after 12 minutes. With the stage checks, Yices took 41 s for
the first cycle that compares two smoothed bins and had not finished the
next one after 52 s, while Bitwuzla finishes the whole proof in about 40 s,
so the proofs run on Bitwuzla.

The times are the process time of each proof in one ``make -j2 formal`` run
on a shared 8-core machine, on which the whole target took 224 s of CPU
time, and the time of ``fv_regs_log`` is from a run of its own target. On
the release tree ``make -j2 formal`` proved all 16 in 78 s of wall time and
148 s of CPU time on another 8-core machine shared with two layouts, where
each proof took at most as long as in the table.

.. list-table::
   :header-rows: 1
   :widths: 13 15 34 22 8 8

   * - harness
     - unit and size
     - property
     - assumptions
     - mode, depth
     - time
   * - ``fv_fifo``
     - cl_fifo, 3 entries
     - order and nothing lost or duplicated: push number k (any k below 16)
       is pop number k with the same data, pops never outrun pushes, and the
       count equals pushes minus pops
     - none besides a reset in the first cycle; the properties are checked
       over the first 30 pushes, where the push counter is exact
     - k-induction, 12
     - 1 s
   * - ``fv_arb_rr``
     - cl_arb_rr, 4 requesters
     - progress within a bound: a request held up is served within 12 cycles
     - a request stays up until it is served, and a grant is accepted within
       two cycles
     - k-induction, 16
     - 0 s
   * - ``fv_axi_credit``
     - cl_axi_credit with the shipped sizes
     - at most 32 bursts outstanding, at most 24 per client, the shared pool
       never over 16, and a client below its reserve of 4 is never refused
     - at most one read and one write burst issue a cycle (as cl_axi
       asserts), a burst issues only when allowed and ends only when one is
       outstanding
     - k-induction, 8
     - 10 s
   * - ``fv_soft_slots``
     - cl_soft_slots, 4 slots at Z = 256, taps of any owner to any slot
     - a claimed slot reports exactly its claimer as owner; every plane
       write into a slot comes from an odd data beat of the slot's owner two
       cycles before, with no claim or release of the slot since; a slot
       that is not claimed has no valid sense; a valid bit rises only after
       a good last tap of the owner for that sense
     - a claim is for a free slot or by its owner, a release is for a
       claimed slot, and a slot is not claimed and released together. The
       plane RAMs are stand-ins with free read data and check flags
     - k-induction, 6
     - 1 s
   * - ``fv_dmem_queue``
     - cl_dmem_queue with 2 RAM entries (the soft request queue), 4-bit
       entries and 2-bit keys
     - order and nothing lost or duplicated: push number k (any k below 8)
       is pop number k with the same data; it pops alive exactly when no kill
       of its key came from its push to its pop; at most 4 entries are held,
       and the head is never empty for two cycles in a row while entries
       are held
     - none; checked over the first 15 pushes
     - k-induction, 4
     - 1 s
   * - ``fv_dmem_queue_hard``
     - the same harness with 64 RAM entries (the hard request queue)
     - as above for any k below 128, with at most 66 entries held
     - none; checked over the first 255 pushes
     - k-induction, 4
     - 9 s
   * - ``fv_dmem_dispatch``
     - cl_dmem_dispatch, 2 engines of 2 banks, with stand-ins for its two
       request queues whose outputs are free
     - each bank is in exactly one of free, loading, loaded and decoding,
       and is allocated only when free; from allocation until it is free
       again its context, its load command and its engine start carry the
       owner it was allocated to, and no second load of it reaches the
       loader before the first completes; every request taken alive from a queue
       head is exactly one allocation, and every allocation exactly one load
       command
     - a load completes only after its command was taken, a release is for
       a decoding bank, one abort runs at a time, and an engine acknowledges
       only a request
     - k-induction, 4
     - 1 s
   * - ``fv_sched_abort``
     - cl_sched_abort with its 64 jobs
     - an abort or watchdog request names an open job; one abort is out at
       a time and only after it was taken; the completion is requested only
       for a taken abort and only once all four units acknowledged it, and a
       granted completion ends it, so each abort has exactly one
     - the step stage decides once per grant and takes the abort only while
       the job is open (its outcome not latched), closing it as it takes it;
       each unit acknowledges once; a job opens only when closed
     - k-induction, 10
     - 5 s
   * - ``fv_sched_age``
     - cl_sched_abort with its 64 jobs, a 3-bit age and 64-cycle units
     - the watchdog marks a checked open job exactly when a shadow count of
       its whole units since it opened, which cannot wrap, is above a
       non-zero limit, so a job open past three wraps of the age count
       still times out at its next check
     - the limit is below half the age range (0 to 3), jobs open only when
       closed and close at any time, and no abort is granted
     - k-induction, 4
     - 60 s
   * - ``fv_ldpc_ctrl``
     - cl_ldpc_ctrl at Z = 256, one lane group
     - after an abort no APP read for an edge, no Q FIFO read and no done,
       and idle at most 10 cycles after the abort, which with the output
       stage's acknowledge a cycle later keeps within the engine's 12 cycles
     - a decode starts only when idle with a limit of 1 to 20, output pass
       reads and initialization writes come only when idle, and a decode is
       aborted at most once while it runs
     - k-induction, 14
     - 11 s
   * - ``fv_axi_rd_buffer``
     - cl_axi_rd_buffer, 4 beats, 2 burst records, bursts of 1 to 4 beats
     - beat number k (any k below 16) reaches the client as output number k
       with its data, its own error flag and ``last`` on the last beat of
       the request, and the burst error at a burst's last beat is the OR of
       its beats' errors; only beats of complete bursts are shown, and a
       beat of a complete burst waits at most two cycles to be shown
     - a burst is reserved only when it fits, and R beats come in the order
       of the reservations with ``last`` on the last beat of each burst
     - k-induction, 10
     - 20 s
   * - ``fv_xor_list``
     - cl_xor_list with both accumulators, lists of up to 31 records and the
       shipped 16-record queues, with a read subordinate that answers in
       order with free data, errors and stalls
     - list requests of 1 to 16 beats that never cross 4 KB, in address
       order, none after a stop and held until taken; list data always
       accepted; per accumulator, members 0, 1, 2 and so on with ``last``
       on the final one, one LIST_ERROR at the first error beat and nothing
       after either, each event from a received beat with the record's
       fields (one record the solver picks); a waiting event is stable; the
       lane flag is exactly more than seven members out, cleared only when
       the accumulator is freed, never up on both accumulators, and no live
       record leaves while the other lane is past it; idle only when nothing
       of the list is left, and within 17 cycles of a stop once its bursts
       have returned
     - as cl_xor drives it: a start only on a freed and idle accumulator, a
       freed one also stopped, a member end only while members are out, and
       a stopped list's events always taken; at most 4 bursts outstanding
     - k-induction, 2 (bitwuzla)
     - 44 s
   * - ``fv_axi_wr_buffer``
     - cl_axi_wr_buffer, 4 beats
     - the W side's read number k returns the client's beat number k; the
       unclaimed count equals beats taken minus beats claimed, less the beat
       taken in the cycle before, which is still being written; the client
       is ready exactly when the block is live and has room
     - a burst claims only buffered beats, and the W side reads only
       claimed ones; the RAM is read with every read and at will in between
     - PDR
     - 54 s
   * - ``fv_axi_wr``
     - cl_axi_wr, 2 clients, 4 buffered beats each, 2 bursts outstanding
       per client, requests of 1 to 4 beats near a 4 KB boundary
     - every write response is matched to its request: a client's response
       is shown exactly when the B responses of all the bursts of an earlier
       request have come, in order, with the error set when any of them had
       SLVERR or DECERR. In ``fv_sim_block`` only, W beats also carry each
       client's beats in order and in the order of the write addresses
       (PDR did not settle that within the time-out)
     - a B response only for a burst whose address was taken, in order per
       ID; a burst is allowed only while fewer than 4 bursts wait for their
       W data, the depth of the burst order queue
     - PDR
     - 8 s
   * - ``fv_vref_search``
     - cl_vref_search at Z = 256 (15-bit counts), one search from reset
     - the request is taken, the response comes exactly 27 cycles later
       with the request's owner, and its best vector is the one the VALLEY
       step defines from the 21 counts, the center and the sweep step, ties
       and saturation included
     - page type 0 to 2; the job's table words are read one cycle after
       the read enable, with the request's generation; counts, center,
       owner and sweep step are free and held for the search, and the data
       registers of the pipeline start with free values
     - BMC, 32 cycles, Bitwuzla
     - 37 s
   * - ``fv_vref_search_behind``
     - the same harness with a free search ahead, taken 22 cycles before
       the checked one (as soon as the table port is free)
     - as above for the checked search, and the response of the search
       ahead comes at 27 cycles with its own owner
     - as above, with counts and a request of its own for the search
       ahead
     - BMC, 52 cycles, Bitwuzla
     - 41 s
   * - ``fv_regs_log``
     - cl_regs_log, 3 sources (5 in ``fv_sim_block``) and the shipped
       64-entry FIFO (its depth is a package constant), in two copies
     - no ready depends on the valid bits or entries of its cycle: two
       copies that took the same entries so far, and differ in valid bits
       and entries in the checked cycle, show the same ready. A ready is up
       exactly when the block is live and the register is empty or taken,
       where a full register with its ready up is the take. One entry is
       taken every cycle while any is held, round-robin after the source
       taken last, so a held entry waits at most 2 further cycles. An entry
       picked at its handshake is read from ``ERRLOG_DATA`` with its data
       after exactly the entries written before it, or is dropped only with
       64 entries held and no pop. ``ERRLOG_COUNT`` reads a shadow count and
       overflow bit, and ``log_pending_o`` follows the count. Every ready is
       low before live, and the first cycle after a reset has nothing held
       or pending
     - a source holds valid and its entry until ready; live rises at any
       time and stays up until reset; register accesses are free in every
       cycle. The source taken first after a reset is not checked, because
       the interface does not name it, and the code 11 source and the
       register decode of cl_regs are left out
     - k-induction, 6
     - 1 s

Each proof was also run against a planted fault in a copy of its unit
under ``build/``, and each failed: for the new harnesses, a slot write kept
through a claim or release of its slot, a bypass into the head queue while a RAM read is in
flight, a bank picked from the allocated half of a pair, a hard request
popped together with a soft one, a completion requested after the first
acknowledge, an abort ignored while the decode runs, a beat's error flag
taken from the errors of its burst so far, a write pointer held on a
simultaneous read, a request's error taken from its last burst only, and
in ``fv_xor_list`` the lane flag tied low (a trace from reset, 13 steps) and
the queue room left out of the request check (4 steps).
The valley search proofs fail on a tie given to the higher bin and on a
wrong midpoint for the last bin, and their Verilator run fails on the tie.
When the response's copy of the request (``tail_req_q``) is taken with the
request instead of after the reads, the proof of a search alone still
passes, but the one behind another search fails because the search ahead
answers with the wrong owner. A kill that misses RAM entry 63 of the
request queue passes the proof at 2 entries but fails the one at 64 entries
and its Verilator run. With the old flag left out of the watchdog's expiry,
``fv_sched_age`` is no longer proven, because its induction step fails on the
marking property. A wrap needs about 260 cycles at a 2-bit age, and a BMC of
that copy to this depth was stopped at cycle 84 for time, so the proof has no
trace of the fault. The ``watchdog_age`` test and the assertion
``cl_sched_abort_due_expires`` both fail on it.

The error log proof sees the take at the ports, so it runs on the log
before its holding registers with only its induction lemmas removed, since
they name the holding registers. There the ready was the round-robin grant among
the valid sources. The BMC fails at step 1, the first live cycle, on the
ready rule and the reset check, because an empty source without valid was
not ready. With those two left out, it fails at step 1 on the ready of the
two copies, one with source 2 valid and one without, which differed on
source 2. The proof also fails on a ready left up for a full register, on a
holding register loaded on every valid, and on a ready that waits for valid
before a take.

The decode bank proof does not cover the request queues, which are proven
on their own at 2 and 64 RAM entries, so that a queued decode reaches
exactly one load through the proofs together. The scheduler's exclusive
ownership of contexts and slots and its exactly-once completion are checked
by assertions and the scoreboard only.

Coverage
--------

``make coverage`` builds the top-level testbench once more at Z = 256 with
Verilator line coverage of the RTL (the testbench itself is left out),
runs a list of tests against it, merges their data and reports line and
branch coverage per file, per unit and in total. It is part of
``make ci``. The figures are read from the lcov files that
``verilator_coverage --write-info`` writes. A line is a source line under
at least one coverage point (a statement block, a case arm or the body of
an ``if`` arm), counted once however many points cover it. A branch is an
arm of an ``if`` or of a ``?:``, counted once per module parameterization.
An annotated copy of the sources is left in ``build/coverage/annotated``
for reading.

The target requires 90% of the lines and 90% of the branches, and every
cover point of the test plan hit. ``dv/coverage/cover_points.txt`` names
each cover point by its test and an RTL line that runs only on the event
it stands for. ``dv/coverage/exclusions.txt`` leaves out, each with its
reason, assertion helper code, functions that only compute a constant,
default arms of unused state encodings, the parts of a column that exist
only at Z = 512, and case arms and ``if`` arms that only return (Verilator
5.052 places their counter after the return, so they never count). The
report fails when a run fails, when a figure is short or a cover point is
missed, when a line of the lcov files cannot be parsed, and when an RTL
line named by a cover point or an exclusion can no longer be found. The
last case names the entry and its pattern, so that the entry can be
pointed at the moved line.

The list holds the runs of the CI list that reach a line or a branch arm
that no other run reaches, the tests that own cover points, and the
directed tests of ``cl_tb_tests_cov.svh``. It was chosen again from a run
of the whole list on this tree, the 28 runs of the CI list and the four
directed tests (``make coverage COV_TESTS='$(COV_TESTS_ALL)'``, in single
quotes so that make and not the shell expands the variable).
``make coverage-sole`` with the same list then gives, for each run, the
records that it alone reaches, and the records that those runs, the owners
of cover points and the directed tests still miss together, with the runs
that reach them. Nine runs reach records of their own: ``memory`` (25),
``xor`` (15), ``regs`` (15), ``abort`` (10), ``random_stops`` with seed 3
(8), ``cov_memory`` (5), ``random`` with seed 2 (4), ``soft_hold`` (3) and
``cov_stops`` (2). Together with ``cov_xor`` and ``staging_wrong_job`` they
missed two branch arms of ``cl_sense_plan`` that only ``soft_errors`` and
``soft_slots`` reach, and ``soft_errors`` was added for them.

The list is ``random`` (seed 2), ``random_stops`` (seed 3), ``abort``,
``xor``, ``cov_xor``, ``cov_stops``, ``memory``, ``soft_errors``,
``soft_hold``, ``cov_memory``, ``staging_wrong_job`` and ``regs``. Run from
a clean build folder, it gave exactly the figures of the whole list and the
same missed records. Against the list it replaces, ``soft_hold`` has taken
the place of ``errors``. The old list gave 98.62% and 97.14% on this tree,
because it missed the two lines and three branch arms of the scheduler's
step stage and context generations that only ``soft_hold`` (and for two arms
``xor_hold``) reach. The other 20 runs of the CI list add no record on
this tree, and among them are the five added since the old list was chosen
(``abort_slots``, ``abort_edges``, ``reset_edges``,
``staging_failed_sense`` and ``staging_failed_sense_clean``). After an RTL
change a left-out run can again reach something the list does not, so the
whole list should be run from time to time.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured (``make coverage``)
   * - lines
     - at least 90%
     - 98.66% (4,358 of 4,417)
   * - branches
     - at least 90%
     - 97.25% (2,687 of 2,763)
   * - cover points of the test plan
     - all
     - 7 of 7
   * - records left out by the exclusions
     -
     - 360
   * - CPU time, build and 12 runs
     -
     - 828 s (build 351 s, runs 477 s), 581 s of wall time with ``-j4``
   * - CPU time, build and the whole list of 32 runs
     -
     - 1,658 s (build 448 s, runs 1,210 s), 950 s of wall time with ``-j4``

The largest of the runs is ``random`` with seed 2 (184 s in the list's
run, 239 s in the whole list's), followed by ``random_stops`` (95 s and
115 s). Each ``make`` was timed with ``/usr/bin/time`` and each build and
run by the target itself, on the shared 8-core machine under a load that
changed between the two runs, so the same build took 351 s once and 448 s
the other time.

The table is from the tree on which the list was chosen. On the release
tree, whose error log, scheduler, history table, soft slots and XOR unit
gained registers at their boundaries and whose abort handling and stripe
list reader changed since, ``make ci`` measured 98.56% of the lines (4,502
of 4,568) and 97.12% of the branches (2,761 of 2,843), with 7 of 7 cover
points and 501 records left out. The whole list was not run
again on the release tree, so a run outside the list may reach a record
that the list misses there.

Planted faults
--------------

``dv/mutants/mutants.tsv`` holds 30 one-line faults drawn once by
``dv/mutants/draw.sh``, each with the test that is to catch it. They are
deliberate test bugs: ``dv/mutants/run.sh`` plants each one in a copy of the
tree and runs its test there, and a kill is a failing check, assertion or
watchdog, never a build error or a wall-clock time-out. A survivor gets a
new test or an equivalence proof (``dv/mutants/equiv.sh``). ``make ci`` runs
every row that is neither waived nor proved equivalent. The rows that share
a testbench are planted together in one copy of the tree, each behind a
run-time selection (``+mutant=N``) that exists only in that copy, so the
Z = 256 top-level and engine testbenches are built once for all of them.
The unselected build must pass each catching test for a kill to count, and
a row whose old text is no longer found in its file is reported for a
re-check, which is neither a kill nor a pass.
