# Longyan-LDPC

Longyan-LDPC is a multi-user 5G NR uplink shared-channel decoder for an O-RAN
distributed-unit SoC. Software posts one descriptor per transport block in a
ring per UE. The block reads the demapper's LLRs, undoes rate matching,
combines them with the HARQ soft buffer, decodes every code block on a
layered LDPC engine shared by several resident code blocks, checks the CRCs,
and writes the decoded data, per-code-block status and a completion per
transport block back to memory. The large build has two engine slices, each an
engine with its own context banks, behind one scheduler, load path and result
path. A UE can keep its soft buffers in 4 bits a position instead of 8, and
can send HARQ-ACK and CSI on its PUSCH, which the load path separates from the
UL-SCH and writes out for a UCI decoder outside the block. The
layout of the whole top still fails, the UCI load rate is below its target,
and the second slice misses its throughput ratio (see Known issues).

```
 AXI4-Lite --> ly_reg ---- settings, doorbells, counters, irq ----------------+
                 |                                                            |
 memory <--> ly_mem <-+- ly_jobq --> ly_sched --> ly_llrin --> ly_uci --> ly_ratercv --> ly_harq
 (AXI4 256)           |  descriptors,  |  code blocks                       staging        | APP columns
                      |  UCI records   |  abort, evict, hold                               v
                      |                +---------------> ly_slice (one or two): register stage,
                      |                   layer costs    ly_ctx <--> ly_ldpc --> ly_term
                      |                                  banks       engine      | data, status
                      +- ly_harq (soft-buffer reads and writes)                  v
                      +- ly_uci (UCI writes)                                     |
                      +- ly_wr <------- ly_tbcrc <------- ly_result_mux <--------+
                           | job ends to ly_harq
```

## Features

- Two builds from one RTL, one 333 MHz clock: 384 lanes, two engine slices of
  4 contexts each, three staging buffers and 64 UEs, or 96 lanes, one slice of
  2 contexts, two staging buffers and 16 UEs (`+define+LY_SMALL`). The large
  build with one slice (`rtl/ly_large_one.f`) is the reference for the second
  slice, and a reduced small build of one context and four UEs
  (`rtl/ly_reduced.f`) serves the layout of the whole top.
- Code blocks take a context on the slice with fewer contexts in use, and
  evicted blocks reload on either slice. One arbiter passes the slices'
  results to the writer a whole code block at a time.
- Descriptor rings per UE with validation against the standard's base graphs
  and lifting sizes, per-UE soft-buffer and result windows, deadlines, and
  completions in descriptor order with a phase bit.
- Rate recovery for Qm 1 to 8 and RV 0 to 3 with filler skip, wrap and
  repetition, 32 LLRs a cycle.
- HARQ soft combining with a per-UE, per-process pointer table, write-through
  of the combined soft buffer, and job ends from the writer that close a job's
  state whichever of its code blocks was lost.
- Per-UE 4-bit soft buffers (UE_CFG bit 16): a sign and a 3-bit index into
  eight non-uniform levels per position, two positions a byte, so a
  retransmission reads and writes half the soft-buffer beats. Combining and
  decoding stay 8-bit. An evicted 4-bit code block of new data is loaded again
  from its LLRs, and a 4-bit retransmission reloads from its stored copy,
  which its status record flags.
- UCI-on-PUSCH demultiplexing (descriptor words 14 and 15 and a 64-byte UCI
  record): ly_uci places HARQ-ACK, CSI part 1 and CSI part 2 by the standard's
  data and control multiplexing (NR Multiplexing and channel coding, section
  6.2.7), with frequency hopping (a hop's count runs on past the hop boundary
  where its hop is short, as the standard's loops do), reserved REs for
  HARQ-ACK of up to two bits, DMRS symbols with data REs and NL·Qm from 1 to
  32. It walks the grid ahead of the returned data, drives the LLR fetch,
  sends each code block's E UL-SCH LLRs to rate recovery and writes the UCI
  LLRs to the record's output area on their own requester (ID 5). The
  completion says whether every UCI byte was read and written without error
  (word 1 bits 4 and 5), and counter 0x0088 counts the jobs where not. A UE's
  place in its grid passes from one code block to the next, and an evicted
  4-bit block reloads from its own start. Configured-grant UCI is not
  supported, and a PUSCH without UL-SCH is rejected with NO_ULSCH.
- Layered offset min-sum over BG1 and BG2 at every lifting size, one circulant a
  cycle, with context switching at layer boundaries, early termination and an
  exact final syndrome. The engine predicts from the write-back's fixed timing
  whether a context's next layer would stall, and picks accordingly.
- Weighted sharing of the engine: each UE is charged the circulants of its
  layers against a credit refilled by its weight, and contexts of UEs out of
  credit only fill the engine's idle turns.
- CRC24B per code block and the transport-block CRC combined from partial CRCs
  in any order.
- One AXI4 manager (256-bit data, 40-bit addresses) with per-requester IDs and
  quotas, one AXI4-Lite register port, one level interrupt.
- RAM wrappers that map arrays over 4,096 bits to the ASAP7 platform's macros
  for layout (`LY_RAM_MACROS`). The check-node RAMs of the context banks are
  one-port macros with a one-record write queue, 198 macros in the small
  build's banks (426 with two-port register files) and 1,176 in the large
  build's.

The ports, registers and memory formats are specified in
[doc/interface.rst](doc/interface.rst), the micro-architecture in
[doc/architecture.rst](doc/architecture.rst), and the review of the plan in
[doc/design_review.rst](doc/design_review.rst). Software uses
[sw/ly_regs.h](sw/ly_regs.h). Layout is described in
[pnr/README.rst](pnr/README.rst).

## Layout

| Folder | Contents |
|---|---|
| rtl/ | the design, one module per file; the file lists `ly_large.f`, `ly_small.f`, `ly_large_one.f`, `ly_reduced.f` and the checker list `ly_chk.f` |
| dv/ | bit-exact Python model (`dv/model`), unit testbenches (`dv/unit`), top-level testbench (`dv/top`), proofs (`dv/formal`), cover points (`dv/cover`), test faults (`dv/mutants`), macro models (`dv/macros`), gate-level reset test (`dv/gate`), test inputs (`dv/tests`) |
| doc/ | specification and design documents |
| syn/ | constraints of the whole design |
| pnr/ | layout settings, constraints, flow hooks and the report check |
| sw/ | register header |
| tools/ | everything that names the flow's tools, with their versions |

## Building and testing

```
make setup     # Python packages for the model and the case generators
make lint      # both builds, two linters
make elab      # both builds: no latch, loop, undriven or multiply driven net
make test      # unit, top-level and model tests
make mutants   # the table of deliberate one-line test faults, each on a copy
make formal    # the proofs under dv/formal
make coverage  # line and branch coverage per build and the test plan's cover points
make synth     # the large, one-slice large and small builds at the ASAP7 slow corner, outside CI
make pnr       # tests on the macro models, layout of the units, equivalence and gate-level checks, outside CI
make pnr-top   # layout of the whole small top (PNR_TOP_BUILD=reduced: the reduced top) and gate-level checks of its routed netlist, outside CI
make accuracy  # fixed-point against floating-point BLER, and 8-bit against 4-bit soft buffers over two transmissions, outside CI
```

`.ci/run` installs what the checks need and runs `make lint elab test mutants
coverage` with `make formal` beside them. The proofs start first on half the
cores, and the other targets run at a lower priority, because every proof has
a wall-clock limit. The test runner compiles each testbench once per build and
starts the testbench's other cases from the compiled image. Every simulation
stops at its twentieth error, so a failing run leaves a short log. A step of
a test (case generation, a simulation or a Python check) is stopped at 1,800 s
of CPU time, which does not depend on the load, or at four times that of wall
time. The coverage runs build every testbench a second time under another
simulator and run every unit test and the 57 top-level cases that
`dv/coverage_left_out.txt` does not leave out: 15 of the 90 cases that came
before UCI (registers, reset_mid, illegal_mix, deadline_abort, wrong_sign,
desc_rderr, rv3_filler, deadline_resident, eviction, zero_llr, llr_slverr,
ndi_resident, throughput, reset_load2 and throughput_retx), the 15 stop,
flush and reset cases added since, and all 27 UCI cases, so they are also a
second pass of those tests. The coverage run of
cda57b8, which ran every top-level case but the five
that do not finish under the coverage simulator, showed that these 15 cases
and the unit tests reach every line, branch and cover point that all cases
reached, in 181 s of its 2,395 s of top-level runs. The other cases are listed
in `dv/coverage_left_out.txt` with their reason, and `make coverage COV_ALL=1`
runs them again and prints a new choice. The model and case generators
use numpy, py3gpp and galois from the Python registry. `.ci/run` needs
`FLOW_HOME` to name the OpenROAD flow scripts, whose ASAP7 libraries the test
faults' equivalence proofs read. The tools behind each target are listed in
[tools/README.rst](tools/README.rst).

A clean clone of cda57b8 with an empty HOME ran `.ci/run` on six cores
(`taskset -c 2-7`) beside a two-core run, and on all eight from its 35th
minute: `make lint` took 177 s, `make elab` 5 s, `make test` 2,515 s (226
tests, 222 passed and 4 known failures), `make mutants` 350 s and `make
formal` 1,178 s beside them, and `make coverage` 1,146 s. The whole run passed
in 70 minutes and took 286 minutes of CPU time. That run still ran every
top-level case in `make coverage`.

A clean clone of 93ad7e0 with an empty HOME ran `.ci/run` on two cores
(`taskset -c 0,1`) while the machine's other six cores were loaded well past
their count, and a few processes without a core mask ran on cores 0 and 1 as
well. `make lint` took 100 s, `make elab` 3 s, `make test` 4,931 s (228
tests, 224 passed and 4 known failures), `make mutants` 693 s and `make
coverage` 2,891 s, with `make formal` 2,959 s beside them on one core
(22 tasks, all passed). The run passed in 144 minutes and took
248 minutes of CPU time, so CI does not yet finish within 90 minutes on two
cores (see Known issues). No run on eight cores was made of this commit.

A clean clone of 23ed5f1 with an empty HOME ran `.ci/run` on eight cores
and passed in 37 minutes: `make lint` took 73 s, `make elab` 3 s, `make test`
792 s (340 tests, 331 passed and 9 known failures), `make mutants` 218 s
(84 rows, 80 killed, 3 equivalent and one waived survivor) and `make
coverage` 1,105 s (97.4% of lines and 97.3% of branches in the large build,
97.9% and 97.4% in the small, 61 of 62 cover points), with `make formal`
637 s beside them (22 tasks, all passed). The later commits of this release
change only documents.

## Measured results

Figures below come from the make target named with each. Throughput,
isolation, shares and utilization at the top level run under the testbench's
memory with random latency up to 600 ns and random backpressure on every
channel.

| Figure | Large build | Small build | Target | Measured by |
|---|---|---|---|---|
| decoded throughput, BG1, Zc 384, rate near 0.9 | 5250.5 Mb/s (one slice: **5369.1 Mb/s, ratio 0.978**) | 2448.8 Mb/s | 2300 and 450 Mb/s, and two slices not below one | `make test` (top-throughput, ratio-throughput) |
| decoded throughput with UCI on about 15% of every grid's REs, 256QAM, four layers | 3783.0 Mb/s | 2515.6 Mb/s | 2300 and 450 Mb/s | `make test` (top-uci_throughput) |
| UCI grid's load rate against the same job without UCI, NL·Qm 2 and 18, in the case's grid: 14 symbols of 64 beats, two of them DMRS, UCI on 60% of the REs of symbols 0, 3 and 7 (15% of the grid). First at the testbench's memory timing over seeds 1 to 40, then with every burst answered after 600 ns and no backpressure, the same at every seed. The ratio falls as latency rises and as backpressure falls | **63.1% to 81.2% and 63.3% to 83.0%; at 600 ns 52.5% and 52.9%** | **59.5% to 79.0% and 62.2% to 81.7%; at 600 ns 53.0% and 52.9%** | 85% | `make test SEED=n`, n from 1 to 40 (top-uci_load_rate) |
| code blocks a second at the cap of 8, two slices over one, four UEs | **1.40** | | 1.7 | `make test` (ratio-cap8) |
| the same, eight UEs | **1.45** | | 1.7 | `make test` (ratio-cap8_wide) |
| decoded throughput, a quarter of the jobs retransmissions at RV 1 to 3 with combining, 8-bit soft buffers | 2732.4 Mb/s | 892.1 Mb/s | none | `make test` (top-throughput_retx) |
| the same, every UE with 4-bit soft buffers | 1.307 times 8-bit | **0.998 times** | not below 8-bit | `make test` (ratio-retx_sb4) |
| soft-buffer beats of a retransmission of two code blocks, read and written | 100 and 132 (8-bit: 200 and 264) | 100 and 132 | half of 8-bit | `make test` (top-sb4_traffic) |
| lane utilization per slice, two or more of its contexts resident | 87.5% and 89.2% (one slice: 95.5%) | 99.7% | 85% | `make test` (top-utilization) |
| lane utilization, target workload, two resident (engine alone) | 89.7% | 100.0% | 85% | `make test` (unit-core) |
| isolation, three UEs beside one decoding noise at the cap, eight jobs a UE | 88.6% | 76.0% | 70% | `make test` (top-isolation) |
| isolation, three UEs at rate 1/3 beside noise at rate 0.9 | 75.7% | 74.6% | 70% | `make test` (top-isolation_mixed) |
| evictions in the isolation and cap-8 cases | none | none | | `make test` (top-isolation, top-cap8_ratio) |
| largest deviation of a UE's share of the decoded bits from its weight, weights 1, 2, 3 and 2, from the latest first completion to the earliest last completion | 17.6% | 4.9% | 20% | `make test` (top-weights) |
| the same, eight UEs, one with weight field 0 | 4.9% | | 20% | `make test` (top-weights_many) |
| completion after a deadline, one code block stopped | 2444 cycles | 2444 cycles | 4000 + 25 T and 4000 + 11 T cycles | `make test` (top-deadline_abort) |
| the same, one job on all eight contexts at T = 2,003 cycles | 18,417 cycles | | 4000 + 25 T = 54,075 cycles | `make test` (top-deadline_all_contexts) |
| first load phase streaming at 600 ns | 1.000 beats a cycle | | 1 beat a cycle | `make test` (unit-load) |
| loader pace, BG1 Zc 384 rate near 0.9, three staging buffers | 296.3 cycles a block | | about 350 (plan) | `make test` (unit-load) |
| second load phase, BG1 Zc 384 first transmission | 792 words in 792 cycles | | 32 positions a cycle | `make test` (unit-harq) |
| second load phase, BG1 Zc 384 retransmission, 4-bit soft buffer | 325 words in 325 cycles, 163 beats read and 163 written | | 32 positions a cycle | `make test` (unit-harq) |
| RTL lines and branches over the unit testbenches and the top-level cases of the coverage pass | 97.4% and 97.3% | 97.8% and 97.4% | 90% each | `make coverage` |
| test plan cover points (dv/cover_points.txt), both builds | 61 of 62 hit | | all | `make coverage` |
| fixed-point minus floating-point SNR at 10% BLER, BG1 and BG2 at three rates each, Zc 384 | 0.01 to 0.03 dB | | 0.3 dB | `make accuracy` |
| 4-bit minus 8-bit soft buffers, SNR at 10% BLER after RV 0 and RV 2, four graphs and rates | 0.03 to 0.09 dB | | 0.2 dB | `make accuracy` |
| a retransmission reloaded from its 4-bit copy minus the 8-bit decode | 0.06 to 0.18 dB | | 0.3 dB | `make accuracy` |

The accuracy run uses the largest code block of each graph at Zc 384 (BG1
K' 8448 at rates 0.9, 1/2 and 1/3, BG2 K' 3840 at rates 1/5, 1/3 and 2/3),
BPSK over AWGN, RV 0 and the iteration cap of 8, in SNR steps of 0.05 dB. An
SNR point ends once both decoders have 100 block errors, or after 1,000 code
blocks. The BG1 rate 0.9 case is the code block of the throughput workload.

| Graph | Rate | Fixed point at 10% BLER | Floating point | Difference |
|---|---|---|---|---|
| BG1 | 0.9 | 3.60 dB | 3.59 dB | 0.02 dB |
| BG1 | 1/2 | -1.20 dB | -1.22 dB | 0.01 dB |
| BG1 | 1/3 | -3.37 dB | -3.40 dB | 0.03 dB |
| BG2 | 1/5 | -5.84 dB | -5.87 dB | 0.03 dB |
| BG2 | 1/3 | -3.35 dB | -3.37 dB | 0.02 dB |
| BG2 | 2/3 | 0.60 dB | 0.59 dB | 0.01 dB |

The differences are taken before rounding. The run fails when a difference,
with the 95% bounds of both curves, leaves 0.3 dB or a curve has no 10%
crossing in its range.

The second part of `make accuracy` sends each code block twice, RV 0 and then
RV 2 at the same SNR, and decodes the second transmission from the combined
values with 8-bit soft buffers, with 4-bit soft buffers, and from the 4-bit
copy alone as after an eviction (the reload case, against the 8-bit decode).
It uses BPSK, Zc 384 and the iteration cap of 8, with the full count of the
make target (up to 1,000 code blocks or 100 errors of every decode a point, in
steps of 0.05 dB). Both parts were run on this release's model, the second
with its four cases side by side on six processes (105 minutes).

| Graph | Rate | 8-bit | 4-bit | Difference (95% bounds) | Reload | Difference (95% bounds) |
|---|---|---|---|---|---|---|
| BG1 | 0.9 | -2.00 dB | -1.96 dB | 0.03 (0.01 to 0.06) dB | -1.94 dB | 0.06 (0.04 to 0.08) dB |
| BG1 | 1/3 | -6.38 dB | -6.32 dB | 0.06 (0.03 to 0.08) dB | -6.24 dB | 0.13 (0.11 to 0.15) dB |
| BG2 | 2/3 | -3.54 dB | -3.49 dB | 0.05 (0.02 to 0.08) dB | -3.47 dB | 0.07 (0.04 to 0.09) dB |
| BG2 | 1/5 | -8.84 dB | -8.74 dB | 0.09 (0.06 to 0.12) dB | -8.65 dB | 0.18 (0.15 to 0.21) dB |

The quantizer's thresholds and levels (doc/interface.rst, "Soft buffer") were
chosen with the bit-exact model by a coarse search over level sets on 80
frames a case (`dv/model/search_quantizer.py`, run on its own).

Lane utilization with two resident contexts for each graph, lifting size and
the lowest and highest rate, from the engine's own test (`make test`,
unit-core):

| Graph | Zc | Rate | Large build | Small build |
|---|---|---|---|---|
| BG1 | 384 | 1/3 | 94.5% | 100.0% |
| BG1 | 384 | 0.92 | 96.3% | 99.7% |
| BG1 | 96 | 1/3 | 93.4% | 93.4% |
| BG1 | 96 | 0.92 | 96.8% | 96.8% |
| BG1 | 16 | 1/3 | 94.7% | 94.7% |
| BG1 | 16 | 0.92 | 95.8% | 96.9% |
| BG2 | 384 | 1/5 | 91.8% | 99.9% |
| BG2 | 384 | 2/3 | **84.9%** | 100.0% |
| BG2 | 96 | 1/5 | 91.6% | 91.6% |
| BG2 | 96 | 2/3 | **84.9%** | **84.8%** |
| BG2 | 16 | 1/5 | 91.4% | 91.4% |
| BG2 | 16 | 2/3 | **84.7%** | **84.2%** |

Two BG2 code blocks at Zc 96 and rate 1/3 in the small build reach 84.9%.

Proofs run by `make formal`, in the small build except the two-slice proof:

| Property | Unit | Result |
|---|---|---|
| completions of a UE follow its job order, at the right ring slot, with the result arbiter of two slices in front of the writer | ly_wr_track, ly_result_mux | unbounded (k-induction) |
| soft-buffer bursts stay inside the window latched at the block's start, with the extent of either soft-buffer format | ly_harq_rd, ly_harq_wr | unbounded (k-induction) |
| one owner per context bank, state saved and returned unchanged, reads return the owner's last write, also through the check-node write queue (the engine's spacing of a record's read and write is assumed) | ly_ctx | unbounded (k-induction) |
| no loader write or end-of-load marker reaches a bank its loader does not own, and each of two slices takes only its own global context indices (large build widths, engine, unload and RAMs as free stand-ins) | ly_slice | unbounded (k-induction) |
| a UE in credit with a dispatchable code block is dispatched within 32 cycles and before 2 UES dispatches of other UEs, a UE charged nothing is in credit again after two refills, and a refill follows once no UE has credit (2 UEs, 2 contexts, layer costs 1 to 76) | ly_sched | bounded, depth 48 |
| the scheduler environment reaches dispatch, a long wait, eviction and a refill (the covers let a decode run 32 cycles, twice the proof's bound, and the eviction cover has a time limit of 1,800 s) | ly_sched | covers reached within depth 48 |
| the TB CRC combine equals a serial CRC over the payloads (degree-5 generator, C up to 3) | ly_tbcrc | bounded, depth 22 |
| the expired flag kept with each context and pool entry equals the job unit's flag of its tag, and the dispatch commit's pool summary, buffer check and head state from its pick cycle agree with the commit cycle (inputs free but for the scheduler checker's rules, and a job never meets a full UE queue) | ly_sched | unbounded (k-induction) |
| a UE's fresh code blocks are dispatched in order, each right after its job's previous one (a freed tag is out of its UE's queue) | ly_sched | unbounded (k-induction) |
| the generator's last-edge and last-pass flags and the one-edge-row flags equal the compares they replace (banks, unloader and hold free) | ly_ldpc | unbounded (k-induction) |
| a walk of one code block over a whole grid that validation accepts marks Q bytes for every RE of each UCI class (HARQ-ACK over the reserved set counted in the punctured CSI part 2 and UL-SCH bytes) and Q bytes of UL-SCH for every other data RE, sends its beats in order up to the grid's last beat and none after, and ends within the depth (one or two symbols with up to 4 data REs in one of them, Q of 1, 2, 3 or 6, the grid starting at byte 0 or 30 of a beat, both HARQ-ACK forms, hopping on and off, no backpressure) | ly_uci_walk | bounded, depth 30 |
| such walks end with each HARQ-ACK form, with hopping and across a beat boundary | ly_uci_walk | covers reached within depth 30 |

The 84 deliberate test faults of `dv/mutants/mutants.tsv` (`make mutants`):
80 are killed by their unit test, three are proved equivalent, and one of the
two waived rows survives, with its reason in the table (the other is now
killed). Four rows of the first draw left the table because their lines are
gone (the engine's write-back credit check, a scheduler line rewritten in the
split, a line of the scheduler's context pick and one of the HARQ unit's fill
remainder), one of the fifth draw, whose line in the dispatch commit was
rewritten for timing, and one register row whose ring-size line was
rewritten. Two later draws added two rows each, and a fourth draw added six
rows from the result arbiter and the new scheduler modules. A fifth draw took
twelve rows from the lines that the 4-bit soft buffers changed, and a sixth
took six from the lines of the engine's stall prediction. Two scheduler rows of
the fifth draw survived the existing tests at first and were killed by new
scheduler cases. Of the sixth, two that survived at first are killed by new
assertions in the engine's checker, and one is proved equivalent. The previous
release drew five rows from the register unit's interrupt and ring-size
lines, all of them control because the change has no datapath line
(`draw.py --data-rows`), six from the planner and walker of ly_uci, and six
from the lines of the dispatch commit's timing fix and round-robin pointer.
One register row, the reset value of a copy of the completion enable, is
proved equivalent by its own k-induction task (`dv/mutants/m063`), because the
equivalence checker did not decide it within its budget. The pointer row
survived the scheduler's cases at first and is killed by the new round-robin
case, and an older scheduler row whose line now guards only the staged order
is killed by a new assertion in the staging buffers' checker.
Two more rows left because their lines are gone: the HARQ unit's choice of a
load from LLRs, rewritten for code blocks whose soft-buffer writes failed, and
a line of the UCI planner, rewritten for counts that pass the hop boundary.
The draw after it took two rows from the UCI count stage's marks and four from
the HARQ lookup at a job's start. The fault that slows the scheduler's fail
queue to a record every other cycle survived the scheduler's cases at first
and is killed by a new check that a record whose flush answer is in leaves
the queue in the next free cycle. This release drew six rows from the UCI
walker's cut stage and the UCI writer's drain, two from the one-hot steps of
the UCI area's starts and three from the HARQ unit's registers that left the
reset net. The fault that writes an entry of the HARQ writer's list of open
writes on every cycle survived the HARQ unit's test at first and is killed by
a new assertion that compares the list with the writes taken on the AW port.

Synthesis of the whole design at the ASAP7 slow corner (RVT cells, 3.0 ns)
with `make synth`, for the large build with two slices, the one-slice large
build and the small build, each in the form that is laid out (RAM wrappers
built from the platform's macros) and with the RAM wrappers as black boxes.
Nets that reach 16 or more data pins are buffered in synthesis, as layout
does. The ports have the drive and load of a fabric flip-flop and its wire,
and the reset is timed to the port handshakes it holds low. The runs are of
53e95d0, whose RTL is this release's, and all six meet 3.0 ns:

| Build | RAM wrappers | Cells | Registers | Area | Worst setup slack | Worst path |
|---|---|---|---|---|---|---|
| large | macros (1,933) | 1,947,087 | 343,216 | 1,177,082 um2 | +134.1 ps | writer's completion address |
| large | black boxes | 1,926,052 | 338,152 | 265,576 um2 | +133.3 ps | UCI walker, one count stage's chunk into the next stage's marks |
| large, one slice | macros (1,135) | 1,368,980 | 259,403 | 682,976 um2 | +97.5 ps | HARQ unit's open write into the result writer's write address |
| large, one slice | black boxes | 1,337,214 | 254,327 | 187,212 um2 | +90.2 ps | UCI walker, one count stage's chunk into the next stage's space |
| small | macros (460) | 742,935 | 159,536 | 299,415 um2 | +220.8 ps | the same |
| small | black boxes | 675,113 | 145,203 | 96,201 um2 | +380.8 ps | scheduler's share steps into its credits |

The area with macros includes them, and the macro count is in parentheses.

`make pnr` lays out every unit below the top at the small build's sizes from
one config and SDC, at the slow (WC) and fast (BC) corners, with each routed
netlist proved equal to its RTL. An engine slice is laid out as ly_ldpc, its
context banks (ly_ctx) and its unloader (ly_term). The figures are in
[pnr/README.rst](pnr/README.rst). The whole `make pnr` ran on 149a273, whose
RTL is this release's, and passed: the test list on the RAM macros' models
(334 tests, 325 passed and 9 known failures), every unit routed with positive
setup and hold slack at both corners, no router DRC violation and no unrouted
net, every routed netlist proved equal, and the synthesized small top brought
its control outputs to known values after reset and passed bg2_single at gate
level. The whole top (`make pnr-top`) is a known issue.

## Known issues

These are open. A failing test or unhit cover point is also listed, with its
reason, in `dv/known_failures.txt`. A test's entry names the one failure it
excuses (an assertion, a check's message or a figure's label), so `make test`
and `make coverage` report the run as a known failure only when it reached its
testbench's end and every failure line of its log is that one. Any other
failure of a listed test fails the run.

- `.ci/run` does not finish within 90 minutes on two cores. The two-core run
  of 93ad7e0 took 144 minutes (see Building and testing), and both cores were
  busy for the whole of `make test`. It holds about 116 minutes of CPU time and
  the proofs 49, so the two alone need about 83 of the 90 minutes. The longest
  runs were isolation_mixed and isolation_mixed_gen3 in the large build (978 s
  and 963 s, while they shared a core with the proofs), bgpkg (411 s),
  harq_every_tag in the large build (372 s) and isolation_mixed in the small
  build (315 s). The proofs take 2,959 s on one core, and 889 s of it is the
  scheduler's eviction cover. Its prover stops at step 42, where the cover is
  reached, so a shorter stated depth would not shorten it. The coverage pass
  now runs 15 of the top-level cases, and most of its time goes to compiling
  its 34 testbench builds (2,637 s of its 2,891 s here). Shorter top-level
  cases, compiled objects kept across runs and a cheaper compile of the unit
  testbenches' coverage builds are not done.
- The UCI load-rate target is missed. In the grid of top-uci_load_rate (14
  symbols of 64 beats, two of them DMRS, UCI on 60% of the REs of symbols 0,
  3 and 7, 15% of the grid), a UCI job's grid loads at 52.5% (NL·Qm 2) and
  52.9% (NL·Qm 18) of the beats a cycle of the same job without UCI in the
  large build, and at 53.0% and 52.9% in the small build, when every burst is
  answered after 600 ns with no backpressure, against 85%. At the testbench's
  memory timing (random latency up to 600 ns and random backpressure) it
  loads at 63.1% to 81.2% and 63.3% to 83.0% in the large build and 59.5% to
  79.0% and 62.2% to 81.7% in the small build over seeds 1 to 40 (`make test
  SEED=n`, top-uci_load_rate). The ratio falls as latency rises and as
  backpressure falls: the job without UCI streams a beat a cycle once its
  first beat is in, while in the dense symbols the UCI job's fetch waits on
  room in the UCI write buffer, which each entry holds from its burst's read
  request to its write response. These figures belong to that grid and those
  two memory timings only. Other grids with 15% UCI in three symbols, such as
  three consecutive dense symbols, were not measured and can load more
  slowly. The walker also spends about 25 cycles planning at each code
  block's start and its stages take about a dozen more to fill.
- The context banks' early port latency of 250 ps, which times their input
  hold at the fast corner, lies up to 13 ps above the soonest arrival of their
  routed tree at that corner (237 ps), so that check gets a little more credit
  than the tree gives. It has 168.9 ps of slack. An early latency of 235 or
  200 ps stopped the layout in clock-tree synthesis, where hold repair reached
  its buffer limit, because one SDC serves both corners and the slow corner's
  input hold is timed with the same latency against a tree of over 400 ps. The
  flow keeps one SDC from stage to stage, so a latency per corner is not
  built (pnr/README.rst).
- The layout proof of ly_uci takes the x's of its RTL as values that do not
  matter, as those of ly_tbcrc, ly_wr and the top. They come from its
  flip-flop RAM wrappers and from class tables of six rows read at three-bit
  indices, which an assertion keeps below six in simulation. The other x's
  that synthesis finds in its reference were not traced.
- ly_uci has three weaknesses found by reading it, listed in
  dv/known_failures.txt. A fresh code block whose UE holds no cursor of its
  tag and index (only after a deadline stop of the UE's block ahead) is not
  walked and waits for its own deadline stop. The saved cursor is read about
  19 cycles after the walk request, which rests on the rule of one code block
  per UE in the first load phase. `llr_in.ready` depends in the same cycle on
  the incoming beat and on rate recovery's ready, a path that is only timed
  inside ly_uci's own synthesis.
- A bound-checker property that reads state sampled in a reset's last cycle
  can fire at the edge that ends a reset of one cycle, where its `disable iff`
  no longer holds. The four that fired in the short-reset cases (reset_short,
  reset_harq_table, reset_edge and reset_one_cycle at seeds 1 to 4) now ask
  for rst_n where they sample. Others of the same form, such as ly_ctx_fv_chk
  `release_passed_on` and ly_ldpc_chk `record_only_after_last_edge`, did not
  fire in those runs and were not changed.
- The coverage simulator can keep the earlier of two non-blocking writes to
  one signal in one time step when they come from a task that waits between
  them, where the later must win. The testbench's quick register write starts
  at a falling edge for that reason. The first access after a reset with edge
  stimulus (reset_edge, reset_harq_table) still raises the register port's
  valids in the time step where the reset's end drops them, and keeps the
  right value there in the runs made, but rests on that ordering.
- No test-fault rows are drawn yet for ly_uci's top, fetch and extractor
  changes or for the other units' UCI changes, and dv/cover_points.txt has no
  cover point per UCI class, puncture or error yet. The UCI cases reach each of
  them (the generator checks the placement labels and error codes of every
  case against the model), and ly_uci's lines and branches are above 95% in
  both builds (`make coverage`).
- A reload of a UCI code block also reads a beat whose only bytes of the
  block are UL-SCH punctured by HARQ-ACK, which holds no LLR the block needs
  (`make test`, unit-uci_top_reload, listed). Its LLRs are still right.
- The model's placement (`dv/model/lymodel/uci.py`) matches a separate
  transcription of the standard's procedure over sets of REs
  (`dv/model/uci_standard.py`) on every record of the sweep in `make test`
  (model). The copies of NR Multiplexing and channel coding, section 6.2.7,
  that the transcription was written from gave the procedure's equations as
  images that could not be read, so its steps d and m rest on the text around
  them.
- The block model (`dv/model/lymodel/block.py`) decodes UCI jobs, but it is
  looser than the specification in two places. It marks the UCI bytes of a
  code block that never loaded, or whose load the deadline stopped, as bytes
  that may hold any value, where the specification allows only their own value
  or no write, and after a UCI write error it leaves the whole UCI area open,
  because it does not know which burst failed. A deadline that stops a block
  while it loads does not tell the model whether its first load phase had
  ended, so UCI complete and counter 0x0088 are left open then.
- The scheduler's fail records take a job's flush flag from a lookup of the
  HARQ pointer table at the job's first head action, kept per tag until the
  tag is taken again. That the writer frees a tag only after every fail record
  of its job has left the scheduler's fail queue rests on reading the design,
  not on an assertion. The lookup reads a second copy of the pointer table
  without its fill lengths, about 72 kbit in the large build.
- A combined code block (a retransmission) is not evicted until every
  soft-buffer write response of its load has returned clean, so an eviction
  can wait for that round trip beyond the 1,000-cycle window, as the
  specification now states. The tests return those responses at most 400
  cycles late, and the random part of the scheduler case sb_write_fail
  produced no eviction, so its directed parts carry the evidence. The
  scheduler's proof harnesses send only clean write reports. A UE whose other
  contexts hold combined code blocks with a failed soft-buffer write keeps
  them until they are unloaded.
- The case of 4-bit code blocks evicted and stopped around their reload
  (top-sb4_reload_stop) infers the eviction from the eviction counter and
  from soft-buffer reads of blocks that had already loaded, because the ports
  do not tell which block a reload read belongs to. Each of its steps reached
  a record of an evicted block with no iteration at the simulator and
  generator seeds run (1 to 4 and 1 to 3), and the case fails when no step
  does. Its flushed form (flags 0x08) is not run.
- The cases of a UCI block stopped before its walk request
  (top-uci_deadline_walk and top-uci_deadline_walk_mixed) reach the state by
  sweeping deadlines at one memory timing. Before the mend they hung or tripped
  the UCI checker at some simulator seeds only (seeds 1 to 3 were run), and
  the mixed case never failed in the small build, so at another seed they can
  pass without reaching the state. The unit tests unit-llrin_uci and
  unit-uci_top_withdrawn reach it on every run.
- The second engine slice misses its ratio. With every code block at the cap
  of 8, the large build decodes 1.40 times the code blocks a second of the
  one-slice build over four UEs and 1.45 times over eight UEs, against 1.7
  (`make test`, ratio-cap8 and ratio-cap8_wide). They were 1.53 and 1.56
  before the soft-buffer write quota dropped from 12 to 8 to give UCI writes
  their own four. The gap is in the second load phase and the write channel.
  This was the last attempt at this target.
- The release throughput workload decodes 5,250.5 Mb/s with two slices and
  5,369.1 Mb/s with one (`make test`, top-throughput and ratio-throughput,
  0.978), so two slices fall below one. Both are bound by the load path,
  whose second phase now writes soft buffers on 8 slots instead of 12 (5,919.3
  and 5,907.8 Mb/s, ratio 1.002, before), and the ratio moves by a few percent
  with small shifts of the phase-2 starts. The throughput targets of 2,300 and
  450 Mb/s are met.
- The retransmission mix with 4-bit soft buffers in the small build runs 0.998
  times as fast as with 8-bit ones (`make test`, ratio-retx_sb4-small), below
  the target of not running slower. The small build is bound by its engine
  there, so the 4-bit copy saves nothing and its slightly different iteration
  counts decide. It was 0.989 to 1.006 at seeds 1 to 6 of earlier commits. The
  large build runs 1.31 times as fast.
- The largest deviation of a UE's share from its weight in the large build is
  17.6% (`make test`, top-weights), inside the 20% that the case checks but up
  from 8.7% before the soft-buffer write quota dropped to 8. The share rule of
  the specification is one of engine cycles, and it has no bound at the ports:
  the extra of held contexts is not bounded, and the credit range lets a UE of
  small weight run more than one code block ahead. The 20% is checked only on
  the stimuli of top-weights and top-weights_many, and other mixes or seeds
  can exceed it.
- Layout of the whole small top (`make pnr-top`) fails after two attempts.
  On a die of 740 um global routing stayed 3.06 million tracks over capacity.
  On a die of 1,000 um setup missed by 1,036.6 ps after clock-tree synthesis,
  on the path from the check-node unit to context bank macros across the die,
  and the first routes were 10.2 million tracks over. The reduced top
  (`PNR_TOP_BUILD=reduced`, one context and four UEs, 96 lanes because a layer
  folds into at most four passes) also failed, with 196,100 tracks over
  capacity after 30 routing iterations on a die of 800 um and setup 234.1 ps
  short on the reset port's path to `s_axil_bvalid`. No top has a routed
  netlist. The netlists after clock-tree synthesis of the first small attempt
  and of the reduced top, run from unknown values at gate level, brought every
  control output to a known value and passed bg2_single, run by hand with the
  gate-level script. The first one's equivalence proof ran out of the 1,200 s
  budget of that time, and the reduced top's was not run. No top has been
  tried with the present 3,600 s budget. These runs are of the RTL before the
  slices.
- The deadline bound is derived again per build (4,000 + 25 T large, 16 T with
  one slice, 11 T small, T up to 2,000 cycles). It counts the job's own data
  and record bursts and those queued at the deadline, but not the completions
  of other jobs or the data of blocks loaded after the deadline, each of which
  can add a quarter of a round trip. The small build's bound was 4,000 + 4 T
  before, from a shorter count, and its measured completion (2,486 cycles)
  lies well inside both.
- The top-level cases cannot see which slice decodes a code block. Cases
  slices_back_to_back and slices_evict_reload infer the slice from the
  context-choice rule and check that both slices' issue counters move, and
  slices_same_cycle counts second blocks whose data follows the first within 8
  cycles, which can also happen with one slice.
- The simulator's seed (`SEED`) changes memory latency, backpressure and
  register timing. The generated cases are seeded by the case name and build,
  and `make test GEN_SEED=n` draws them from n as well (dv/top/README.rst,
  "Generator seed"). CI runs the test list without it. At generator seeds 2
  and 3 every small-build case passed, and at seed 2 every large-build case,
  with figures inside their spread. At seed 3, 22 large-build cases ran:
  slices_same_cycle finds no pair of blocks within 8 cycles (the smallest gap
  is 10), and isolation_mixed keeps 65.1% against 70%, because one rate-1/3
  block of a good UE fails at the cap of 8 and that run carries one transport
  block fewer. Every result matched the model in both. Both stay in the test
  list as slices_same_cycle_gen3 and isolation_mixed_gen3. The first is a
  listed known failure, and the second kept at least 70% in this release's
  run (`make test`), so it has left the list. The weights case of the large build kept 18.8% against its 20%
  limit at seed 3, and ratio-throughput gave 0.979. A deadline that passes while a 4-bit code block
  waits in the reload pool is tested only in the scheduler's unit test.
- A dispatch commit is dropped when the reload pool or the head changed since
  its pick cycle, and the UE is picked again later. The round-robin pointer
  moves only on commits, a cycle after each, so the UE keeps its turn (`make
  test`, unit-sched_dropped_turn). A deadline fail step waits out every commit
  try, so a step that falls on a dropped commit's cycle goes a cycle later.
  Cover point dispatch_commit_dropped is hit only by the scheduler's unit test
  in `make coverage` (unit-sched_dropped_commit checks that the block is then
  dispatched once, with its own record). The top-level case
  deadline_at_dispatch drops a commit in 3 of its 32 steps in the small build,
  which was seen with a probe on the commit in a scratch copy, but the coverage
  run leaves that case out (dv/coverage_left_out.txt). Over all 128 deadline
  phases of the large build it dropped none, because which phases reach a
  dispatch depends on the steps before them.
- The two-slice ownership proof runs at the large build's widths with the
  engine, the unload and the RAMs as free stand-ins, because the small build
  has one slice. It checks the write ports and indices, not bank contents.
- The result arbiter closes each stream once its block has finished with it,
  but the unload never offers the next block's item before that, so no test or
  proof exercises those gates. Its layout in the small build has no registers,
  because the one-slice form is wires, so that row says little about the
  arbiter.
- A UE takes a second staging buffer only while its first is in phase 2, so
  only several UEs overlap their first load phases. Two rate-0.9 blocks at
  most are in phase 1 at once, because the LLR return buffer holds 256 beats.
- The fourth draw of test faults took six rows from ly_result_mux,
  ly_sched_buf and ly_sched_view and none from ly_slice, whose register stage
  is covered by assertions and the core unit test only. The fifth draw, from
  the lines of the 4-bit soft buffers, left out ly_sched_ctx, ly_sched_fail
  and ly_sched_jobs, because they were being restructured for timing. No draw
  has been made from the lines of the waiting rule or of this release's
  two-stage scheduler decisions. Their unit tests were checked against a few
  planted faults in scratch copies only. The test-fault runner takes unit
  tests only, so every row names a unit test.
- The 128-word register file and the platform's 256-word wide one-port macros
  are not used, because the router could not reach the register file's pins
  cleanly and the wide macros' supply straps sit as close to their pin edge.
  The fake macros' Liberty files give one set of figures for both corners.
- RAM wrappers that don't hold read data or return the old word read x in
  those cases. Only the four-state simulator shows a user that relies on them.
  The checker that a wrapper set for no collision sees none runs in
  simulation, and for the HARQ table, the job table and the writer it rests on
  the ordering of the whole block.
- The equivalence proofs of routed netlists let an x of the RTL take any value
  only in ly_tbcrc, ly_wr and the top, whose flip-flop RAM wrappers read x
  words where neither HOLD_READ nor READ_OLD is set. Every other unit must
  match whatever an x holds. Every routed netlist of pnr/README.rst was proved
  under this rule. The test faults' proofs take no such freedom.
- The check-node write queue's two rules (it never holds more than one record,
  and no read meets a queued write of its own word) are assumptions of the
  context-bank proof and are checked by assertions in simulation only. The
  queue is rarely used (27 times in the small build's core test).
- Lane utilization of two BG2 code blocks at rate 2/3 is 84.2% to 84.9%, and
  two BG2 Zc 96 code blocks at rate 1/3 in the small build reach 84.9%
  (`make test`, unit-core), below 85%. Dense rows share most of their columns,
  and one other layer does not cover the gap to the write-back. This is a
  listed miss of an earlier release. The target workload and the top-level
  figures meet it.
- The engine's stall prediction follows a context's three newest layers,
  which covers every write-back that its next layer can wait for, and it is
  an estimate while passes ahead back up the write-back, which costs cycles
  but never a result. Of the layers picked with a clear flag that rests on an
  estimate, 41 of 2,204 (large) and 47 of 1,997 (small) stalled, and none of
  those picked on exact counts, which the engine's checker and the core
  testbench assert (`make test`, unit-core). The per-slice utilization of
  top-utilization met 85% at seeds 1 to 4 of an earlier commit of this release
  (87.1% to 89.6% per slice with two slices, 94.9% to 96.6% with one, 98.2%
  to 98.4% small).
- The bound on the engine's write-back buffers (at most 23 of 32 edges) rests
  on a written argument checked by assertions in every simulation, not on a
  formal proof.
- With one of two resident contexts held by the engine share, utilization is
  82.1% (unit-core, no target). The remaining idle cycles are mostly turns in
  which the next layers of both contexts would stall.
- The engine share charges the circulants a layer issues, not the cycles it
  stalls for its write-back, and a charge reaches the credit counter three
  cycles after the layer starts. The quantum depends on the build (512 and
  2,048 circulants). The mixed-rate isolation case passes in the large build
  close to its 70% (`make test`, top-isolation_mixed), and at seed 5 of an
  earlier commit of this release it gave 69.9%, below the target (70.7% to
  72.4% at seeds 1 to 4 and 6).
- The scheduler keeps the LLR and soft-buffer offsets of each UE's next code
  block instead of multiplying, which relies on a UE's code blocks leaving in
  order. `make formal` proves that order in the small build
  (sched_state_order), taking a freed tag to be out of its UE's queue, which
  follows from freeing a tag after its completion. The large build's two
  releases in one cycle are not proved.
- The scheduler proof shows the service bound of a UE out of credit in two
  parts (back in credit after two refills, then dispatched within the bound),
  not as one property.
- The top-level share check counts decoded bits of whole completions and
  cannot take out the extra turns of held contexts, which are not visible at
  the ports.
- In the small build, three deliberate scheduler faults that break the rule of
  one context while another UE waits cannot be seen at the scheduler's ports,
  because with two contexts no context is ever free while another UE holds two.
- CYCLE_HI latching and a counter's 32-bit wrap need 2^32 cycles, so they are
  checked in the register unit test from counters set near their end, and at
  the ports only as far as CYCLE_HI reading zero between CYCLE_LO reads
  (counter_clear_cycle). The cycle of a fetch, a completion write or a
  rejection can't be seen at the ports, so prod_fetch_meet, cpl_read_meet and
  reject_clear_meet sweep the register write a cycle at a time and require
  both outcomes at neighbouring offsets. weight_change checks only that the
  shares follow the new weights, not the decision at which they change.
  DESC_SIZE below 2 is checked at the ports only by reading it back, because
  DESC_PROD can't be set at or above the ring size.
- The five top-level cases with timed register accesses (counter_clear_cycle,
  reject_clear_meet, prod_fetch_meet, cpl_read_meet and deadline_at_dispatch)
  pass under the simulator but do not finish under the coverage simulator, and
  the cause is not found. `make coverage` leaves them out, with the reason in
  dv/coverage_left_out.txt, so their lines count for no coverage figure.
- Cover point cpl_err_sb_window is never hit (`make coverage`): no port
  stimulus is known to reach a completion with a window error, because
  validation checks the whole soft-buffer extent against the window that the
  loader checks, and a window moved while a job is in flight leaves the job
  its own snapshot (top-level case sb_window_move). This rests on the
  specification and on that case, not on a proof. The loader's own check is
  hit by the HARQ unit test.
- The cover point of full FIFOs counts all FIFO instances together, because the
  coverage simulator merges the counters of one module's instances, and the
  cover modules bind to internal signals of ly_mem, ly_jobq, ly_wr_track and
  ly_ldpc.
- The HARQ unit and the writer are tested on their own with phase-2 handoffs
  that carry first-phase errors, tied by their shared start and both checkers.
  No test runs the two together with such a handoff, because the scheduler
  never passes one. The writer's checker bounds a stored result's wait for its
  report at 65,536 cycles, a simulation figure that the specification does not
  give.
- The stuck-buffer move of the scheduler costs an eviction each time, so
  decode work is lost, and it is not made once any wait has lasted 256 cycles,
  so a UE can still wait for a decode to end then. A wait's age restarts
  whenever no UE holds more than one context, so a UE can wait long while
  others take turns holding two. The scheduler proof runs the small build,
  where the move can't happen.
- Which code block is evicted is the design's choice, so the 4-bit eviction
  cases check that at least one eviction and one flagged reload happened and
  compare each block with the outcome its flag names. Where the two outcomes
  of a job differ, its completion is compared only on the fields they share.
  The 4-bit traffic case counts the beats of bursts that start in the UE's
  window, not their strobes.
- The mid-traffic reset cases wait for the burst patterns that mark each phase.
  A change that shrinks a phase makes them fail with "phase not open".
- The scheduler's covers run as four parallel proof tasks, which is faster on
  four or more cores and slower on two than one task.
- The switch-at-zero core case finds its alignment by trying up to 32 load
  offsets. A change in engine timing can move the hit, and the case fails when
  none hits.
- The first accuracy run covers the largest code block of each graph at Zc
  384, first transmissions with BPSK only, with no filler, combining or
  higher-order modulation. The quantizer's constants come from a coarse search on few
  frames. The base-graph check skips BG2 encoding at Zc 64 and below, where
  py3gpp's encoder picks another set index.
- No toggle or expression coverage is measured.
