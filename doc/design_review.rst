Design review
=============

The micro-architecture was reviewed before design work by working concrete
cases through it: operations that meet on the same state, full queues, errors
and resets in mid-operation, and a recomputation of the budgets. Every row
below is a case that broke the plan, with the fix now in the design or the
reason for none. A second reading of the plan and the requirements later added
DR-14 to DR-18. The weighted engine share was reviewed in the same way from the
requirements and its plan alone (DR-19 to DR-24), and so were the job ends and
the pairing gate between ly_wr and ly_harq (DR-30 to DR-34). The second engine
slice was reviewed from the requirements, its plan and the micro-architecture
before it was built (E2-1 to E2-3), and the 4-bit soft-buffer format from the
requirements and its plan (SC-1 to SC-4). The last column names the test or run
that covers the case, or says plainly that it does not exist yet.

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
     - core unit test with a model-found case (BG2, Zc 8, cap 6) and top-level
       case ``cap_flip``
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
     - top-level cases ``throughput`` (first transmissions) and
       ``throughput_retx`` (a quarter of the jobs retransmissions)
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
     - In the large build UEs 0 to 31 hold all 128 tags with long jobs. UE 40 posts
       a job with a near deadline, which can't be fetched, so its completion comes
       long after its deadline.
     - invariant not met
     - One tag is reserved for each UE and only the rest are shared.
     - job-queue unit test
   * - DR-16
     - One descriptor with a deadline 2^30 cycles ahead is accepted. Every later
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
       the low-rate BG2 figure (84.9% in ``make test``, unit-core) is listed as a
       known issue.
     - core utilization measurement on this case
   * - DR-19
     - Three UEs send BG1 code blocks at rate 1/3 (about 7 circulants a layer)
       beside a UE sending noise at rate 0.9 (about 16) at the cap, all of weight
       1, with the engine the bottleneck. Each refill gives every UE 32 layers, so
       the three keep about 57% of the engine. In the small build a Zc 384 layer
       also costs four passes against one at Zc 96.
     - target missed with mixed code blocks
     - The engine reports each layer it starts with its circulants times its
       passes, and the scheduler charges that cost. The quantum is 512
       circulants in the large build and 2,048 in the small build, about 32 layers
       at rate 0.9 as before.
     - scheduler unit test (``circulants``, layers of 7 and 16 circulants),
       layer cost check in the core unit test, top-level case
       ``isolation_mixed`` (the three keep 71.2% in the large build and 74.6% in
       the small build, ``make test``)
   * - DR-20
     - An evicted code block waits in the reload pool when its job passes its
       deadline. The deadline rule named blocks not dispatched, loading or
       resident, but not a pooled one.
     - specification gap
     - The scheduler already flushed a pooled block past its deadline with a
       deadline record and no reload. The specification now says so.
     - scheduler unit test (a deadline on a pooled code block, and a check that
       no reload starts after its deadline)
   * - DR-21
     - After each eviction of UE X's newest block, X's newly staged block takes the
       next free context ahead of the pooled one, so the pool grows with every
       round of another UE's short jobs.
     - specification gap
     - A pooled block wins over its UE's staged blocks, a UE with a pooled block is
       not dispatched, and an eviction needs a free pool entry, one per context.
       This was the design already and the specification now states it.
     - scheduler unit test (eviction cases, reloads equal evictions) and the
       checker's pool-room assertion
   * - DR-22
     - X holds two contexts and Y one, both in credit. W is out of credit and
       waits with only a code block ready when the fourth context comes free. X
       and Y may not take it while W waits, and W is neither dispatched nor
       reserved it, so it stays idle until the 400-cycle rule evicts X's newest
       block and the freed context stays idle too. When both staging buffers
       hold staged blocks of UEs holding a context, W gets no buffer at all, and
       in the large build it waited more than 40,000 cycles past two decode ends
       with two contexts idle after two evictions.
     - idle contexts and lost decode work
     - A UE out of credit with only a code block ready is reserved a free
       context while no UE in credit waits. It is dispatched after the UEs in
       credit and held once loaded, so the weighted shares still hold. When both
       staging buffers are stuck behind the waiting rule, the staged block of
       the UE holding fewer contexts takes the free context, or one reserved
       for a UE without a buffer, and the buffer it frees is owed to a UE that
       waits without one. This is done only while every wait is young, so the
       waiting rule evicts the extra context again within its window. W now
       starts its load 90 cycles after its post with 46 idle context-cycles in
       the large build, and at the second decode end with 6 in the small build,
       where it can't take a context before a decode ends.
     - scheduler unit test ``unit-sched_stuck_buffers`` (case "stuck buffers",
       ``make test``) and the scheduler checker's assertion that stuck buffers
       move
   * - DR-23
     - 16 UEs in credit become ready at once in the small build. The last one in
       round-robin order is dispatched after about 19,400 cycles, beyond the
       checker's 16,384, because a staging buffer comes free only when a load
       ends, which waits for decodes.
     - false checker failure
     - The dispatch bound is stated and checked in dispatches: a UE in credit is
       dispatched before the other UEs are dispatched ``2 * UES`` times. The
       proof shows this and a cycle bound for its own environment.
     - scheduler checker in every simulation, top-level case ``every_ue`` and the
       scheduler proof
   * - DR-24
     - The weight of a UE is written from 255 to 1 while its counter is at
       +8,160, and the specification also says UE_CFG is a snapshot per job.
       Whether the counter keeps 8,160 layers of priority was not stated.
     - specification gap
     - The weight is read live and is not part of the snapshot. The counter is
       clamped into the new range in the next cycle.
     - scheduler unit test (a weight written from 255 to 1 under load, shares
       afterwards) and the share checker's range assertion
   * - DR-30
     - Job A loads code blocks 0 and 1 and loses its last block 2 in the first
       load phase, so its state in ly_harq stays open. Job B on the same tag, a
       retransmission on another process, loses blocks 0 and 1. Its block 2 follows
       on A's block 1, is taken for A's last block, combines with A's fill lengths
       and stores a valid entry for B's process. A job that lost every code block
       left its process's entry valid as well.
     - silent HARQ corruption
     - ly_wr ends every job that was not rejected when it builds the completion,
       with the tag, UE, process and whether any record carries an error. The end
       closes the job's state in ly_harq, and an error empties the process's entry.
     - HARQ unit test (a lost last block followed by a job that lost its first
       blocks, and a job that lost every block) and top-level case ``harq_every_tag``
   * - DR-31
     - The 32-entry table in which ly_wr pairs soft-buffer reports with decode
       and fail results was sized from counts held by other units (contexts, the
       reload pool, the scheduler's fail queue, ly_harq's mark queue), about 31 in
       the large build, and nothing checked them. An event that finds the table
       full waits, and with reports and results each waiting behind the other the
       writer, then ly_harq, stall.
     - possible deadlock
     - A first load starts only while fewer than 32 code blocks are open between
       phase 2 and their record. Each holds at most one entry, and a reload never
       waits, so a full count always drains. An assertion checks that an event
       never finds the table full.
     - writer unit test (two rounds that fill the table, with reports first and
       with results first) and the HARQ unit test's wait for room
   * - DR-32
     - 32 code blocks are open and ly_harq holds a first load back. Its deadline
       passes while it waits, or in the cycle it is taken. If the scheduler freed
       the staging buffer and context, or ly_wr formed a record without the report,
       the late load would write another UE's data and leave a table entry that
       never pairs. A stop that reached the start of phase 2 also started the
       engines while the block went to its stop, and the column assembler hung.
     - data corruption or hang
     - The offer holds its staging buffer and context until ly_harq hands the block
       back and is never withdrawn. A held or just taken block is stopped before its
       engines start (they no longer start in a cycle with a stop), returns a
       DEADLINE result and reports, so it pairs and the count comes back down.
     - HARQ unit test (a stop while held back at a full table, and one in the cycle
       the last place is taken)
   * - DR-33
     - A job of a process fails decoding and its entry is stored. With nothing in
       flight, software moves the UE's soft-buffer window, and the next job on the
       process, same NDI and shape, reads a buffer at the new base that was never
       written and combines with it.
     - silent HARQ corruption
     - The stored shape holds where the soft buffer starts (``SB_BASE`` plus the
       offset) in place of the offset, so the later job is new data and carries the
       flush flag.
     - HARQ unit test (window moved between two jobs of one process) and
       top-level case ``sb_window_move``
   * - DR-34
     - Job A on process 1 loses a code block and its completion waits behind an
       earlier job of the UE. Job B of the same UE on process 1, under another
       tag, would look up the entry before A's end has emptied it, and combine
       with a buffer that A's failed write left unknown.
     - silent HARQ corruption
     - None needed. The scheduler starts B only once A's tag is freed, and ly_wr
       ends A before it frees the tag. The HARQ checker now asserts that no job
       looks up a process while an earlier job on it has not been ended.
     - HARQ checker assertion in every simulation, top-level cases
       ``ndi_resident`` and ``harq_every_tag``
   * - E2-1
     - Large build at 600 ns, every code block BG1 at Zc 384 and rate 0.9 at the
       cap of 8. Dispatch waits for the first load phase to be idle, so the
       loader hands over one block per 18 + 200 + 294 = 510 cycles. One engine
       needs about 790 cycles a block (711 circulants with the read-only pass),
       so two engines reach at most 1.55 times one, below the 1.7 required. The
       rate-1/3 budget was also wrong, because the soft-buffer write quota holds
       two engines to about 3.1 Gb/s, not 3.5.
     - target impossible
     - The first load phase is a pipeline over code blocks. A code block is
       dispatched on a free staging buffer, its LLR reads are issued once those
       of the block ahead are issued, and the large build gets a third staging
       buffer. The loader then takes about 350 cycles a block. The budgets now
       use 711 circulants and 3.1 Gb/s.
     - top-level cases ``cap8_ratio`` and ``cap8_ratio_wide`` in the large
       build and in the one-engine large build (the ratio of the two), and
       top-level case ``throughput`` measured again. The ratio still misses
       1.7 (1.53 over four UEs, 1.48 over eight, ``make test``) and is a known
       issue.
   * - E2-2
     - The last APP column of block X for context 5 (slice 1) sits in the slice's
       input register when ly_harq hands X back. The scheduler makes context 5
       resident in the next cycle and the bank's write port goes to the engine,
       so the column is dropped and X decodes with a column of the previous
       block, possibly another UE's.
     - data corruption across UEs
     - The end-of-load marker passes through the same register stage as the
       columns, and a bank goes to its engine only after the slice has written
       the last column. A checker asserts that no loader write reaches a bank
       the loader does not own.
     - the assertion in ly_slice_chk, in every simulation, and top-level case
       ``slices_back_to_back`` (back-to-back loads into both slices, compared
       with the model)
   * - E2-3
     - One UE alone has a job of C of 8 or more on all eight contexts. Its
       deadline passes, and 8 blocks of at least 3 data bursts each plus the
       record bursts go through four outstanding result bursts, about 8 round
       trips before the completion. That is 16,000 cycles at T = 2,000 against
       a bound of 4,000 + 4 T = 12,000.
     - bound not met
     - The specification derives ``a + b * T`` again for each build from the
       result quota, the contexts, the staging buffers and the largest job, for
       T up to 2,000 cycles: ``4,000 + 25 T`` in the large build,
       ``4,000 + 16 T`` in the one-engine large build and ``4,000 + 11 T`` in
       the small build.
     - top-level case ``deadline_all_contexts`` (one job on every context of
       the large build, deadline passed at T = 2,000), whose completion came
       18,386 cycles after the deadline against a bound of 54,050 at the largest
       latency seen, 2,002 cycles (``make test``)
   * - SC-1
     - A UE posts job A and then job B with NDI toggled on the same HARQ
       process. B's write-through replaces A's soft buffer while A is resident,
       A is then evicted, reloads from B's buffer and completes as passed with
       B's transport block.
     - data corruption
     - None needed. A job already waits until every earlier job of its UE on
       the same process has completed, so B cannot write the buffer that A
       reloads from.
     - top-level case ``sb4_ndi_resident`` (a 4-bit retransmission evicted by a
       late UE while the next job on its process, with NDI toggled, waits
       behind it, checked against the model's reloaded outcome)
   * - SC-2
     - A retransmission directly follows its first transmission on one process
       and starts its second load phase before the first job has updated the
       pointer table, so it flushes and overwrites the first transmission's
       systematic LLRs.
     - stored data lost
     - Covered by the same waiting rule, because a job completes only after its
       soft-buffer writes are answered and its pointer-table entry is updated.
     - top-level case ``sb4_back_to_back`` (RV 0 and RV 2 posted together on
       one process, one UE in each format, the second combining and passing)
   * - SC-3
     - A UE's window is moved into another UE's region while one of its code
       blocks is evicted, and the reload or the next retransmission reads the
       other UE's buffer.
     - cross-UE corruption
     - None needed. A job keeps its window snapshot for every load and reload,
       and the stored shape includes where the buffer starts, so a moved window
       flushes.
     - top-level case ``sb4_window_move`` (the window moves once a 4-bit
       retransmission is fetched, garbage waits at the new start, a late UE
       causes an eviction and reload, and the next retransmission flushes)
   * - SC-4
     - In the small build every UE that starts work while another holds both
       contexts causes an eviction. If every reload in the 4-bit format started
       from the stored nibbles, a steady share of first transmissions would
       decode from 3-bit magnitudes, depending on when other UEs post.
     - accuracy loss that depends on other UEs
     - A code block of a 4-bit job that was new data reloads from its LLRs,
       which must stay in memory until the job completes, and decodes as without
       eviction. Only a 4-bit retransmission reloads from its stored nibbles,
       with the reload flag in its status record and its own accuracy target.
     - top-level case ``sb4_eviction`` (evictions of a 4-bit first
       transmission and of a 4-bit retransmission, each code block checked
       against the model's outcome that its flag names) and the reload column
       of the two-transmission run of ``make accuracy``

UCI-on-PUSCH demultiplexing
---------------------------

The plan for UCI demultiplexing was reviewed from the requirements and that
plan alone, before any of it was built. The reviewer found its use of the
standard's placement sound: the class order, CSI part 1 avoiding the reserved
REs, CSI part 2 and UL-SCH on reserved REs and punctured there, the step as the
floor of available over remaining REs, and DMRS symbols carrying UL-SCH only.
The rows below are the faults found, each with the checks and top-level cases
that cover it now that ly_uci is built.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - UC-1
     - The plan leans on one code block per UE in the first load phase without
       saying where that is enforced. Read as a scheduling preference, the
       walker's assertion fires with one active UE, and a cursor handed over
       only once a block's data has returned would serialize the UE's loads.
     - ambiguous rule
     - The dispatch's buffer check commits a UE's next code block only while
       none of its other staging buffers is in the first phase, which is stated
       and asserted. The walker saves the cursor as it passes the block's last
       UL-SCH RE, ahead of the data.
     - assertions ``one_block_at_commit`` and ``one_block_in_phase1`` of
       ly_sched_dispatch_chk and ``own_cursor`` of ly_uci_top_chk in every
       simulation, the scheduler case ``uci_cursor``, and top-level cases
       ``uci_cb_boundary`` and ``uci_load_rate``, which runs one UE. The load
       rate itself is listed as missed.
   * - UC-2
     - A symbol full of CSI part 2 at NL·Qm = 18 and 273 PRBs yields a beat of
       UCI a cycle, while four result write slots at 600 ns retire about 0.3
       beats a cycle. The load path stalls with returned LLRs queued behind UCI
       writes, and the 90% load-rate target can't be met at that density.
     - target impossible, load path stalled
     - UCI writes get their own requester, ID, quota of four and a buffer of
       four bursts. The walker counts each beat's UCI bytes and the fetch
       issues a burst only when the buffer has room for them. A symbol full of
       UCI loads at the quota's pace, as the specification states. The target
       is restated at 15% UCI over three symbols and 85% of line rate, and the
       deadline bound adds the UCI drain.
     - top-level cases ``uci_load_rate`` at NL·Qm 2 and 18 (below 85%, listed
       as a known issue), ``uci_throughput`` and ``uci_deadline`` with UCI
       queued, and the reservation assertions of ly_uci_top_chk. A case with a
       symbol full of UCI at the longest latency is not written.
   * - UC-3
     - A DECERR on a beat inside block c's range that holds only CSI part 2
       fails block c and empties its HARQ process although none of its UL-SCH
       LLRs were hit, and an error in trailing UCI fails the whole transport
       block. A reload from LLRs also reads those beats again.
     - needless failure
     - A read error fails a code block only when the beat holds UL-SCH LLRs of
       that block. Otherwise it clears UCI complete, and counter 0x0088 counts
       the job. A reload reads only beats with its own UL-SCH LLRs.
     - top-level case ``uci_read_errors`` (an error on a UCI-only beat, on a
       mixed beat and on trailing UCI) and the read-error sections of the
       unit test of ly_uci. A reload still reads a beat whose only bytes of the
       block are punctured UL-SCH, listed as a known issue.
   * - UC-4
     - Software changes a UE's scale shift while a job's CSI part 2 spans
       several code blocks, so one codeword would leave at two scalings and a
       reload from LLRs would differ from the first load.
     - ambiguous rule
     - None needed. UE_CFG, which holds the scale shift, is already a snapshot
       taken when the descriptor is fetched, for the whole job. The
       specification now says so for UCI.
     - top-level case ``uci_scale_change``, in which a UE changes its scale
       shift while a UCI job waits.
   * - UC-5
     - At NL·Qm = 1 (π/2-BPSK on one layer, which validation accepts) a beat
       holds 32 REs, and a walker sized for 16 would misclassify half of each
       beat.
     - wrong data
     - The walker takes two cycles for such a beat, and the specification
       states the lower load rate.
     - top-level case ``uci_q`` at NL·Qm of 1, 2, 6, 18, 24 and 32.
