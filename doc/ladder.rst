Recovery ladder
===============

Every accepted descriptor becomes a job in one of 64 contexts and walks the
steps below in order until a decode is delivered or every enabled step has
failed. A step runs when its bit is set in the descriptor's step mask and the
step is built. Each job ends with exactly one completion record.

.. list-table::
   :header-rows: 1

   * - step
     - senses
     - decode input
     - LLR mode
   * - HARD
     - none
     - the failed read at the descriptor's input address
     - hard
   * - RETRY
     - one per walk position, taken one at a time
     - the staged read
     - hard
   * - VALLEY
     - for each read level of the page, 7 senses at center + k x sweep step
       (k = -3 to 3), then one read at the best vector
     - the staged best read
     - hard
   * - SOFT2
     - center and +-1 soft step on the page's levels
     - soft slot
     - 2-bit
   * - SOFT3
     - +-2 soft steps added to the SOFT2 slot, or all five senses into a
       fresh slot
     - soft slot
     - 3-bit
   * - XOR
     - one read per other stripe member
     - the XOR of the corrected members
     - none

Every step is built in the shipped configuration. In a build without XOR
(``CL_NO_XOR``) the XOR step is skipped even when its bit is set. A job
whose enabled steps have all failed completes UNCORRECTABLE with the reason
of its last failure, and a job with no built step enabled (for example a
mask with only XOR set in a build without XOR) completes UNCORRECTABLE with
reason NO_STEP and last step none.

Decode outcomes
---------------

A decode that cl_post finds with a zero syndrome, a matching CRC and zero
shortened bits is delivered: the payload is written to the output address
and, once the write response is OKAY, the job completes DELIVERED with the
step that produced it. A write error on data out completes the job
DELIVERY_ERROR (reason AXI). A decode with a zero syndrome and a bad CRC (or
a shortened bit set) is a miscorrection: it is counted and logged, and the
step goes on as if the decode had failed with reason MISCORRECTION. A decode
with a non-zero syndrome fails with reason ITER_LIMIT. A read error on the
decode input fails the step with reason AXI.

Erased pages
------------

The zero count of the job's first hard read is compared with
``ERASED_THRESHOLD`` before any decode. That read is the first hard read
of the job's own codeword whose load completes without an AXI error,
whichever step supplies it (the HARD input, a retry read or the VALLEY read
at the best vector). A count below the threshold completes the job ERASED
(reason none, last step the step of that read) without a decode. Later
reads are not checked. XOR member reads are never checked, although they do
update the ones disparity, and soft decodes do not count as hard reads.

HARD
----

The HARD step decodes the failed read at the descriptor's input address
with the hard LLR table of the job's die and page type. Its offset vector is
reported as zero.

RETRY
-----

The walk starts at the history entry h of the job's block group and page
type (0 in a build without the history table; h mod length when h is not
below the page type's ``RETRY_LENGTH``). Walk position n (n = 0, 1, ...)
reads with the offsets of retry table entry (h + n) mod length of the page
type. Each read is sensed into a free staging slot, staged, loaded and
decoded before the next is sensed. The walk stops at the first delivered
decode or after ``RETRY_LIMIT`` reads, when the step fails with the reason
of the last failed decode. The entry of the delivered read is written back
to the history table only when the job completes DELIVERED, so a write error
on data out leaves the history entry as it was. A failed sense, a staging
write error or a decode input read error ends the step at once with reason
SENSE, AXI or AXI.

VALLEY
------

The valley search finds, for each read level of the page, the offset where
the fewest cells sit. The center vector c is the vector of the retry read
with the smallest magnitude of ones disparity, abs(N - 2 x zero count),
among the reads of the walk whose sense succeeded (the first in walk order
on a tie). When RETRY was skipped or none of its senses succeeded, c is the
vector of the walk's first entry, the history entry. For each read level l
of the page and k = -3 to 3, a sweep sense is taken at c with level l moved
to c[l] + k x ``sweep step`` and every other level at c. Sweep senses are
only counted (ones count over all N bits), so they share one scratch slot.

With the other levels fixed, the cells that change between two adjacent
sweep positions of one level all change the same way, so the bin between
positions k and k+1 holds b[k] = abs(ones[k+1] - ones[k]) cells (k = -3 to 2).
The six bins are smoothed with a 3-tap sum, s[k] = b[k-1] + b[k] + b[k+1],
with the missing neighbour at either end taken as the bin itself (s[-3] =
2b[-3] + b[-2], s[2] = b[1] + 2b[2]). The best bin is the smallest s[k], the
lowest k on a tie, and the level's best offset is the bin's midpoint rounded
down: c[l] + k x sweep step + floor(sweep step / 2). Levels not read by the
page keep c. Sweep offsets and best offsets saturate to -128 and 127. A
final read at the best vector is then staged and decoded with the hard
table, like a retry read. A sweep sense that fails fails the step with
reason SENSE (AXI for a staging write error), and the search is not run.
All sweep senses are issued at once, and the search starts only when every
one of them has ended.

For example, with sweep step 2 and c = (0, -4, 0, 6, 0, 2, 0), the sweep of
a middle page is 21 senses, the first seven moving level 1 through -10, -8,
..., 2. If the smallest smoothed bin of level 1 is k = -1, its best offset
is -4 - 2 + 1 = -5.

SOFT2 and SOFT3
---------------

The soft steps center on the VALLEY result, or on the VALLEY center vector
when VALLEY was skipped or failed before its search finished. A soft step
senses the center and, on every read level of the page at once, -d and +d
soft steps (d = 1 for SOFT2, 2 for SOFT3), saturated to -128 and 127. The
senses are accumulated into one of four soft slots as three planes: h is the
center read, w1 the XOR of the -1 and +1 reads and w2 the XOR of the -2 and
+2 reads. The first sense of a plane writes it and the second XORs into it,
so arrival order does not matter. A slot records its owner (job and
generation) and a valid bit per sense. SOFT3 adds its two senses to the
job's SOFT2 slot only when that slot's h and w1 planes are valid; otherwise
it takes a fresh slot and senses all five. A failed sense leaves its plane
invalid and fails the step with reason SENSE. The decode input is the slot,
mapped with the 2-bit or 3-bit table of the job's die and page type.

A job that finds no soft slot free waits for one, and waiting jobs get
slots in the order in which they asked, so none waits forever. A job keeps
its slot from SOFT2 into SOFT3 when the SOFT2 planes are valid, and gives
it back when it completes or leaves the soft steps, never while one of its
senses is still outstanding. A SOFT3 that cannot reuse the slot gives it
back and waits for a fresh one.

XOR
---

The stripe list at the descriptor's list address holds one 32-byte record
per member other than the target: die, block, page, page type and codeword
index in the layout of descriptor words 1 and 2. The step starts by taking
one of the two XOR accumulators in cl_xor, so a third stripe job waits for
one to be released. cl_xor clears the accumulator, reads the list through
read client 1 and returns the records in list order. Each member is sensed
with role 32 + m and zero offsets into a free staging slot and staged. It is
decoded with the hard table of its own die and page type, and its own seed,
and when cl_post finds a zero syndrome it is accumulated (descrambled) into
the job's accumulator. A member with a zero syndrome is accumulated even when
its CRC is bad, and that is not counted as a miscorrection, because the CRC
check of the rebuilt target decides. Member decodes are never delivered.

Members are sensed as soon as their records arrive, up to seven of a job at
a time (one per free staging slot), but they are decoded one at a time in
list order. Among member failures, the first in list order therefore
decides the reason, whatever order the senses return in: a failed sense of
member 5 fails the step only once members 0 to 4 have been accumulated. On
a failure no further member is sensed, the staging slots of members that
will not be decoded are given back, and the accumulator is released once
the member in decode has its result and cl_xor has returned the whole list.

The step fails with reason SENSE when a member's sense fails, AXI on a
member's staging write or load error, STRIPE when a member does not decode
or the list read fails, and MEMORY on any double-bit error inside the step
(see Memory errors). When every member has been accumulated, the scheduler
asks cl_xor to rebuild, and cl_xor streams the accumulator into cl_post as
a third decode source. A rebuilt target with a non-zero syndrome fails the
step with reason ITER_LIMIT, and one with a bad CRC is a miscorrection like
any other. The rebuild has no decode of its own, so the iteration and
corrected-bit fields of the completion stay those of the last member
decode.

Every codeword of a stripe, parity included, carries its own CRC and is a
normal codeword of the code. Because the CRC is affine, the XOR of an even
number of codewords is a codeword whose CRC field is off by the CRC term of
an all-zero payload. The rebuild therefore also XORs in the constant
codeword K that encodes an all-zero payload with its CRC, whenever the
number of members accumulated is even. The rebuilt target then goes through
cl_post like any decode result and is delivered only with a zero syndrome
and a matching CRC. For example, a stripe of four data codewords and one
parity codeword rebuilds data codeword 2 from the parity codeword and data
codewords 0, 1 and 3: four members, so K is added.

Errors and abort
----------------

.. list-table::
   :header-rows: 1

   * - event
     - effect
   * - failed sense, response of the wrong length, staging write error
     - the sense fails, the step fails with reason SENSE (AXI for the
       write), its soft slot is released, the ladder continues
   * - read error on a decode input
     - the step fails with reason AXI
   * - write error on data out
     - the job completes DELIVERY_ERROR
   * - stripe list read error, member decode failure
     - the XOR step fails with reason STRIPE
   * - double-bit error in a decode or its data out, within
       ``RESTART_LIMIT``
     - the decode restarts from its source
   * - double-bit error at the restart limit
     - the step fails with reason MEMORY (a RETRY walk stops there), the
       ladder continues
   * - double-bit error in an XOR member decode, its readout into the
       accumulator, or the accumulator
     - the XOR step fails with reason MEMORY, without a restart
   * - zero syndrome, wrong CRC
     - miscorrection counted and logged, the step goes on
   * - bad descriptor
     - BAD_DESCRIPTOR without any step
   * - watchdog expiry
     - the job is aborted and completes TIMEOUT
   * - software abort by descriptor tag
     - the job completes ABORTED

When several senses of one step fail, the first in role order decides the
reason.

An abort, from software or the watchdog, takes effect wherever the job is:
sense requests that the port has not shown are withdrawn, a load is
cancelled, a loaded or queued bank is withdrawn, an engine holding the job
stops the decode and frees its bank, and cl_post and cl_xor discard its
data. The completion is written once each of these units has let the job
go, without waiting for the senses already issued. Those senses, and some
queued requests, keep the context quarantined after the completion (see
Job counts and Aborts in :doc:`interface`). Once the outcome is decided
(delivered, erased, a delivery error, or every step failed) the watchdog
stops and an abort is a no-op, so a job waiting for room in a full
completion ring keeps its outcome. Which of an abort and a result comes
first is settled in the scheduler, results first (see :doc:`interface`).

A software abort names a descriptor tag and aborts every job with that tag
whose outcome is not decided. Aborts are carried out one at a time. The
watchdog counts in units of 1,024 cycles from the cycle the descriptor is
taken and aborts a job once more than ``WATCHDOG`` whole units have passed,
so a job times out between W and W + 1 units (plus at most 64 cycles) after
it started. ``WATCHDOG`` = 0 turns it off. A job's age is a 25-bit count of
units, which wraps after about 90 s at 384 MHz. A job is therefore marked old
once its age reaches 2^24 units (about 45 s), and an old job counts as past
any limit. A job that has already run past the limit when ``WATCHDOG`` is
turned on or changed times out within one unit, however long it has been
open. An expiry is logged (code 10, info the step). The completion of an
aborted or timed-out job has status ABORTED or TIMEOUT, the step it had
reached and the reason of its last failure so far, a failed decode inside
a RETRY walk included (none when nothing has failed). Every other field is
as it stood when the abort was taken.

Memory errors
-------------

Every decoder and LLR memory, the soft slots, the output buffers and the
XOR accumulators carry SECDED on each 64-bit word. A single-bit error is
corrected and counted in ``MEM_CORRECTED``, but not logged, because a
flipped bit is seen again at every read of its word and would fill the
64-entry log. A double-bit error is counted in ``MEM_UNCORRECTED``. When it
lies between the decode's source and the end of data out, it restarts the
decode from its source: the bank is reloaded, the APP memory re-initialized
and the iteration count of the decode starts from zero. The stopped decode
adds the iterations it had run to the job's total, and its corrected bits
are not reported. Each restart is counted in the completion's restarts
field and logged (code 9, info the memory). A double-bit error when the job
already has ``RESTART_LIMIT`` restarts ends the step with reason MEMORY (a
RETRY walk stops there) and the ladder continues. The stopped decode is
then the last decode that ran, so the completion's iterations field holds
the iterations it had run. A soft-slot error is found by the load, before
the engine starts, so it leaves the field as the decode before it set it.
Three rules keep the source available for a restart:

* the LLR bank is released only after cl_post has read the payload out of
  its output buffer without error (or has failed the decode), so a
  double-bit error in the output buffer stops data out and restarts the
  decode, and delivery is reported only after a clean readout;
* a staging slot is freed only when the decode that reads it has its final
  result, or has failed or been aborted, never at the end of its load;
* a double-bit error in a soft slot releases the slot and repeats the
  step's full set of senses into a fresh slot, within the restart limit,
  because the stored word itself is bad.

Inside the XOR step a double-bit error is never restarted. The
accumulator holds the only copy of the members accumulated so far, and a
member whose readout stopped half way has already been partly XORed into
it, so a restart could not undo it. Any MEMORY event of the step (a member
decode, a member readout, the accumulator or the rebuild readout) therefore
fails the step with reason MEMORY, and the ladder ends or continues as for
any other failure.

``ERR_INJECT`` plants a single-bit or double-bit error in one write into a
chosen memory, so software and tests can reach every path above (see
:doc:`interface`).

Completion fields
-----------------

.. list-table::
   :header-rows: 1

   * - field
     - value
   * - iterations
     - of the last decode that ran, 0 when none ran
   * - iterations in total
     - sum over every decode of the job, saturating at 255
   * - corrected bits
     - of the last decode that ran
   * - miscorrections
     - count over the job
   * - ones disparity
     - N - 2 x zero count of the last hard read decoded or found erased,
       XOR member reads included, and 0 when there is none. A read counts
       as decoded once its decode has ended and reported a result of any
       outcome. A read that is still loading or decoding when the job is
       stopped (abort or watchdog), or whose load had an AXI error, leaves
       the field unchanged.
   * - offsets, retry entry
     - of the last read decoded. A retry read that fails to sense or to load
       leaves the values of the read decoded before it. Decodes other than
       retry reads report entry 0, the HARD input and XOR members report
       zero offsets, VALLEY reports the best vector and soft decodes report
       the soft center vector.
   * - retry reads
     - retry senses issued
   * - restarts
     - decode restarts after double-bit errors over the job, at most
       ``RESTART_LIMIT``
