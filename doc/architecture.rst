Architecture
============

Carlingford-LDPC takes the codewords that the controller's inline decoders
could not correct and runs each one through the recovery ladder until it is
delivered or declared uncorrectable. Software posts one descriptor per
codeword, the block keeps up to 64 such jobs in flight, and each job ends with
one completion record. The block sends its own sense requests to the channel
sequencers, stages the returned data in the controller's buffer, turns it into
4-bit LLRs and decodes it on two layered min-sum engines. Everything runs on
``clk_i`` with one reset, whose release is synchronized inside the block by
``cl_rst_sync``.

::

   AXI4-Lite <-> cl_regs <- descriptors, completions -> cl_sched
                                                         |    |
                                 .--- sense commands ----'    | decode requests
                                 |                            v
   sense requests <---------- cl_sense                     cl_dmem <-> cl_ldpc
   sense data (128 bit) ----->   |                          ^  |          |
                                 | staging             LLRs |  | loads    |
                                 v writes                   |  v          v
   AXI4 manager (256 bit) <-> cl_axi ------- reads ----> cl_soft        cl_post
                                 ^                                        |
                                 '------------- data out -----------------'

Results and events from cl_sense, cl_dmem and cl_post go back to cl_sched,
and the decoded columns of the engines go to cl_post.

This page describes the block as built in this version and, where a part is
not built yet, as planned. What is seen at the ports is specified on the
Interface page, the arithmetic on the Decoding data path page and the ladder's
decisions on the Recovery ladder page.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 12 46 30 12

   * - unit
     - what it does
     - what it holds
     - built
   * - cl_regs
     - AXI4-Lite subordinate, descriptor fetch and completion writes,
       configuration, table access, error log, counters and interrupt
     - both rings, the retry and LLR tables, the error log
     - yes
   * - cl_sched
     - the per-job step machine as one event pipeline, context allocation
       with generations, decode and sense commands, staging slot release,
       history updates, XOR member sequencing, restarts after double-bit
       errors, software aborts and the watchdog, completion records
     - 64 job contexts in a 1R1W RAM, per-kind job queues, the free list,
       the soft slot pool, two XOR lanes of seven member positions, the
       abort mask and the watchdog start times and old flags
     - yes
   * - cl_sense
     - sense plan (history and retry lookups, walk arithmetic, sweep and
       soft expansion, slot allocation), sense requests, ingest of sense data
       with its tag check, staging writes, sense taps to cl_vref and cl_soft
     - the history table, per-job sense state (generation, awaited roles,
       outstanding count, slot mask, soft slot)
     - yes
   * - cl_vref
     - ones counts of every sense, valley search
     - per-job count table of the sweep senses
     - yes
   * - cl_descr
     - page keystream with jump-ahead, zero count of the raw read
     - LFSR state of the codeword being loaded
     - yes, inside the loader
   * - cl_soft
     - the decode-input loader (LLR table lookup, descrambling, mapping to
       4-bit LLRs, bank writes), and the soft slots that accumulate sense
       planes
     - the four soft slots, behind SECDED
     - yes
   * - cl_dmem
     - dispatch of decode requests to free LLR banks and of loaded banks to
       the engines, the erased check, every decoder memory
     - LLR banks, and per engine the APP, Q FIFO, edge sign and compressed row
       memories (``cl_dmem_emem``), all behind SECDED
     - yes
   * - cl_ldpc
     - two engines, each with 512 check-node lanes, one barrel shifter, layer
       control, the hazard scoreboard, early termination, APP initialization
       and the output pass
     - control, the two row buffers, the old-row and staging registers of
       the lanes and the rotation table, in flops
     - yes
   * - cl_post
     - syndrome, CRC-32, shortened-bit and corrected-bit checks, data out,
       bank release, decode results, member readout to cl_xor, checks of
       the rebuilt codeword
     - two output buffers of 72 columns, behind SECDED
     - yes
   * - cl_xor
     - stripe list fetch, XOR accumulation of the members, rebuild with K
       into cl_post
     - two accumulators, behind SECDED
     - yes
   * - cl_axi
     - 256-bit AXI4 manager for two read and two write clients, burst
       splitting, response routing
     - burst tracking, a read buffer per read client and a write buffer per
       write client
     - yes

Common blocks sit beside the units: ``cl_pkg`` (types and build options),
``cl_code_pkg`` (the generated code table), the RAM wrappers ``cl_ram_1p``
and ``cl_ram_1r1w`` and their SECDED versions ``cl_ram_ecc_1p`` and
``cl_ram_ecc_1r1w`` (with ``cl_secded_enc`` and ``cl_secded_dec``),
``cl_fifo``, ``cl_arb_rr``, ``cl_rst_sync`` and the assertion macros of
``cl_assert.svh``.

A few responsibilities sit in a different place than the unit list of the
requirements suggests, and every requirement is still met:

* The history table is kept by cl_sense, as required, and the ``HISTORY``
  register window reaches it through a request port from cl_regs. The walk
  lookup, the update on delivery and software access then meet on one RAM,
  where their order is decided (Interface, Ordering where requests meet).
* LLR mapping is done by the loader in cl_soft for every decode input, hard
  inputs included (soft index {h, 0, 0}), so there is one table lookup and
  one descrambler on the way into the banks. cl_descr stays its own module
  and is instantiated by the loader, because the keystream flips LLR signs
  as the data streams in.
* The message memories (APP, Q FIFO, edge signs, compressed rows) sit in
  cl_dmem with the LLR banks, as required, although only cl_ldpc uses them,
  so SECDED and error injection are in one unit and cl_ldpc keeps only
  flops. The soft slots, output buffers and XOR accumulators stay in the
  units that fill them and get SECDED there.
* The valley search works on ones counts. With the other levels fixed, the
  difference of the ones counts at two adjacent sweep positions of one level
  is exactly the histogram bin between them, so the adjacent-offset
  histograms that the requirements name are formed without a memory of their
  own.

Ones counts and valley search (cl_vref)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

cl_vref watches the sense tap of cl_sense. Every data beat that is
transferred on the tap (valid, and ready from cl_soft) goes through a
3-stage ``cl_popcount`` into a running sum, and the tap with ``last`` closes
the sum. The count leaves on ``count_o`` with the tap's owner, role and ok
exactly ``CL_VREF_COUNT_LATENCY`` (4) cycles after that tap, whether the tap
carries data or not, and cl_sense turns it into the ones disparity. The
counter takes a beat every cycle and never stalls the tap.

Good counts (``ok`` set) of the sweep roles 8 to 28 are also written to the
count table, one word of generation and ones count per job and role, at
address job x 21 + role - 8. A count with ``ok`` clear is not written, so a
failed sweep sense leaves the older word in place. The table is a
``cl_ram_1p`` of 1,344 words of 20 bits at Z = 512 (19 at Z = 256), which
the wrapper's tiling rule puts on 21 fakeram7_64x21 macros. In flops it
would take 26,880 bits.

A valley request from cl_sched reads the job's 21 words in role order, one a
cycle, and the counts stream through the search. Words of levels that the
page type does not read are not read from the RAM, but their cycles are
kept, so the latency is the same for every page type.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - cycle
     - work
   * - 0
     - request taken, job's first table address formed
   * - 1 to 21
     - table reads, level slot j = 0, 1, 2, position k = 0 to 6
   * - 2 to 22
     - word out of the RAM, bin b[k-1] = abs(ones[k] - ones[k-1]) for k of
       1 and above
   * - 3 to 24
     - smoothed sum of the bin before, s[i] = b[i-1] + b[i] + b[i+1], the
       first bin standing in for b[-1] and s[5] = b[4] + 2 b[5] formed in the
       cycle after b[5]
   * - 4 to 25
     - running minimum of s, replaced only by a smaller value, so the lowest
       bin wins a tie, and the level's best bin kept after s[5]
   * - 26
     - best offset c[l] + (bin - 3) x step + floor(step / 2) on each of the
       page's levels, saturated to -128 and 127, the others kept at c, and
       the response queued
   * - 27
     - ``valley_rsp_valid_o``

The response is valid ``CL_VALLEY_SEARCH_LATENCY`` = 27 cycles after the
request is taken when no earlier response is waiting. A two-entry response
queue lets two searches be in flight, and at most one request is taken every
22 cycles. The sweep step is read from ``cfg_i`` in cycle 26, so like every
other setting it must not change while jobs run.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - port
     - direction
     - use
   * - ``cfg_i``
     - in
     - ``sweep_step`` only
   * - ``tap_valid_i``, ``tap_i``
     - in
     - sense tap of cl_sense
   * - ``tap_ready_i``
     - in
     - ready of the tap as cl_sense sees it, observed only, so a beat
       counts when it is transferred
   * - ``count_valid_o``, ``count_o``
     - out
     - ones count of each response, to cl_sense, no handshake
   * - ``valley_req_valid_i``, ``valley_req_ready_o``, ``valley_req_i``
     - in
     - search request from cl_sched
   * - ``valley_rsp_valid_o``, ``valley_rsp_ready_i``, ``valley_rsp_o``
     - out
     - best vector, in request order

A count that arrives while a search reads the table waits in a holding
register and is written in the next cycle without a read. Good counts come
at least ``CL_SENSE_BEATS`` cycles apart, so one register is enough. A
request is taken only in a cycle without a read, so a held count is in the
RAM before the next search starts, and a job whose last count was held can
be searched right after. cl_sched must send the request only after the
``sense_done`` of every sweep sense of the job. Two assertions check this.
``cl_vref_search_count_fresh`` fails when a word read for a request has
another generation. Because the generation has only 4 bits, simulation also
keeps a shadow of the table with a written bit per word, cleared by the
job's search, and ``cl_vref_sweep_complete`` fails when a request arrives
before every word of its page type was written for its generation. A second
search of one sweep is therefore an error as well.

``make tb-vref`` checks the unit on its own. Sense data is random, or built
with a given ones count, and its expected count comes from a popcount in C.
Every search is compared with ``cl_valley_search`` of the C model, and every
count and response with its exact cycle. The directed cases cover every page
type, sweep steps of 0, 1, 2, 7, 128 and 255, ties, centers at and next to
-128 and 127 with the best bin at either end, ones counts of 0 and N, roles
in any order, two jobs interleaved, stale and failed counts around the fresh
ones, a held response queue and counts held during a search. A random run
with six jobs at a time and noise traffic follows. Every response that no
earlier response held back came at 27 cycles (180 of 182 searches with
seed 1, ``make tb-vref``). Two further runs give the search a stale and a
missing count and pass only when both assertions fail. The same runs also
pass with the table built from the ASAP7 macro models, whose read data is
random outside the cycle after a read (``make tb-vref TB_VREF_MACROS=1``).
``make fv-vref`` proves at Z = 256, with free counts, center and sweep
step, that the request is taken, the response comes at exactly 27 cycles
with the request's owner, and its best vector is the one the VALLEY step
defines, ties and saturation included. It does so for a search alone after
reset and for one taken right behind another search.

Valley and soft steps (cl_sched)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The sweep and the soft steps use the same event pipeline as RETRY. One
sense command asks cl_sense for all senses of a sweep or a soft step, and
the context counts them (14 or 21 for a sweep, 3, 5 or 2 for a soft step).
Each sense result decrements the count, and the step moves on only when it
reaches zero. A failed sense is remembered with its role, so the failure
with the lowest role gives the reason however the results arrive.

The valley center comes from the retry results: the context keeps the
vector of the good retry sense with the smallest ones disparity so far.
When RETRY did not run or gave no good sense, the sweep command carries a
non-zero walk position, cl_sense looks the center up from the history and
retry tables, and we learn it from the first sweep or soft result, which
carries the center of its command. Once every sweep sense has ended good, a
valley request goes to cl_vref through its own job queue, and the response
arrives as an event that sends the final read at the best vector.

The four soft slots are a free mask in ``cl_sched_soft``. A job entering a
soft step joins a FIFO of waiting jobs, and a grant event gives the lowest
free slot to the job at its head, so slots go out in request order. The
grant claims the slot in cl_soft, and a grant for a job that no longer
waits is taken back. A job keeps its slot into SOFT3 when the SOFT2 planes
are valid, and releases it when it completes, leaves the soft steps or
needs a fresh slot for SOFT3. Every release comes from a result after which
the job has no sense outstanding, so no tap of the owner can follow it.

Data flow of a job
------------------

As an example, take a descriptor with HARD and RETRY enabled whose HARD
decode fails.

1. cl_regs hands the descriptor at ``DESC_HEAD`` to cl_sched when a context
   is free. cl_sched takes a context from its free list, advances the
   context's generation, checks the descriptor and starts the first enabled
   step.
2. For HARD, cl_sched sends a decode request to cl_dmem with the
   descriptor's input address as the source and the erased check set.
   cl_dmem gives it a free bank on the engine with the least work ahead and
   sends a load command to the loader in cl_soft.
3. The loader reads the codeword through cl_axi (144 beats at Z = 512),
   descrambles and maps it, writes the bank one column at a time and reports
   the zero count and any read error. cl_dmem then queues the bank to its
   engine, or releases it with an event to cl_sched on a read error or an
   erased page.
4. The engine initializes its APP memory from the bank, decodes, and sends
   the decoded bits and the channel hard decisions column by column to
   cl_post. cl_post checks the codeword, keeps the payload columns in an
   output buffer and sends one result per decode to cl_sched. Here the
   result is ITER_LIMIT, so the bank goes straight back to cl_dmem.
5. cl_sched moves the job to RETRY and sends a sense command. cl_sense reads
   the history entry, computes the walk entry, looks up its offsets in the
   retry table, takes a free staging slot of the job and issues the sense
   request.
6. The response is claimed by its tag, packed from 128-bit to 256-bit beats
   and written to the slot in bursts of up to 16 beats. Once every write
   response is back, cl_sense reports the sense done with the slot, the
   entry and the offsets.
7. cl_sched sends a decode request with the slot's address as the source,
   and steps 2 to 4 repeat. When cl_post finds the codeword good it writes
   the payload to the output address and reports DELIVERED only after the
   write response. The bank is released when the last payload beat has left
   the output buffer.
8. cl_sched frees the staging slot, writes the entry back to the history
   table, latches the outcome and queues the completion. cl_regs writes it
   into the ring when there is room, and the context goes back to the free
   list, or into quarantine while senses of the job are still outstanding
   or its entry is still in the soft slot or XOR start queue.

Flow control and ordering
-------------------------

Every transfer between units is valid/ready, and a payload is held stable
while it waits (each unit asserts this on its ports). Every command, result
and event carries the job and its generation (``cl_jobref_t``). Jobs complete
in any order.

cl_sched turns every input (descriptor, sense result, load event, decode
result, completion written) and every request to send a queued command into
an event. One event per cycle is picked by fixed priority, results ahead of
new work. The event's context is read from the context RAM and written back
in the next cycle, and a write made in the read cycle is forwarded, so
back-to-back events of one job see each other. Commands that wait for
another unit sit in per-kind job queues and are sent by a later issue event,
which reads the context again, so a decode request held back by cl_dmem
never stops the results that free its banks. An event whose generation does
not match the context, or which the job's state does not expect, is dropped
and logged as an internal error with bit 16 of the info set. A job waits for
one thing at a time (the senses of one command, a valley search, a soft
slot, a decode or room in the completion ring), so it has at most one
decode in flight and one step active.

The scheduler is split by function. The pick sits in ``cl_sched_in`` with
the input buffers and registers the event for the step stage
(``cl_sched_step``), which applies it to the context read in the same cycle.
``cl_sched_gen`` keeps the generation and allocation of every context and
the job counts, and finds whether a picked event belongs to the live job of
its context as the event is picked, so the step stage gets that bit from a
flop. A new descriptor is checked and turned into its first context in
``cl_sched_desc``, a sense result is applied in ``cl_sched_sense_done`` and
a load event or decode result in ``cl_sched_result``. The members of an XOR
stripe are sequenced in ``cl_sched_xor``, which finds the positions a lane
acts on in ``cl_sched_xor_view`` and builds its commands in
``cl_sched_xor_cmd``. The stop rules (one completion per accepted job, an
outcome latched once, an abort completed only after every acknowledge) are
assertions over shadow state in ``cl_sched_rules``, which is left out when
assertions are off.

A descriptor is fetched into a holding register in ``cl_sched_in``
together with the free context it takes, and the pick takes it from there
one cycle later at the earliest. ``desc_ready_o`` is high while a context is
free, ``CTRL.ENABLE`` (registered once inside cl_sched) is set and the
holding register is empty or its descriptor is picked in the same cycle.
It therefore comes from flops only, and descriptors can still be fetched
one per cycle. The job counts as active from the fetch. An abort request
that cl_sched takes in any cycle after the fetch, up to the cycle in which
the job opens, marks the job pending as it opens, so its tag is aborted like
that of any open job.

An entry of the soft slot or XOR start queue whose job has ended by the time
it reaches the head leaves the queue without a slot or lane. Whether the
head still waits is a 64-way lookup behind the queue's own read, too slow
for the pick, so it is registered. A new head (after a pop, or a push into
an empty queue) is therefore held for one cycle before it can be granted,
and a job stays one cycle longer in SOFT_WAIT or XOR_WAIT than the slot or
lane alone would keep it. The flag can only go stale from waiting to ended,
which at worst holds a head for one more cycle.

An issue event, like the lookup behind a soft slot or XOR start head, tells
a dead entry from a live one by comparing the entry's generation with its
context's. That is only sound while the context has not been reused since
the entry was pushed. Generations have 4 bits, so an entry left behind a
long wait would otherwise look live again to the 16th later job of its
context. A dead sense, decode or valley entry
would then send that job's command a second time, a dead soft slot or XOR
start entry would give it a slot or lane ahead of the jobs that asked
before it, and dead entries could pile up past a queue's 64 places while
the unit behind it stalls. We avoid this by never reusing such a context.

``cl_sched_gen`` keeps a bit per context that says it has an entry in the
decode, sense, valley, soft slot or XOR start queue. A job waits for one
thing at a time, so it has at most one such entry, although a dead one can
sit beside the job's completion in the completion queue. The completion queue
needs no bit, because a context is freed only after its completion has been
written. A context freed while its bit is set is held off the free list and
counted as quarantined. Every pop becomes the step stage's next event, and
the bit is cleared when that event reaches the step stage, so the late pop
itself drives no lookup. A held context goes onto the free list in that
same cycle, and the free list's push is always available then, because an
issue or grant event never frees a context. For example, a RETRY job
aborted while its read waits behind a stalled sense channel keeps its
context quarantined until the channel has taken the commands ahead of it
and the dead entry has left the queue. While the channel stays stalled,
every such abort holds one more context, so descriptors are held back once
all 64 are taken, and no queue ever has more entries than contexts.

The scheduler's unit testbench (``make tb-sched``) runs this case for each
of the five queues, with enough descriptors after the abort that a freed
context would be reused 16 times, and fills every context with aborted
jobs behind a stalled sense channel. A further test holds the completion
port and shows that a completion waiting in its queue keeps its context
allocated.

cl_sense claims a response by its first beat only when the tag's job and
generation match and the role is awaited. Any other response is drained and
logged. A context is freed only when it has no sense outstanding.

cl_dmem serves soft decode requests ahead of hard ones. A request takes a
free bank, and an engine takes its loaded banks in load completion order.
Each engine has two banks, so one codeword loads while the other decodes.
cl_post takes whole codewords, picking the engines round robin whenever an
output buffer is free, and handles decided codewords in order.

cl_axi never lets one client block another. A write burst is issued only
when all of its data is buffered and a read burst only when the client's
buffer has room for all of its beats, so neither the W nor the R channel
waits on a client. Of the 32 tracking entries each client has 4 reserved and
uses at most 24. One ID per client keeps each client's responses in order.

No macro pin of cl_axi is driven straight from a port. R beats and the write
clients' beats pass one register before they are written into the buffers,
which adds a cycle before a read burst reaches its client and before a write
burst can be issued. The buffers are read whenever a beat is waiting, and the
client's ready or WREADY only decides whether that read is used, so the read
enables come from registers too.

Sense unit
----------

A sense command from cl_sched passes four stages in cl_sense: history
lookup, walk arithmetic, retry table read and issue. The issue stage turns
the command into its sense requests, one per cycle while the request queue
toward the channel has room, and each request carries its own role and
offset vector.

.. list-table::
   :header-rows: 1
   :widths: 28 48 24

   * - command (step, role)
     - requests
     - staged into
   * - RETRY, READ
     - one at retry entry (h + walk) mod length
     - a free slot, 0 to 6
   * - VALLEY, READ
     - one at the command's center (the best vector)
     - a free slot, 0 to 6
   * - VALLEY, VALLEY_BASE
     - 7 per read level j of the page, role 8 + 7j + k, with level j at
       center + (k - 3) x sweep step
     - slot 7
   * - SOFT2, SOFT_CENTER
     - roles 1 to 3 at 0, -1 and +1 soft step on every read level of the page
     - slot 7
   * - SOFT3, SOFT_CENTER
     - roles 1 to 5, adding -2 and +2 soft steps
     - slot 7
   * - SOFT3, SOFT_MINUS2
     - roles 4 and 5
     - slot 7
   * - XOR, 32 + m
     - one at zero offsets, at the die, block, page, page type and codeword
       of the command
     - a free slot, 0 to 6

Shifted offsets saturate to -128 and 127. A VALLEY, SOFT2 or SOFT3 command
with a non-zero ``walk`` field ignores its center and takes the retry table
vector of walk position 0 instead, which is what the ladder wants when the
walk left no vector. Every sense result of a command reports the command's
center in its offsets, so cl_sched learns a looked-up center from the first
sweep result.

Slot 7 of each job is its scratch slot. It is never handed to a read that
will be decoded, and all sweep and soft senses of the job write it in
whatever order they arrive, because the buffer copy is never read back. The
soft planes are built from the taps instead.

Every beat of a claimed response also goes out as a tap, through a
two-entry queue, to cl_vref and cl_soft. A tap is taken when cl_soft is
ready or when its role is not a soft role (1 to 5), so only cl_soft can hold
the sense stream back, and only on soft senses. A response ends with
exactly one tap with ``last`` set, and its ``ok`` is set only for a good
status with exactly 9Z/16 beats (288 at Z = 512). Beats past the codeword are
not tapped, and a failed status ends the response with a tap without data.

cl_vref answers every last tap with a ones count exactly
``CL_VREF_COUNT_LATENCY`` cycles later. cl_sense does not wait for
``count_valid_i``. It knows when the count is due and puts it into an
eight-entry queue in that cycle, and checks with assertions that the count
came and belongs to the expected sense. Counts come in the order of the last
taps, which is the order of the responses in the tracking FIFO, so the end
of a response waits there until both its write responses and its count are
in. The sense result then carries the disparity 2 x ones - N.

A staging write error is only known once the write response returns, after
the last tap went out with ``ok`` set, so cl_soft can mark that plane valid.
The sense result fails with reason AXI, and cl_sched releases the soft slot
when the step fails, so that plane is never decoded.

An XOR member read is staged like a retry read, but several members of one
job can wait for their responses at once. Each taken slot therefore keeps
the role of the sense that took it, and a member's response finds its slot
by role. Its result reports that slot, entry 0, zero offsets and the ones
disparity.

History updates and software requests each wait in a one-entry holding
register in front of the history table, so ``hist_upd_ready_o`` and
``hist_req_ready_o`` come from registers only. An update is written one
cycle after its handshake, and a held software request goes to the RAM once
no held update (for a write) or walk lookup (for a read) needs the port, so
a software read is answered two cycles after its handshake at the earliest.

Abort
^^^^^

An abort (``abort_i``, a one-cycle ``cl_abort_t`` naming the job and
generation) withdraws every sense of the job that the channel has not seen
yet. A sense that reaches the issue stage of the plan while the abort runs
is withdrawn there instead of being queued. The request queue toward the
channel holds its four entries in flops, each with a live bit, so the job's
requests are withdrawn from any place in it, one per cycle, and a withdrawn
entry is dropped when it reaches the head. Only a head that
``sense_req_valid_o`` has already shown stays, because a valid is never
taken back, and it counts as requested.

Each withdrawn sense gets one sense result with ``ok`` = 0 and reason NONE,
so cl_sched's count of outstanding senses stays exact. A read to be decoded
(role 0 or an XOR member) takes its staging slot even when it is withdrawn,
and its result names that slot, so cl_sched frees it as it would for a
failed read. Entry, offsets and disparity are zero. Withdrawn results share
the result port with the ingest, which goes first unless a withdrawn result
is already shown.

Senses already requested stay outstanding. Their responses are claimed,
tapped, staged and reported as usual, and cl_sched keeps the context in
quarantine until the last one is in.

The acknowledge (``abort_ack_o``, one cycle) never waits for
``sense_req_ready_i``. It is raised once cl_sched has taken every result
withdrawn so far and no staging burst of the job is between its request and
its write response. A head of the job that ``sense_req_valid_o`` shows is
not waited for, and neither are senses of the job that still wait in the
command queue or the plan behind a stalled channel. Those senses are
withdrawn later and never requested, and cl_sched's count of outstanding
senses keeps the context in quarantine until the shown head has been
answered and every sense left behind has been withdrawn. Staging bursts open
when the abort came are counted out, because open bursts cannot be searched
by job. Bursts that the job opens later, for a response already streaming
in, are counted on their own and end after the earlier ones, because write
responses come back in order. With empty queues and no burst open, the
acknowledge comes 2 cycles after the request.

Soft slots and the slot loader
------------------------------

cl_soft holds four soft slots, and cl_sched owns their free list. A claim
gives a slot to a job (job and generation) and clears its five per-sense
valid bits. Each slot keeps the three planes of the soft index: h from the
center sense, w1 as the XOR of the senses at -1 and +1 step, and w2 as the
XOR of those at -2 and +2. The planes are built while the senses stream in
from the sense tap, so a soft decode never reads its senses back from the
buffer.

Two 128-bit tap beats make one 256-bit word of a plane. The first sense of
a plane writes its words, and the second reads each word at its odd beat and
writes back the XOR two cycles later, when the checked word comes out of the
RAM. Each plane RAM has its own read and write port, so a pair of beats costs
one read and one write on different ports and a slot keeps up with one beat
per cycle. ``tap_ready_o`` is always high. Which sense counts as first is
decided by which one began first, so the order in which cl_sched issues the
-1 and +1 senses does not matter. The slot counts the words that the first
sense of each plane wrote, and the second sense merges only into those. A
first sense that failed in mid-stream leaves the rest of the plane
unwritten, and reading it would count random check bits as memory errors.
The plane is not valid then, so it is never loaded.

A tap is used only when its job and generation match the slot's owner, and
every other tap is taken and dropped. A claim or release of a slot also
drops the words still on their way to it, so a stale sense can never write
a plane of the next owner. A valid bit is set by the tap with ``last`` and
``ok`` of that sense, so a failed or short sense leaves its plane invalid.

.. list-table::
   :header-rows: 1

   * - valid bit
     - sense
     - plane
   * - 0
     - center (role 1)
     - h
   * - 1, 2
     - -1, +1 step (roles 2, 3)
     - w1
   * - 3, 4
     - -2, +2 step (roles 4, 5)
     - w2

A load with ``src`` = ``CL_SRC_SLOT`` reads the planes it needs of one word
of its slot per cycle (h for every load, w1 for SOFT2 and SOFT3, w2 for
SOFT3) into a three-entry FIFO, which covers the two cycles of read latency,
and from there it takes the same path as a buffer load. The word's soft
index {h, w1, w2} selects one of 16 LLRs, the table value and its negation
for the keystream bit, and the shortened bits are pinned as for hard loads.
A plane the load does not need is neither read nor used, so a SOFT2 load
never reads the w2 plane, which holds nothing of the current owner. A slot
load fills a bank in 144 cycles at Z = 512 plus a few cycles of pipeline, the
rate of a buffer load at full AXI bandwidth. The loader takes the read ports
of a slot only in cycles in which the tap does not read that slot. Its zero
count is reported but not used, because cl_dmem checks only buffer loads for
an erased page.

Every plane of every slot is its own ``cl_ram_ecc_1r1w`` of ``CL_CW_BEATS``
words of 256 data bits (144 words at Z = 512), twelve RAMs in all, with
SECDED on each 64-bit slice (288 stored bits per word). Write data is
encoded one cycle before it reaches the RAM, and read data is checked and
corrected one cycle after the RAM read. At Z = 512 the wrapper tiles each
plane onto ten fakeregfile_128x64 macros (2 x 5), 120 macros. We use 1R1W
RAMs here because the one-port wrapper gives its port to a delayed write in
the cycle after the write, which leaves no room for the read and the write
of a beat pair every two cycles. With the check bits, 1R1W also costs less
than the cheapest one-port tiling of a 144 x 288 array (nine
fakeram7_256x32 per plane). At Z = 256 a plane has 72 words and maps to five
fakeregfile_128x64 macros, 60 in all.

Memory errors in the slots are handled as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - event
     - effect
   * - single-bit error on any read
     - corrected, one ``mem_corrected_o`` event (``CL_MEM_SOFT``)
   * - double-bit error on the read of a second sense
     - one ``mem_uncorrected_o`` event, and the slot is marked poisoned,
       because the merged word is written back with good check bits
   * - double-bit error on a loader read, or a load from a poisoned slot
     - one ``mem_uncorrected_o`` event for a double-bit error, and the load
       still completes with ``load_done.mem_error`` set, which cl_dmem
       turns into a ``CL_DMEM_EVT_MEMORY`` event
   * - claim of the slot
     - clears the poison

An injection armed for ``CL_MEM_SOFT`` flips data bit 0 (and bit 1 for a
double-bit error) of slice 0 of the next plane write, whichever slot and
plane it goes to. ``inject_done_o`` comes from a register in the cycle after
that write and never depends on an input of the same cycle. A plane write in
that cycle cannot take the same request, because cl_regs disarms only at the
end of it. cl_soft has no abort port, because cl_sched releases the slot of
an aborted job and the release drops the words on their way to it.

Checks, data out and member readout
-----------------------------------

cl_post takes one whole codeword at a time from three sources, the two
engines and the XOR rebuild of cl_xor, picked round robin whenever the next
of its two output buffers is free. The columns pass the syndrome, CRC,
shortened-bit and corrected-bit checks on the fly and all 72 of them go into
the buffer, because a stripe member needs its whole codeword. Decisions are
taken in buffer order. The rebuilt codeword is checked like any decode, but
it holds no bank and is never logged as an internal error (it reports
``converged`` without a decode).

.. list-table::
   :header-rows: 1
   :widths: 35 40 25

   * - codeword
     - what happens
     - result
   * - decode with ``deliver``, zero syndrome, CRC and shortened bits good
     - data out, then the result after the last write response
     - DELIVERED, or DELIVERY_ERROR on any error response
   * - zero syndrome, bad CRC or shortened bits, not a member
     - miscorrection counted and logged
     - MISCORRECTION
   * - stripe member (``ctx.xor_member``), zero syndrome
     - the 72 columns go to cl_xor in order, whatever the CRC
     - ACCUMULATED after the last column is taken
   * - non-zero syndrome, member or not
     - nothing is sent
     - ITER_LIMIT
   * - head with ``mem_error`` (the engine stopped the decode)
     - its single beat skips the checks and the buffer, nothing is logged
     - MEMORY with the head's memory
   * - rebuild with a column marked by ``rebuild_error_i``
     - taken whole through the checks and the buffer, nothing is sent or
       logged
     - MEMORY with the head's memory (``CL_MEM_XOR``)

Data out is split into requests of at most 16 beats (512 bytes), nine per
codeword at Z = 512 (eight of 16 beats and one of 2) and five at Z = 256. The
readout reads the payload columns two cycles ahead into a column queue of 12
columns at Z = 512 (24 at Z = 256). A request is made only once all of its
beats are in the queue and not promised to an earlier request, so every
request that is made can be completed from the queue. A member is read out
the same way, one column per beat on ``xor_beat_*``.

The output buffers are two ``cl_ram_ecc_1p`` of 72 words of Z data bits with
SECDED on each 64-bit slice (576 stored bits per word at Z = 512). At Z = 512
each maps to nine fakeram7_128x64 macros (18 in all), at Z = 256 to five (10
in all). A column never reaches the queue with a double-bit error. The first
such column stops the readout, so no request or member beat is made after
it. Data out then waits for the beats and responses of the requests already
made and answers MEMORY with ``CL_MEM_OUT``, so the output address may hold
part of the codeword, which the restart overwrites. A member readout sends
that column's beat with ``error`` and ``last`` set and answers MEMORY. A
single-bit error is corrected and counted only. An injection armed for
``CL_MEM_OUT`` takes the next column write.

The bank of a decode stays held until it is no longer needed for a restart:
for data out until every payload column has been read out without a
double-bit error, and otherwise until the codeword moves on to its result.
So DELIVERED is reported only after a clean readout, and a MEMORY result
from the buffer always finds the bank still loaded with the decode input.

An abort (``abort_i``, one at a time) marks every buffer whose codeword
belongs to the job. A marked codeword is still taken to its last beat from
its source, and is then dropped without a result, a log entry or data out,
and gives its bank back. In data out or a member readout the mark stops the
readout before the next request or beat, and the codeword is dropped once
the beats and responses of the requests already made are through. A result
that is already on ``post_result_valid_o`` stays there until it is taken.
``abort_ack_o`` is raised for one cycle when no buffer holds the job any
more.

A codeword whose output pass had begun in an engine is not stopped there,
and neither is a rebuild that cl_xor is already streaming, so either can
reach cl_post after its acknowledge. cl_post therefore keeps the job and
generation of the current abort and drops every codeword of it that it takes
until cl_dmem and cl_xor have acknowledged the abort as well
(``dmem_abort_ack_i`` and ``xor_abort_ack_i``, the two bits of cl_top's
acknowledge vector). No later codeword of that generation can exist then,
because cl_dmem acknowledges only once every bank of the job is free, cl_post
releases a bank only after the codeword's last beat, and cl_xor acknowledges
only once its stream has been taken. cl_sched sends the next abort only after
all four acknowledges, so one entry is enough, and the rule holds however
often a context is reused. Assertions check that neither an engine nor the
rebuild offers a codeword of the aborted generation when the window closes.

Decode dispatch
---------------

cl_dmem keeps decode requests in two queues, a soft one of 4 entries and a
hard one of 66 (64 in a RAM and 2 at the head), and serves the soft queue
first. The head request takes a free bank on the engine with the least work
ahead of it, counting a loading or loaded bank twice and a decoding one
once, and its load command goes to the loader. When the load is done, the
bank is queued to its engine, or released with an event on a load error, a
soft slot memory error or an erased page. Each engine takes its loaded banks
in load completion order, and cl_post releases a bank when it is finished
with it.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - bank state
     - entered
     - left
   * - free
     - at reset, on a release, on a failed or dropped load, on an abort
     - when a request takes it
   * - loading
     - when a request takes it
     - when the loader reports the load done
   * - loaded
     - on a good load
     - when its engine takes it, or dropped by an abort
   * - decoding
     - when its engine takes it
     - on a release from cl_post, or when the engine stops it for an abort

The members of an XOR step can decode side by side, so one job may hold
several banks. Every other job holds at most one.

Abort
^^^^^

An abort (``abort_i``) withdraws what the job has in cl_dmem, and
``abort_ack_o`` is raised for one cycle when all of it is gone. Neither a
withdrawn nor a stopped decode gives a decode result or a ``dmem_evt``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - where the decode is
     - what the abort does
   * - in a request queue
     - killed in place. Every queue entry keeps its owner and an alive bit
       in flops beside the RAM, and the abort clears the alive bit of every
       entry of the job in one cycle. A dead entry leaves the head without
       taking a bank. Requests of the job pushed during the abort are dead
       on arrival.
   * - loading
     - the load runs to its end, so its AXI bursts finish, and the bank is
       then freed without an event. An AXI read error on it is still logged.
   * - loaded, not shown to the engine
     - the bank is freed at once
   * - loaded and shown to the engine
     - the bank stays until the engine takes it, because a start request is
       never taken back, and the engine is then asked again to stop the job.
       This waits until the engine's current decode has ended and moved to
       its output pass.
   * - in an engine
     - both engines are asked to stop the job (``abort_req`` in
       ``cl_emem_rsp_t``) as soon as the abort comes, each request held
       until its acknowledge. A codeword being initialized or decoded is
       stopped and its bank comes back as a release. A codeword in its
       output pass goes on to cl_post, which discards it and releases the
       bank.

The acknowledge waits until every bank of the job is free again, so a
codeword that was in its output pass has also left cl_post, and no late
codeword of the job can follow the completion. Events of the job that
already wait for cl_sched when the abort comes leave before the
acknowledge, because the acknowledge waits for the event queue to move
every entry it held then. Assertions check that a killed request
never takes a bank, that no bank of the job completes a good load during
the abort, that only a bank shown to an engine before the abort starts
there afterwards, and that each abort gets exactly one acknowledge.

Decoder engine
--------------

An engine reads one circulant column from its APP memory per cycle, rotates
it into the row order of the current layer and feeds it through 512
check-node lanes, while the results of the previous layer are written back.
The APP memory stores each column in the rotation of the last layer that
wrote it, and a 72-entry rotation table (9 bits per entry at Z = 512) holds
that rotation. The read rotates by the edge shift minus the stored rotation,
modulo Z.

Pipeline
^^^^^^^^

Cycles are counted from the phase-1 read of an edge (cycle 0) and from the
Q FIFO read of the same edge in phase 2 (cycle u). Every engine memory sits
behind a SECDED wrapper, so read data comes two cycles after the read (one
cycle in the RAM, one in the check-and-correct register) and a write lands in
the RAM one cycle after it is issued (the encode register).

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - cycle
     - work
   * - -1
     - issue: scoreboard and Q FIFO credit checked, scoreboard bit set,
       rotation amount computed, read request registered in every lane group
   * - 0
     - APP read from the lane groups' request registers
   * - 1
     - APP word in the RAM and the SECDED check, rotation amount registered,
       and for the first edge of a layer the start of the next layer's
       staging reads
   * - 2
     - corrected APP word and its double-bit flag, shifter stage A (upper
       amount bits), edge sign read (from the second iteration on)
   * - 3
     - shifter stage B (lower amount bits), and for the first edge of a layer
       (from the second iteration on) the staged old rows moved into the
       lanes' old-row register
   * - 4
     - Q = sat(P - R_old, 63), hard decision of P kept, edge sign and its
       flag arrive
   * - 5
     - Q and the old hard decision written to the Q FIFO, edge sign of Q
       written, min finder and row parity updated
   * - 6
     - last edge of the layer: row normalized and closed into one of two row
       buffers, chosen by the layer's parity
   * - 7
     - last edge: row parity result of the layer to the control
   * - u
     - Q FIFO entry taken (u is at least 7 cycles after the layer's last
       read), and the read request registered once per lane group
   * - u + 1
     - Q FIFO read, every lane group from its own RAM
   * - u + 2
     - Q word in the SECDED check
   * - u + 3
     - corrected Q word and its flag, P = sat(Q + R_new, 63)
   * - u + 4
     - APP write issued
   * - u + 5
     - APP write lands in the RAM, rotation table entry set to the edge
       shift, scoreboard bit cleared, sign-change flag, and for the last edge
       of an iteration the stop decision

The first write of a layer therefore lands 12 cycles after its last read and
13 cycles after its issue, which is the D that the scoreboard sees (the D of
the stall table on the Code design page), and a column at position p of
a layer of L edges is written L + 11 cycles after it was read, 57 or 58
cycles. The scoreboard bit is cleared in the cycle the write lands rather
than when it is issued, because a read in the cycle after the write would
otherwise get the old word from the RAM.

The APP and Q FIFO read requests are registered inside each cl_ldpc_lanes
instance, and the Q FIFO is one RAM per lane group (9 macros each at
Z = 512). The read enable and address of a macro therefore come from a
register of its own lane group rather than from the stream control, whose
registers set the enables of all 64 macros in the synthesis run given under
Budgets. The copies must sit inside the lane groups because Yosys merges
identical flip-flops of one module, so copies kept in cl_ldpc_ctrl became one
flip-flop and a buffer tree.

Compressed rows
^^^^^^^^^^^^^^^

The compressed row of one check row is 19 bits (min1, min2, index and sign
product), so the rows of a layer are 19 x Z bits. The row memory stores them
as bit planes: word 19k + b holds bit b of the rows of layer k, with lane r in
bit r. That is a 1R1W array of 114 words of Z bits, and every group of 64
lanes sits on the same 64 bits of each word, so the plane multiplexers stay
inside the lane groups.

Both directions move one plane per cycle while the layers run.

* Reads. At cycle 1 of the first edge of layer k the control starts reading
  the 19 planes of layer k+1 into a staging register in the lanes (from the
  last layer of the first iteration on). The last plane lands 21 cycles
  later, and layer k+1 issues its first edge at least 46 cycles after layer
  k, so the staging is complete in time even without stalls. At cycle 3 of
  that first edge the staging register moves into the old-row register that
  phase 1 uses for the whole layer.
* Writes. When a row closes (cycle 6 of the last edge), its row buffer goes
  out a plane per cycle. Each plane is selected and registered in the lanes
  and written two cycles after the control issues it, and lands one cycle
  later, 22 cycles in all, which ends before the next row closes 46 or more
  cycles later.

A layer's rows are read again only one iteration after they were written, so
a read never meets a write of the same layer. Assertions check that the
staging is complete at the first edge, that a store ends before the next
close and that reads and writes never touch the same layer at once. A new
decode clears both streams.

Layer overlap and hazards
^^^^^^^^^^^^^^^^^^^^^^^^^

Phase 1 issues one edge per cycle in edge-table order and never waits once
the read is made. Phase 2 of a layer is one stream of the layer's edges out
of the Q FIFO, and it starts at the first cycle in which all of these hold:

* the layer's row is closed;
* the stream of the previous layer has ended, so two streams never overlap;
* for layer 0 of every iteration after the first, the previous iteration's
  stop decision is known and says to go on.

Two row buffers let layer k+1 close its row while layer k still streams. The
Q FIFO holds 64 entries, and phase 1 stops issuing when 64 are outstanding.
That bound also keeps phase 1 from closing a row buffer that a stream still
reads, which an assertion checks.

A 72-bit scoreboard marks the columns read by phase 1 and not yet written
back, and phase 1 stalls on a marked column. Each stall cycle is counted in
``STALL_CYCLES``. With the column order of the code, in which the columns a
layer shares with the next layer come first and those it shares with the
previous layer come last, the schedule has no hazard stalls up to D = 22.
We ran the cycle model of the Code design page again for this edge order and
got the same bound, so at D = 13 there are none, as the measured stall count
confirms.

Early termination
^^^^^^^^^^^^^^^^^

Phase 1 checks the row parities of the hard decisions it reads, and phase 2
compares the sign of every P it writes with the old hard decision carried in
the Q FIFO. Because the next iteration's reads run ahead, the parity result
is kept per iteration (by the parity of the iteration count). The decision
is taken when the last APP write of an iteration lands: the decode
stops if every row passed and no sign changed, or if the iteration count has
reached the limit. The limit is sampled when the engine takes the bank.

The first phase-2 stream of the next iteration waits for that decision, so a
stopped decode leaves exactly the state that passed. Reads of the next
iteration may already have run, but they only write the Q FIFO, the edge
signs and the compressed rows, which the first iteration of the next decode
does not read. The wait costs 5 cycles per iteration. Because the streams run
back to back, the delay carries through the iteration and the Q FIFO holds
back phase 1 for those cycles (they are not hazard stalls).

Initialization and output pass
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

An engine holds two codewords: one being initialized or decoded and one in
its output pass. When a decode ends, its codeword moves to the output pass
and the engine takes the next loaded bank. The output pass reads the APP
memory and the LLR bank column by column, undoes the rotation with the same
shifter and queues one beat of 512 decoded bits and 512 channel hard
decisions per column in a 4-beat queue with credits, so back-pressure from
cl_post never loses a beat. Ahead of the output pass a check sweep reads all
72 APP columns and LLR columns once, 75 cycles with the read latency, and
only looks at the double-bit flags, because once the first beat has left
the head can no longer report an error (see Memory errors in the engine,
under SECDED). The next codeword's initialization reads its own bank and
writes APP column c in rotation 0, clearing the rotation entry, only after
the output pass has read column c. The two share the engine's LLR
read port and take turns, and the decode starts in the cycle after the last
initialization write. Neither overlaps the iterations of a decode, because
both use the APP ports.

Abort
^^^^^

An engine takes an abort for one job generation on a request and
acknowledge pair. The request (``cl_ldpc_abort_t``) is held until the
one-cycle acknowledge (``cl_ldpc_abort_ack_t``), which says whether a
codeword was stopped and, if it was, which of the engine's banks it held.
What happens depends on where the codeword is.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - codeword
     - engine
     - acknowledge
   * - being decoded
     - no further edge is issued and no further Q FIFO entry is read, the
       pipelines drain and the decode slot is freed
     - stopped, at most 12 cycles after the request
   * - being initialized, or decoded and waiting for the output slot
     - the decode slot is freed at once and initialization writes in flight
       are dropped
     - stopped, 2 cycles after the request
   * - in its output pass
     - nothing, the pass runs to its end and cl_post discards the data
     - not stopped
   * - not in the engine
     - nothing
     - not stopped

A stopped codeword sends no output beat and no ``decode_done_o`` pulse, and
its bank goes back to cl_dmem, which hands it to the dispatcher in the next
cycle without a release from cl_post. Nothing of it survives into the next
decode. The next start clears the scoreboard, the Q FIFO pointers and
credits, the row streams and the stop flags, and the next initialization
rewrites every APP column and clears its rotation entry. APP writes still in
the pipeline when the abort is taken land before that initialization begins.

The request and acknowledge travel with the engine memory ports between
cl_dmem and cl_ldpc (``abort_req`` in ``cl_emem_rsp_t``, ``abort_ack`` in
``cl_emem_req_t``). cl_dmem owns the banks and will also withdraw decodes
that are still queued or loading, so that is where the scheduler's abort is
to arrive. Until cl_sched sends one, cl_dmem ties the request off. The
``abort`` run of ``make tb-engine`` drives the request directly.

Differences from the plan
^^^^^^^^^^^^^^^^^^^^^^^^^

* An iteration takes 282 cycles in steady state instead of the planned 277
  plus one bubble. The stop decision is known 5 cycles after the last Q
  FIFO read of an iteration, and we wait for it rather than undo writes,
  because that is what keeps a stopped decode exact. The stream bubble
  after the 47-edge layer only delays writes.
* The pipeline depth D is 12 cycles with the SECDED stages and the
  registered Q FIFO read, against the 22 that the column order allows. The
  Q FIFO of 64 entries is popped 7 cycles after a layer's last read, well
  before its writes, so it holds at most 53 entries.
* The output pass, the check sweep and initialization add about 280 cycles
  per codeword with the pipeline fill, instead of the planned 100, because
  they alternate on one LLR read port and the decode cannot start before
  the last APP column is written. The throughput target is still met (see
  Budgets).
* An abort stops a decode at once rather than at the next layer boundary,
  because the pipelines drain in a few cycles and nothing of the stopped
  decode is kept.

XOR rebuild engine
------------------

cl_xor rebuilds a codeword from the other members of its stripe. It has two
accumulators, so two jobs can be in their XOR step at once, and each one
goes through the same sequence. START takes a free accumulator for the job
and reads its stripe list, and we return one MEMBER event per record.
cl_sched senses and decodes each member, and cl_post streams every member
with a zero syndrome into the accumulator, one column per beat. REBUILD
then sends the accumulator, XORed with the constant codeword K when the
number of members is even, back through cl_post as a decode result of its
own. The accumulator is free again once the last rebuilt column has been
taken.

.. list-table::
   :header-rows: 1

   * - command
     - accepted
     - effect
   * - START
     - when an accumulator is free and drained, otherwise it waits in the
       holding register with ready low
     - takes the accumulator, marks every column empty, starts the list read
   * - REBUILD
     - always
     - check pass, then the stream to cl_post, then the accumulator is free
   * - RELEASE
     - always
     - frees the accumulator (a stream already started is finished)

Commands enter a one-entry holding register and act one cycle after the
handshake, so ``xor_cmd_ready_o`` depends on registers only. The register
is ready while it is empty or while its command leaves, which keeps one
command per cycle. REBUILD and RELEASE of a job that holds no accumulator
are ignored. A START that waits also holds back any command behind it.
cl_sched therefore keeps one lane per accumulator and presents START only
from a free lane. A lane is freed when it sends its REBUILD or RELEASE,
which reaches cl_xor ahead of the next START, or when its aborted job has
ended, after the abort has freed the accumulator. A START can therefore
wait only for an accumulator that is draining, which needs no further
command. A command of an aborted job that waits in the holding register or
on the channel at the abort, or that arrives right after it, is dropped.

Stripe list
^^^^^^^^^^^

Record m is the 32-byte word at the list address plus 32 m. Only its first
two 32-bit words are used, in the layout of descriptor words 1 and 2.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [5:0], [7:6], [9:8]
     - die, page type, codeword in the page
   * - 1
     - [15:0], [27:16]
     - block, page

The reader splits a list into requests of at most 16 records that never
cross a 4 KB boundary, so every request is exactly one AXI burst on read
client 1. A list of 31 records starting five records below a 4 KB boundary
takes three bursts (5, 16 and 10 records). Both accumulators can have a list
in flight, and a small queue records which accumulator each burst belongs
to. The first error beat gives one LIST_ERROR and ends the list.

Each accumulator has its own queue of 16 records. A burst is requested only
when the queue has room for its beats and for those of every burst still on
its way, so ``rd_data_ready_o`` is tied high and list data never waits.
The two queues take turns at the event output register. An event whose
accumulator was aborted or failed while it waited in a queue is dropped,
and an accumulator counts as drained only once no beat of it is on its way
and its queue is empty, so a queued event never reaches the next job.

The events of both jobs still share the path into cl_sched, and cl_sched's
XOR lane holds seven members of a job at a time (a member leaves the lane
when it has been streamed into the accumulator). A member record that
cl_sched cannot place yet waits at the head of that path, and with the
sense port stalled it can wait for good. We therefore count, for each
accumulator, the member records sent to cl_sched whose members have not yet
been streamed in. While one job has more than seven, its records still go
out, but every event of the other job (member records, LIST_ERROR and
MEMORY) waits in its own queue. An abort of that other job then drops its
queued events and is acknowledged without waiting for the port. The count
is cleared only when the accumulator is freed, because a failed member never
reaches the accumulator and cl_sched learns of the failure only through
events that may sit behind the waiting record. Only one job can be over the
count at a time, so the two never wait for each other. The cost is that the
second job can be held up by the first one's sensing while the first has
more than seven members in flight.

Accumulator storage
^^^^^^^^^^^^^^^^^^^

Both accumulators live in four ``cl_ram_ecc_1p`` banks, one per column
mod 4, each 36 words of Z bits (rows 0 to 17 for accumulator 0 and 18 to 35
for accumulator 1). A member column is read in the cycle its beat is taken,
XORed with the beat two cycles later when the checked word comes out of the
wrapper, and written back in that cycle. The wrapper writes the RAM one
cycle after the request, so a bank takes no read in the cycle of a write or
the cycle after it. Consecutive columns go to different banks, so member
columns are taken at one per cycle without a stall, and each bank still has
one free cycle in four for the rebuild reads.

Instead of clearing 72 words at START we keep a valid bit per column and
accumulator. A column whose bit is clear reads as zero, and its RAM data and
SECDED flags are ignored.

Member beats enter through a two-entry queue, so ``xor_beat_ready_o`` is a
register and cl_post's beat never reaches the bank arbitration in the same
cycle. The queue fills only in the rare cycle where a beat's bank is still
busy, for example when a member ended early with an error beat and the next
member starts at once. Each queued beat remembers the accumulator its job
held when it arrived. The last column of a member can still be queued when
REBUILD is taken, so the accumulator keeps taking columns after REBUILD, and
the check pass starts only once the queue holds none of them. An error beat
ends the member without being accumulated, and beats of a job that holds no
live accumulator are taken and dropped.

Rebuild
^^^^^^^

A rebuild makes two passes over the accumulator, each reading one column
per cycle when its bank is free. The check pass only looks for double-bit
errors, so that a bad accumulator fails the step with a MEMORY event before
anything reaches cl_post, which takes a codeword whole from its first beat.
When the check pass is clean, the stream pass reads the columns
again, adds K, and pushes them into a four-entry output queue. A read is
issued only when the queue has room for every read in flight, so the stream
runs at one column per cycle while cl_post is ready. The head carries the
job, step XOR, the output address and ``deliver`` = 1, with
``converged`` = 1, every count zero and ``mem`` = ``CL_MEM_XOR``, and
``channel`` equals ``hard``. Beside each beat, ``rebuild_error_o`` marks a
column that the stream pass read with a double-bit error.
K is the generated constant ``CL_XOR_K`` of ``cl_code_pkg``, one Z-bit
column per entry.

Memory errors and abort
^^^^^^^^^^^^^^^^^^^^^^^

Single-bit errors are corrected and counted on ``mem_corrected_o``, and
double-bit errors on ``mem_uncorrected_o``. The check pass and the stream
pass read the same words, so each bank keeps a seen bit per word
(cl_ecc_seen, as in cl_dmem) and a faulty word is counted at the first read
that finds it and not again until it is written. Two reads can report in
one cycle, and the events then leave one per cycle. A double-bit error in a
member read or in the check pass sends one MEMORY event for the job and
stops its list read, whether or not it was counted before.
After that the job gets no further event and no rebuild, its member beats
are dropped, and the accumulator stays held until RELEASE, REBUILD or
abort. A REBUILD of such an accumulator frees it without a stream. Error
injection (``CL_MEM_XOR``) flips the next accumulator write, which is
always a member write, so the check pass finds it. ``inject_done_o`` comes
from a register in the cycle after that write. An accumulator write in that
cycle cannot take the same request, because cl_regs disarms only at the end
of it.

A word can still go bad in the array after the check pass has read it. The
stream pass counts it and, since the stream can no longer be stopped, sends
the column as it was read with ``rebuild_error_o`` set. cl_post answers such
a rebuild with MEMORY instead of a check result, so the step fails with
reason MEMORY as for any other accumulator error, and the codeword never
leaves the block. The good path pays nothing for this, because the mark
travels with its column and cl_post decides only after the last beat.

An abort frees the job's accumulator, stops its list read and drops the
data of the bursts still outstanding. A rebuild stream already started is
finished, because cl_post drops a codeword of an aborted job only at its
end. We acknowledge once the accumulator is drained (no list burst, queued
list event, queued member column, member write or pass read of it left) and
no event of the job waits in the output register. An abort of a job that holds no accumulator is acknowledged in
the next cycle.

``make tb-xor`` (unit testbench, Z = 256 and 512) measures zero stalls for
four members sent at one column per cycle, a 72-cycle rebuild stream, and
zero stalls for a 16-record list burst while events are taken every cycle.
At Z = 512 each bank is 36 x 576 bits with its check bits, which the
wrapper puts on 21 fakeram7_64x28 macros, 84 for the four banks (at
Z = 256, 36 x 288 bits on 14 fakeram7_64x21 macros per bank).

Memories
--------

In the synthesis build (``CL_ASAP7_MACROS``) every array behind
``cl_ram_1p`` or ``cl_ram_1r1w`` is built from ASAP7 macros wherever they
take less area than flops: one-port arrays on fakeram7 macros and 1R1W
arrays on fakeregfile macros. The wrapper chooses the macro at elaboration
by tiling the array in depth and width and costing each tiling as the macro
count times the macro's footprint with a 2 µm keep-out ring. The keep-out
term keeps a few large macros ahead of many small ones. The cheapest tiling
is then compared with the array in flops at 0.74 µm² per bit, which is what
``make synth`` gives for the flop arrays of 1,984 to 3,904 bits in cl_regs
and cl_sense. For example, one 64 x 32 ring array took 1,535 µm² in flops,
and as a fakeregfile_64x64 it takes 234 µm², or 396 µm² with its ring. The
smallest macro with its ring (fakeregfile_32x46, 210 µm²) pays off above
about 280 bits, so only the two-entry soft decode queue (2 x 127) stays in
flops.

With macros, read data is defined only in the cycle after a read, so a user
that needs the word later registers it in that cycle. The top-level tests
check this with every wrapper on the macro models, whose read data is random
outside that cycle (``make tb-top TB_TOP_MACROS=1``). Our
simulation models in ``syn/models`` return old data on a 1R1W read of the
address being written, which the fakeregfile liberty views do not state,
so that behaviour has to be confirmed for a real register file.

.. list-table::
   :header-rows: 1
   :widths: 16 10 15 7 32 20

   * - memory
     - unit
     - words x bits (Z = 512)
     - ports
     - macro, tiles (rows x columns) per instance, instances, macros
     - SECDED
   * - LLR bank
     - cl_dmem
     - 72 x 2,304 (2,048 data)
     - 1P
     - fakeram7_128x64, 1 x 9, 16, 144
     - 32 code words
   * - APP
     - cl_dmem
     - 72 x 4,032 (3,584 data)
     - 1R1W
     - fakeregfile_128x64, 1 x 9, 14, 126
     - 56 code words
   * - Q FIFO
     - cl_dmem
     - 64 x 4,608 (4,096 data)
     - 1R1W
     - fakeregfile_64x64, 1 x 9, 16, 144
     - 64 code words
   * - edge signs
     - cl_dmem
     - 277 x 576 (512 data)
     - 1R1W
     - fakeregfile_128x64, 3 x 9, 2, 54
     - 8 code words
   * - compressed rows (min1, min2, index, sign product, one bit plane of a
       layer per word)
     - cl_dmem
     - 114 x 576 (512 data)
     - 1R1W
     - fakeregfile_128x64, 1 x 9, 2, 18
     - 8 code words
   * - hard decode queue
     - cl_dmem
     - 64 x 126
     - 1R1W
     - fakeregfile_64x64, 1 x 2, 1, 2
     - not required
   * - output buffers (payload columns)
     - cl_post
     - 65 x 512
     - 1P
     - by the same rule, mapping not reported yet, 2 instances
     - not built yet
   * - soft slots
     - cl_soft
     - 144 x 256 per plane, 3 planes per slot
     - 1P
     - fakeram7_256x256, 1 x 1, 12, 12
     - not built yet
   * - sweep counts
     - cl_vref
     - 1,344 x 20
     - 1P
     - fakeram7_64x21, 21 x 1, 1, 21
     - not required
   * - XOR accumulators
     - cl_xor
     - 36,864 bits each
     - 1P
     - not built, 2 accumulators
     - not built yet
   * - job contexts
     - cl_sched
     - 64 x 264
     - 1R1W
     - by the same rule, mapping not reported yet
     - not required
   * - rings, tables, error log, history, sense command record, AXI buffers
     - cl_regs, cl_sense, cl_axi
     - each ring 8 arrays of 64 x 32, LLR table 576 x 32, retry table
       96 x 32 and 96 x 24, error log 64 x 31, history 768 x 5, retry entry
       and center of the last sense command of each job 64 x 61, read buffers
       64 x 256 per read client, write buffers 32 x 256 per write client
     - 1R1W
     - fakeregfile_64x64 for each ring array, the error log and the command
       record, fakeregfile_128x64 for each retry array (1 x 1), the LLR
       table (5 x 1) and the history (6 x 1), by the same rule for the AXI
       buffers
     - not required

At Z = 256 the same rule gives 18 macros per LLR bank, 32 for the APP, 36 for
the Q FIFO, 15 for the edge signs and 5 for the compressed rows. The check
bits cost 54 macros at Z = 512 (486 in all for the decoder memories instead
of 432).

The compressed rows used to be one word of 9,728 bits per layer, read whole
at the first edge. No macro has that shape, and the rule tiled it onto 348
fakeram7_64x28 macros per engine, of which only 6 of every 64 words were
used. As bit planes streamed ahead of the layer they take 8
fakeregfile_128x64 macros per engine (2,247 µm² by the LEF sizes), plus a
staging register of 9,728 flops in the lanes (about 2,840 µm² at 0.29 µm² per
DFFHQNx1 flop). Keeping all six layers in flops instead would take 58,368
flops, about 17,000 µm² before the write enables and the read multiplexer.

The other engine memories fit their macros well, so they keep their shape.
The APP memory and the LLR banks must deliver a whole column per cycle and
use 72 of the 128 words of their macros. The Q FIFO fills its 64-word macros
and the edge signs use 277 of 384 words.

Every array between a decode's source and data out is to carry SECDED,
with the error handling that the Recovery ladder page gives under Memory
errors. The decoder memories do, as the table shows, and the next section
describes them.

SECDED
------

A protected memory stores each 64-bit slice of its data word as a 72-bit
code word of an extended Hamming code (64 data bits, 7 Hamming check bits and
an overall parity bit), so it corrects one flipped bit per slice and detects
two. The data bits sit in the low 64 bits of the code word, the check bits
above them. A word whose width is not a multiple of 64 gets a shorter last
slice with as many check bits as its length needs. The RAM wrappers
``cl_ram_ecc_1r1w`` and ``cl_ram_ecc_1p`` take the ports of ``cl_ram_1r1w``
and ``cl_ram_1p`` and add these. The one-port wrapper is the 1R1W wrapper
built on one-port macros, with each request split into a read and a write of
one address. Inside, every group of eight slices (576
bits, nine 64-bit macro columns) is a RAM of its own with its own copy of
the registered write enable and address, so an instance in the memory table
below is one such group.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - port
     - meaning
   * - ``rst_ni``
     - reset of the wrapper's valid flags
   * - ``inject_i`` (2 bits)
     - with a write: bit 0 flips data bit 0 of slice 0 after encoding, bit 1
       flips data bit 1
   * - ``corrected_o``
     - with the read data: a slice had one flipped bit, and it was corrected
   * - ``uncorrected_o``
     - with the read data: a slice had two or more flipped bits

The write data is encoded into a register and reaches the RAM one cycle after
the write, and the read data is checked and corrected into a register in the
cycle after the RAM read. Reads therefore take two cycles, and a 1R1W read in
the cycle after a write of the same address still returns the old word. A
one-port wrapper writes into the cycle after the request, so its user must
not ask for a read in that cycle (an assertion checks it).

cl_dmem puts the LLR banks and the four engine memories behind the wrappers.
The LLR bank's former read register became the check register, so its read
latency stays at 2. The engine memories gain one cycle of read latency and
one of write latency, which the Pipeline section above accounts for. Edge
signs are no longer read in the first iteration of a decode, whose old
messages are zero, so words that the decode has not written (after power-up,
for instance) never reach the check.

Error injection
^^^^^^^^^^^^^^^

An armed ``cl_inject_t`` from cl_regs names the memory and the engine.
For an LLR bank, cl_dmem raises ``inject_done_o`` in the cycle of the write
that takes the flip, and cl_regs disarms in that edge, so exactly one write
is hit. For the APP, Q FIFO, edge sign and compressed row memories the report
(``inject_done_o`` or ``inject_missed_o``) comes from a register one cycle
later, because the engine's write enables and iterations arrive late in the
cycle. These memories take no second write while their report is on its way.
A report in the cycle after an ``ERR_INJECT`` write belongs to the request
that the write replaced, so cl_regs leaves the new request armed.

* LLR bank: the next load write into either bank of that engine.
* APP, Q FIFO, edge signs, compressed rows: the next write, or with
  ``at_iter`` the first write of iteration ``iter`` (counted from 0) of a
  decode on that engine. The engine sends the iteration with each write
  (``iter`` in the request structs of ``cl_emem_req_t``): phase 2's for the
  APP, phase 1's for the Q FIFO and edge signs, and that of the closed row
  for the compressed rows. APP writes of the initialization (``init`` set)
  belong to no iteration.

Because phase 1 runs ahead of the stop decision, a Q FIFO, edge sign or
compressed row write of an iteration that the decode never runs can take an
``at_iter`` injection. Its flip then lands in a word that is never used.

Error events
^^^^^^^^^^^^

``mem_corrected_o`` and ``mem_uncorrected_o`` of cl_dmem carry one bit per
memory and engine for every counted read with a corrected or an
uncorrectable slice. An LLR word is read three times in a decode
(initialization, check sweep and output pass), and an APP word of the last
iteration twice (check sweep and output pass). The LLR banks and the APP
memory therefore count through cl_ecc_seen, which keeps a seen bit per word.
The first read that finds an error sets the bit and is counted, and later
reads of the word are not. The bit is cleared three cycles after the next
write of the word, when the last read of the old word has reported and
before the first read of the new one does. The LLR filter covers both banks
of an engine, addressed by {column, bank}. The Q FIFO, edge sign and
compressed row words are read once between writes and count every flagged
read.

Memory errors in the engine
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The double-bit flags reach the engine with the read data, in
``cl_emem_rsp_t.uncorrected`` for the engine memories and beside
``eng_llr_rd_data`` for the LLR bank. What the engine does with a flag
depends on the read.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - read
     - reaction
   * - LLR bank, initialization
     - the initialization ends, no decode starts, iterations 0
   * - APP, Q FIFO, edge signs or compressed rows, during the decode
     - the decode stops as for an abort, iterations as below
   * - APP and LLR bank, check sweep
     - the output pass is not run, iterations of the finished decode
   * - APP and LLR bank, output pass
     - none, the sweep has read the same words just before

In each case the engine then sends the codeword's head with ``mem_error`` set,
``mem`` naming the memory and ``converged`` clear, followed by a single beat
with ``last`` set (column 71, no data), and pulses ``decode_done_o``. cl_post
releases the bank as for any output. The engine takes its next codeword
without a reset, because the next start clears the control state and the
next initialization rewrites the APP memory.

The iteration count of a stopped decode is the iteration that the failing
read belongs to, plus one. Phase 1 reads of an iteration that is not yet
known to run (it reads ahead of the previous iteration's stop decision) are
speculative. An error in one is held until that decision: it stops the decode
when the decode goes on, and it is dropped when the decode stops, because the
data would never have been used. A staging read of compressed rows belongs to
the iteration of the layer that it is staged for. This keeps the outcome a
function of the C model's decode: for an error in a word written in
iteration i, the decode stops in the first iteration that reads the word,
and if the decode ends before that, the result is the clean one (APP words
are then still found by the check sweep). The ``ecc`` run of
``make tb-engine`` checks these rules for every memory.

Build options
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - option
     - effect
   * - ``CL_NO_XOR``
     - cl_xor is left out (``CL_XOR_EN`` = 0 in ``cl_pkg``). The ladder ends
       after SOFT3 and the descriptor checks ignore the XOR bit.
   * - ``CL_NO_HISTORY``
     - the history table is left out (``CL_HISTORY_EN`` = 0). The walk starts
       at entry 0 and the ``HISTORY`` window reads zero.
   * - ``CL_Z``
     - circulant size, set by the code package in the file list:
       ``rtl/cl_top.f`` for Z = 512, ``rtl/cl_top_z256.f`` for Z = 256.

Only the default build at Z = 512 is shipped and signed off. Z = 256 comes
from the same generator and serves fast tests (``TB_TOP_Z=256`` and
``TB_ENGINE_Z=256``). ``make lint`` covers all three builds at Z = 512, but
``make test`` runs only the default build so far, and the reduced builds are
not tested yet.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - target
     - how the design meets it
     - measured
   * - an iteration in at most 350 cycles
     - 277 circulants per iteration at one per cycle, layers overlapped, no
       hazard stalls with the column order, 5 cycles of decision wait
     - 296.5 at 20 iterations and 317.7 at 10, from bank start to output
       start, so with initialization, pipeline fill and the check sweep
       included, and no hazard stall (``perf`` run of ``make tb-engine``,
       Z = 512)
   * - one codeword per 3,700 cycles per engine at 10 iterations, loading
       overlapped
     - ten iterations of 282 cycles, and about 280 cycles of pipeline fill,
       check sweep, output pass and initialization, with the next codeword
       loading into the other bank
     - 3,101 cycles at Z = 512 (same run). The engine works one column per
       cycle at either circulant size, and the longer load at Z = 512 is
       hidden behind the other bank's decode
   * - at most 700 cycles from the last sense beat of a SOFT3 read to decoder
       start, at full AXI bandwidth
     - in-stream slot update, one event through cl_sched, the 144-cycle slot
       readout and the 72-column APP initialization, with soft decodes at the
       head of the queue. Measured with an engine free, and reported
       separately with both engines busy
     - 190 cycles with an engine free and 4,542 with both engines in
       20-iteration decodes (``latency`` run of ``make tb-top-ci``, Z = 512)
   * - 3-bit soft decoding corrects at least 99% of 10,000 codewords at a raw
       BER of 0.8% (C model)
     - the code and the 3-bit LLR table
     - 10,000 of 10,000 corrected at a measured raw BER of 0.80%, 4.9
       iterations on average and 9 at most (``make perf-soft``)
   * - hard decoding corrects at least 99% of 10,000 codewords at a raw BER
       of 0.35% (C model)
     - the code and the hard LLR table
     - 9,996 of 10,000 corrected (99.96%) at a measured raw BER of 0.35%,
       7.9 iterations on average (``make perf-hard``)
   * - RTL bit-exact with the C model on 300 of those codewords
     - the engine testbench compares every decode with the C model
     - 300 completions equal to the model in every field in the top-level
       ``random`` run at Z = 512, and 320 random engine decodes bit for bit
       (``make tb-top-ci``, ``make tb-engine``), on codewords the testbenches
       draw themselves rather than the 10,000 of the C model runs
   * - no undetected miscorrection delivered in any test
     - delivery only with a zero syndrome, a matching CRC and zero shortened
       bits, checked in cl_post independently of the engine
     - none in the two runs above, in which no decode converged to a wrong
       codeword at all. The top-level testbench fails any data-out write for
       a job that the model does not deliver
   * - AXI bandwidth
     - a retry read moves 144 beats of staging writes, 144 of load reads and
       130 of data out, and a SOFT3 step 5 x 144 beats of staging writes, well
       under half of one channel for both engines
     - not measured yet
   * - 384 MHz on ASAP7
     - the shifter in two stages after the SRAM read, Q, min finder and
       APP update each in their own stage, CRC and syndrome pipelined
     - met before placement with 141.5 ps to spare at the slow corner on the
       whole design, no failing endpoint (``make synth``). The layout of
       single units is in the implementation document
