Design review
=============

The micro-architecture was reviewed before design work by working concrete
cases through it: operations that meet on the same state, full queues, errors
and resets in mid-operation, and a recomputation of the budgets. Every row
below is a case that broke the plan, with the fix now in the design. A second
reading of the plan and the requirements later added DR-14 to DR-18. The last
column names the test or run that covers the case, or says plainly that it
does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A retransmission's long second load phase holds staging buffer X, the next
       code block has loaded Y, and a third is dispatched because a context and the
       first phase are free. It overwrites a buffer in use or stalls the read
       channel with nowhere to put the data.
     - data corruption or deadlock
     - A code block owns its staging buffer from dispatch to the end of its load.
       Dispatch waits for a free staging buffer, and contexts are taken when the
       second phase starts.
     - top-level case ``staging_hold``
   * - DR-02
     - QPSK with ``E = 2 (Ncb - F)``: two sub-streams write the same staging word in
       one cycle and a plain read-modify-write keeps one of them, so every
       repetition is lost.
     - silent accuracy loss
     - One staging read-modify-write a cycle from a queue of line-buffer words, with
       forwarding of results still in flight.
     - load unit test (coincident repetition offsets) and top-level case ``repetition``
   * - DR-03
     - The cap is reached with every layer satisfied when read, but a write-back of
       the last iteration flipped a bit. A single-code-block job reports a pass
       with syndrome 0 while its TB CRC fails.
     - wrong status
     - Pass only through the exact early-termination rule. At the cap a read-only
       pass over the layers gives the exact final syndrome weight.
     - core unit test with a model-found case (BG2, Zc 8, cap 6); no top-level case yet
   * - DR-04
     - All-zero LLRs decode to the all-zero codeword, with zero syndrome and zero
       CRCs, so a UE that never transmitted passes.
     - false pass
     - A row with a zero APP value counts as unsatisfied, so it breaks the
       early-termination run.
     - core unit test and top-level case ``zero_llr``
   * - DR-05
     - UE A takes all four contexts for an eight-block job, then UE B waits a whole
       decode while A holds four.
     - requirement not met
     - Eviction of the most recently loaded context of the UE holding the most,
       at its next layer boundary, with reload from the written-through soft buffer
       and a stated bound.
     - scheduler unit test (waiting monitor), bounded proof of dispatch, top-level case ``eviction``
   * - DR-06
     - Software stops reading the completion rings of 32 UEs, each fetches four
       descriptors, and their completions hold all 128 tags. Every other UE stops.
     - one UE stalls others
     - A descriptor is fetched only when the UE's completion ring has room for every
       tag it holds plus the new one.
     - job-queue unit test and top-level case ``ring_full``
   * - DR-07
     - A descriptor's output or status address points into another UE's memory.
     - cross-UE corruption
     - Per-UE result window, checked at validation and again on every burst.
     - job-queue and writer unit tests and top-level case ``result_window``
   * - DR-08
     - A soft-buffer write returns SLVERR, yet the pointer table still marks the
       process valid, so the next retransmission combines stale data.
     - silent HARQ corruption
     - The table is updated only after every soft-buffer write of the job returned
       OKAY, and any error marks the process empty.
     - HARQ unit test and top-level case ``sb_slverr``
   * - DR-09
     - A completion-entry write fails. Either software reads a stale entry from the
       previous lap as this job's result, or the UE stalls.
     - false result or stall
     - Phase bit in every entry, an error register with UE and slot, an interrupt
       cause, and the index still advances.
     - writer unit test and top-level case ``cpl_slverr``
   * - DR-10
     - With 8-beat bursts and 8 write slots the soft-buffer write-through runs at
       0.31 beats a cycle, which limits the large build to about 2.9 Gb/s, and to
       2.2 Gb/s with 25% retransmissions.
     - target missed
     - Bursts of up to 16 beats, write quotas of 12 for soft buffers and 4 for
       results.
     - top-level case ``throughput`` (first transmissions only; a retransmission mix is not measured yet)
   * - DR-11
     - One shifter level per stage gives about 26 stages from read to write, and
       utilization with two contexts falls to about 75%.
     - target missed
     - At most 16 stages from read to write, the shifter in about three.
     - core unit test (utilization) and ``make synth``
   * - DR-12
     - A context held from dispatch through the whole load leaves the engine rarely
       with two code blocks decoding.
     - target missed
     - Contexts are taken when the second load phase starts. A resident context is
       one being decoded.
     - top-level case ``utilization``
   * - DR-13
     - At a deadline, finishing a wrapping RV 3 load through 8 slots and writing one
       record a burst for 152 code blocks takes about 32 memory latencies, against a
       bound stated as cycles plus one latency.
     - invariant not met
     - The load stops at once and marks the process empty, fail records go out as
       whole bursts, and the bound is ``a + b * latency``.
     - top-level cases ``deadline_abort`` and ``deadline_resident`` against the stated bound
   * - DR-14
     - Process 3 holds NDI 0. Job 1 (NDI 1) and job 2 (NDI 0) of one UE are queued
       on it. The pointer table changes only after job 1's write responses, so job 2
       reads a stale entry, takes itself for a retransmission and combines with job
       1's data. An evicted job 1 could also reload job 2's codeword.
     - silent HARQ corruption
     - A job does not start while an earlier job of the same UE and HARQ process has
       not completed.
     - scheduler unit test and top-level case ``ndi_resident``
   * - DR-15
     - In the large build UEs 0 to 31 hold all 128 tags with long jobs; UE 40 posts
       a job with a near deadline, which can't be fetched, so its completion comes
       long after its deadline.
     - invariant not met
     - One tag is reserved for each UE and only the rest are shared.
     - job-queue unit test
   * - DR-16
     - One descriptor with a deadline 2^30 cycles ahead is accepted; every later
       descriptor of that UE has an earlier deadline and is rejected for seconds.
     - one UE stalled
     - A deadline is compared only with those of the UE's unfinished jobs, and one
       further ahead than DEADLINE_HORIZON is rejected.
     - job-queue unit test
   * - DR-17
     - UE A holds all contexts and both staging buffers. UE B posts a job but has no
       staged code block, so it does not count as waiting and nothing is evicted.
     - requirement not met
     - A UE with a code block ready for dispatch and no context is waiting, and a UE
       takes a second staging buffer only while its first is in the second phase.
     - scheduler unit test (waiting monitor and long-wait eviction)
   * - DR-18
     - Two BG2 code blocks at Zc 96 and rate 1/3 in the small build: the short
       layers after the first four depend on each other, so with a 16-stage pipeline
       two contexts issue in about 67% of cycles, against the 85% target.
     - target missed
     - Not fixed. The target workload (BG1, rate near 0.9) reaches the target, and
       the low-rate BG2 figure (72.2%) is listed as a known issue.
     - core utilization measurement on this case
