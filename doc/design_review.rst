Design review
=============

Before design work started, the architecture was given with the requirements
to reviewers who had no part in it, and they worked concrete cases through it
(operations meeting on the same state, full queues, errors and resets in
mid-operation, the budgets) and reported only faults they could show with a
failing case. Rows R1 to R12 come from that review, rows S1 to S4 from a
second review of the same kind, and rows S5 and S6 from a review of the change
that holds a context while its job has a place in the soft slot or XOR start
queue.

Tests are named as they are selected with ``+test=NAME`` in the engine
testbench (``dv/tb/engine``, run by ``make tb-engine``) and the top-level
testbench (``dv/tb/top``, run by ``make tb-top``). Model tests run under
``make model-test``.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - id
     - failing case
     - severity
     - fix, or reason for none
     - test or run that covers it
   * - R1
     - A job times out while its decode result waits in cl_sched's event
       queue, or while its bank is queued behind another decode. A new job
       takes the freed context, and the old result moves the new job on or
       delivers the old data under its name.
     - high
     - Every command, result and event carries the job and its generation,
       and cl_sched drops any that does not match the context. An abort
       completes only after cl_sense, cl_dmem with the engines, cl_post and
       cl_xor have acknowledged it.
     - ``stale_generation`` (top) sends, while six RETRY jobs wait for a
       withheld read, copies of each job's tag with the previous, the next
       and a far generation and one with a role the job does not await, and
       checks that every copy is counted and logged, that no job moves, and
       that each job completes as the model says once its read comes.
       ``errors`` and ``random`` (top) send such copies only by chance (half
       of their unknown tags take the tag of a pending request, when there
       is one, with its generation changed) and check that every unknown
       tag is drained, logged and ignored. ``abort`` (top) aborts a job queued, with
       a sense outstanding, while staging, loading, with its bank queued,
       inside an engine, near the end of a decode and in data out, and
       checks a new job started at once against the model. In its sweep
       across data out the other 63 contexts are quarantined, so the new
       job takes the aborted job's context. ``abort_reuse`` (top, ``make
       tb-top-extra``) aborts a job while it loads, with its bank queued
       behind two 20-iteration decodes and inside an engine, twice each,
       with the other 61 contexts quarantined, so the job posted at once
       must take the aborted context while the old decode may still be on
       its way out, and checks that job against the model. ``watchdog``
       (top) expires jobs queued and in an engine and sweeps the expiry
       across decode results, sense results and ``ABORT`` writes.
       ``random_stops`` (top) aborts one job in ten and runs a short
       watchdog over a third of a 200-job mix.
   * - R2
     - A delivered job waits for room in a full completion ring, its watchdog
       expires, and it completes TIMEOUT, or completes twice.
     - high
     - Once the outcome is decided it is latched, the watchdog stops and an
       abort is ignored.
     - ``ring_full`` (top) keeps 64 completions in the ring while more jobs
       finish and checks that each job completes once with the model's
       outcome. ``abort`` (top) aborts a delivered job that waits for room
       in a full ring, once its decode is counted and its whole payload is
       written and answered, lets its watchdog expire, and checks that it
       completes DELIVERED, once. ``abort`` (top) also sweeps an abort
       across a HARD job's data out, up to past its last write response,
       and accepts only DELIVERED with the model's fields or ABORTED with
       whole bursts of the correct payload.
   * - R3
     - A SOFT2 sense fails after 150 beats have been XORed into the w1 plane,
       the slot is released, and SOFT3 adds its two senses to a slot that
       another job now owns.
     - high
     - A slot records its owner and a valid bit per sense. SOFT3 reuses the
       slot only with valid h and w1 planes and otherwise senses all five
       into a fresh slot.
     - Model test ``ladder`` checks that SOFT3 senses all five after a SOFT2
       sense failure. ``soft_errors`` (top) fails each SOFT2 sense in
       mid-stream with SOFT3 after it and checks the five fresh senses, and
       fails each SOFT3 sense in a fresh slot and in the reused one, and a
       SOFT3 sense in both kinds of slot with XOR after it.
       ``soft`` (top) runs SOFT3 with SOFT2 disabled. ``soft_slots`` (top)
       keeps more soft jobs than slots, checks that no more than four hold
       soft senses at once, and sends a stale copy of a finished job's soft
       response while its slot belongs to another job. ``memory`` (top)
       plants a double-bit error in a soft slot and checks that the step's
       senses are repeated into a fresh slot.
   * - R4
     - The 4-bit generation wraps after 16 allocations of a context (about
       50 µs of short jobs) while a slow sense is still out, so its late
       response matches a new job's tag and is staged as that job's read.
       A reset restarts the generations in the same way.
     - high
     - A step ends only when every sense of it has responded, and a context
       with senses outstanding is quarantined instead of freed. The channel
       sequencers are reset with the block, which the Interface page states.
     - ``reset_mid`` (top) resets the block in mid-traffic with two senses
       withheld and an ``ABORT`` outstanding, and checks that those jobs
       never complete, that a response waiting at the release is drained
       and that new jobs run. ``watchdog`` (top) withholds a sense past the
       watchdog while three rounds of 64 jobs reallocate the other contexts
       and checks that ``STATUS`` shows one quarantined context until the
       sense returns. ``abort`` (top) aborts a job with a sense outstanding
       and checks that the context stays quarantined until the withheld
       response is released.
   * - R5
     - Erased detection ran only on the HARD input, and its result came after
       the bank was queued. With HARD disabled, or its input read failing, an
       erased page was decoded for 20 iterations.
     - medium
     - The zero count is taken on the job's first hard read that loads,
       whichever step supplies it, and the bank is queued only after the
       count is known.
     - ``erased`` (top) with HARD enabled, with HARD disabled and with an AXI
       error on the HARD input. ``erased`` (engine) around the threshold,
       with and without the check, and no decode of an erased bank.
   * - R6
     - The stop decision came after the next iteration had started writing
       the APP memory, so a stopped decode could differ from the state that
       passed and have a non-zero syndrome.
     - medium
     - The first APP write of an iteration waits for the decision of the
       previous one.
     - ``early_stop`` (engine) compares early stops bit for bit with the C
       model, including an iteration in which every row passed but an APP
       sign flipped, and a stop exactly at the limit. Every engine test checks
       the syndrome of each converged output, and the assertion
       ``cl_ldpc_ctrl_write_after_decision`` runs in all of them.
   * - R7
     - After the 47-edge layer, phase 2 of the next layer started in the
       cycle in which phase 2 of that layer still wrote its last column.
     - medium
     - Phase 2 of layer k starts at the later of its row closing and the end
       of phase 2 of layer k-1.
     - Assertions in ``cl_ldpc_ctrl`` (one APP write per cycle, one phase-2
       stream at a time, Q FIFO order, no overflow or underflow) and
       ``cl_ldpc_lanes`` (a row buffer is not closed while it is read), on in
       every engine test.
   * - R8
     - An XOR step with 12 members and 8 staging slots staged member 8 over
       member 0 before member 0 was loaded.
     - medium
     - A per-job slot mask, and a sense to be decoded is issued only into a
       free slot. Valley sweep senses share one scratch slot. The slot is now
       freed at the decode's final result (S3).
     - Every top test runs a monitor that fails any staging write to a slot
       that is staged and not yet loaded, and ``retry_long_sense`` (top)
       stresses it with long senses and many walks. ``xor`` (top) runs
       stripes of 30 and 31 members through the seven staging slots and
       checks every staged member against its sense data before its load.
   * - R9
     - Phase 2 had no old sign to compare with (the Q FIFO held only Q), so
       the "no sign changed" test could pass wrongly and a decode could stop
       with a non-zero syndrome.
     - high
     - The Q FIFO carries the old hard decision with each Q.
     - ``early_stop`` (engine) with a directed decode in which sign(Q) and
       the old APP sign differ in the stopping iteration, and the syndrome
       check of every converged output.
   * - R10
     - Asymmetric two's-complement ranges wrap. A Q of -64 stores as
       magnitude 0, and an LLR of -8 negated by the descrambler stays -8.
     - medium
     - APP and Q saturate to -63 and +63, LLRs stay within -7 to +7, and a
       table entry of -8 is refused.
     - ``saturate`` (engine) reaches both clamps of Q and APP and equal
       magnitudes in the min finder, with range assertions in
       ``cl_ldpc_lanes``. ``regs`` (top) checks that LLR table writes with -8
       are refused.
   * - R11
     - A ROM of rotation differences is wrong after an APP initialization or
       a restart, because the initialization writes rotation 0.
     - medium
     - A 72-entry current-rotation table, cleared by the initialization and
       updated by every write.
     - Every engine test decodes back to back on each engine, so each
       initialization follows a decode that left the columns rotated, and
       every decode is compared bit for bit. ``memory`` (top) restarts
       decodes after double-bit errors in the APP memory at the first and
       at the last iteration, so every restart re-initializes the APP
       memory, and checks the result bit for bit against the model.
   * - R12
     - The 700-cycle soft-read target holds only with an engine free. With
       both engines busy the soft decode waits for up to one 20-iteration
       decode.
     - medium
     - Soft decodes go to the head of the decode queue (built in cl_dmem).
       The target is measured with an engine free, and the busy figure is
       reported beside it.
     - ``latency`` (top) times the last beat of a SOFT3 read to the engine
       start at full AXI bandwidth, failing above 700 cycles with an engine
       free, and prints the figure with both engines busy. ``soft_first``
       (top) holds all four banks with 20-iteration HARD decodes and queues
       two HARD jobs without a bank ahead of a SOFT3 decode request, and
       fails if either HARD job loads before the bank freed second, so the
       first bank must go to the SOFT3 job. The engine testbench fails any
       hard load taken while a soft request waited, and ``random``
       (engine) must see one.
   * - S1
     - CRC-32 is affine. If parity is the XOR of whole codewords, a failed
       parity codeword can never be delivered, and if parity is encoded
       normally, the rebuild of a stripe with an even number of members
       fails its CRC.
     - high
     - Every codeword of a stripe, parity included, is a normal codeword, and
       the rebuild adds the codeword of an all-zero payload when the number
       of members accumulated is even (Recovery ladder, XOR), in the C
       model and in cl_xor.
     - Model test ``xor`` rebuilds stripes of 1 to 8 data codewords and
       checks that the plain XOR of an even stripe fails its CRC.
       ``make tb-xor`` checks the generated K against the model's encoder.
       ``xor`` (top) rebuilds and delivers stripes of 2, 3, 31 and 32
       codewords, so both odd and even member counts.
   * - S2
     - A double-bit error in the output buffer after the CRC check had no
       recovery, because the bank had already been released.
     - high
     - The bank is released only after the payload has been read out of the
       output buffer (built in ``cl_post_out``, at the last payload beat, or
       at once for a codeword that is not written out), and a double-bit
       error there restarts the decode.
     - ``memory`` (top) plants a double-bit error in the output buffer and
       checks the restart and a single DELIVERED completion.
   * - S3
     - A staging slot freed at the end of its load can be overwritten by the
       next sense while a memory-error restart still has to reload it.
     - medium
     - A slot is freed only when the decode reading it has its final result
       (Recovery ladder, Memory errors). cl_sched frees it on the decode's
       result from cl_post or event from cl_dmem, on a failed sense, and for
       a read that responds after its job stopped waiting for it.
     - ``memory`` (top) restarts a staged RETRY read after a double-bit
       error in its LLR bank. The restart loads the staging slot a second
       time, and the testbench's monitor compares the slot with the sense
       data it was staged from. That run cannot show that the slot is held.
       The overwrite itself cannot be reached from the ports, because each
       job stages its reads into seven slots of its own and the reads that
       restart (RETRY and the VALLEY read) are decoded with no other sense
       of the job in flight. The only reads staged beside a decode of the same job are
       XOR members, and a double-bit error there fails the step without a
       restart. ``staging_hold`` (top) therefore checks the hold where it
       shows at the ports. In stripes of up to 31 members it polls
       ``DECODES`` and fails when a member sense is requested before the
       member decodes that freed its slot have finished. In seeds 1 to 3 at
       Z = 256, 155 member senses reused a slot and none came early. The
       polls found a member waiting while a loaded member was still
       decoding in 155 decode windows, and showed every reusing request at
       least 286 cycles after the decode that freed its slot. A probe in
       a scratch copy that also gave a member's slot back when its decode
       started stopped ``staging_hold`` (seed 1) at cycle 70,450 on the
       assertion ``cl_sense_jobs_slot_free_taken``, before the test's own
       count could see it.
   * - S4
     - A double-bit error in a soft slot failed the job instead of
       restarting it.
     - medium
     - The slot is released and the step's senses are repeated into a fresh
       slot, within the restart limit (Recovery ladder, Memory errors).
     - ``memory`` (top) plants single-bit and double-bit errors in a soft
       slot, and the double-bit error must repeat the step's senses into a
       fresh slot.
   * - S5
     - The Interface page does not say when a job stops counting as active
       in ``STATUS``, when its context starts to count as quarantined, or
       when a context with no hold on it is free. A testbench that sees
       ``CPL_TAIL`` advance over the ABORTED completion of a job with no
       sense outstanding and then reads ``STATUS`` may find that job counted
       as active, as quarantined or as neither, and cannot tell how soon a
       descriptor posted at once can take its context.
     - low
     - The Interface page (Registers, Job counts) defines the counts by the
       rings. A job is active from the fetch that advances ``DESC_HEAD`` to
       the write that advances ``CPL_TAIL``, and its context is then
       quarantined while a sense of the job has not been staged or a queue
       place holds it, and is otherwise free at that write. ``STATUS``
       shows each change at most 2 cycles after the ring pointer (8 after
       the end of a sense hold), so a read that follows a ``DESC_HEAD`` or
       ``CPL_TAIL`` read includes every change that read showed.
     - ``status_counts`` (top, ``make tb-top-extra``, not in CI) reads
       ``STATUS`` between two reads of each
       ring pointer throughout two rounds of HARD and RETRY jobs and
       checks the active count against the fetches and completions the
       reads showed, with no context quarantined. It then aborts a RETRY
       job with its sense withheld and checks that the job is active until
       ``CPL_TAIL`` shows its completion, that its context is then
       quarantined and stays so until the released response is staged, and
       that it is free within 8 cycles of that. ``soft_hold`` (top) checks
       that a descriptor waiting while every context is taken is fetched
       only after ``CPL_TAIL`` shows a completion, and within 10 cycles of
       it.
   * - S6
     - The new hold of a job aborted while it waits for a soft slot or an
       XOR lane ends when the jobs that started to wait before it have their
       slot or lane and its turn has passed, and none of that is seen at the
       ports. For example, four SOFT2 jobs hold the four slots with their
       senses withheld, SOFT2 jobs A, B and C are posted in that order, and
       B is aborted. When a slot frees, B's context is free a few cycles
       after A's grant, but A's first soft sense request comes out only
       after the four stages of the sense plan. A testbench can therefore
       neither predict when ``STATUS[14:8]`` drops nor catch a context that
       is held too long or freed too early.
     - low
     - The Interface page (Registers, Job counts) bounds the hold at the
       ports. The context is free no later than 8 cycles after every job
       that waited for the same kind of slot or lane ahead of it has sent
       its first soft sense request of the step (for a lane, the first read
       of its stripe list) or has had its completion written. The cycle of
       the release inside that bound is left free, and with a waiting job
       ahead of it the context stays quarantined while every slot or lane
       belongs to a job that waits for a sense response.
     - ``soft_hold`` (top) runs the case above with the other 57 contexts
       quarantined by withheld senses. It checks ``STATUS`` and that no
       descriptor is fetched for 5000 cycles while the four slots stay
       held, then releases one holder's response and checks that the held
       context is free within 8 cycles of A's first soft sense request and
       that both waiting descriptors are fetched within the bound of the
       context each could take. ``xor_hold`` (top) runs the same case with
       the two XOR lanes held by XOR jobs whose first member sense is
       withheld, and the stripe list read of the job ahead in place of its
       soft sense request.
