# Longyan-LDPC

Longyan-LDPC is a multi-user 5G NR uplink shared-channel decoder for an O-RAN
distributed-unit SoC. Software posts one descriptor per transport block in a
ring per UE. The block reads the demapper's LLRs, undoes rate matching,
combines them with the HARQ soft buffer, decodes every code block on one
layered LDPC engine shared by several resident code blocks, checks the CRCs,
and writes the decoded data, per-code-block status and a completion per
transport block back to memory. This is release 1.0.

```
 AXI4-Lite --> ly_reg ---- settings, doorbells, counters, irq ----------------+
                 |                                                            |
 memory <--> ly_mem <-+- ly_jobq --> ly_sched --> ly_llrin --> ly_ratercv --> ly_harq
 (AXI4 256)           |  descriptors   |  code blocks          staging        | APP columns
                      |                |  abort, evict, hold                  v
                      |                +-----------------> ly_ctx <--> ly_ldpc --> ly_term
                      |                   layer costs      banks       engine      | data, status
                      +- ly_harq (soft-buffer reads and writes)                    v
                      +- ly_wr <-------------- ly_tbcrc <--------------------------+
                           | job ends to ly_harq
```

## Features

- Two builds from one RTL: 384 lanes, 4 contexts and 64 UEs, or 96 lanes,
  2 contexts and 16 UEs (`+define+LY_SMALL`), one 333 MHz clock.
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
| rtl/ | the design, one module per file; `ly_large.f`, `ly_small.f` and the checker list `ly_chk.f` |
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
make accuracy  # fixed-point against floating-point BLER, outside CI
```

`.ci/run` installs what the checks need and runs `make lint elab test
mutants formal coverage`. The coverage runs build every testbench a second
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
| decoded throughput, BG1, Zc 384, rate near 0.9 | 5529.2 Mb/s | 2423.2 Mb/s | 2300 and 450 Mb/s | `make test` (top-throughput) |
| decoded throughput, a quarter of the jobs retransmissions at RV 1 to 3 with combining | 2247.8 Mb/s | 889.8 Mb/s | none | `make test` (top-throughput_retx) |
| lane utilization, two or more contexts resident | 91.9% | 98.1% | 85% | `make test` (top-utilization) |
| lane utilization, target workload, two resident (engine alone) | 90.4% | 100.0% | 85% | `make test` (unit-core) |
| isolation, three UEs beside one decoding noise at the cap, eight jobs a UE | 84.1% | 75.7% | 70% | `make test` (top-isolation) |
| isolation, three UEs at rate 1/3 beside noise at rate 0.9 | 74.0% | 75.1% | 70% | `make test` (top-isolation_mixed) |
| largest deviation of a UE's share from its weight, weights 1, 2, 3 and 2 | 7.7% | 3.8% | 20% | `make test` (top-weights) |
| the same, eight UEs, one with weight field 0 | 8.2% | | 20% | `make test` (top-weights_many) |
| completion after a deadline | 2453 cycles | 2453 cycles | 4000 + 4 T cycles | `make test` (top-deadline_abort) |
| first load phase streaming at 600 ns | 0.998 beats a cycle | | 1 beat a cycle | `make test` (unit-load) |
| second load phase, BG1 Zc 384 first transmission | 792 words in 792 cycles | | 32 positions a cycle | `make test` (unit-harq) |
| RTL lines and branches over every testbench | 98.4% and 98.1% | 99.6% and 98.7% | 90% each | `make coverage` |
| test plan cover points (dv/cover_points.txt), both builds | 60 of 61 hit | | all | `make coverage` |
| fixed-point minus floating-point SNR at 10% BLER, BG1 and BG2 at three rates each, Zc 64 | -0.03 to 0.05 dB | | 0.3 dB | `make accuracy` |

The accuracy figure was measured by an earlier `make accuracy` run. The
decoding rules have not changed since, but the run was not repeated for this
release.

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

Proofs run by `make formal`, all in the small build:

| Property | Unit | Result |
|---|---|---|
| completions of a UE follow its job order, at the right ring slot | ly_wr_track | unbounded (k-induction) |
| soft-buffer bursts stay inside the window latched at the block's start | ly_harq_rd, ly_harq_wr | unbounded (k-induction) |
| one owner per context bank, state saved and returned unchanged, reads return the owner's last write | ly_ctx | unbounded (k-induction) |
| a UE in credit with a dispatchable code block is dispatched within 32 cycles and before 2 UES dispatches of other UEs, a UE charged nothing is in credit again after two refills, and a refill follows once no UE has credit (2 UEs, 2 contexts, layer costs 1 to 76) | ly_sched | bounded, depth 48 |
| the scheduler environment reaches dispatch, a long wait, eviction and a refill | ly_sched | covers reached within depth 48 |
| the TB CRC combine equals a serial CRC over the payloads (degree-5 generator, C up to 3) | ly_tbcrc | bounded, depth 22 |

The 30 deliberate test faults of `dv/mutants/mutants.tsv` (`make mutants`):
27 are killed by their unit test, one is proved equivalent, and two are waived
with their reasons in the table. Two rows of the first draw left the table
because their lines are gone (the engine's write-back credit check, replaced
by assertions of its bound, and a scheduler line rewritten in the split), and
a second draw added two rows.

Synthesis of the whole design at the ASAP7 slow corner (RVT cells, 3.0 ns,
RAM wrappers as black boxes) with `make synth`:

| Build | Cells | Registers | Area | Worst setup slack |
|---|---|---|---|---|
| large | 1,021,566 | 187,058 | 140,895 um2 | +5.3 ps |
| small | 465,495 | 98,799 | 66,075 um2 | +197.4 ps |

The whole design is too large to lay out here, so `make pnr` lays out seven
units one by one at the small build's sizes from one config and SDC, at the
slow (WC) and fast (BC) corners. The table is in
[pnr/README.rst](pnr/README.rst). Every laid-out unit has every net routed,
no router DRC violation, positive setup and hold slack at both corners, and a
routed netlist proved equal to its RTL. The synthesized small top with macros
leaves reset with every control output known from unknown start values and
passes the top-level test bg2_single.

## Known issues

These are open. A failing test or unhit cover point is also listed, with its
reason, in `dv/known_failures.txt`, so the test run reports it without
failing.

- Synthesis margin: worst setup slack is +5.3 ps in the large build and
  +197.4 ps in the small build (`make synth`), against the working margin of
  300 ps for layout. The large build's worst paths are the writer's issue
  tracking and the HARQ unit's bit-serial remainder. Synthesis stops improving
  a path once it meets the clock, and the slack of the same path was seen to
  move by up to about 500 ps between runs of nearly the same RTL. This is the
  second attempt at this margin.
- Layout covers seven units (ly_tbcrc, ly_llrin, ly_sched, ly_reg, ly_term,
  ly_mem, ly_jobq) at the small build's sizes. ly_wr, ly_ratercv, ly_harq, the
  engine with its context banks, and the top are past the size laid out here
  and have not been placed or routed.
- With the macros, the synthesized small top misses 3.0 ns by 1,013 ps in
  synthesis (`make pnr`), on a rate-recovery bank's queue pointer that drives
  the read enable of the RAM wrapper and its side register with high fanout.
  Synthesis's own estimate of the layout meets it, and it has not been laid
  out.
- The RAM wrappers built from macros hold each write for a cycle and keep the
  last read word in a side register, because the macros leave a same-edge read
  of the written word and idle read data undefined. This costs two words of
  flip-flops per wrapper, about 25,000 flip-flops in the small build. The
  128-word register file is not used, because the router could not reach its
  pins cleanly, and the fake macros' Liberty files give one set of figures for
  both corners.
- ly_mem indexes three-entry arrays with two-bit selects whose fourth value
  never occurs. Simulation gives x there and the netlist any value, so the
  equivalence proofs of routed netlists let an x of the RTL take any value.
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
- Review finding DR-22 is only partly fixed: a UE out of credit still waits for
  a decode to end when both staging buffers hold blocked code blocks. No
  directed test exists for that case.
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
  loader checks. The loader's own check is hit by the HARQ unit test.
- The cover point of full FIFOs counts all FIFO instances together, because the
  coverage simulator merges the counters of one module's instances, and the
  cover modules bind to internal signals of ly_mem, ly_jobq, ly_wr_track and
  ly_ldpc.
- A phase-2 handoff that carries a first-phase error would produce no
  soft-buffer report while its fail result expects one. The scheduler never
  passes such an error, and no test reaches it.
- No top-level case moves a UE's soft-buffer window between two jobs on one
  process. The HARQ unit test covers it.
- The mid-traffic reset cases wait for the burst patterns that mark each phase.
  A change that shrinks a phase makes them fail with "phase not open".
- A checker assertion that fires every cycle makes the simulator print every
  cycle, and one failing run wrote a log of tens of gigabytes.
- The switch-at-zero core case finds its alignment by trying up to 32 load
  offsets. A change in engine timing can move the hit, and the case fails when
  none hits.
- The accuracy figure was measured at Zc 64 only, and not repeated for this
  release. The base-graph check skips BG2 encoding at Zc 64 and below, where
  py3gpp's encoder picks another set index.
- No toggle or expression coverage is measured.
