Longyan-LDPC micro-architecture
===============================

The block is a pipeline of units that hand code blocks to each other through
SystemVerilog interfaces. A transport block enters as a descriptor, is split
into code blocks that are loaded, decoded and written out independently, and
leaves as one completion entry. Every unit has its own state and its own slice
of the memory port, so a slow or broken job of one UE only ever stalls that
UE's own work.

.. code-block:: text

    AXI4-Lite --> ly_reg ----- settings, doorbells, counters, irq ---------------+
                    |                                                            |
    memory <--> ly_mem <-+- ly_jobq --> ly_sched --> ly_llrin --> ly_ratercv --> ly_harq
    (AXI4 256)           |  (descriptors)  |  code blocks          (staging)      | APP columns
                         |                 |  abort, evict                        v
                         |                 +------------------> ly_ctx <--> ly_ldpc --> ly_term
                         |                                     (banks)    (engine)       |
                         +- ly_harq (soft-buffer reads and writes)                       | data, status
                         +- ly_wr <-------------- ly_tbcrc <-----------------------------+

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
   * - ly_ratercv
     - bit de-interleaving, circular-buffer placement, repetition
     - two staging buffers
   * - ly_harq
     - HARQ pointer table, combining, soft-buffer traffic, column assembly
     - pointer table
   * - ly_ctx
     - context banks with APP and check-node memory and saved decoder state
     - APP and CN RAMs of every context
   * - ly_ldpc
     - layered offset min-sum engine, one circulant a cycle
     - v2c FIFO, hazard scoreboard
   * - ly_term
     - syndrome, early termination, unload, CRC24B and the partial TB CRC
     -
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
their code blocks one at a time. A dispatched code block takes one of the two
staging buffers. In the first load phase ly_llrin reads its E LLRs and
ly_ratercv places them in the staging buffer. In the second phase ly_harq
combines the staged values with the soft buffer, writes the result back to
the soft buffer and assembles the columns of the context's APP memory. The
context is taken at the start of this phase, so a context only waits on its
own load and not on the first phase.

When the load is done the context is resident and ly_ldpc decodes it, one
layer per turn, interleaved with the other resident contexts. ly_term watches
the syndrome as layers are read and written, decides early termination, and at
the end unloads the hard decisions, checks CRC24B, computes the partial TB CRC
and produces the status. ly_tbcrc folds the partial CRCs of a job together in
any order. ly_wr writes the data and status of each code block as it finishes,
and the completion once the job is whole and every earlier job of the UE has
completed.

Memory port
-----------

All memory traffic shares one AXI4 manager with 256-bit data. ly_mem gives each
requester its own AXI ID, so responses of one requester come back in order, and
a fixed number of outstanding bursts: 16 LLR reads, 12 soft-buffer reads, 4
descriptor reads, 12 soft-buffer writes and 4 result writes. At 600 ns of
latency (200 cycles) a 16-beat burst holds its slot for about 216 cycles, so
the LLR quota covers more than a beat a cycle and the soft-buffer quotas about
0.9 beats a cycle each.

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

Phase 2 streams the staging buffer at 32 positions a cycle. The combined
values are written through to the soft buffer during the load rather than
after decoding, so every failed code block already has its soft buffer in
memory and no copy of the channel LLRs outlives the load. The same soft buffer
is the source when an evicted code block is loaded again.

Decoding
--------

A context bank holds an APP RAM (68 columns times the passes, lanes times 8
bits a word) and a CN RAM (46 layers times the passes, lanes times 34 bits a
word for min1, min2, the index of min1 and 19 signs), plus the saved decoder
state of its code block. A bank belongs to exactly one of the loader, the
engine and the unloader at a time.

ly_ldpc issues one circulant (one column of one layer and pass) a cycle. The
shift for ``Zc = a * 2^j`` is computed from the base graph's value ``V`` as
``((V >> j) mod a) << j`` plus the low ``j`` bits of ``V``, using a small table
for the mod. A pipeline reads the APP word, rotates it, subtracts the old check
message, finds the two minima and the signs, and writes back the new APP word
once the layer's check record is known. The engine switches context at every
layer boundary, round-robin over the ready resident contexts. A scoreboard per
context marks APP words with a write-back pending, and an issue that would
read one picks another context or stalls, so the result is exactly that of
sequential layered decoding.

For Zc above the lane count (the small build), a column is split into F = 2, 3
or 4 passes by interleaving: pass ``f`` holds positions ``f``, ``f + F`` and so
on. A shift by ``s`` maps pass ``f`` to pass ``(f + s) mod F`` with a cyclic
shift inside ``Zc / F`` lanes, so every pass reads one APP word and the rows of
a pass are independent of the other passes.

Scheduling and isolation
------------------------

ly_sched picks among UEs with a code block ready, first those holding the
fewest contexts and staging buffers, then by weighted round-robin. When a UE
starts waiting and no context is free while another UE holds more than one,
the most recently loaded context of the UE holding the most is evicted at its
next layer boundary and later reloaded from its soft buffer. Deadlines are
tracked per job against the cycle counter. A job is not started while an
earlier job of the same HARQ process is unfinished, which keeps the pointer
table current.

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
   * - engine-bound throughput
     - about 7.5 Gb/s
     - about 1.9 Gb/s
   * - load phases at 600 ns, each, overlapped
     - about 500 cycles
     - about 500 cycles
   * - APP and CN RAM per context
     - 209 kbit and 601 kbit
     - 209 kbit and 601 kbit
   * - staging buffers
     - 406 kbit
     - 406 kbit

These are planning figures. Measured figures are in the README with the make
target that measured them.
