Longyan-LDPC interface specification
=====================================

Longyan-LDPC decodes the 5G NR uplink shared channel for many UEs. Software
places one descriptor per transport block in a ring per UE and writes the UE's
producer index. The block fetches the descriptor, reads the LLRs and the HARQ
soft buffer, decodes every code block, and writes the decoded bytes, one status
record per code block, the updated soft buffer and one completion entry per
transport block back to memory. This document states everything that can be
seen at the ports and registers. Where it gives a number or rule, the
testbench and the reference model use exactly that.

Every build comes from the same RTL. Code blocks are decoded by one or two
engine slices, each with its own contexts, behind one scheduler, one load path
and one result writer. The small build is selected with the ``LY_SMALL``
define. The large build with ``LY_ONE_ENGINE`` is not shipped. It is the
reference for the second slice's gain, so it must build and pass its tests
like the other two.

.. list-table:: Builds
   :header-rows: 1

   * - Build
     - Define
     - Lanes
     - Engine slices
     - Contexts per slice
     - Contexts in all
     - Staging buffers
     - UEs
     - Job tags
     - Passes per layer for Zc above the lanes
   * - large
     -
     - 384
     - 2
     - 4
     - 8
     - 3
     - 64
     - 128
     - none (every Zc fits)
   * - large, one engine
     - ``LY_ONE_ENGINE``
     - 384
     - 1
     - 4
     - 4
     - 3
     - 64
     - 128
     - none
   * - small
     - ``LY_SMALL``
     - 96
     - 1
     - 2
     - 2
     - 2
     - 16
     - 32
     - 2, 3 or 4

A reduced small build (``LY_REDUCED`` with ``LY_SMALL``) of one context, four
UEs and eight job tags serves only the layout of the whole top. It is not in
the test list.

Ports
-----

All ports belong to one clock, ``clk`` (333 MHz). ``rst_n`` is a synchronous,
active-low reset. The register port is an AXI4-Lite subordinate and the memory
port an AXI4 manager. Signals not listed (cache, protection, QoS, user) are not
present and the interconnect must tie them.

.. list-table:: Ports of ``ly_top``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - register write address handshake
   * - ``s_axil_awaddr``
     - in
     - 16
     - register byte address
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - register write data handshake
   * - ``s_axil_wdata``, ``s_axil_wstrb``
     - in
     - 32, 4
     - write data and byte strobes
   * - ``s_axil_bvalid``, ``s_axil_bready``, ``s_axil_bresp``
     - out, in, out
     - 1, 1, 2
     - write response, always OKAY
   * - ``s_axil_arvalid``, ``s_axil_arready``, ``s_axil_araddr``
     - in, out, in
     - 1, 1, 16
     - register read address
   * - ``s_axil_rvalid``, ``s_axil_rready``, ``s_axil_rdata``, ``s_axil_rresp``
     - out, in, out, out
     - 1, 1, 32, 2
     - read data, always OKAY
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1
     - write address handshake
   * - ``m_axi_awid``, ``m_axi_awaddr``, ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``
     - out
     - 4, 40, 8, 3, 2
     - write burst, INCR, size 32 bytes
   * - ``m_axi_wvalid``, ``m_axi_wready``
     - out, in
     - 1
     - write data handshake
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - out
     - 256, 32, 1
     - write data
   * - ``m_axi_bvalid``, ``m_axi_bready``, ``m_axi_bid``, ``m_axi_bresp``
     - in, out, in, in
     - 1, 1, 4, 2
     - write response
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1
     - read address handshake
   * - ``m_axi_arid``, ``m_axi_araddr``, ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``
     - out
     - 4, 40, 8, 3, 2
     - read burst, INCR, size 32 bytes
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1
     - read data handshake
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in
     - 4, 256, 2, 1
     - read data
   * - ``irq``
     - out
     - 1
     - level interrupt

Memory port
~~~~~~~~~~~

The manager uses one AXI ID per requester, and responses of one ID must return
in order. Bursts are INCR with ``AxSIZE`` 5 (32 bytes), at most 16 beats, and
never cross a 4 KB boundary. ``m_axi_rready`` and ``m_axi_bready`` are held
high out of reset. A write burst's ``AW`` is issued only once all its data is
inside the block, so ``W`` never waits on a read.

.. list-table:: Requesters on the manager port
   :header-rows: 1

   * - ID
     - Requester
     - Direction
     - Outstanding bursts at most
   * - 0
     - descriptors and UCI records
     - read
     - 4
   * - 1
     - LLRs
     - read
     - 16
   * - 2
     - soft buffers
     - read
     - 12
   * - 3
     - soft buffers
     - write
     - 8
   * - 4
     - decoded data, status records, completions
     - write
     - 4
   * - 5
     - UCI output
     - write
     - 4

At most 32 reads and 16 writes are outstanding in total. ``SLVERR`` and
``DECERR`` are handled as described under Error codes. ``EXOKAY`` counts as
``OKAY``.

The 16 writes are split so that UCI gets four of its own. The result writer
keeps four, because the deadline bound counts its round trips in fours. Four
UCI bursts carry about 0.30 beats a cycle at 600 ns and about 0.55 at the mean
latency of the random runs up to 600 ns, against the 0.35 that the UCI load
rate below needs. The soft-buffer writes give up four. Eight of them carry
about 0.59 beats a cycle at 600 ns and about 1.1 at the mean latency of those
runs, above the one beat a cycle that a second load phase writes. At a fixed
600 ns the second load phase is therefore bound by this quota.

Reset
~~~~~

There is one clock domain, so one reset covers the whole block. While
``rst_n`` is low, every valid and ready output of both ports is low and no
transfer is accepted, and all control state returns to its reset value: ring
indices, job tags, the HARQ pointer table, context states and counters. RAM
contents are not cleared and are never used after a reset without being
written first. The UCI state (the cursors of the UEs, the queue of classified
beats and the UCI write buffer) is empty after reset, so no UCI byte of a job
that was in flight is written afterwards. The memory subsystem behind the
manager port must be reset with the block, because bursts in flight at reset
are abandoned. In the first cycle
after ``rst_n`` rises both ports accept transfers normally.

Registers
---------

Registers are 32 bits wide at byte addresses. Reads of undefined addresses
return zero, writes to them are ignored, and every response is OKAY. Write
strobes are honoured. Fields not listed read as zero.

.. list-table:: Global registers
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x4C590100
     - block identifier and version
   * - 0x0004
     - BUILD
     - RO
     - build
     - [15:0] lanes, [19:16] contexts per slice, [23:20] engine slices, [31:24] UEs
   * - 0x0008
     - CTRL
     - RW
     - 0
     - [0] enable: descriptors are fetched only while set
   * - 0x000C
     - STATUS
     - RO
     - 1
     - [0] idle: no job tag is held
   * - 0x0010
     - CYCLE_LO
     - RO
     - 0
     - cycle counter bits [31:0], and a read latches bits [63:32]
   * - 0x0014
     - CYCLE_HI
     - RO
     - 0
     - cycle counter bits [63:32] latched by the last CYCLE_LO read
   * - 0x0018
     - DEADLINE_HORIZON
     - RW
     - 0x40000000
     - largest accepted distance of a deadline ahead of the counter, unsigned
   * - 0x0020
     - IRQ_STATUS
     - RO, W1C
     - 0
     - [0] CPL (RO), [1] CPL_WRITE_ERR, [2] RESULT_WRITE_ERR, [3] REJECT, [4] MEM_ERR
   * - 0x0024
     - IRQ_ENABLE
     - RW
     - 0
     - same bit positions as IRQ_STATUS
   * - 0x0028
     - CPL_ERR
     - RO
     - 0
     - [0] valid, [13:8] UE, [31:16] descriptor ring slot of the job whose completion write failed, for
       the last such write
   * - 0x0030
     - CPL_PENDING_0
     - RO
     - 0
     - bit u set when UE u (0 to 31) is enabled and has unread completions
   * - 0x0034
     - CPL_PENDING_1
     - RO
     - 0
     - the same for UEs 32 to 63
   * - 0x0040 to 0x0088
     - counters
     - RO, write clears
     - 0
     - see the counter table

IRQ_STATUS bit 0 is set while any enabled UE has ``CPL_IDX`` different from
``CPL_READ``. Bits 1 to 4 are set by their events and cleared by writing 1.
Clearing bit 1 also clears CPL_ERR. ``irq`` is high while any bit of
IRQ_STATUS and IRQ_ENABLE is set in both.

A write takes effect in the first cycle of its write response, the first cycle
with ``s_axil_bvalid`` high. From that cycle on the register reads the new
value and the units see it. A read returns the value that the register holds
in the cycle before its read response starts. ``irq`` follows every cause two cycles after the
cycle in which the cause changes, which is the cycle in which

- an IRQ_STATUS bit 1 to 4 changes (the cycle after its event, or the cycle in
  which a write of 1 takes effect),
- a write of IRQ_ENABLE takes effect,
- ``CPL_IDX`` of a UE moves,
- a write of UE_CTRL or CPL_READ takes effect.

For example, a completion-write error reported in cycle 100 sets IRQ_STATUS
bit 1 in cycle 101 and raises ``irq`` in cycle 103 when it is enabled, and a
write of IRQ_ENABLE whose response starts in cycle 200 moves ``irq`` in cycle
202. IRQ_STATUS bit 0 reads a change of the completion cause in the same
cycle as ``irq`` shows it.

A write whose strobes are all clear changes nothing, counters and W1C bits
included. A read in the same cycle as a write to the same register returns the
old value. An event in the cycle its bit or counter is cleared wins, so the bit
stays set or the counter reads 1. The TB counters count when a completion entry
is built and the CB counters when a status record is formed.

.. list-table:: Counters (32 bits, wrapping; writing any value clears one)
   :header-rows: 1

   * - Address
     - Counts
   * - 0x0040
     - descriptors accepted
   * - 0x0044
     - descriptors rejected
   * - 0x0048
     - transport blocks passed
   * - 0x004C
     - transport blocks failed. Rejected descriptors are counted only at 0x0044
   * - 0x0050
     - code blocks passed
   * - 0x0054
     - code blocks failed
   * - 0x0058
     - code blocks stopped by a deadline
   * - 0x005C
     - evictions
   * - 0x0060
     - code blocks that fail their load with LLR_READ, SB_READ or SB_WRITE, and
       code blocks whose soft-buffer writes end with an error, at most one a
       cycle. UCI read and write errors that fail no code block are not counted
   * - 0x0064
     - failed completion writes
   * - 0x0068
     - cycles with at least one resident context on slice 0
   * - 0x006C
     - cycles in which the engine of slice 0 issues a circulant
   * - 0x0070
     - cycles with two or more resident contexts on slice 0
   * - 0x0074
     - cycles with two or more resident contexts on slice 0 in which its engine
       issues a circulant
   * - 0x0078 to 0x0084
     - the same four counters for slice 1, in the same order, present only with
       two engine slices
   * - 0x0088
     - jobs completed with UCI present and UCI complete clear

With one engine slice, addresses 0x0078 to 0x0084 behave like any other
undefined address. The BUILD register tells software how many slices there
are.

Per-UE registers
~~~~~~~~~~~~~~~~

UE ``u`` has a block of registers at ``0x1000 + 0x80 * u``. Addresses are
40-bit byte addresses split into a low and a high register. Bits below the
stated alignment read as zero and are ignored on write.

.. list-table:: Per-UE registers (offset from the UE's block)
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - UE_CTRL
     - RW
     - [0] enable
   * - 0x04
     - UE_CFG
     - RW
     - [2:0] LLR scale shift, [15:8] scheduling weight, 1 to 255 (0 counts as 1),
       [16] soft-buffer format (0: 8 bits a position, 1: 4 bits a position)
   * - 0x08, 0x0C
     - DESC_BASE_LO, DESC_BASE_HI
     - RW
     - descriptor ring base, 64-byte aligned, with bits [39:32] in HI
   * - 0x10
     - DESC_SIZE
     - RW
     - [15:0] ring entries, at least 2 (a smaller value is ignored)
   * - 0x14
     - DESC_PROD
     - RW
     - [15:0] producer index (the doorbell)
   * - 0x18
     - DESC_CONS
     - RO
     - [15:0] consumer index, advanced once a descriptor has been read, so software
       may then reuse its slot
   * - 0x1C
     - UE_STATUS
     - RO
     - [2:0] job tags held, [8] busy (a tag is held)
   * - 0x20, 0x24
     - CPL_BASE_LO, CPL_BASE_HI
     - RW
     - completion ring base, 32-byte aligned
   * - 0x28
     - CPL_SIZE
     - RW
     - [15:0] ring entries, at least 2 (a smaller value is ignored)
   * - 0x2C
     - CPL_IDX
     - RO
     - [15:0] completion index (next entry the block writes)
   * - 0x30
     - CPL_READ
     - RW
     - [15:0] software's read index
   * - 0x38, 0x3C
     - SB_BASE_LO, SB_BASE_HI
     - RW
     - soft-buffer window base, 32-byte aligned
   * - 0x40, 0x44
     - SB_LIMIT_LO, SB_LIMIT_HI
     - RW
     - soft-buffer window limit (exclusive), 32-byte aligned
   * - 0x48, 0x4C
     - RES_BASE_LO, RES_BASE_HI
     - RW
     - result window base, 32-byte aligned
   * - 0x50, 0x54
     - RES_LIMIT_LO, RES_LIMIT_HI
     - RW
     - result window limit (exclusive), 32-byte aligned

All per-UE registers reset to zero. Ring indices run from 0 to size - 1 and
wrap to 0. A DESC_PROD or CPL_READ value at or above the ring size is ignored.
DESC_BASE, DESC_SIZE, CPL_BASE and CPL_SIZE ignore writes while the UE is
enabled or busy, so a ring can't move under a job. Ring indices are cleared
only by reset, so a new DESC_SIZE or CPL_SIZE must exceed the ring's current
indices.

A write of DESC_SIZE or CPL_SIZE whose value, after the strobes are applied,
is below 2 is ignored, and the register keeps its value. Both sizes reset to
0, so a UE fetches no descriptor until both have been written with a valid
size. While DESC_SIZE is 0 every DESC_PROD write is ignored, and while
CPL_SIZE is 0 there is no room for a completion.

Memory formats
--------------

All multi-byte fields are little endian. Words are 32 bits.

Descriptor
~~~~~~~~~~

A descriptor is 64 bytes at ``DESC_BASE + 64 * slot``.

.. list-table:: Descriptor
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [8:0]
     - Zc, the lifting size
   * - 0
     - [12]
     - base graph: 0 for BG1, 1 for BG2
   * - 0
     - [17:16]
     - redundancy version
   * - 0
     - [23:20]
     - modulation order Qm
   * - 0
     - [26:24]
     - layers
   * - 0
     - [28]
     - TB CRC: 1 for CRC24A, 0 for CRC16
   * - 1
     - [13:0], [29:16]
     - K' (code-block size with CB CRC), F (filler bits)
   * - 2
     - [7:0], [15:8]
     - C (code blocks), C_first (code blocks that use E_first)
   * - 2
     - [19:16], [20], [28:24]
     - HARQ process, NDI, iteration cap
   * - 3
     - [14:0]
     - Ncb
   * - 4
     - [15:0], [31:16]
     - E_first, E_rest
   * - 5
     - [31:0]
     - deadline, in cycles of CYCLE_LO
   * - 6
     - [31:0]
     - software tag, echoed in the completion
   * - 7
     - [31:0]
     - soft-buffer offset in the UE's soft-buffer window, 32-byte aligned
   * - 8, 9
     - [39:0]
     - LLR address, any alignment
   * - 10, 11
     - [39:0]
     - output address, any alignment
   * - 12, 13
     - [39:0]
     - status record address, 8-byte aligned
   * - 14
     - [0]
     - UCI present: 0 for a job without UCI, and words 14 and 15 are then ignored
   * - 14
     - [31:6]
     - UCI record address bits [31:6], 64-byte aligned
   * - 15
     - [7:0]
     - UCI record address bits [39:32]

Bits of words 14 and 15 not listed are ignored.

Code block ``c`` (0 to C - 1) uses ``E_c = E_first`` when ``c < C_first`` and
``E_rest`` otherwise, as in the standard's rate matching. In a job without
UCI its LLRs are ``E_c`` bytes, one LLR a byte, starting at the LLR address
plus the sum of ``E`` over the earlier code blocks, and the job reads only the
beats that hold its LLRs. In a job with UCI the LLR
address is the start of the grid, and each code block takes its LLRs from the
grid as given under UCI demultiplexing. The LLRs must stay in memory until the
job's completion, because a code block can be read again after an eviction.
Its soft buffer starts at ``SB_BASE + offset + c * S``. In the 8-bit format it
takes ``Ncb`` bytes and the stride ``S`` is ``Ncb`` rounded up to a multiple of
32. In the 4-bit format it takes ``ceil(Ncb / 2)`` bytes and ``S`` is ``32 *
ceil(Ncb / 64)``. The payload of a code block is ``P = K' - 24`` bits when ``C
> 1`` and ``P = K'`` bits when ``C = 1``, and ``P`` is a multiple of 8. Its
decoded bytes go to the output address plus ``c * P / 8``, so the output buffer
holds the transport block followed by its TB CRC, first bit in the MSB of the
first byte. Its status record goes to the status address plus ``8 * c``.

UCI record
~~~~~~~~~~

A job with UCI present has a UCI record of 64 bytes at the address given in
words 14 and 15. It describes the job's PUSCH: ``N`` symbols, of which symbol
``l`` has ``M_l`` data REs (REs that carry neither DMRS nor PT-RS), and ``Q``
LLRs per RE, where ``Q`` is layers times Qm from the descriptor (1 to 32). A
symbol is a DMRS symbol when its bit in the DMRS mask is set. A DMRS symbol can
still have data REs, and they carry UL-SCH only.

.. list-table:: UCI record (64 bytes)
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [3:0]
     - ``N``, the PUSCH symbol count, 1 to 14
   * - 0
     - [4]
     - frequency hopping. With hopping, hop 0 is symbols 0 to ``floor(N / 2) - 1``
       and hop 1 is symbols ``floor(N / 2)`` to ``N - 1``. Without it, hop 0 is
       every symbol
   * - 0
     - [5]
     - HARQ-ACK of at most two bits. When set, a reserved set is placed and
       HARQ-ACK punctures it. When clear, HARQ-ACK, if any, is placed directly
   * - 0
     - [29:16]
     - DMRS mask, bit ``16 + l`` set when symbol ``l`` carries DMRS
   * - 1 to 7
     - [11:0], [27:16]
     - ``M_l`` of symbol ``l`` in word ``1 + floor(l / 2)``, bits [11:0] for an
       even ``l`` and [27:16] for an odd ``l``
   * - 8
     - [15:0]
     - hop 0: ``R``, the reserved REs (bit 5 set) or the HARQ-ACK REs (bit 5
       clear)
   * - 8
     - [31:16]
     - hop 0: ``A``, the HARQ-ACK REs inside the reserved set (bit 5 set, and
       zero when bit 5 is clear)
   * - 9
     - [15:0], [31:16]
     - hop 0: CSI part 1 REs, CSI part 2 REs
   * - 10, 11
     - as words 8 and 9
     - the same four counts for hop 1, all zero without hopping
   * - 12, 13
     - [39:0]
     - UCI output address, 32-byte aligned, bits [31:0] in word 12 and [39:32]
       in bits [7:0] of word 13
   * - 14, 15
     -
     - ignored

Every count is a number of REs, the standard's G of that class and hop divided
by ``Q``. Splitting the counts between the hops is left to software. Bits not
listed are ignored, and so are ``M_l`` and the DMRS mask bit of every symbol
``l >= N``.

The record is read in two beats right after its descriptor, over the
descriptor requester, unless the descriptor read returned an error.
``DESC_CONS`` moves only once both have been read.
Software may reuse the record's memory from then on. The block keeps the
accepted record on chip with the job, so a later change to the record in
memory has no effect on the job.

Code-block status record
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Status record (8 bytes)
   :header-rows: 1

   * - Byte
     - Field
   * - 0
     - [0] pass, [1] CRC24B holds (only when C > 1), [2] combined with a stored
       soft buffer, [3] a stored buffer of another shape or format was flushed,
       [4] decoded after a reload from its 4-bit soft buffer
   * - 1
     - iterations used
   * - 2, 3
     - final syndrome weight
   * - 4
     - error code
   * - 5
     - zero
   * - 6, 7
     - code-block index

Completion entry
~~~~~~~~~~~~~~~~

A completion entry is 32 bytes at ``CPL_BASE + 32 * CPL_IDX`` and is written in
one beat.

.. list-table:: Completion entry
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [31:0]
     - software tag
   * - 1
     - [0]
     - phase
   * - 1
     - [1], [2], [3]
     - transport block passed, TB CRC holds (set only when every code block
       passed), descriptor rejected
   * - 1
     - [4], [5]
     - UCI present, UCI complete (see UCI reads and writes)
   * - 1
     - [15:8]
     - error code of the job
   * - 1
     - [31:16]
     - descriptor ring slot
   * - 2
     - [15:0], [31:16]
     - C from the descriptor, code blocks passed
   * - 3
     - [7:0]
     - largest iterations used over the code blocks
   * - 4
     - [31:0]
     - CYCLE_LO when the entry was built
   * - 5 to 7
     -
     - zero

The phase bit is 1 on the first lap of the ring after reset and flips every
time ``CPL_IDX`` wraps to 0. Software that clears the ring to zero before use
can then tell a new entry from an old one even when an entry write failed.
Word 4 depends on timing, so the testbench does not compare it. Bits 4 and 5
are both zero for a job without UCI and for every rejected job, and word 3 is
zero for every rejected job.

The error code of a job is the first of these that applies:

1. a result-write error of the job,
2. the error of the lowest-indexed code block that has one,
3. ``CB_FAIL`` when a code block failed to decode,
4. ``TB_CRC`` when every code block passed and the TB CRC does not hold.

Otherwise it is zero. A transport block passes when its error code is zero.

Soft buffer
~~~~~~~~~~~

A soft buffer holds one value per circular-buffer position. Position ``p``
carries codeword bit ``p + 2 Zc``, because the first two columns are punctured.
Positions that hold filler bits are never written with channel data and stay
zero. The format is the job's soft-buffer format, from its UE_CFG snapshot.

In the 8-bit format a position is one signed byte, so byte ``p`` holds position
``p`` and a 32-byte beat holds 32 positions.

In the 4-bit format a position is a nibble of a sign bit (bit 3, set for a
negative value) and a magnitude index ``k`` (bits 2:0). Byte ``b`` holds
position ``2b`` in bits 3:0 and position ``2b + 1`` in bits 7:4, so a beat holds
64 positions. A write-through of positions 0 to ``L_new - 1`` writes the bytes
up to the one that holds position ``L_new - 1``. When ``L_new`` is odd (always
the case for a full buffer of an odd ``Ncb``), the upper nibble of that byte is
written as zero. A beat that ends past the last byte written is written with
strobes on its used bytes only, in both formats, so the bytes after it keep
their contents.

A combined value ``v`` (-127 to 127) is stored as index ``k``, the number of
thresholds ``t1`` to ``t7`` that are at most ``|v|``, with the sign of ``v``.
Index ``k`` reads back as level ``L_k`` with that sign. Zero is stored as index
0 with sign 0, and every level is stored as its own index, so a buffer read and
written back unchanged stays unchanged.

.. list-table:: 4-bit soft-buffer quantizer
   :header-rows: 1

   * - Index ``k``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - Threshold ``t_k`` (lowest ``|v|`` of the index)
     - 0
     - 1
     - 4
     - 7
     - 10
     - 15
     - 21
     - 29
   * - Level ``L_k``
     - 0
     - 2
     - 5
     - 8
     - 12
     - 17
     - 24
     - 34

The thresholds and levels were chosen with the bit-exact model by a coarse
search over level sets (``dv/model/search_quantizer.py``). The search counts
the errors of the 4-bit and reload decodes beyond those of the 8-bit decode on
80 frames a case, at one SNR near 10% to 20% BLER for each case of the
two-transmission run of ``make accuracy``.

Error codes
-----------

.. list-table:: Error codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0x00
     - NONE
     -
   * - 0x01
     - DESC_READ
     - the descriptor read returned an error
   * - 0x02
     - GRAPH
     - illegal lifting size, or K' + F is not 22 Zc (BG1) or 10 Zc (BG2)
   * - 0x03
     - RATE
     - illegal Qm, layers, Ncb or E
   * - 0x04
     - SIZE
     - illegal C, C_first or payload size, or CRC16 with C > 1
   * - 0x06
     - ITER
     - iteration cap of zero
   * - 0x07
     - SB_RANGE
     - soft-buffer offset misaligned or extent outside the soft-buffer window
   * - 0x08
     - RESULT_RANGE
     - output or status extent outside the result window, or status misaligned
   * - 0x09
     - DEADLINE_RANGE
     - deadline passed, too far ahead, or earlier than an unfinished job's
   * - 0x0A
     - UCI_READ
     - the UCI record read returned an error
   * - 0x0B
     - NO_ULSCH
     - UCI present on a job without code blocks (a PUSCH without UL-SCH)
   * - 0x0C
     - UCI_RANGE
     - symbol count, data RE count, hopping or HARQ-ACK counts out of range
   * - 0x0D
     - UCI_FIT
     - a UCI count cannot be placed within the PUSCH's symbols
   * - 0x0E
     - UCI_ULSCH
     - the UL-SCH REs of the grid do not match the E values
   * - 0x0F
     - UCI_OUT_RANGE
     - UCI output address misaligned or its extent outside the result window
   * - 0x10
     - LLR_READ
     - an LLR read returned an error
   * - 0x11
     - SB_READ
     - a soft-buffer read returned an error
   * - 0x12
     - SB_WRITE
     - a soft-buffer write returned an error
   * - 0x13
     - SB_WINDOW
     - a soft-buffer burst fell outside the window
   * - 0x14
     - RESULT_WRITE
     - a data or status write returned an error, or the writer dropped a burst
       outside the result window
   * - 0x20
     - DEADLINE
     - the job's deadline passed before the code block finished
   * - 0x30
     - CB_FAIL
     - a code block did not decode (job level only)
   * - 0x31
     - TB_CRC
     - every code block passed and the TB CRC failed (job level only)

Descriptor validation
---------------------

A fetched descriptor is checked against these rules in order, and the first
that fails gives the error code. A rejected descriptor gets a completion in
its place in the UE's order, with the rejected bit, its error code, C as read,
and zero code blocks passed. Nothing else changes: no LLR or soft buffer is
read, no soft buffer, status record, output byte or UCI byte is written and no
HARQ state changes. The UCI rules (UCI_READ, NO_ULSCH and the four after
DEADLINE_RANGE) apply only to a descriptor with UCI present.

.. list-table:: Validation, in order
   :header-rows: 1

   * - Code
     - Rule
   * - DESC_READ
     - both beats of the descriptor were read without error
   * - UCI_READ
     - both beats of the UCI record were read without error
   * - NO_ULSCH
     - ``C`` is at least 1, because a PUSCH without UL-SCH is not supported. The
       rule comes ahead of GRAPH and SIZE so that such a job gets its own code
   * - GRAPH
     - Zc is ``a * 2^j`` with ``a`` in {2, 3, 5, 7, 9, 11, 13, 15} and Zc at most 384;
       ``K' + F`` equals ``22 Zc`` for BG1 or ``10 Zc`` for BG2; ``K'`` is at least ``2 Zc``
   * - SIZE
     - ``1 <= C <= 152``; ``C_first <= C``; ``P`` is a positive multiple of 8; CRC24A when ``C > 1``
   * - RATE
     - Qm is 1, 2, 4, 6 or 8; layers 1 to 4; ``(Kb + 2) Zc <= Ncb <= N`` with
       ``Kb`` = 22 and ``N = 66 Zc`` for BG1, ``Kb`` = 10 and ``N = 50 Zc`` for BG2;
       every E in use (E_first when ``C_first > 0``, E_rest when ``C_first < C``)
       is non-zero and a multiple of layers times Qm
   * - ITER
     - iteration cap at least 1 (at most 31 by its width)
   * - SB_RANGE
     - the offset is a multiple of 32 and ``[SB_BASE + offset, SB_BASE + offset + C * S)``
       lies inside ``[SB_BASE, SB_LIMIT)``, with the stride ``S`` of the job's
       soft-buffer format
   * - RESULT_RANGE
     - the status address is a multiple of 8, and both ``[out, out + C * P / 8)`` and
       ``[status, status + 8 C)`` lie inside ``[RES_BASE, RES_LIMIT)``
   * - DEADLINE_RANGE
     - ``d = deadline - CYCLE_LO`` taken as a signed 32-bit number satisfies
       ``0 < d <= DEADLINE_HORIZON``, and the deadline is not earlier (by the same
       signed difference) than the deadline of any accepted job of the UE that has
       not completed
   * - UCI_RANGE
     - ``1 <= N <= 14``, and ``M_l <= 3276`` for every ``l < N``. With hopping
       ``N >= 2``, and without hopping the four hop-1 counts are zero. With bit 5
       clear both ``A`` are zero
   * - UCI_FIT
     - the fit conditions below hold
   * - UCI_ULSCH
     - the sum of ``M_l`` over ``l < N``, less ``CSI1`` and ``CSI2`` of both hops,
       and less ``R`` of both hops when bit 5 is clear, equals the sum of
       ``E_c / Q`` over the code blocks
   * - UCI_OUT_RANGE
     - the UCI output address ``uci`` is a multiple of 32, ``RES_BASE <= uci`` and
       ``uci + T_uci <= RES_LIMIT``, with ``T_uci`` the size of the UCI output area

In the UCI rules ``U(a, b)`` is the number of UCI-capable REs of symbols ``a``
to ``b - 1``, zero when ``a >= b``, and ``U(a)`` is ``U(a, N)``. ``l1``,
``lcsi`` and ``T_uci`` are defined under UCI demultiplexing, and a hop without
``l1`` is taken to have ``l1 = N``. ``R_h``, ``A_h``, ``CSI1_h`` and ``CSI2_h``
are the record's counts of hop ``h``, ``l1_h`` is ``l1`` of hop ``h``,
``s1 = floor(N / 2)`` is the first symbol of hop 1 and ``Rall = R_0 + R_1``.
Every count and sum is a non-negative integer, and the right side of each
condition below is non-negative once the conditions before it hold.

With hopping, class R has ``Rin0 = min(R_0, U(l1_0, s1))`` REs in hop 0 and
``Rin1 = Rall - Rin0`` in hop 1. CSI part 1 spills ``S1 = max(0, CSI1_0 -
(U(0, s1) - Rin0))`` REs of its hop-0 count into hop 1, so it has ``C1in1 =
CSI1_1 + S1`` REs in hop 1 and ``C1in0 = CSI1_0 + CSI1_1 - C1in1`` in hop 0.
The REs that CSI part 2 must avoid are ``Oin0 = C1in0`` in hop 0 and ``Oin1 =
C1in1`` in hop 1 with bit 5 set, and ``Oin0 = C1in0 + Rin0`` and ``Oin1 = C1in1
+ Rin1`` with bit 5 clear. The fit conditions are:

1. ``R_0 <= U(l1_0)``
2. ``R_1 <= U(l1_1) - max(0, R_0 - U(l1_0, l1_1))``
3. ``CSI1_0 <= U(0) - Rall``
4. ``CSI1_1 <= U(s1) - Rin1 - S1``
5. ``CSI2_0 <= U(0) - Oin0 - Oin1``
6. ``CSI2_1 <= U(s1) - Oin1 - max(0, CSI2_0 - (U(0, s1) - Oin0))``
7. with bit 5 set, ``A_0 <= R_0`` and ``A_1 <= R_1``
8. with hopping, ``CSI1_0`` and ``CSI2_0`` are zero when hop 0 has no ``lcsi``

They hold exactly when the placement under UCI demultiplexing places every
count within the ``N`` symbols and, with bit 5 set, neither hop's ``A``
exceeds its ``R``. Without hopping, conditions 1, 3 and 5 apply
with the hop-1 counts zero, and with bit 5 set also ``A_0 <= R_0``. The block
checks them with additions, subtractions, comparisons, ``max`` and ``min``
alone. A hop without a DMRS symbol has no ``l1``, so its ``R`` must be zero.
Condition 7 keeps hop 1's HARQ-ACK inside the reserved REs left to it, and the
standard's split of a reserved set sized for two bits always meets it.

Windows and the settings in UE_CFG are taken as a snapshot when the
descriptor is fetched and hold for the whole job. The scale shift is part of
that snapshot, so every UCI LLR of a job is scaled alike, whichever code block
carries it. Comparing deadlines only with unfinished jobs keeps one descriptor
with a wild deadline from blocking the UE's later jobs once it has completed.

Decoding rules
--------------

These rules fix every value the block produces. They are what the reference
model implements.

LLRs
~~~~

An LLR is an 8-bit two's complement byte. A positive LLR means bit 0. With the
UE's scale shift ``s``, an LLR ``x`` becomes ``x`` when ``s = 0`` and
``(x + 2^(s-1)) >> s`` (arithmetic shift) otherwise, and then saturates to
the range -31 to 31. Every saturation in the block is symmetric, so a negation
never overflows.

UCI demultiplexing
~~~~~~~~~~~~~~~~~~

In a job with UCI present the LLRs at the LLR address form the grid that the
demapper writes for the PUSCH: symbols 0 to ``N - 1`` in turn, the ``M_l``
data REs of each symbol in increasing index, and ``Q`` LLRs to an RE. RE ``k``
of symbol ``l`` starts at byte ``Q * (M_0 + ... + M_(l-1) + k)`` of the grid,
and the grid takes ``Q`` times the sum of ``M_l`` bytes. Every LLR is scaled
and saturated as above before it is sorted, so UL-SCH and UCI LLRs have the
same range. The block sorts every RE into UL-SCH or a UCI class by the
placement of the standard's data and control multiplexing (NR Multiplexing and
channel coding, section 6.2.7), which reads as follows for the cases the block
supports. UCI on a configured grant is not supported.

The UCI-capable REs of a symbol are its ``M_l`` data REs when it is not a
DMRS symbol, and none when it is. ``l1`` of a hop is the first symbol that is
not a DMRS symbol and comes after the first DMRS symbol of the hop. A hop has
no ``l1`` when it has no DMRS symbol, or when no symbol after its first DMRS
symbol inside the hop is free of DMRS. ``lcsi`` of a hop is its first symbol
that is not a DMRS symbol.

Every class has a count for each hop, its hop-0 count and its hop-1 count (zero
without hopping). A count is placed from its start symbol inside its own hop
(``l1`` or ``lcsi`` of that hop), but it is not bound to the hop. When the REs
available to the class run out at the hop's end, the count goes on with the
next symbols, past the hop boundary, until it is placed. This is the
standard's rule, whose loop over symbols has no hop bound, and it matters when
the hops differ in UCI-capable REs, for example with an odd ``N``.

A count places its REs symbol by symbol with one rule. Say it has ``r`` REs
still to place, and the REs of the current symbol that are available to it
are ``a`` in number, counted 0 to ``a - 1`` in increasing RE index. When ``r >=
a`` it takes all ``a``. Otherwise it takes those counted ``j * d`` for ``j =
0`` to ``r - 1``, with ``d = floor(a / r)``. Then ``r`` drops by the number
taken, and the count goes on to the next symbol until ``r`` is zero. A symbol
with ``a = 0`` takes nothing. The REs that a class took for its hop-0 count
are not available to its hop-1 count, so in a symbol that both counts reach,
the hop-1 count places over the REs left by the hop-0 count. The classes are
placed in this order, each with its hop-0 count and then its hop-1 count:

1. Class R places ``R`` REs from ``l1``, over all UCI-capable REs. It is the
   reserved set when bit 5 of the record is set and HARQ-ACK when it is clear.
2. CSI part 1 places its REs from ``lcsi``, over the UCI-capable REs not in
   class R. It avoids the reserved set as well as HARQ-ACK.
3. CSI part 2 places its REs from ``lcsi``, over the UCI-capable REs not taken
   by HARQ-ACK (bit 5 clear) or CSI part 1. Reserved REs are available to it.
4. UL-SCH takes every data RE of every symbol, DMRS symbols included, that
   HARQ-ACK (bit 5 clear), CSI part 1 and CSI part 2 did not take. With bit 5
   set, a reserved RE therefore carries CSI part 2 or UL-SCH at this point.
5. With bit 5 set, HARQ-ACK places ``A`` REs from ``l1``, over the reserved
   REs of each symbol in increasing RE index, with the same rule. The hop-0
   count has every reserved RE available, and the hop-1 count the reserved REs
   that the hop-0 count did not take. These REs carry HARQ-ACK, and the CSI
   part 2 or UL-SCH RE placed there is punctured.

The UL-SCH REs form one sequence in grid order. Code block ``c`` takes the next
``E_c / Q`` of them, so block 0 starts with the first UL-SCH RE and block ``c``
starts right after the last UL-SCH RE of block ``c - 1``. Its ``E_c`` LLRs are
the ``Q`` LLRs of each of its REs in grid order, and an RE punctured by
HARQ-ACK gives ``Q`` zero LLRs. Rate recovery then takes exactly ``E_c`` LLRs a
code block, in beats of 32 counted from the block's first LLR, as in a job
without UCI.

The UCI LLRs go to the UCI output area, one byte each as loaded. The area
holds HARQ-ACK, then CSI part 1, then CSI part 2. Inside a class come the REs
placed for its hop-0 count, those past the hop boundary included, and then the
REs placed for its hop-1 count. Each count's REs come in increasing symbol,
then in increasing RE index, and each RE gives its ``Q`` LLRs in order.
HARQ-ACK has ``A`` REs a hop with bit 5 set and ``R`` with bit 5 clear. A
CSI part 2 RE punctured by HARQ-ACK is written as ``Q`` zero bytes, and its
LLRs go to HARQ-ACK. The area takes

``T_uci = Q * sum over both hops of (HARQ-ACK REs + CSI1 + CSI2)``

bytes, and no byte outside it is written. For example, take ``Q = 2``, ``N =
4`` without hopping, symbol 0 carrying DMRS, ``M = 6, 12, 12, 12``, bit 5
clear, ``R = 5``, 8 CSI part 1 REs and 4 CSI part 2 REs. Then ``l1`` and
``lcsi`` are both symbol 1. HARQ-ACK takes REs 0, 2, 4, 6 and 8 of symbol 1
(``d = 2``). CSI part 1 takes the other 7 REs of symbol 1 and then RE 0 of
symbol 2 (``d = 12``). CSI part 2 finds nothing left in symbol 1 and takes REs
1, 3, 5 and 7 of symbol 2 (``a = 11``, ``d = 2``). The 25 UL-SCH REs are REs 0
to 5 of symbol 0, REs 2, 4, 6, 8, 9, 10 and 11 of symbol 2 and all of symbol 3.
With ``E = 24`` and ``26``, block 0 takes the first 12 of them and ends with
RE 10 of symbol 2, and block 1 takes the other 13. The UCI area is 34 bytes:
HARQ-ACK in bytes 0 to 9, CSI part 1 in 10 to 25 and CSI part 2 in 26 to 33.

A second example shows a count that passes the hop boundary. Take ``Q = 2``,
``N = 4`` with hopping, DMRS in symbols 0 and 2, ``M = 12, 4, 12, 12``, no
HARQ-ACK, 5 CSI part 1 REs in each hop and no CSI part 2. Hop 0 is symbols 0
and 1, and its ``lcsi`` is symbol 1, which has only 4 REs. The hop-0 count of
CSI part 1 takes all of them and goes on to symbol 3, the next symbol with
UCI-capable REs, where it takes RE 0 (``a = 12``, ``r = 1``, ``d = 12``). The
hop-1 count starts at symbol 3, the ``lcsi`` of hop 1, over the 11 REs left
there (REs 1 to 11). With ``d = 2`` it takes those counted 0, 2, 4, 6 and 8,
which are REs 1, 3, 5, 7 and 9. UL-SCH takes the 12 data REs of each DMRS
symbol and the 6 REs left in symbol 3, 30 REs, so ``E = 60``. The UCI area is
20 bytes of CSI part 1: REs 0 to 3 of symbol 1 and RE 0 of symbol 3 for the
hop-0 count, then REs 1, 3, 5, 7 and 9 of symbol 3 for the hop-1 count.

Rate recovery
~~~~~~~~~~~~~

Rate recovery inverts the standard's rate matching (NR Multiplexing and
channel coding, section 5.4.2).
LLR ``n`` of a code block belongs to bit ``e_k`` with
``k = (n mod Qm) * E / Qm + floor(n / Qm)``, which undoes the bit interleaver.
Bit ``e_k`` is placed at the circular-buffer position that bit selection
reads it from: starting at ``k0``, positions that hold filler bits
(``K' - 2 Zc`` up to ``K - 2 Zc - 1``) are skipped, and the position wraps at
``Ncb``. ``k0`` is ``floor(r * Ncb / N) * Zc`` with ``r`` = 0, 17, 33, 56 for
BG1 RV 0 to 3 (``N = 66 Zc``) and 0, 13, 25, 43 for BG2 (``N = 50 Zc``), where
``floor(r * Ncb / N)`` is taken over integers. When ``E`` exceeds the positions
available, later bits land on positions already written and their values are
added. The staging sum saturates to -127 to 127 after every addition.

Because saturation makes the sum depend on the order of the additions once a
position collects five or more values of mixed sign, the order is part of the
specification. The block takes the LLRs in beats of 32 in stream order,
counted from the code block's first LLR whatever its memory alignment, and
LLR ``n`` belongs to sub-stream ``r = n mod Qm``. Sub-stream ``r`` starts at the
position of bit ``e_k`` with ``k = r * E / Qm`` and keeps a window of two
32-position words, starting with the word that holds its pointer. The
circular buffer is cut into regions at the filler, ``[0, K' - 2 Zc)`` and
``[K - 2 Zc, Ncb)`` (one region ``[0, Ncb)`` without filler). A beat is handled
in steps. In each step the sub-streams act in order ``r = 0`` to ``Qm - 1``:

1. A sub-stream holding a word left over from the previous step hands that
   word on and does nothing else in this step.
2. Otherwise, if it still has LLRs of this beat, it places as many as fit
   before the end of its region at consecutive positions of its window, and
   advances its pointer past them, to the start of the next region when it
   reached the region end (wrapping to the first region after ``Ncb``).
3. It hands on the first word of its window when this placement filled that
   word, reached a region end, or placed the sub-stream's last LLR. In the last
   two cases a second word touched by the placement is left over for the next
   step and the window restarts at the new pointer. When only the first case
   applies, the window slides by one word.

The beat is done when no sub-stream has LLRs of the beat or a word left over.
Words handed on are added into the staging buffer in the order they were
handed on, position by position, each addition saturating.

The fill end of a transmission is ``Ncb`` when bit selection reaches position
``Ncb`` (it wrapped), and otherwise ``k0 + E`` plus the number of filler
positions skipped. A job's new fill length is
``L_new = max(L_old, fill end of the largest E in use)``.

HARQ combining
~~~~~~~~~~~~~~

The block keeps, per UE and HARQ process, whether a stored buffer is valid, its
NDI, its shape (base graph, Zc, C, Ncb, and ``SB_BASE`` plus the soft-buffer
offset, where the soft buffer starts), the format it was written in and its
fill length ``L``. A job is new data when its NDI differs from the stored one,
when no valid buffer is stored, or when the shape or the format differs. A
valid buffer with the same NDI and another shape or format is a retransmission
that can't be combined, so it also sets the flush flag in every status record
of the job. The stored entry is compared when the job starts, after every
earlier job on the process has completed, so the flag is also set in the
records of code blocks that fail or reach their deadline before their second
load phase. New data takes ``L_old = 0``. A retransmission takes ``L_old = L``
and its combined value at position ``p`` is ``sat(soft[p] + staged[p])`` with
saturation to -127 to 127, where ``soft[p]`` reads as zero at and beyond
``L_old`` and, in the 4-bit format, is the level of the stored nibble. The
decoder always starts from the 8-bit combined values, and only the stored copy
is quantized. Every code block of the job writes positions 0 to ``L_new - 1``
of its soft buffer with the combined values, and the combined flag is set in
its record when ``L_old > 0``.

The stored entry takes the job's NDI, shape and ``L_new`` when the job's last
code block has been loaded and every soft-buffer write of the job has returned
OKAY. If any code block of the job was not loaded or not written (deadline,
read, write or window error), wherever in the job it falls and also when no
code block of the job was loaded at all, the entry becomes not valid, so the
next job on that process is decoded without combining. These are exactly the
jobs with an error code in one of their status records.

A job is not started while an earlier accepted job of the same UE and HARQ
process has not completed. The stored entry is therefore always up to date when a job
starts, and a job can never overwrite the soft buffer of an earlier job that
may still need it.

Initial APP values
~~~~~~~~~~~~~~~~~~

The decoder starts from the combined values. Codeword columns 0 and 1 are zero
(punctured), filler positions are +127 (also beyond ``L_new``, because filler
bits are known), and other positions at or beyond ``L_new`` are zero. A code
block uses

``layers = min(max(ceil(L_new / Zc) + 2 - Kb, 4), R)``

layers, with ``R`` = 46 for BG1 and 42 for BG2, and the columns below
``Kb + layers``.

Layered decoding
~~~~~~~~~~~~~~~~

Each iteration processes layers 0 to ``layers - 1`` in base-graph row order.
For a row and each of its edges, with APP value ``q`` and the edge's previous
check message ``r`` (zero in the first iteration):

1. ``v = sat8(q - r)``, with sat8 saturating to -127 to 127.
2. ``m = min(|v|, 31)``. ``min1`` and ``min2`` are the two smallest ``m`` of the
   row (equal when the smallest occurs twice), and the row's sign is the
   exclusive OR of the signs of all ``v`` (a zero counts as positive).
3. The new check message has magnitude ``max(min2 - 1, 0)`` on the edge that
   holds ``min1`` and ``max(min1 - 1, 0)`` on the others, and the row's sign
   combined with the edge's own sign.
4. The new APP value is ``sat8(v + r_new)``.

A hard decision is 1 when the APP value is negative. For Zc above the lane
count, a layer runs as F passes over interleaved lanes, and the result does
not depend on F. The engine takes the edges of a row in an order of its own,
and the result does not depend on that order either, because every edge is
treated alike and the two minima, the row's sign and the check messages are
the same for any order (the index of ``min1`` matters only when ``min1`` and
``min2`` differ).

Termination
~~~~~~~~~~~

A row is unsatisfied when the hard decisions of the APP values read for it
have odd parity, or when any of those values is zero. The syndrome weight of a
layer is its number of unsatisfied rows, taken when the layer is read.

A code block terminates early after a run of consecutive layers that covers
every layer once, in which each layer was satisfied when read and its
write-back changed no hard decision. The run is checked after each layer's
write-back, and any other layer starts the run again. A code block that reaches
its iteration cap gets one more pass over all layers that only reads, and its
final syndrome weight is the total from that pass. Iterations used counts the
iterations begun, so early termination inside iteration ``i`` reports ``i``.
A code block that terminates early reports weight 0.

A code block passes when it terminated early or its final syndrome weight is
zero, its CRC24B holds when ``C > 1``, and it has no error. A soft-buffer write
error does not stop decoding, so such a record carries the error together with
the decoder's iterations and syndrome weight. A deadline that stops the
read-only pass at the cap reports the weight of the last complete iteration. A
code block stopped by its deadline reports the syndrome weight summed over the
layers of its last complete iteration, or 0xFFFF when it completed none. A code
block with no iteration since its last load (never decoded, or evicted and
stopped before or during its reload) reports zero iterations, weight 0xFFFF,
and byte 0 bits 0, 1, 2 and 4 clear. Bit 3 still follows the job's flush. The
output bytes of a code block that was never decoded are unspecified. A code
block stopped while decoding still has the hard decisions it held at the stop
written to the output, and its CRC24B bit is computed from them. When a code
block has both an error of its own (such as DEADLINE) and a soft-buffer write
error, its record carries its own error. An evicted code block is loaded again
later and decodes from the start. In the 8-bit format it is reloaded from its
soft buffer, and in the 4-bit format a code block of a job that was new data is
loaded again from its LLRs, with the job's ``L_old`` of 0. Both give the
results the code block would have had without eviction. A code block of new
data whose soft-buffer writes ended with an error is loaded again from its LLRs
in either format, once every write response of it has returned. A combined code
block is not evicted while a soft-buffer write response of it is outstanding or
after one returned an error, because its soft buffer is then its only copy. A
code block of a 4-bit retransmission is reloaded from its soft buffer, so it
decodes from the levels of its stored nibbles (as the initial APP values above,
with each combined value replaced by the level it was stored as). Its status
record carries the reload flag, and only such a record does.

CRCs
~~~~

The CRCs are those of NR Multiplexing and channel coding, section 5.1, with
zero initial value, no reflection and no final inversion. When ``C > 1``,
CRC24B over the K' decoded bits of a code block must give zero. The partial TB
CRC of code block ``c`` is the CRC (CRC24A or CRC16 as the descriptor says) of
its ``P`` payload bits. The TB CRC holds when the exclusive OR over all code
blocks of ``partial_c * x^((C - 1 - c) P) mod g(x)`` is zero, which equals the
CRC of the whole output buffer.

UCI reads and writes
--------------------

The grid range of code block ``c`` starts right after the last UL-SCH RE of
block ``c - 1`` (at the grid's start for block 0) and ends with its own last
UL-SCH RE (at the grid's end for the last block). Every RE of the grid lies in
one range only, so UCI REs between the UL-SCH REs of two code blocks belong
to the later one and trailing UCI REs to the last. In the example above, block
0's range is bytes 0 to 57 of the grid and block 1's bytes 58 to 83.

The first load of a code block reads every beat (an aligned 32 bytes of
memory) that overlaps its range, once each, and no other beat, and a read error does not stop it. No read passes the
beat that holds the grid's last byte. Where one range ends inside a beat and
the next begins, both code blocks read that beat, and a short range can make
more than two of them read one beat. A code block takes from a beat only the
bytes of its own range. With the grid at a multiple of 32 in the example, block
0 reads beats 0 and 1 and block 1 reads beats 1 and 2. The first load writes
the UCI LLRs of its range to the UCI output area.

A UE has at most one code block in its first load phase, because it takes a
second staging buffer only while its first is in the second phase (see
Dispatch under Scheduling, contexts and deadlines). The block asserts this
rule. Where a code block's range
ends is kept for its UE (the cursor) and taken by the UE's next code block of
the job, so the ranges of a job follow each other without gaps whatever other
UEs load in between.

A code block of a 4-bit job that was new data is loaded again from its LLRs
after an eviction. That reload starts from the start of its range as saved at
its first load, reads the beats that hold UL-SCH LLRs of its own and no
others, and writes no UCI. A reload from a soft buffer reads no LLRs.

UCI bytes are written through the UCI requester (ID 5), in bursts whose beats
all overlap the area ``[uci, uci + T_uci)``. A beat that the area or a range
boundary covers only in part is written with strobes on the bytes it carries,
so one beat can be written in more than one burst. Each byte of the area is
written at most once, and exactly once when every code block's first load read
its whole range. UCI writes and the job's other writes go out in any order.
They all count among the job's writes, so the completion entry is written only
after every UCI write of the job has its response.

.. list-table:: UCI errors
   :header-rows: 1

   * - Event
     - Outcome
   * - LLR read error on a beat that holds UL-SCH LLRs of the reading code block
     - the code block fails with LLR_READ, as in a job without UCI
   * - LLR read error on a beat whose bytes in the reading code block's range are
       all UCI
     - no code block fails
   * - LLR read error on a beat read by a reload
     - the code block fails with LLR_READ
   * - UCI write error
     - IRQ_STATUS bit 2 is set, and no code block fails
   * - code block whose first load did not read its whole range (the deadline
       passed before or during it)
     - the UCI bytes of its range are each written with their value or not at
       all

Every LLR of a beat read with an error counts as zero, so the UCI bytes taken
from such a beat are written as zero. The job's error code is not changed by
UCI alone. A read error that fails no code block, and a UCI write error, move
neither counter 0x0060 nor IRQ_STATUS bit 4.

UCI complete (completion entry word 1, bit 5) is set for a job with UCI when
every code block's first load read its whole range, every beat that holds UCI
LLRs of the reading code block's range was read without error, and every UCI
write of the job returned OKAY. Otherwise it is clear, and counter 0x0088
counts the job as its completion entry is built. A code block that never loaded
clears the bit even when its range would hold no UCI RE, because its range is
known only by walking it.

Load rate. The walk classifies one beat a cycle when ``Q`` is 2 or more. At
``Q = 1`` a beat holds 32 REs and takes two cycles, so such a job's grid loads
at no more than half a beat a cycle. The counts and steps of a symbol take
about 12 cycles to work out while the symbol before it is walked, so a symbol
of fewer than 12 beats holds the walk by the difference. An LLR burst is issued
only when the UCI write buffer (64 beats) has room for the UCI bytes in it, so
where UCI is dense the grid loads at the pace of the UCI writes and not at line
rate. A symbol full of UCI loads at no more than 64 beats in every memory
latency plus 16 cycles, about 0.30 beats a cycle at 600 ns. Jobs without UCI
load as before.

The targets of UCI jobs are these, in both builds:

* Every UCI byte and every code block's result matches the reference model,
  whose placement is checked against a direct transcription of the standard's
  procedure over sets of REs, for a sweep of records.
* With UCI taking about 15% of the grid's REs on every job of the throughput
  workload, at 256QAM and four layers (``Q = 32``), the large build decodes at
  least 2.3 Gb/s and the small build at least 450 Mb/s.
* At ``Q`` of 2 and 18, with UCI taking 15% of the REs in three symbols, a UCI
  job's grid loads at no less than 85% of the beats a cycle of the same job
  without UCI. The case's symbols are 12 beats or longer. The rate is counted
  from the job's first LLR read request to its last LLR read beat.
* Every earlier target still holds.

Ordering and concurrency
------------------------

Requests that meet on one address or resource have these outcomes.

.. list-table:: Meeting requests
   :header-rows: 1

   * - Case
     - Outcome
   * - DESC_PROD written in the cycle a descriptor of that UE is fetched
     - the fetch decision uses the old value, and the new one is seen a cycle later.
       No descriptor is fetched twice or skipped
   * - CPL_READ written in the cycle the block writes a completion of that UE
     - both take effect, and ring room for the next fetch is computed from the new
       values a cycle later
   * - UE_CFG or a window changed while jobs of the UE are in flight
     - jobs already fetched keep their snapshot, also for code blocks that start to load
       after the change. The weight takes effect at the next scheduling decision
   * - soft-buffer format changed while jobs of the UE are in flight
     - jobs already fetched keep the format of their snapshot, for their loads,
       reloads and soft-buffer extent
   * - soft-buffer format changed between two jobs on one HARQ process
     - the later job's format differs from the stored one, so it is new data. With
       the same NDI its records carry the flush flag. Its soft buffer is written
       in its own format
   * - soft-buffer window moved between two jobs on one HARQ process
     - the later job is checked against the new window. It combines when ``SB_BASE``
       plus its offset is still where the stored buffer starts (a moved limit, or a
       moved base that the offset makes up for). Otherwise its shape differs, so it is
       new data, and with the same NDI its records carry the flush flag. An extent
       outside the new window is rejected with SB_RANGE and leaves the process as it was
   * - ring registers written while the UE is enabled or busy
     - the write is ignored
   * - UE disabled with jobs in flight
     - no more descriptors are fetched, and jobs already fetched run to completion
       and their completions are written
   * - CTRL.enable cleared
     - the same as disabling every UE
   * - NDI toggled on a process whose earlier job is still resident or loading
     - the new job waits until the earlier job has completed, then flushes
   * - two jobs of one UE on different HARQ processes
     - they may decode in parallel, and completions still follow descriptor order
   * - code blocks of one job finishing out of order
     - data and records are written as they finish, and the completion waits for all
   * - both engine slices finishing a code block in the same cycle
     - the two code blocks are written one after the other, each with its data,
       its record and its partial CRC together, in either order
   * - both engine slices starting a layer of one UE in the same cycle
     - the UE is charged both costs in one update
   * - a UE's completion ring without room for another tag
     - that UE's fetching waits, and other UEs go on
   * - a soft-buffer read overlapping an outstanding soft-buffer write
     - the read waits for the write's response
   * - completion-entry write returns an error
     - CPL_ERR records the UE and slot, IRQ_STATUS bit 1 is set, and CPL_IDX still
       advances
   * - data or status write returns an error
     - the job's error code is RESULT_WRITE and IRQ_STATUS bit 2 is set
   * - UCI record changed in memory after it was read
     - the job keeps the record as read, which the block holds on chip with the
       job
   * - scale shift changed while a job with UCI loads
     - every LLR of the job, UCI or UL-SCH, in every load and reload, uses the
       shift of the job's snapshot
   * - two code blocks of a job reading the beat where one range ends and the
       next begins
     - each reads the beat and takes the bytes of its own range. An error on one
       read acts only on the reading block's range
   * - UCI output area overlapping other memory that the block reads or writes
       for a job in flight (a grid, output or status buffer, soft buffer, ring,
       UCI record or another UCI area)
     - the order of the reads and writes is free, so the overlapping bytes are
       unspecified. Software must keep them apart
   * - a code block whose UCI fills the UCI write buffer, with code blocks of
       other UEs dispatched behind it
     - the first load phase takes code blocks in dispatch order, so the blocks
       behind it start their reads at the pace of its UCI writes. Their results
       do not change
   * - deadline passing with UCI bytes of the job queued for writing
     - the queued bytes are still written, and the completion waits for their
       responses within the deadline bound
   * - code block of a job with UCI evicted
     - its UCI was written by its first load, and its reload writes none

Completions of a UE are written in descriptor order, and ``CPL_IDX`` moves
after the entry's write response. A completion is written only when every code
block of the job has finished, the TB CRC verdict is known (or not needed
because a code block failed), every write of the job (data, status, soft
buffer and UCI) has its response, and every earlier job of the UE has
completed.

Scheduling, contexts and deadlines
----------------------------------

Job tags. The block holds JOBS job tags. One is reserved for each UE and the
rest are shared, and a UE holds at most four. A descriptor is fetched only
while CTRL.enable and the UE's enable are set, the UE has a free tag (its
reserved one or a shared one), and its completion ring has room:
``(CPL_IDX - CPL_READ) mod CPL_SIZE + tags held + 1 <= CPL_SIZE - 1``. Fetching
is round-robin over the UEs that qualify.

Engine slices and contexts. Each engine slice decodes the code blocks in its
own CONTEXTS contexts. A context has one global number, ``slice * CONTEXTS +
bank``, so in the large build contexts 0 to 3 belong to slice 0 and 4 to 7 to
slice 1. The scheduler's rules below count the contexts of every slice
together. A code block that starts the second phase of its load takes a free
context on the slice with fewer contexts in use, and on a tie on the slice that
was not picked last. A context is in use while it is reserved, loading,
resident or unloading. The engine's turns, the hold and the stop at a layer
boundary act within one slice, so a held context only gives its turn to
contexts of its own slice.

Dispatch. Code blocks of a UE are dispatched in descriptor and code-block order.
Among UEs with a code block ready, UEs in credit (see Engine share) go first,
then those holding the fewest contexts and staging buffers, and ties are broken
round-robin. A staging buffer owed to waiting UEs (see Stuck staging buffers) is
the exception. A code block holds a staging buffer from dispatch to the end of
its load, and takes a context when the second phase of its load starts. A code
block is dispatched as soon as a staging buffer is free, also while another code
block is still in its first load phase. Its LLR reads are issued once every LLR
read of the code block dispatched before it has been issued, so the first phases
of consecutive code blocks overlap. A UE takes a second staging buffer only
while its first is in the second phase. A UE in credit with a code block ready
is dispatched before the other UEs have been dispatched ``2 * UES`` times (32 in
the small build, 128 in the large). The bound is given in dispatches because a
staging buffer comes free only at the end of a load, so its length in cycles
depends on the decode times of the other code blocks. A UE out of credit is
dispatched within that bound once it is in credit again.

Engine share. Every UE has a credit counter in circulants (engine cycles). Each
engine slice reports each layer it starts with its cost, the circulants of the
layer's base-graph row times the passes per layer, which is 1 to 76. The UE
holding that context is charged the cost, and two reports of one cycle are both
charged. A UE is backlogged while it has a queued job, a code block in a staging
buffer or a context, or an evicted code block waiting for its reload. When at
least one UE is backlogged and every backlogged UE's counter is negative, every
counter gains ``Q * w`` (a refill), where ``w`` is the UE's weight and the
quantum ``Q`` is 512 circulants in the large build and 2,048 in the small build.
A counter never exceeds ``Q * w`` and never falls below ``-2 * Q * w``, and the
counter of a UE that isn't backlogged is cut to zero if it is above. A UE is in
credit while its counter is zero or more. A UE out of credit that holds no
context is charged nothing, so it is in credit again after at most two refills,
and a refill follows once every backlogged UE in credit has been charged its
credit.

The weight is the UE_CFG field, 1 to 255, and 0 counts as 1. It is read from
UE_CFG each time it is used, so unlike the other UE_CFG settings it is not part
of a job's snapshot, and after a write the counter is brought into the new
range within two cycles.

Credit acts on dispatch, on contexts and on the engine. While a UE in credit
has a code block ready for dispatch, a UE out of credit is not dispatched
unless it already has a reserved context or a staging buffer is owed to it, and
it is reserved a context for a code block not yet dispatched only while no UE
in credit waits. With two slices a context is nearly always free, so there it
is reserved such a context only while no UE in credit waits or has a code block
ready for dispatch. A UE with a reserved context is dispatched ahead of the
other UEs with the same credit state. A UE out of credit takes a free context
only while no UE in credit has a code block in a staging buffer or the reload
pool and no context, and it is reserved a context only after such UEs. The
resident contexts of a UE out of credit are held: a slice gives a held context
a layer turn only when no context of that slice that isn't held is ready, or
when the engine predicts that the next layer of every such context would wait
for the write-back of one of its own two previous layers and that of the held
one would not. The prediction can be wrong, which costs cycles but never
changes a result. A context that is being stopped for its deadline or evicted
is never held.

Resident contexts. A context is resident from the end of its load until its code
block terminates, reaches its cap, is stopped or is evicted. Lane utilization is
counted per slice, over the cycles in which that slice has two or more resident
contexts. It is the ratio of counter 0x0074 to counter 0x0070 for slice 0, and
of 0x0084 to 0x0080 for slice 1. Each ratio is the cycles in which the slice
issues a circulant while two or more of its contexts are resident, over the
cycles with two or more of its contexts resident.

Waiting and eviction. A UE that holds no context on any slice is waiting while
it has a code block that could take a context and no context is free to it, or
while it has a code block ready for dispatch and no staging buffer and the
staging buffers are stuck (see below). A code block could take a context once
the first phase of its load has ended, or while it is in the reload pool. A
context is free to a UE when it is free or reserved for that UE, and a UE out
of credit has no free context while a UE in credit has a code block in a
staging buffer or the reload pool and no context. A UE whose code block is
still in its first load phase does not wait, because an eviction would give it
nothing that it lacks. A combined code block (a retransmission, in either
soft-buffer format) can't be evicted while a soft-buffer write of its load is
unanswered or after one returned an error. When a UE starts waiting, no context
is free and another UE holds more than one, the block evicts the most recently
loaded resident context that can be evicted, of the UE that holds the most
contexts among the UEs that hold such a context, on whichever slice it is.
Contexts that can't be evicted still count towards their UE's holding. A wait
that has lasted 400 cycles while another UE holds more than one context also
causes an eviction, even when a context is free, because a UE behind stuck
staging buffers or out of credit cannot use it. The eviction takes place within
1,000 cycles of the start of the wait, plus the rest of a second load phase
when the context being evicted is still loading, and plus the time until the
last soft-buffer write response of a combined code block when every other
context of its UE can't be evicted until then. Outside that window, a UE holds
at most one context while another UE waits, counting the contexts of every
slice. The exception is a UE whose other contexts hold combined code blocks
with a soft-buffer write error, which keep their contexts until they are
unloaded.

A UE that holds a context takes another only while no UE without a context has
a code block ready for dispatch, staged or in the reload pool. For example, a
UE whose only context has ended, with one code block in its first load phase
and more of the job still to dispatch, keeps the other UEs from taking another
context until it holds one again. An evicted code block is loaded again
straight from its soft buffer, without a staging buffer, into a free context of
either slice. It takes a context before any new code block of its UE, and the
UE is not dispatched while it has one. A dispatch that was decided in the cycle
before the eviction reached the scheduler still goes ahead a few cycles later,
and its code block then waits behind the evicted one. An eviction needs a free
entry in the reload pool, which has one entry per context of every slice (eight
in the large build).

Stuck staging buffers. The rule above can block every staging buffer at once.
The buffers are stuck when each of them holds a staged code block of a UE that
already holds a context. None of these blocks may then take a free context
while a UE without a context has a code block ready, so such a UE gets no
staging buffer, and it waits. When the buffers are stuck, a context is free or
reserved for a UE without a staging buffer, no wait has lasted 128 cycles and
the reload pool has a free entry, the staged block of the UE holding the fewest
contexts (on a tie, the block staged first) takes that context anyway within
four cycles. Once a wait has lasted 256 cycles this is never done, because the
extra context must be evicted within the window of every wait. The staging
buffer it frees goes to a UE that waits with a code block ready and no staging
buffer, in credit or not, in the dispatch order among such UEs. Only one such
buffer is owed at a time. The UE of the moved block may then hold two contexts
beside a waiting UE, and the waiting rule evicts one again within the window
above. The rule reads the same for two and for three staging buffers. For
example, in the large build three UEs that hold contexts can each have a block
staged in one of the three buffers. A fourth UE that posts a job then waits
with no buffer, and the first context that is free or reserved for it takes the
staged block of the UE holding the fewest contexts, so that this block's buffer
goes to the fourth UE.

Deadlines. A job is past its deadline when ``deadline - CYCLE_LO``, taken as a
signed 32-bit number, is negative. From then on its code blocks that were
not dispatched are not started, a code block in a load stops at once, an
evicted code block waiting for its reload gets its record without a reload,
and a resident code block stops at its next layer boundary. Each such code
block gets a record with the DEADLINE error, and the job's HARQ entry becomes
not valid.
The completion's write response arrives at most ``a + b * T`` cycles after the
deadline, where ``T`` is the largest memory latency in cycles seen on the port
and ``a`` and ``b`` are given per build below. The bound is specified for
``T`` up to 2,000 cycles (6 µs), and it holds provided every earlier job of the
UE had an earlier deadline or has completed.

.. list-table:: Deadline bound
   :header-rows: 1

   * - Build
     - ``a``
     - ``b``
     - Bound at T = 200
     - Bound at T = 2,000
   * - large
     - 4,000
     - 25
     - 9,000
     - 54,000
   * - large, one engine
     - 4,000
     - 16
     - 7,200
     - 36,000
   * - small
     - 4,000
     - 11
     - 6,200
     - 26,000
   * - large, job with UCI
     - 4,000
     - 25
     - 9,000
     - 54,000
   * - large, one engine, job with UCI
     - 4,000
     - 18
     - 7,600
     - 40,000
   * - small, job with UCI
     - 4,000
     - 18
     - 7,600
     - 40,000

The completion goes out only after every data and record write of the job has
its response, and all of them share the four outstanding result bursts. Each
burst holds its place for one latency plus its beats, so ``b`` is the number
of result bursts ``B`` that can stand between the deadline and the completion,
divided by four and rounded up, plus one latency for the completion itself.
``B`` is the sum of three parts:

* Data. Every context unloads its code block, whether it finished or was
  stopped. The largest payload is 1,056 bytes and a data burst ends at every
  512-byte boundary, so a code block takes at most 4 bursts, which gives
  ``4 * contexts``.
* Records. The job's records (at most 152 of 8 bytes) take at most 4 bursts
  when they come back to back. A record of another code block that comes in
  between adds its own burst and splits the run, and a soft-buffer report in
  between splits it. Such records come from the contexts' decodes, the reload
  pool (one entry per context) and the staging buffers, and the reports from
  the contexts, which gives ``4 + 2 * (2 * contexts + staging buffers) +
  contexts``.
* Bursts already granted or queued in the writer at the deadline, at most 12
  (four outstanding, four data bursts and four record bursts).

With 8 contexts and 3 staging buffers this is ``32 + 50 + 12 = 94`` bursts, 24
round trips and one for the completion. The one-engine large build has
``16 + 30 + 12 = 58`` (``b`` = 16) and the small build ``8 + 18 + 12 = 38``
(``b`` = 11). The constant ``a`` covers what does not grow with the latency:
the deadline scan over the job tags (one a cycle), the stop at the next layer
boundary, the unload of every context one code block at a time, the beats of
each round trip and the assembly of the completion. These add up to about
1,100 cycles in the large build and less in the others, and ``a`` leaves room
above that.

Completions of other jobs, and the data of code blocks that enter a context
after the deadline, are not in ``B``. Each of their bursts that the writer
grants before the completion can add a quarter of a round trip.

A job with UCI also waits for the drain of its queued UCI bytes, which go
through the four outstanding UCI bursts beside the result bursts. At the
deadline the UCI write buffer holds at most 64 beats, and a code block stopped
by its deadline adds none after that. The UCI writer always sends the oldest
beat that is ready, so until the job's last UCI beat has gone every burst
carries a beat that was in the buffer at the deadline. That makes at most 64
bursts behind the 4 outstanding ones, 17 round trips. For a job with UCI,
``b`` is therefore the larger of the result writer's round trips and 17, plus
one for the completion. This leaves the large build at 25 and gives 18 in the
other two. The beats of the UCI round trips stay inside ``a``.

Throughput and isolation. UEs that stay backlogged get engine cycles in
proportion to their weights, whatever iterations, rate or lifting size their
code blocks have. This is a rule of the engine share and has no bound at the
ports, for two reasons. Cycles a held context takes in turns that no context in
credit could use come on top of its UE's share, and that extra is neither
bounded nor visible at the ports. The credit range of ``-2 * Q * w`` to ``Q *
w`` also lets a UE of small weight with long code blocks run more than one code
block ahead of its share. At the ports the shares are measured on runs of at
least eight jobs per UE in which the UEs stay backlogged together and send code
blocks of one kind, over the window from the latest first completion of any UE
of the set to the earliest last completion. A UE's share is its part of the
decoded bits of the completions inside that window, against ``w / W``, where
``W`` is the sum of the set's weights. The measured deviations are given with
the figures of the block, and they can exceed 20% for other mixes and seeds.
For isolation, three UEs decoding AWGN keep at least 70% of the throughput they
reach alone when a fourth UE of the same weight sends pure noise at the
iteration cap, in both builds, with at least eight jobs per UE. This holds both
when all four send BG1 code blocks near rate 0.9 and when the three send BG1
code blocks at rate 1/3 beside noise at rate 0.9.

Second engine slice. With every code block at the iteration cap of 8 (BG1, Zc
384, rate near 0.9, at an SNR where no code block terminates early), the large
build decodes at least 1.7 times as many code blocks a second as the one-engine
large build under the same memory latency and backpressure. With early
termination on the same code blocks, at an SNR where they take at most four
iterations on average, its decoded throughput is not lower than that of the
one-engine build.
