Longyan-LDPC micro-architecture
===============================

The block is a pipeline of units that hand code blocks to each other through
SystemVerilog interfaces. A transport block enters as a descriptor, is split
into code blocks that are loaded, decoded and written out independently, and
leaves as one completion entry. Every unit has its own state and its own share
of the memory port, so a slow or broken job of one UE only ever stalls that
UE's own work.

Decoding happens in engine slices. A slice (ly_slice) is one set of context
banks (ly_ctx), one engine (ly_ldpc) and one unloader (ly_term). The large
build has two slices and the small build one, and everything around them (the
scheduler, the load path, the TB CRC and the writer) exists once. The load
path sends each column to both slices, and ly_result_mux merges what the
slices unload into one stream for ly_tbcrc and ly_wr.

.. code-block:: text

    AXI4-Lite --> ly_reg ----- settings, doorbells, counters, irq --------------------------+
                    |                                                                       |
    memory <--> ly_mem <-+- ly_jobq --> ly_sched --> ly_llrin --> ly_uci --> ly_ratercv --> ly_harq
    (AXI4 256)           |  (descriptors,  |  code blocks                    (staging)      |
                         |   UCI records)  |  abort, evict, hold                            | APP columns,
                         |                 |                                                | global context
                         |                 +--------------+---------------------------------+
                         |                                v
                         |                  +- ly_slice 0 ----------------------------+
                         |                  |  ly_ctx <--> ly_ldpc --> ly_term        |
                         |                  +- ly_slice 1 (large build) --------------+
                         |                  |  ly_ctx <--> ly_ldpc --> ly_term        |
                         |                  +-------------------+---------------------+
                         |                                      | data, status, partial CRCs
                         |                                      v
                         +- ly_harq (soft-buffer reads     ly_result_mux
                         |  and writes)                         |
                         +- ly_uci (UCI writes)                 |
                         +- ly_wr <-------- ly_tbcrc <----------+

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - State it owns
   * - ly_reg
     - AXI4-Lite registers, counters, interrupt
     - global and per-UE registers, the cycle counter
   * - ly_mem
     - arbiter of the AXI4 manager with one ID and a fixed quota per requester
     - outstanding-burst counters
   * - ly_jobq
     - round-robin descriptor fetch, validation, job tags
     - descriptor store by tag, tag free list, consumer indices
   * - ly_sched
     - code-block dispatch, staging buffers, contexts, eviction, deadlines
     - per-UE job order, context states
   * - ly_llrin
     - LLR fetch, scaling, 6-bit saturation, code-block segmentation
     - LLR read stream
   * - ly_uci
     - UCI-on-PUSCH demultiplexing: placement, the walk of the grid, UL-SCH
       extraction and the UCI writes
     - UE cursors, the classification queue, the UCI write buffer
   * - ly_ratercv
     - bit de-interleaving, circular-buffer placement, repetition
     - the staging buffers (three in the large build, two in the small)
   * - ly_harq
     - HARQ pointer table, combining, soft-buffer traffic, column assembly
     - pointer table
   * - ly_slice
     - one engine slice: the register stage of the column bus, ly_ctx, ly_ldpc
       and ly_term
     -
   * - ly_ctx
     - context banks with APP and check-node memory and saved decoder state,
       one per slice
     - APP and CN RAMs of the slice's contexts
   * - ly_ldpc
     - layered offset min-sum engine, one circulant a cycle, one per slice
     - v2c FIFO, hazard scoreboard
   * - ly_term
     - syndrome, early termination, unload, CRC24B and the partial TB CRC, one
       per slice
     -
   * - ly_result_mux
     - round-robin of whole code blocks from the slices to ly_tbcrc and ly_wr
     - the grant
   * - ly_tbcrc
     - TB CRC combined from partial CRCs in any order
     - one accumulator per job tag
   * - ly_wr
     - decoded data, status records, completions in descriptor order
     - per-UE completion order

Shared pieces are ``ly_pkg`` (widths, build parameters, records and error
codes), ``ly_bg_pkg`` (the base graphs, a generated constant table), the unit
interfaces, ``ly_fifo`` and the RAM wrappers ``ly_ram_1r1w`` and ``ly_ram_1rw``.
Layout maps every wrapper to the PDK's memory macros.

Life of a transport block
-------------------------

ly_jobq watches the producer indices. When a UE has posted a descriptor and
qualifies for a fetch (enabled, a tag free, room in its completion ring), the
descriptor is read, given a tag and validated. Every fetched descriptor is
registered with ly_wr at once, so ly_wr knows the UE's completion order before
any code block has run. Accepted jobs go on to ly_sched.

ly_sched keeps each UE's accepted jobs in descriptor order and dispatches
their code blocks one at a time. A dispatched code block takes a free staging
buffer. In the first load phase ly_llrin reads its E LLRs and
ly_ratercv places them in the staging buffer. In the second phase ly_harq
combines the staged values with the soft buffer, writes the result back to
the soft buffer and assembles the columns of the context's APP memory. The
context is taken at the start of this phase, so a context only waits on its
own load and not on the first phase.

When the load is done the context is resident and its slice's ly_ldpc decodes
it, one layer per turn, interleaved with the other resident contexts of that
slice. ly_term watches
the syndrome as layers are read and written, decides early termination, and at
the end unloads the hard decisions, checks CRC24B, computes the partial TB CRC
and produces the status. ly_result_mux passes one whole code block at a time
from the slices on. ly_tbcrc folds the partial CRCs of a job together in any
order. ly_wr writes the data and status of each code block as it finishes,
and the completion once the job is whole and every earlier job of the UE has
completed.

Memory port
-----------

All memory traffic shares one AXI4 manager with 256-bit data. ly_mem gives each
requester its own AXI ID, so responses of one requester come back in order, and
a fixed number of outstanding bursts: 16 LLR reads, 12 soft-buffer reads, 4
descriptor reads, 8 soft-buffer writes, 4 result writes and 4 UCI writes. At
600 ns of latency (200 cycles) a 16-beat burst holds its slot for about 216
cycles, so the LLR quota covers more than a beat a cycle, the soft-buffer read
quota about 0.9 beats a cycle and the soft-buffer write quota about 0.6. The
soft-buffer writes had 12 slots until the UCI writes took four of them (see
UCI demultiplexing).

Two rules keep the port free of deadlock and head-of-line blocking. A reader
asks for a burst only when it can take all of it at once, so ``RREADY`` stays
high. A writer raises ``AW`` only when the burst's data is already buffered, so
``W`` never waits on a read.

Load path
---------

LLR ``n`` of a code block belongs to row ``n mod Qm`` of the bit interleaver,
so the stream splits into Qm sub-streams that each walk the circular buffer
sequentially from their own start. ly_ratercv finds the start of each
sub-stream by a bit-serial modular reduction, which takes a few cycles per code
block and needs no divider. Each sub-stream gathers its LLRs in a one-word line
buffer, and full words queue for the staging RAM, which does one
read-modify-write with saturating addition a cycle. Results still in the
pipeline are forwarded, so two sub-streams landing in the same word (as they do
for repetition at a multiple of the word) both count. A valid bit per word
makes unwritten words read as zero, so a buffer needs no clearing.

The first phase is a pipeline over code blocks. A code block is dispatched as
soon as a staging buffer is free, and ly_llrin issues its LLR reads once every
read of the block ahead has been issued. The blocks share one AXI ID, so their
data returns in order, and ly_ratercv takes it back to back. Release 1.0
dispatched only when the first phase was idle, so every block paid the whole
memory latency before its first LLR arrived, about 510 cycles a block at 600
ns for a block near rate 0.9. That pace would leave a second engine idle. With
the pipeline the loader needs about 350 cycles a block. The second phase's 331
beats set that pace, because the LLR beats of the first phase take only about
294 cycles. The large build's third staging buffer lets one buffer be in phase
2 while two are in phase 1.

Phase 2 streams the staging buffer at 32 positions a cycle. The combined
values are written through to the soft buffer during the load rather than
after decoding, so every failed code block already has its soft buffer in
memory and no copy of the channel LLRs outlives the load. The same soft buffer
is the source when an evicted code block is loaded again, unless a write to it
failed (see ly_sched below).

4-bit soft buffers
~~~~~~~~~~~~~~~~~~

A UE in the 4-bit format keeps a sign and a 3-bit magnitude index per
position, two positions a byte, so a beat carries 64 positions and every soft
buffer takes half the beats. Only the stored copy is compressed. Combining
stays 8-bit and saturating, and the decoder gets the full 8-bit combined
values. The stream still moves 32 positions a cycle, so in the 4-bit format
ly_harq pops a return beat for every even word and keeps its upper half for the
odd word. The levels of the stored nibbles are looked up in the stage after
the return buffer, ahead of the adder. On the way out the combined word gets a
stage of its own, where 32 magnitudes are compared with the seven thresholds,
and two such words are packed into one beat. A fill that ends inside a beat
ends the write with a half beat and strobes, and the nibble beside the last
position of an odd fill is written as zero.

For example, a BG1 Zc 384 retransmission with ``L_old`` of 9,408 and
``L_new`` of 25,344 reads 147 beats and writes 396 in the 4-bit format, against
294 and 792. At 200 cycles of memory latency its phase 2 reaches load done
after 1,029 cycles in the small build and 1,020 in the large one, against
1,142 in the 8-bit format (``make test-unit-harq``).

The reader and writer count beats and know nothing of the format. ly_harq
gives them ``ceil(L / 64)`` beats in the 4-bit format, so the per-burst window
check and its proof cover either format unchanged.

The pointer table stores the format with the shape. A job in the other format
on the same process and NDI is treated like a shape change. It is new data, it
sets the flush flag and writes its buffer in its own format.

A reload in the 4-bit format would start from the quantized copy, so an
evicted block of a new-data job (combined flag 0) is loaded again from its LLRs
through phase 1. ly_harq recognizes such a reload by the format and the flag,
reads no soft buffer, streams the staged values and writes nothing. A block of
a 4-bit retransmission has no other copy, so it reloads from its soft buffer,
and ly_harq sets the reload flag in its record. An 8-bit block of new data
whose first load lost a soft-buffer write comes back through phase 1 in the
same way, with sb_lost set in its record by the scheduler. A reload from the pool owns no
staging buffer, so ly_harq ignores the deadline stop of the buffer it names.

HARQ table and job ends
~~~~~~~~~~~~~~~~~~~~~~~

ly_harq keeps the state of a job by tag. The first code block of a job that
reaches phase 2 looks up the process, and later ones take its fill lengths and
flags. Blocks of a job arrive in index order, so a gap in the indices means a
block was lost in the first load phase. The last block stores the entry once
every write of the job has returned OKAY and no block was missing or failed.

The table has a second read port for the scheduler's lookup at a job's start.
It is a copy of the RAM without the fill lengths, written with every store. A
job only starts once every earlier job on its process has completed, so the
entry read then is the one that the job's first block finds in phase 2.
ly_harq_start repeats the same compare of NDI, shape and format on the copy in
three stages, and the bound checker asserts that both lookups give the same
flush.

ly_harq never sees a code block that was lost before phase 2, so on its own it
can't tell when a job that lost its last block is over. ly_wr therefore ends
every job that was not rejected as it builds the completion entry, with the
tag, UE, process and whether any status record of the job carries an error.
The end closes the job's state in ly_harq, so the next job on that tag starts
afresh, and an error empties the process's entry. This also covers a job that
lost every code block and a resident code block stopped by its deadline. The
end comes before the completion is written and so before the tag is freed.
ly_sched holds a HARQ process busy until the tag of its job is freed, so a later
job on the process, whatever its tag, looks the process up only after the end.

For example, job A on tag 5 loads blocks 0 and 1 and loses block 2 to an LLR
read error. Job B on tag 5, a retransmission on another process, loses blocks
0 and 1. Without the end, B's block 2 would follow on A's block 1 and be taken
for A's last block. With it, B's block 2 looks up B's own process, combines
with it, and B's error leaves that process empty.

Pairing of reports and results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

ly_harq reports each first load to ly_wr once all its soft-buffer writes have
their responses, and the status record needs that report and the decode or
fail result, which can come in either order. Both sides follow one signal. When
ly_harq takes a first load at its phase-2 port, it raises a start with the
code block's tag and index, and the start opens the code block's entry in a
32-entry table in ly_wr. ly_harq sends a report for every code block it
started, whatever errors the code block meets on the way:

* an error carried in from phase 1, such as an LLR read error or a deadline,
* a soft-buffer read, write or window error in phase 2,
* a deadline at the gate, as the load is taken or while it streams.

A reload opens no entry and sends no report, because the first load of its code
block already did. In ly_wr a result whose code block has an entry waits there
for the report or completes it. A result without an entry comes from a code
block that never reached phase 2 and forms its record at once. Neither side
looks at the other's errors, so an entry can't be left open.

For example, a code block handed to phase 2 with an LLR read error from phase 1
skips its engines, opens an entry and reports without a write error. The
scheduler's fail record of the code block then completes the entry, and the
record carries LLR_READ. The writer's checker asserts that a report always
finds its entry, that a result has one exactly when the scheduler marks its
code block as loaded, that no entry outlives its job, and that a stored result
gets its report within 65,536 cycles.

A code block is open from its start until its record is formed and holds one
entry in that time. ly_wr counts open code blocks and ly_harq starts a first
load only while fewer than 32 are open, so the table never overflows. Holding
a first load back can't stall the table, because the only open code blocks
that need ly_harq to make progress are evicted ones waiting in the reload pool,
at most one per context, and a reload never waits for room.

The gate sits where ly_harq takes the phase-2 handoff. ly_sched's offer already
holds its staging buffer and context, keeps them until ly_harq hands the code
block back, and is never withdrawn. A first load held back at the gate whose
deadline passes is taken once room returns and stopped before its engines start,
with a DEADLINE result and a report, so the count comes back down. The same
happens when the deadline passes in the cycle the load is taken.

UCI demultiplexing
------------------

A UE can send its uplink control information (HARQ-ACK, CSI part 1 and CSI
part 2) on the PUSCH beside its UL-SCH. The demapper then writes the LLRs of
the whole PUSCH as one grid, with UCI REs between the UL-SCH REs symbol by
symbol, and the interface specification gives the placement. ly_uci sits
between ly_llrin and ly_ratercv and separates the two in the same pass over
the LLRs that the load makes anyway. UL-SCH LLRs go on to ly_ratercv as each
code block's E LLRs, and UCI LLRs go to memory for a UCI decoder outside the
block. ly_llrin still scales and saturates every LLR, so UCI LLRs leave in the
same 6-bit range as the rest. The scale shift comes from the job's UE_CFG
snapshot, so a codeword of CSI part 2 that spans several code blocks, or a
reload, sees one scaling. A job without UCI passes ly_uci unchanged and is read
as before.

ly_uci has four parts. The planner works out each symbol's counts and steps,
the walker classifies every RE of the grid and drives the fetch, the extractor
sorts the returned LLRs, and the UCI writer packs UCI bytes into bursts. A
cursor RAM keeps each UE's place in its grid between code blocks.

Records and validation
~~~~~~~~~~~~~~~~~~~~~~

ly_jobq reads the UCI record in two more beats on its own requester right after
the descriptor, and moves the consumer index once both are in. UCI_READ and
NO_ULSCH are checked ahead of GRAPH and the other four UCI rules after
DEADLINE_RANGE, in the existing checker. They need each hop's sums of ``M_l``,
``l1`` and ``lcsi`` from the DMRS mask (a find-first over 14 bits), and the
size of the output area. The fit conditions take the UCI-capable REs of each
hop, of each hop from its ``l1`` on and of hop 1 ahead of its ``l1``, and run
in eight sequencer steps of one add or compare each. The conditions on
``CSI1_0`` and ``CSI2_0`` against ``U(0)`` are not checked on their own,
because a count that breaks one of them also breaks the hop-1 condition of its
class. The UL-SCH rule compares ``Q`` times the UL-SCH RE count with the sum of
the E values, so it needs no divide. An accepted record is stored with its
descriptor under the job's tag, and ly_uci reads it from there by tag. A record
that software changes in memory after validation therefore never reaches the
walker.

Planner
~~~~~~~

For the symbol ahead of the walker, the planner works out the REs ``m`` and
step ``d`` of every count in placement order: class R, CSI part 1, CSI part 2
and HARQ-ACK inside the reserved set, each with its hop-0 count and then its
hop-1 count. A count takes part from its start symbol (``l1`` or ``lcsi`` of its
hop) to the grid's end, so a hop-0 count that hop 0 cannot hold goes on into
hop 1. A class's total in the symbol is the smaller of the sum of its live
remaining counts and its available REs ``a``, so the next class's ``a`` is known
without waiting for a quotient or for the split between the two counts. ``a``
is ``M_l`` for class R (from ``l1`` of hop 0 on), ``M_l`` less class R's total
for CSI part 1, ``M_l`` less CSI part 1 and, with bit 5 clear, less HARQ-ACK for
CSI part 2, and class R's total for HARQ-ACK inside the reserved set. The hop-0
count takes the smaller of its remaining REs ``r`` and ``a``, and the hop-1
count takes the rest of the total over the ``a`` REs that the hop-0 count left.
Each step ``floor(a / r)`` comes from one of eight shift-subtract dividers, one
per count, in about 12 cycles. The planner works on the next symbol while the
walker walks the current one, so the 12 cycles hide under any symbol of 12
beats or more. A shorter symbol stalls the walk by the difference, at most
about 150 cycles a job.

The planner also turns each step into what the walker compares against: the
index of the class's last member in the symbol, ``(m - 1) * d`` (shift and add
over the same cycles), a 16-bit mask of the offsets 0 to 15 that are multiples
of ``d``, and a table of the next multiple of ``d`` at or above each offset 0 to
16. The walker then needs no multiply or divide.

Walker
~~~~~~

The walker runs on positions, not data. It takes one 32-byte beat of the grid
a cycle, counted from the grid's start, and classifies every RE that has a byte
in it. At ``Q = 2`` that is up to 16 REs. At ``Q = 1`` (π/2-BPSK on one layer)
a beat holds 32 REs, and the walker takes two cycles for it at 16 REs a cycle.
REs straddle beats when ``Q`` does not divide 32, which is at ``Q`` of 3, 6,
12, 18 and 24. A straddling RE is classified in both beats, and each beat's
entry records the byte phase of its first RE.

Within a symbol, each count's members are an arithmetic progression in its own
index space. For a hop-0 count that space is the REs that the earlier classes
left, and for a hop-1 count it is what the class's hop-0 count left in turn.
The walker is therefore a pipeline of eight stages, one per count in placement
order. For example, with CSI part 1 counts of 5 and 5 over ``M = 12, 4, 12,
12`` (DMRS in symbols 0 and 2), the hop-0 count takes all 4 REs of symbol 1 and
RE 0 of symbol 3, and the hop-1 count ranks the 11 REs left in symbol 3 and
takes REs 1, 3, 5, 7 and 9. Each stage counts,
with a 16-wide prefix sum, the REs of the beat that lie in its index space and
adds the count carried from earlier beats of the symbol (a 12-bit add). It
marks an RE as its own when the RE's index lies between the class's next member
and its last one and the offset from the next member is set in the multiples
mask. The next member then moves on by the table entry of the beat's end
offset. UL-SCH is what the stages leave. With bit 5 set, an RE marked by either
HARQ-ACK stage is a reserved RE whose CSI part 2 or UL-SCH is punctured by
HARQ-ACK.

The walker counts the UL-SCH REs of the current code block. At the block's
``E_c / Q``-th UL-SCH RE it saves the cursor and ends the block's range, except
in the job's last block, whose range runs on to the grid's end so that trailing
UCI is extracted. It also counts the UCI bytes of each class in every beat, for
the fetch credit below. The class of each RE and the rank of each UL-SCH RE
are registered after the eight count stages, and a last stage compares them
with the REs left in the block, so a walk takes ten stages.

Each classified beat becomes an entry of the classification queue: a class for
each of up to 32 REs, the phase of the first RE, and where the block's range
starts and ends inside the beat, about 100 bits. The queue holds 256 entries,
the LLR requester's 16 outstanding bursts of 16 beats, so the walker can stay a
whole read window ahead and the fetch keeps its line rate.

Fetch
~~~~~

For a job with UCI, ly_llrin's fetch takes its beats from the walker instead of
from the E values. ly_llrin hands each UCI code block to ly_uci as it takes the
dispatch, and ly_uci sends back read commands, each a run of up to 16 beats
inside 4 KB counted from the beat that holds the grid's first byte. Together
they cover every memory beat that overlaps the block's range, and never a beat
past the one that holds the grid's last byte. Where a range ends inside a beat,
the next block reads that beat again, and each keeps only its own bytes through
its queue entry. The walker classifies memory beats as they are, with the
grid's first byte at its offset in the first beat, so ly_llrin sends the
returned beats on without the funnel shift. It scales and saturates them and
zeroes a beat that returned with an error, as it does today, and the error
stays with the one beat it hit.

Before it issues a burst, the fetch reserves room in the UCI write buffer for
the burst's UCI bytes, which the walker has counted. The output area has six
regions, the hop-0 and hop-1 counts of HARQ-ACK, CSI part 1 and CSI part 2,
and each has a stream of its own. A region with ``n`` bytes in the burst takes
up to ``ceil(n / 32) + 1`` entries, and a region with none can still take one,
because the block's last burst flushes the partial beat that each region
holds. The walker gives one total ``n`` over the regions, so the fetch reserves
``ceil(n / 32) + 2u - 1`` entries, the most that the ``u`` regions with a
nonzero count in the record can take sharing ``n`` bytes. A job without
hopping uses at most three regions and reserves at most ``ceil(n / 32) + 5``.
The fetch issues the burst only when the room is there. Returned LLRs then
always drain through the extractor into the UCI writer, RREADY stays high as
the port's rule requires, and where UCI is dense the fetch runs at the pace at
which the UCI writer frees entries. A CSI part 2 byte punctured by HARQ-ACK
goes to both areas (its LLR to HARQ-ACK and a zero to CSI part 2), so a burst
of 16 beats can carry 1,024 UCI bytes and needs at most 43 entries. Every
entry in the buffer is a whole beat ready to be written (see the UCI writer),
so room always comes back. A fresh block's first burst reserves ``u`` entries
more, one per region in use, for the partial beats that a deadline stop
flushes, and the block's last beat or its stop gives them back.

ly_uci sets up the next block (the record read by tag and the 16-step
division of ``E_c`` by ``Q``) while the walker is still on the block ahead.
When the deadline stops a block before ly_uci has taken its walk request,
ly_llrin withdraws the request and sends the block's tail beat with cb.uci
clear. ly_uci passes that tail on as it does for a block without UCI, behind
the blocks still in the extractor, and never sees the block otherwise, so its
range stays unwritten. A UCI tail therefore always belongs to the oldest block
that ly_uci holds, which ly_uci_top_chk asserts.

Extractor
~~~~~~~~~

The extractor pops a returned beat with its queue entry, expands the entry's RE
classes into byte masks with ``Q`` and the phase, and drops the bytes outside
the block's range. UL-SCH bytes are compacted into the code block's stream and
leave for ly_ratercv as beats of 32 LLRs counted from the block's first LLR,
which is what ly_ratercv takes today. An RE punctured by HARQ-ACK gives ``Q``
zeros there. HARQ-ACK, CSI part 1 and CSI part 2 bytes are compacted into six
region streams for the UCI writer, with zeros for a CSI part 2 RE that HARQ-ACK
punctures. The walker's byte classes name the hop of the count that placed
each UCI RE, so a class's hop-0 REs past the hop boundary and its hop-1 REs in
the same symbol go to different regions, and the area holds each count's REs
in grid order. Each compactor is a 32-byte prefix count and a byte mux, one
stage each.

The extractor also decides what a read error hits. A beat with an error fails
the code block (LLR_READ, as from ly_llrin today) only when it holds UL-SCH
bytes of the block's range. When it holds UCI bytes of the range, the job's
UCI is marked incomplete. A UCI-only beat with an error fails nothing.

The LLR requester returns data in issue order, and a block's reads are issued
only after those of the block ahead, so the extractor works on one code block
at a time and the six region streams always belong to that block.

Cursor
~~~~~~

The cursor is the walker's state at a block's last UL-SCH RE: hop, symbol, RE
index and grid offset, and each count's remaining REs and place in the symbol,
about 360 bits. The write offsets of the six UCI regions are kept per UE in
a RAM of their own, written when the UCI writer closes a block's streams. The walker saves it in the UE's entry of the cursor RAM as it
passes that RE, ahead of the returned data, together with the job tag and the
index of the next code block. The UE's next fresh code block of the job takes
it. A job's first code block starts at the grid's start from the record
instead. Because the cursor is saved on positions, the hand-over would still
hold if the one-block rule below were relaxed later.

The hand-over rests on a UE having at most one code block in its first load
phase. The dispatch's buffer check already commits a UE's next code block only
while none of its other staging buffers is in the first phase, so the rule
holds for every job, and we keep it as a stated invariant. ly_sched_dispatch_chk
asserts it at every commit, and ly_uci_chk asserts that a fresh block finds the
cursor of its own tag and index.

Each code block's start cursor travels with it, in its staging-buffer record,
its context record and, after an eviction, its reload-pool entry. ly_uci
reports the cursor to ly_sched with the staging buffer when it takes a fresh
block, well before the block's first load phase can end, and ly_sched hands it
back beside the dispatch of a reload. A
new-data block that is reloaded from its LLRs walks again from that cursor.
The reload walks only to its last UL-SCH RE, asks the fetch only for the beats
that hold its own UL-SCH LLRs (a run of UCI-only beats is passed over on
positions), reserves no room, writes no UCI and leaves the UE's cursor alone.

UCI writer
~~~~~~~~~~

The UCI writer keeps each region stream's current beat in flops, with its
address in the output area. A beat goes into the write buffer when it is full,
and the partial beat at the end of a code block's range goes in with strobes on
its own bytes. No UCI data therefore stays on chip between code blocks, and the
cursor needs only the six write offsets. The next block's first bytes of that
region go to the same beat later, under their own strobes. Finished beats leave
the six region packers one a cycle in round-robin order, and each passes
through a register on its way into the buffer. The write buffer is a
64-entry RAM of beats with strobes (2 KB, the quota's four bursts of 16 beats),
kept as one linked list per region, with an arrival stamp on each entry.

Whenever one of its four write slots is free, the writer takes the region whose
head entry is oldest and sends up to 16 of that region's entries as one burst,
as long as their addresses follow each other, they belong to one job and they
stay inside 4 KB. The data is already in the buffer, so AW never waits on W.
Sending the oldest beat first is what bounds the drain at a deadline. While
slots are scarce the entries pile up and bursts grow long, so where UCI is
dense the quota reaches its full pace of about 0.3 beats a cycle at 600 ns.

ly_uci keeps per job tag the number of buffer entries held for it, from the
fetch's reservation to the write response of the entry's burst, an error flag,
and the number of code blocks whose first load brought every beat of its range
through the extractor. ly_wr builds the completion of a job with UCI only once
its tag holds no entry, and sets UCI complete when that number equals C and the
flag is clear. A UCI write error sets the flag, and ly_uci
reports it to ly_reg, which sets IRQ_STATUS bit 2 as for result writes. ly_wr
gives ly_reg an event for counter 0x0088 when it builds a completion with UCI
present and UCI complete clear. ly_uci_chk asserts that every UCI burst lies
inside its job's output area.

When a job's deadline passes, a code block in its first load stops at once as
today. ly_uci takes the stop a cycle after ``abort_stage``, to keep it off the
paths to its ports, and drops that block's returned beats from the stop on, gives back
their reservations, closes its class streams, and does not count its range. UCI bytes of the job already in
the buffer are still written and the completion waits for them, which the
deadline bound of the interface specification covers. Code blocks that never
load leave their ranges unwritten, so the count stays below C and UCI complete
is clear.

Memory port and other units
~~~~~~~~~~~~~~~~~~~~~~~~~~~

ly_mem gets a sixth requester, the UCI writer, on ID 5, and the 16 write slots
are split into 8 for soft buffers, 4 for results and 4 for UCI. Results keep
four, because the deadline bound counts their round trips in fours. Four UCI
slots carry about 0.30 beats a cycle at 600 ns and about 0.55 at the mean
latency of the random-latency runs, against the 0.35 that the load-rate target
needs. Eight soft-buffer slots still carry about 1.1 beats a cycle at that
mean, above the one beat a cycle of a second load phase, but only 0.59 at a
fixed 600 ns, where the second load phase is then bound by them.

ly_sched's code-block record gains the UCI flag, and the start cursor sits in
side arrays beside the staging, context and pool records. ly_uci divides
``E_c`` by ``Q`` itself and takes the first block from ``cb = 0``. ly_sched_build keeps its next
LLR offsets for jobs without UCI only. ly_wr asks ly_uci about the tag when it
comes to build a UCI job's completion. While the tag is not drained it drops
the build and tries again later, and other UEs' completions go ahead. Once the
tag is drained it writes the two new bits and clears the tag's UCI state.

Reset of the one clock domain covers ly_uci as every other unit. The planner,
walker, extractor and writer state, the queue pointers, the write buffer's
lists and free list, the slot counts, the per-tag counts and the cursor valid
bits are reset. The cursor RAM, queue and write buffer keep their contents, and
nothing reads an entry that its valid bit or list says is empty.

Budgets
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Large build
     - Small build
   * - stored UCI records (356 bits a tag)
     - 45.6 kbit
     - 11.4 kbit
   * - cursors (about 200 bits a UE)
     - 13 kbit
     - 3 kbit
   * - start cursors in staging, context and pool records
     - about 4 kbit (19 records)
     - about 1 kbit (6 records)
   * - classification queue (256 entries of about 100 bits)
     - 26 kbit
     - 26 kbit
   * - UCI write buffer (64 beats with strobes)
     - 18 kbit
     - 18 kbit

UCI of 15% over three symbols fills about 60% of those symbols. For the grid to
load at 85% of line rate, the UCI writes must then carry about 0.35 beats a
cycle. Four slots carry about 0.55 at the mean latency of the random-latency
runs, which meets the target case with margin, and about 0.30 at a fixed 600
ns, where the same grid would load at about 80%. A symbol full of UCI loads at
the quota's pace, about 0.30 beats a cycle at 600 ns. The walker's stages are
prefix counts, compares against each class's next and last positions and one
12-bit add, each inside one stage.

Decoding
--------

A context bank holds an APP RAM (68 columns times the passes, lanes times 8
bits a word) and a CN RAM (46 layers times the passes, lanes times 34 bits a
word for min1, min2, the index of min1 and 19 signs), plus the saved decoder
state of its code block. A bank belongs to exactly one of the loader, the
engine and the unloader at a time.

The APP RAM is two-port, because the loader, the engine's reads and its
write-backs meet in the same cycles. The CN RAM sees one read and one write per
layer pass, so it is one-port and built from the platform's 64-word SRAM macros
of 256 bits. A read always takes the port. A write that meets a read of its
bank, or meets the queued write of its bank, waits in a one-record queue in
front of the CN RAMs and goes in at the bank's next cycle without a read. One
record serves every bank of a slice, because a bank's reads are at least a pass
apart, so a queued write always drains in the next cycle. A record is read
again only a whole iteration of its context after its write (at least 36 cycles
after its read in BG2, against at most 27 cycles from its read to its write),
so a read never meets a queued write of its own word. The bank checker asserts
both facts in every simulation, and the bank proof takes them as the engine's
rules.

.. list-table:: RAM macros of the context banks (``LY_RAM_MACROS``)
   :header-rows: 1

   * - Build
     - APP RAM per bank
     - CN RAM per bank
     - Banks
     - Macros
   * - small
     - 60 ``fakeregfile_64x64`` (5 rows of 12)
     - 39 ``fakeram7_64x256`` (3 rows of 13)
     - 2
     - 198
   * - large
     - 96 ``fakeregfile_64x64`` (2 rows of 48)
     - 51 ``fakeram7_64x256``
     - 8 (two slices of 4)
     - 1,176

With two-port register files for the CN RAMs as well, the small build's banks
held 426 macros and the large build's 2,400.

ly_ldpc issues one circulant (one column of one layer and pass) a cycle. The
shift for ``Zc = a * 2^j`` is computed from the base graph's value ``V`` as
``((V >> j) mod a) << j`` plus the low ``j`` bits of ``V``, using a small table
for the mod. A pipeline reads the APP word, rotates it, subtracts the old check
message, finds the two minima and the signs, and writes back the new APP word
once the layer's check record is known. The engine switches context at every
layer boundary, round-robin over the ready resident contexts. A scoreboard per
context marks APP words with a write-back pending, and an issue that would
read one stalls, so the result is exactly that of sequential layered decoding.

Two things keep those stalls short when only two contexts share the engine.
The generated base-graph table orders the edges of each row so that columns
written by the previous row are read late and columns read by the next row are
written back early. The order of a row's edges does not change its arithmetic.
A context whose next row shares no column with the row it just took keeps the
engine for one more layer, because that layer can issue at once while the other
context may still wait. The engine also knows whether each context's next
layer would stall, which the engine share uses (see the held context below).

The prediction rests on the fixed timing of the write-back. It never stalls,
reads the stored edges in issue order, one a cycle, and may start on a pass
once the pass's record is stored, four cycles after its last edge issues. So
as soon as a pass's last edge issues we know the cycle in which the write-back
will read it. One counter (``wb_horizon``) counts down to the read of the
newest pass's last edge, and each context keeps the same count for its three
newest layers (``lag``, ``lag2`` and ``lag3``). Three are enough, because a
context is ready only while fewer than four of its layers are in flight, and
its write-back layers leave with their last write in the order they were
picked. A read-only layer leaves as soon as it is accumulated, so early in the
read-only pass the last write-back layer can be in flight without being among
the three. The flag is then set until that layer has left. A layer that has
been picked but has not issued its last edge yet holds an estimate that assumes
it issues without a stall. The estimate counts down only while the front end
advances, and the exact count replaces it when the last edge issues.

The next layer reads its edge ``k`` in stage D seven cycles after its pick.
The earlier layer wrote the same column as its edge ``j`` of ``n``, which the
write-back reads ``n - 1 - j`` cycles before that layer's last edge and writes
three cycles later. The next layer therefore stalls when ``lag`` reaches
``4 + k + (n - 1 - j)`` for any column the two rows share. The least
``k + (n - 1 - j)`` of two rows is their column gap. The engine builds gap
tables from the base-graph tables at elaboration, for row ``r`` after rows
``r - 1``, ``r - 2`` and ``r - 3``, and for rows 0, 1 and 2 after each row
that can end an iteration. For example, BG1 rows 1 and 2 both start with
column 0, which gives a gap of 18, so row 2 stalls if the write-back reads the
last edge of row 1 22 or more cycles after row 2 is picked. The layer three
back matters where short rows follow each other, as in the last rows of BG2.
BG2 row 39 shares a column only with row 36, at a gap of 2. The comparison is
registered, and the pick reads one flag per context.

The prediction can be wrong in a few cases. An estimate leaves out the passes
still ahead of its layer in the front end and comes out early when they back up
the write-back, and with passes (the small build) the earlier layer's last pass
is taken against the next layer's first, since which word a pass reads depends
on the shift. A wrong prediction costs cycles, not results, because the
scoreboard still holds back every read of a pending word. The engine's checker
asserts the part that is exact in every simulation. The exact count replaces a
tracked layer's estimate in the cycle after its last edge issues, and a layer
picked with its flag clear once all three tracked layers have their exact
counts never stalls. It also asserts that a context keeps the engine for a
second layer only when that layer shares no column with the one before.

A held context (see below) gets a turn only when no context that isn't held is
ready, or when every such context's next layer would stall and its own would
not. Among held contexts one whose layer would not stall goes first. A context
that isn't held is otherwise picked even when its layer will stall, because
passing its turn on would put two dependent layers of the other context back to
back, and their gap is the longest of all.

The write-back path never stalls and drains one edge a cycle, so at most one
row's edges (19) plus four are outstanding, well inside the 32-entry message
FIFO. The engine's checker asserts this bound and the two facts it rests on in
every simulation.

For Zc above the lane count (the small build), a column is split into F = 2, 3
or 4 passes by interleaving: pass ``f`` holds positions ``f``, ``f + F`` and so
on. A shift by ``s`` maps pass ``f`` to pass ``(f + s) mod F`` with a cyclic
shift inside ``Zc / F`` lanes, so every pass reads one APP word and the rows of
a pass are independent of the other passes.

Engine slices
-------------

Each slice owns CONTEXTS banks, four in the large build and two in the small.
Outside the slices a context is known by its global number, ``slice *
CONTEXTS + bank``, so context 5 of the large build is bank 1 of slice 1. The
scheduler keeps the state of every global context, and every message between
the scheduler, the load path and the slices (abort, evict, hold, release,
resident and the layer reports) carries the global number. The engine's pick,
its hazard scoreboard, the hold and the stop at a layer boundary stay inside
the slice, so a held context only gives its turns to the other contexts of its
own slice.

A code block that starts its second load phase takes a free context on the
slice with fewer contexts in use (reserved, loading, resident or unloading),
and on a tie on the slice that was not picked last. Counting a reservation as
in use matters because the reserved context is the next one loaded, and with
equal counts the picked slice then always has a free context when any slice
has one. An evicted code block is reloaded into any free context, on either
slice. The waiting rule counts the contexts of both slices, and the eviction
picks its victim among all of them.

ly_harq assembles each APP column once and sends it with the global context
number. Each slice registers the column word at its input and writes it only
when the number names one of its banks. The wide column bus therefore has a
register stage at each slice, so the two slices can be placed apart. The
end-of-load marker passes through the same register stage as the columns, and
a bank goes to its engine only after the slice has written the last column.
Without that, the last column of a block for context 5 could still sit in
slice 1's register when ly_harq hands the block back, the scheduler would make
context 5 resident in the next cycle, and the column would be dropped or
written into a bank that the engine already owns. ly_slice_chk asserts that no
loader write reaches a bank that the loader does not own.

Each slice unloads its own finished contexts through its own ly_term.
ly_result_mux grants one whole code block at a time, round-robin between the
slices, and holds the grant until that block's last data beat, its status and
its partial CRC have passed, in whatever order they come. The streams of two
code blocks never interleave, and a slice that is not granted keeps its
context in the unloading state. ly_tbcrc and ly_wr still see one stream, so
code blocks of one job can finish in any order as before. With one slice the
arbiter passes the streams straight through.

Each slice reports the layers it starts with the global context number and
the cost. The two reports can come in the same cycle and can charge the same
UE, so ly_sched_share adds both to the UE's counter in one update. The
quantum stays in circulants per unit of weight, and a refill comes once every
backlogged UE has used its credit on either slice. The four utilization
counters exist per slice, and lane utilization is counted per slice over the
cycles in which that slice has two or more resident contexts.

Scheduling and isolation
------------------------

ly_sched shares the engine slices among UEs by deficit round-robin over engine
cycles. Every UE has a signed credit counter, counted in circulants, where one
circulant is one cycle of an engine's issue. Each slice reports each layer it
starts together with its context and its cost, the circulants of the layer's
row times its passes. The scheduler charges that cost to the UE holding the
context, whether the layer was taken in the UE's own turn or in a turn nobody
else could use. When some UE is backlogged and no backlogged UE has credit
left, every counter is refilled by the UE's weight times a quantum of 512
circulants in the large build and 2,048 in the small build. That is about 32
layers of a BG1 code block near rate 0.9 at Zc 384, which takes four passes a
layer in the small build. A UE is backlogged while it has
a job in the scheduler: a queued job, a staging buffer, a context or an evicted
code block waiting for its reload. A counter never goes above one refill, so
a UE can't save credit up, and debt beyond two refills is dropped, so a UE that
filled the engine's idle turns for a long time isn't shut out for as long
afterwards. The counter of a UE that isn't backlogged is kept at zero or below.

A UE is in credit while its counter is zero or above, and credit steers four
decisions:

* Dispatch takes UEs in credit first, then those holding the fewest contexts
  and staging buffers, then round-robin. A UE out of credit is not dispatched
  at all while a UE in credit has a code block ready, unless a context is
  already reserved for it.
* A free context is reserved first for a UE in credit that has a code block in
  a staging buffer or the reload pool. Otherwise it goes round-robin to a
  waiting UE. A UE out of credit that only has a code block ready for dispatch
  gets one only while no UE in credit waits. It is then dispatched after the
  UEs in credit, and its context is held once it is loaded. Leaving it without
  a context would keep the context idle, and its wait would evict another UE's
  work under the waiting rule.
* A UE out of credit takes a free context for its second load phase only while
  no UE in credit has a code block in a staging buffer or the reload pool and
  no context.
* The contexts of UEs out of credit are held. A slice's engine gives a held
  context a layer turn only when no context of that slice that isn't held is
  ready, so held contexts still fill the engine's idle turns. A context being
  stopped for its deadline or for an eviction is never held.

The hold is what makes the share hold for a UE whose code blocks run to the
iteration cap. Such a UE keeps its context for a whole decode, so dispatch
order alone would still give it one layer in every round of the engine, which
is half of the engine in the small build. For example, with three UEs decoding
AWGN and one decoding noise, all of weight 1, each gets one quantum of engine
cycles per refill. Once the noise UE has used its quantum it only runs when the
other context is between layers or loading, and when its code block ends it
gets no context back until the other three have used their credit as well.

The dispatch rule matters most in the large build, where the second load
phase rather than the engine sets the pace for code blocks near rate 0.9.
There the engine has turns to spare, held contexts take them, and the weights
only act through the order in which code blocks enter the load path. Leaving a
staging buffer empty for a moment while the UE in credit finishes its first
phase costs little, because the first phase is a single unit and is busy with
that UE's code block anyway.

Charging circulants rather than layers matters once UEs send different code
blocks. A BG1 layer at rate 0.9 has about 16 circulants and one at rate 1/3
about 7, and in the small build a Zc 384 layer takes four passes against one
at Zc 96. Counted in layers, three UEs at rate 1/3 beside a noise UE at rate
0.9 would keep only about 57% of the engine. The cost is at most 19 circulants
times 4 passes. ly_ldpc sends the report a cycle after the generator takes the
layer and computes the cost from the generator's row bounds and fold, so the
pick gets no deeper. The charge leaves out the cycles a layer stalls for a
write-back, which are the same for every UE on average.

Eviction is not used for the share. An evicted code block starts its decode
again from the soft buffer, so a UE at the cap that was evicted for its share
could lose its work every time. Eviction enforces the waiting rule only. When
a UE starts waiting and no context is free while another UE holds more than
one, the most recently loaded context of the UE holding the most is evicted at
its next layer boundary and later reloaded from its soft buffer. A UE out of
credit that waits counts like any other here, and since a second context is
only given while no UE without a context has a code block ready, staged or
evicted, credit never lets one UE hold two contexts beside a waiting UE.

A UE only waits when an eviction could help it. Its code block must have
finished the first load phase (or sit in the reload pool) with no context free
to it, or it must lack a staging buffer while every buffer is stuck. A UE whose
next code block is still in its first phase does not wait, but if it has more
code blocks ready it still keeps other UEs from taking a second context. For
example, with four UEs on the eight contexts of the large build, a UE whose
only context just ended usually has its next block in the first phase.
Counting that as a wait would evict another UE's newest context after 400
cycles, throw away its decode and hold the second load phase for about 500
cycles for the reload, while a context is free all along.

In the 4-bit format the soft buffer holds only the quantized copy, so an
evicted block of a job that was new data is not reloaded from it. Its pool
entry stays out of the choice of candidates for a context. It takes a staging
buffer ahead of its UE's next code block instead, with its pool record marked
as a reload, and goes through both load phases again, reading its LLRs and no
soft buffer. Until then its UE counts as having a code block ready for
dispatch. Only phase 2 knows whether a job combined, so ly_sched_ctx copies the
combined flag into the context's record at the end of each second load phase.
An evicted block of a 4-bit retransmission reloads from the pool as in the
8-bit format.

A failed soft-buffer write leaves a buffer that can't give the code block its
values again. The write responses of a block come back well after its load
ends, so an eviction or a reload can be due before we know. ly_sched therefore
watches the reports that ly_harq sends to ly_wr, and ly_sched_ctx keeps each
first load's report open in its context and pool entry until the report
arrives. A failed write sets sb_lost in the record.

* A block of new data is evicted as usual. Its pool entry takes no context
  before the report, and after a failed write it becomes a refill through
  phase 1, since its LLRs give the same values again.
* A combined block has no copy but its soft buffer, so it is pinned: it is
  not evicted while its report is open or after a failed write. The eviction
  takes the newest context that isn't pinned, and ly_sched_view picks the
  victim only among UEs that hold such a context. A UE whose every context is
  pinned is passed over, so another UE holding two gives one back even when
  the pinned UE holds more. A pinned context still counts towards its UE's
  holding. When no UE with two contexts has one that isn't pinned, a waiting
  UE waits until a pinned block ends or its report comes.

For example, UE 0 holds every context with 8-bit blocks of new data whose
writes all returned SLVERR, and UE 1 posts a job. The newest block of UE 0 is
evicted, waits in the pool for its report, and then goes through both load
phases again from its LLRs, so it decodes as it would have without eviction
and its record carries SB_WRITE. Had the blocks been combined, none would be
evicted and UE 1 would wait for the first of them to end.

The waiting rule can also jam every staging buffer. If each holds a staged
block of a UE that already has a context, none of these blocks may take a free
context while a UE without a context has a block ready, and such a UE without a
buffer never gets one, so it waits. ly_sched_ctx then moves the staged block of
the UE holding the fewest contexts into the idle context (a free one, or one
reserved for a UE without a buffer) and owes the freed buffer to the waiting
UEs, which take it ahead of the usual dispatch order. We only do this while
every wait is younger than 256 cycles, because the moved block's UE may now
hold two contexts beside a waiting UE, and the normal eviction has to take one
back inside the window of every wait. The price is an eviction per move.

A UE in credit is dispatched within the dispatch bound of the specification,
which counts dispatches of other UEs and does not depend on the weights. A UE
out of credit that holds no context is charged nothing, so it is back in credit
after at most two refills. A refill comes once every backlogged UE in credit
has used its credit, which those UEs do soon since they come first for
dispatch, contexts and engine turns. Deadlines are tracked per job against the
cycle counter and take effect whatever the credit. A job is not started while
an earlier job of the same HARQ process is unfinished, which keeps the pointer
table current.

The scheduler is split along its state. ly_sched_jobs holds the per-UE job
queues and heads, the tag table and the deadline scan. ly_sched_dispatch picks
and builds the dispatched code blocks. ly_sched_buf keeps the staging buffers
and the order in which their blocks finished the first phase. ly_sched_view
keeps the registered per-UE view of what each UE holds over every slice.
ly_sched_ctx owns the global contexts and the reload pool, with the phase-2
start, the choice of slice, reservations and eviction. ly_sched_fail queues the
records of code blocks that end in an error or at their deadline.
ly_sched_share holds the credit counters and drives the hold. ly_sched connects
them by name, and each has its own bound checker.

A fail record has zero iterations, weight 0xFFFF and its pass, CRC24B,
combined and reload bits clear. At a job's first head action (a dispatch or
a deadline step) ly_sched_jobs reads the job's shape from a small per-tag RAM
and sends it to ly_harq, which answers with the job's flush flag five cycles
after the action. ly_sched_fail keeps the answer per tag and clears it when a
new job takes the tag. A deadline step can form a record in the cycle of the
action itself, so the flag is added as a record leaves the fail queue, and a
record whose job has no answer yet waits at the head of the queue. The
unloader clears the same bits as the fail records when a code block ends with
zero iterations, for example when the deadline stop reaches it during its
reload.

Counter 0x0058 is counted by ly_wr, which forms every status record one a
cycle, once for each record whose error is DEADLINE. The scheduler's stop
request is not counted, because the engine takes it only at a layer boundary
and the code block can end early or at its cap before that.

Two places keep their arithmetic short for timing. ly_sched_build does not
multiply the code-block index by E and by the soft-buffer stride behind the
job-table read. A UE's code blocks leave one job after another in code-block
order, so the builder keeps the next LLR and soft-buffer offsets of every UE
and adds the block's E and stride to them as it builds each block, starting
from zero at code block 0. The stride comes from one function of the job's
``Ncb``, which is the only place a per-job soft-buffer format has to change.
ly_sched_share sums the refill and the charges of both slices into a
registered step per UE, so the counter update is one add and its clamp. A
charge then reaches the counter three cycles after the slice reports its
layer.

ly_sched_ctx takes its decisions in two stages, because the pick over every
candidate and context is too long to also drive the context writes. In the
first cycle the phase-2 start picks its winner (candidate, context, buffer
and record) from the current state, or a reservation picks its free context,
and the pick is registered. In the next cycle the pick is committed if its pool
entry or staged buffer is still there and unexpired and its context is still
free or still reserved for the same UE, and dropped otherwise. An eviction is
picked and committed the same way, and dropped if its context was released or
stopped meanwhile or its UE no longer holds two loaded contexts. While a pick
waits, no other pick is made, so only an expiry can drop a start in practice,
and a release never delays it. Each start therefore
costs one cycle more, which is small against a second load phase of hundreds
of cycles.

The expired flag of every context and pool entry is a register of its own
instead of a lookup of the job unit's per-tag flag by the stored tag. It is
loaded with the record and follows the job unit's changes of that tag: a new
job clears it, the deadline scan sets it and a freed tag clears it. A record
written in the cycle its tag expires therefore starts out expired. The
scheduler's checker compares every flag with the lookup it replaces.

The dispatch commit drives the head, tag and staging-buffer writes of every
UE, so it is decided on registered state only. In the pick cycle
ly_sched_dispatch works out for the picked UE whether its head is ready and
in the deadline scan, its first unexpired refill entry in the reload pool,
whether any other pool entry or an eviction written in that cycle holds it
back, and the buffer check. The buffer check reads the staging buffers' states
of the next cycle, which ly_sched_buf already works out, because only a
commit can change them in other ways and no commit falls in a pick cycle. The
commit then checks only that the scan did not expire the head, that the
refill entry is still valid and unexpired and that no other refill entry of
the UE expired. A change since the pick can only drop the commit, and the UE
is then picked again a few cycles later. The refill record, the build's
code-block record and its buffer are loaded on every commit try, not on the
commit, which keeps several hundred enables off the commit's path. A dropped
try leaves them unread, because only the stages after the commit use them.
For the same reason a deadline fail step waits out every commit try, and a
tag is marked started a cycle after its commit. The round-robin pointer moves
only on commits. It is loaded a cycle after the commit, while the next pick is
still held, so a dropped commit keeps its UE's turn and nothing is added to
the pick's path. A commit that does take place agrees with
a search of the pool and buffers in its own cycle. The dispatch checker
compares every commit with that search. The pick itself finds the lowest
matching UE at or above the round-robin pointer with a tree of lowest-set-bit
steps, six levels deep for 64 UEs, instead of a scan over the UEs.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Item
     - Large build
     - Small build
   * - engine cycles per code block (BG1, Zc 384, rate 0.9, 4 iterations, 85% issue)
     - about 370
     - about 1,490
   * - engine-bound throughput of one slice
     - about 7.5 Gb/s
     - about 1.9 Gb/s
   * - loader cycles a code block at 600 ns, first phase pipelined
     - about 350
     - about 500
   * - engine cycles a code block at the cap of 8 (711 circulants, 90% issue)
     - about 790 a slice
     - about 3,160
   * - APP and CN RAM per context
     - 209 kbit and 601 kbit
     - 209 kbit and 601 kbit
   * - staging buffers
     - 609 kbit (three)
     - 406 kbit (two)

A BG1 code block at rate 0.9 that stops at the cap of 8 runs 8 iterations and
the read-only pass, 9 times 79 = 711 circulants. In the large build one engine
is then the limit at about 790 cycles a block. Two slices need about 395, and
the loader about 350, so the ratio of two slices to one is near 2 against the
1.7 required. The small build keeps two staging buffers and gets the same
pipelined first phase.

A block takes about 294 beats of LLR reads and 331 beats of soft-buffer writes,
which fill about 60% of the read channel and 66% of the write channel at one
block every 500 cycles. At rate 1/3 the soft-buffer write quota (8 bursts of
16 beats per 216 cycles at 600 ns, about 0.59 beats a cycle) holds two slices
to about 2.1 Gb/s at that latency, against 3.1 Gb/s with the 12 slots it had
before UCI. The result arbiter carries about 33 beats a code block and is never
the limit.

These are planning figures. Measured figures are in the README with the make
target that measured them.
