# Longyan-LDPC

Longyan-LDPC is a multi-user 5G NR uplink shared-channel decoder for an O-RAN
distributed-unit SoC. Software posts one descriptor per transport block in a
ring per UE. The block reads the demapper's LLRs, undoes rate matching,
combines them with the HARQ soft buffer, decodes every code block on a
layered LDPC engine shared by several resident code blocks, checks the CRCs,
and writes the decoded data, per-code-block status and a completion per
transport block back to memory. The large build has two engine slices, each an
engine with its own context banks, behind one scheduler, load path and result
path. The layout of the context banks and of the whole top still fails, and
the second slice misses its throughput ratio (see Known issues).

```
 AXI4-Lite --> ly_reg ---- settings, doorbells, counters, irq ----------------+
                 |                                                            |
 memory <--> ly_mem <-+- ly_jobq --> ly_sched --> ly_llrin --> ly_ratercv --> ly_harq
 (AXI4 256)           |  descriptors   |  code blocks          staging        | APP columns
                      |                |  abort, evict, hold                  v
                      |                +---------------> ly_slice (one or two): register stage,
                      |                   layer costs    ly_ctx <--> ly_ldpc --> ly_term
                      |                                  banks       engine      | data, status
                      +- ly_harq (soft-buffer reads and writes)                  v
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
- Layered offset min-sum over BG1 and BG2 at every lifting size, one circulant a
  cycle, with context switching at layer boundaries, early termination and an
  exact final syndrome.
- Weighted sharing of the engine: each UE is charged the circulants of its
  layers against a credit refilled by its weight, and contexts of UEs out of
  credit only fill the engine's idle turns.
- CRC24B per code block and the transport-block CRC combined from partial CRCs
  in any order.
- One AXI4 manager (256-bit data, 40-bit addresses) with per-requester IDs and
  quotas, one AXI4-Lite register port, one level interrupt.
- RAM wrappers that map arrays over 4,096 bits to the ASAP7 platform's macros
  for layout (`LY_RAM_MACROS`).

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
make synth     # both builds at the ASAP7 slow corner, outside CI
make pnr       # tests on the macro models, layout of the units, equivalence and gate-level checks, outside CI
make pnr-top   # layout of the whole small top (PNR_TOP_BUILD=reduced: the reduced top) and gate-level checks of its routed netlist, outside CI
make accuracy  # fixed-point against floating-point BLER, outside CI
```

`.ci/run` installs what the checks need and runs `make lint elab test
mutants formal coverage`, with the proofs beside the three simulation targets
after `lint` and `elab`. Every simulation stops at its twentieth error, so a
failing run leaves a short log. The coverage runs build every testbench a second
time under another simulator, so they are also a second pass of the test
list. The model and case generators use numpy, py3gpp and galois from the
Python registry. The tools behind each target are listed in
[tools/README.rst](tools/README.rst).

## Measured results

Figures below come from the make target named with each. Throughput,
isolation, shares and utilization at the top level run under the testbench's
memory with random latency up to 600 ns and random backpressure on every
channel.

| Figure | Large build | Small build | Target | Measured by |
|---|---|---|---|---|
| decoded throughput, BG1, Zc 384, rate near 0.9 | 5939.6 Mb/s (one slice: 5874.8 Mb/s) | 2444.4 Mb/s | 2300 and 450 Mb/s, and two slices not below one | `make test` (top-throughput, ratio-throughput) |
| code blocks a second at the cap of 8, two slices over one, four UEs | 1.42 (586,693 against 413,501) | | 1.7 | `make test` (ratio-cap8) |
| the same, eight UEs | 1.44 (608,568 against 422,936) | | 1.7 | `make test` (ratio-cap8_wide) |
| decoded throughput, a quarter of the jobs retransmissions at RV 1 to 3 with combining | 2779.0 Mb/s | 890.3 Mb/s | none | `make test` (top-throughput_retx) |
| lane utilization per slice, two or more of its contexts resident | **81.4%** and 85.6% (one slice: 95.5%) | 98.2% | 85% | `make test` (top-utilization) |
| lane utilization, target workload, two resident (engine alone) | 89.7% | 100.0% | 85% | `make test` (unit-core) |
| isolation, three UEs beside one decoding noise at the cap, eight jobs a UE | 87.9% | 75.2% | 70% | `make test` (top-isolation) |
| isolation, three UEs at rate 1/3 beside noise at rate 0.9 | 105.6% | 74.8% | 70% | `make test` (top-isolation_mixed) |
| largest deviation of a UE's share from its weight, weights 1, 2, 3 and 2 | 8.7% | 3.8% | 20% | `make test` (top-weights) |
| the same, eight UEs, one with weight field 0 | 4.9% | | 20% | `make test` (top-weights_many) |
| completion after a deadline, one code block stopped | 2453 cycles | 2453 cycles | 4000 + 25 T and 4000 + 11 T cycles | `make test` (top-deadline_abort) |
| the same, one job on all eight contexts at T = 2,003 cycles | 18,394 cycles | | 4000 + 25 T = 54,075 cycles | `make test` (top-deadline_all_contexts) |
| first load phase streaming at 600 ns | 1.000 beats a cycle | | 1 beat a cycle | `make test` (unit-load) |
| loader pace, BG1 Zc 384 rate near 0.9, three staging buffers | 296.3 cycles a block | | about 350 (plan) | `make test` (unit-load) |
| second load phase, BG1 Zc 384 first transmission | 792 words in 792 cycles | | 32 positions a cycle | `make test` (unit-harq) |
| RTL lines and branches over every testbench | 98.5% and 98.1% | 99.3% and 98.5% | 90% each | `make coverage` |
| test plan cover points (dv/cover_points.txt), both builds | 60 of 61 hit | | all | `make coverage` |
| fixed-point minus floating-point SNR at 10% BLER, BG1 and BG2 at three rates each, Zc 384 | 0.01 to 0.03 dB | | 0.3 dB | `make accuracy` |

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

Lane utilization with two resident contexts for each graph, lifting size and
the lowest and highest rate, from the engine's own test (`make test`,
unit-core):

| Graph | Zc | Rate | Large build | Small build |
|---|---|---|---|---|
| BG1 | 384 | 1/3 | 94.5% | 100.0% |
| BG1 | 384 | 0.92 | 96.3% | 99.7% |
| BG1 | 96 | 1/3 | 93.4% | 93.4% |
| BG1 | 96 | 0.92 | 97.6% | 97.6% |
| BG1 | 16 | 1/3 | 94.7% | 94.7% |
| BG1 | 16 | 0.92 | 95.8% | 95.8% |
| BG2 | 384 | 1/5 | 91.8% | 99.9% |
| BG2 | 384 | 2/3 | **84.9%** | 100.0% |
| BG2 | 96 | 1/5 | 91.6% | 91.6% |
| BG2 | 96 | 2/3 | **84.9%** | **84.9%** |
| BG2 | 16 | 1/5 | 91.4% | 91.4% |
| BG2 | 16 | 2/3 | **84.1%** | **84.1%** |

Two BG2 code blocks at Zc 96 and rate 1/3 in the small build reach 84.9%.

Proofs run by `make formal`, in the small build except the two-slice proof:

| Property | Unit | Result |
|---|---|---|
| completions of a UE follow its job order, at the right ring slot, with the result arbiter of two slices in front of the writer | ly_wr_track, ly_result_mux | unbounded (k-induction) |
| soft-buffer bursts stay inside the window latched at the block's start | ly_harq_rd, ly_harq_wr | unbounded (k-induction) |
| one owner per context bank, state saved and returned unchanged, reads return the owner's last write | ly_ctx | unbounded (k-induction) |
| no loader write or end-of-load marker reaches a bank its loader does not own, and each of two slices takes only its own global context indices (large build widths, engine, unload and RAMs as free stand-ins) | ly_slice | unbounded (k-induction) |
| a UE in credit with a dispatchable code block is dispatched within 32 cycles and before 2 UES dispatches of other UEs, a UE charged nothing is in credit again after two refills, and a refill follows once no UE has credit (2 UEs, 2 contexts, layer costs 1 to 76) | ly_sched | bounded, depth 48 |
| the scheduler environment reaches dispatch, a long wait, eviction and a refill | ly_sched | covers reached within depth 48 |
| the TB CRC combine equals a serial CRC over the payloads (degree-5 generator, C up to 3) | ly_tbcrc | bounded, depth 22 |

The 36 deliberate test faults of `dv/mutants/mutants.tsv` (`make mutants`):
34 are killed by their unit test, one is proved equivalent, and one of the two
waived rows survives, with its reason in the table (the other is now killed). Four rows of the first draw left the table
because their lines are gone (the engine's write-back credit check, a
scheduler line rewritten in the split, and in this release a line of the
scheduler's context pick and one of the HARQ unit's fill remainder), two later
draws added two rows each, and a fourth draw added six rows from the result
arbiter and the new scheduler modules.

Synthesis of the whole design at the ASAP7 slow corner (RVT cells, 3.0 ns)
with `make synth`, in the form that is laid out (RAM wrappers built from the
platform's macros) and with the RAM wrappers as black boxes. These runs are of
the RTL before the engine slices, and the large build with two slices has not
been synthesized yet:

| Build | RAM wrappers | Cells | Registers | Area | Worst setup slack |
|---|---|---|---|---|---|
| large | macros | 1,046,120 | 191,497 | 484,361 um2 | **-151.5 ps** |
| large | black boxes | 1,026,859 | 187,223 | 142,360 um2 | **-16.1 ps** |
| small | macros | 503,854 | 105,663 | 209,701 um2 | **-53.5 ps** |
| small | black boxes | 482,325 | 99,648 | 67,052 um2 | +166.2 ps |

The area with macros includes them. The large build's macro run
lacked only the `keep` attributes on the HARQ unit's fill sums, which stop
synthesis from sharing one adder between them. Keeping held read data and
deferred writes only where a user needs them took the registers of the macro
form from 344,162 to 191,497 in the large build and from 130,683 to 105,663 in
the small build.

`make pnr` lays out every unit below the top at the small build's sizes from
one config and SDC, at the slow (WC) and fast (BC) corners, with each routed
netlist proved equal to its RTL. The engine is laid out as ly_ldpc and its
context banks (ly_ctx) apart. The figures, all of the RTL before the engine
slices, are in [pnr/README.rst](pnr/README.rst). Every
unit laid out has every net routed, no router DRC violation and positive setup
and hold slack at both corners, except the context banks, which are a known
issue, like the whole top (`make pnr-top`).

## Known issues

These are open. A failing test or unhit cover point is also listed, with its
reason, in `dv/known_failures.txt`, so the test run reports it without
failing.

- Timing of the macro form: `make synth` misses 3.0 ns with the RAM wrappers
  built from macros by 151.5 ps in the large build and 53.5 ps in the small
  build. The worst path in both runs reads the scheduler's job table and goes
  through the first-part compare into the multiply of the code-block build
  (ly_sched_build), and in the large build the engine share's charge into the
  credit counters also misses. Both are logic-depth paths. With black boxes
  the large build misses by 16.1 ps on that charge path and the small build
  meets the clock by 166.2 ps, less than the working margin of 300 ps for
  layout. An earlier run of nearly the same RTL met the clock with black boxes
  in the large build by 97.9 ps, so these paths move by about 100 ps between
  runs. This is the second attempt at these figures.
- The second engine slice misses its ratio. With every code block at the cap
  of 8, the large build decodes 1.42 times the code blocks a second of the
  one-slice build over four UEs and 1.44 times over eight UEs, against 1.7
  (`make test`, ratio-cap8 and ratio-cap8_wide). Over four UEs the waiting rule
  evicts a context whenever a UE's only context ends while another UE holds
  two, and each reload holds the second load phase for about 500 cycles. Over
  eight UEs the second load phase and the write channel set the pace, at about
  450 cycles a block against the 410 that the port's soft-buffer and result
  writes need when W stalls 20% of cycles. This is the second attempt at this
  target.
- Lane utilization of slice 0 in the top-level utilization case is 81.4%,
  below 85% (slice 1 reaches 85.6%, `make test`, top-utilization). A slice
  mostly holds two of the case's contexts, one of them often held by the
  engine share, and the other then takes its next layer even when that layer
  waits for its own write-back. A scratch copy that ignores the hold reaches
  92%.
- The release throughput workload decodes 5,939.6 Mb/s with two slices and
  5,874.8 Mb/s with one (`make test`, ratio-throughput, ratio 1.011). The
  workload is bound by the load path in both builds, so the ratio sits near 1
  and came out at 0.999 with seed 2.
- The large build with two slices has not been synthesized, and no slice has
  been laid out. `make pnr` was not run whole. Its units were laid out on the
  RTL before the slices, and the units that the slice work changed have not
  been laid out again.
- The deadline bound is derived again per build (4,000 + 25 T large, 16 T with
  one slice, 11 T small, T up to 2,000 cycles). It counts the job's own data
  and record bursts and those queued at the deadline, but not the completions
  of other jobs or the data of blocks loaded after the deadline, each of which
  can add a quarter of a round trip. The small build's bound was 4,000 + 4 T
  before, from a shorter count, and its measured completion (2,453 cycles)
  lies well inside both.
- The top-level cases cannot see which slice decodes a code block. Cases
  slices_back_to_back and slices_evict_reload infer the slice from the
  context-choice rule and check that both slices' issue counters move, and
  slices_same_cycle counts second blocks whose data follows the first within 8
  cycles, which can also happen with one slice.
- The two-slice ownership proof runs at the large build's widths with the
  engine, the unload and the RAMs as free stand-ins, because the small build
  has one slice. It checks the write ports and indices, not bank contents.
- The result arbiter closes each stream once its block has finished with it,
  but the unload never offers the next block's item before that, so no test or
  proof exercises those gates.
- A UE takes a second staging buffer only while its first is in phase 2, so
  only several UEs overlap their first load phases. Two rate-0.9 blocks at
  most are in phase 1 at once, because the LLR return buffer holds 256 beats.
- The fourth draw of test faults took six rows from ly_result_mux,
  ly_sched_buf and ly_sched_view and none from ly_slice, whose register stage
  is covered by assertions and the core unit test only.
- Layout of the context banks (ly_ctx) fails after three starts. Its ports run
  straight to 426 macros and their read mux, the clock tree to the macros is 26
  levels deep with 635 to 1,104 ps of latency, and after clock-tree synthesis
  the read data misses setup by 248 ps while the inputs need about 1 ns of hold
  delay each, which hold repair gives up on. The engine itself (ly_ldpc) is
  laid out alone.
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
  control output to a known value and passed bg2_single. The first one's
  equivalence proof ran out of its 1,200 s budget, and the reduced top's was
  not run for that reason.
- The 128-word register file is not used, because the router could not reach
  its pins cleanly, and the fake macros' Liberty files give one set of figures
  for both corners.
- RAM wrappers that don't hold read data or return the old word read x in
  those cases. Only the four-state simulator shows a user that relies on them.
  The checker that a wrapper set for no collision sees none runs in
  simulation, and for the HARQ table, the job table and the writer it rests on
  the ordering of the whole block.
- The equivalence proofs of routed netlists still let an x of the RTL take any
  value in every unit but ly_mem, because the RAM wrappers' x words and
  registers loaded under a reset-or-enable condition give the synthesis
  reference x constants. Arrays indexed past their size are also left in
  ly_ldpc (row, shift and column tables, the pending scoreboard), ly_ldpc_cnu,
  ly_ratercv_bank (word valid bits), ly_harq_col and the macro wrapper's row
  select. The proof of test fault m026 does the same, because ly_llrin's
  arrays of three staging-buffer entries are indexed by two bits. Without that
  freedom it was undecided within its 600 s budget.
- Lane utilization of two BG2 code blocks at rate 2/3 is 84.1% to 84.9%, and
  two BG2 Zc 96 code blocks at rate 1/3 in the small build reach 84.9%
  (`make test`, unit-core), below 85%. Dense rows share most of their columns,
  and one other layer does not cover the gap to the write-back. This is the
  second attempt at this target. The target workload and the top-level
  figures meet it.
- The bound on the engine's write-back buffers (at most 23 of 32 edges) rests
  on a written argument checked by assertions in every simulation, not on a
  formal proof.
- With one of two resident contexts held by the engine share, utilization is
  72.5% (unit-core, no target), because the engine guesses from table flags
  whether a free context's next layer would wait.
- The engine share charges the circulants a layer issues, not the cycles it
  stalls for its write-back. The quantum depends on the build (512 and 2,048
  circulants). In the small build two contexts limit a noise UE more than its
  charge does, so the mixed-rate isolation case would nearly pass with a charge
  per layer too, and the scheduler unit test is the check that tells the two
  charges apart.
- The scheduler proof shows the service bound of a UE out of credit in two
  parts (back in credit after two refills, then dispatched within the bound),
  not as one property.
- The top-level share check counts decoded bits of whole completions and
  cannot take out the extra turns of held contexts, which are not visible at
  the ports.
- In the small build, three deliberate scheduler faults that break the rule of
  one context while another UE waits cannot be seen at the scheduler's ports,
  because with two contexts no context is ever free while another UE holds two.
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
- The mid-traffic reset cases wait for the burst patterns that mark each phase.
  A change that shrinks a phase makes them fail with "phase not open".
- The scheduler's covers run as four parallel proof tasks, which is faster on
  four or more cores and slower on two than one task.
- The switch-at-zero core case finds its alignment by trying up to 32 load
  offsets. A change in engine timing can move the hit, and the case fails when
  none hits.
- The accuracy run covers the largest code block of each graph at Zc 384,
  first transmissions with BPSK only, with no filler, combining or
  higher-order modulation. The base-graph check skips BG2 encoding at Zc 64
  and below, where py3gpp's encoder picks another set index.
- No toggle or expression coverage is measured.
