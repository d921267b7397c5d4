# Longyan-LDPC

Longyan-LDPC is a multi-user 5G NR uplink shared-channel decoder for an O-RAN
distributed-unit SoC. Software posts one descriptor per transport block in a
ring per UE. The block reads the demapper's LLRs, undoes rate matching,
combines them with the HARQ soft buffer, decodes every code block on one
layered LDPC engine shared by several resident code blocks, checks the CRCs,
and writes the decoded data, per-code-block status and a completion per
transport block back to memory.

```
 AXI4-Lite --> ly_reg ---- settings, doorbells, counters, irq ----------------+
                 |                                                            |
 memory <--> ly_mem <-+- ly_jobq --> ly_sched --> ly_llrin --> ly_ratercv --> ly_harq
 (AXI4 256)           |  descriptors   |  code blocks          staging        | APP columns
                      |                |  abort, evict                        v
                      |                +-----------------> ly_ctx <--> ly_ldpc --> ly_term
                      |                                    banks       engine      | data, status
                      +- ly_harq (soft-buffer reads and writes)                    v
                      +- ly_wr <-------------- ly_tbcrc <--------------------------+
```

## Features

- Two builds from one RTL: 384 lanes, 4 contexts and 64 UEs, or 96 lanes,
  2 contexts and 16 UEs (`+define+LY_SMALL`), one 333 MHz clock.
- Descriptor rings per UE with validation against the standard's base graphs
  and lifting sizes, per-UE soft-buffer and result windows, deadlines, and
  completions in descriptor order with a phase bit.
- Rate recovery for Qm 1 to 8 and RV 0 to 3 with filler skip, wrap and
  repetition, 32 LLRs a cycle.
- HARQ soft combining with a per-UE, per-process pointer table and write-through
  of the combined soft buffer.
- Layered offset min-sum over BG1 and BG2 at every lifting size, one circulant a
  cycle, with context switching at layer boundaries, early termination and an
  exact final syndrome.
- CRC24B per code block and the transport-block CRC combined from partial CRCs
  in any order.
- One AXI4 manager (256-bit data, 40-bit addresses) with per-requester IDs and
  quotas, one AXI4-Lite register port, one level interrupt.

The ports, registers and memory formats are specified in
[doc/interface.rst](doc/interface.rst), the micro-architecture in
[doc/architecture.rst](doc/architecture.rst), and the review of the plan in
[doc/design_review.rst](doc/design_review.rst). Software uses
[sw/ly_regs.h](sw/ly_regs.h).

## Layout

| Folder | Contents |
|---|---|
| rtl/ | the design, one module per file; `ly_large.f`, `ly_small.f` and the checker list `ly_chk.f` |
| dv/ | bit-exact Python model (`dv/model`), unit testbenches (`dv/unit`), top-level testbench (`dv/top`), proofs (`dv/formal`), test inputs (`dv/tests`) |
| doc/ | specification and design documents |
| syn/ | constraints |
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
make coverage  # line and branch coverage of the RTL, outside CI
make synth     # both builds at the ASAP7 slow corner, outside CI
make accuracy  # fixed-point against floating-point BLER, outside CI
```

`.ci/run` installs what the checks need and runs `make lint elab test
mutants formal`. The model and case generators use numpy, py3gpp and galois
from the Python registry. The tools behind each target are listed in
[tools/README.rst](tools/README.rst).

## Measured results

Figures below come from the make target named with each. Throughput,
isolation and utilization at the top level run under the testbench's memory
with random latency up to 600 ns and random backpressure on every channel.

| Figure | Large build | Small build | Target | Measured by |
|---|---|---|---|---|
| decoded throughput, BG1, Zc 384, rate near 0.9 | 5507.5 Mb/s | 2421.9 Mb/s | 2300 and 450 Mb/s | `make test` (top-throughput) |
| lane utilization, two or more contexts resident | 97.9% | 98.2% | 85% | `make test` (top-utilization) |
| lane utilization, target workload, two resident (engine alone) | 89.7% | 99.9% | 85% | `make test` (unit-core) |
| isolation, three UEs beside one decoding noise at the cap | 74.1% | **67.9%** | 70% | `make test` (top-isolation) |
| completion after a deadline | 2386 cycles | | 4000 + 4 T cycles | `make test` (top-deadline_abort) |
| first load phase streaming at 600 ns | 0.998 beats a cycle | | 1 beat a cycle | `make test` (unit-load) |
| second load phase, BG1 Zc 384 first transmission | 351 cycles | | 32 positions a cycle | `make test` (unit-harq) |
| RTL line and branch coverage over every testbench, both builds | 99.1% lines, 99.2% branches | | 90% | `make coverage` |
| fixed-point minus floating-point SNR at 10% BLER, BG1 and BG2 at three rates each, Zc 64 | -0.03 to 0.05 dB | | 0.3 dB | `make accuracy` |

Proofs run by `make formal`, all in the small build:

| Property | Unit | Result |
|---|---|---|
| completions of a UE follow its job order, at the right ring slot | ly_wr_track | unbounded (k-induction) |
| soft-buffer bursts stay inside the window latched at the block's start | ly_harq_rd, ly_harq_wr | unbounded (k-induction) |
| one owner per context bank, state saved and returned unchanged, reads return the owner's last write | ly_ctx | unbounded (k-induction) |
| a UE with a dispatchable code block is dispatched within 32 cycles (2 UEs, 2 contexts) | ly_sched | bounded, depth 48 |
| the TB CRC combine equals a serial CRC over the payloads (degree-5 generator, C up to 3) | ly_tbcrc | bounded, depth 22 |

Synthesis of the whole design at the ASAP7 slow corner (RVT cells, 3.0 ns,
RAM wrappers as black boxes) with `make synth`:

| Build | Cells | Registers | Area | Worst setup slack |
|---|---|---|---|---|
| large | 1,026,743 | 187,357 | 141,959 um2 | +4.8 ps |
| small | 467,897 | 98,558 | 66,044 um2 | +79.2 ps |

The large figure was measured after the last timing change to rate recovery,
and the small figure before it. Neither build has been placed and routed yet.

## Known issues

These are open. Each failing test is also listed, with its reason, in
`dv/known_failures.txt`, so the test run reports it without failing.

- Isolation in the small build: the three UEs beside a UE decoding noise at
  the iteration cap keep 67.9% of their throughput, against the 70% target
  (`make test`, top-isolation-small). The noise UE holds one of the two
  contexts for whole decodes.
- Lane utilization of two BG2 code blocks at Zc 96 and rate 1/3 in the small
  build is 72.2%, below 85%, because short dependent layers leave the pipeline
  gap uncovered (`make test`, unit-core). The target workload reaches it.
- Timing margins are thin: +4.8 ps in the large build after synthesis, and the
  layout estimate of the engine's check-node record write is near zero. Place
  and route (`make pnr`), equivalence of the routed netlist and the
  gate-level test have not been run.
- Test fault m002 (the engine's write-back credit check) survives the tests.
  The check never fires in any test, and neither a test that reaches it nor a
  proof that it is unreachable exists yet.
- In the small build, three deliberate scheduler faults that break the rule of
  one context while another UE waits cannot be seen at the scheduler's ports,
  because with two contexts no context is ever free while another UE holds two.
- The scheduling weights mostly break ties, because UEs holding the fewest
  contexts and staging buffers are served first.
- ly_harq keeps a job's state open when the job loses its last code block in
  the first load phase. A later job on the same tag that loses exactly the right
  earlier blocks could be taken for its continuation. No test reaches it.
- ly_wr matches results with soft-buffer reports in a 32-entry table whose
  size rests on an argument, not a proof.
- The core test's case of a context switch in the cycle the syndrome reaches
  zero depends on exact engine timing and is hit only once or twice a run.
- Top level: no case of a last iteration that flips a decision (it is covered
  by the core test), DECERR is never injected, reset in mid-traffic is run once
  per build, and throughput with a retransmission mix is not measured.
- The accuracy figure was measured at Zc 64 only. The base-graph check skips
  BG2 encoding at Zc 64 and below, where py3gpp's encoder picks another set
  index.
- Line and branch coverage (`make coverage`) runs for 11 to 32 minutes, so it
  is not yet part of CI. No toggle or expression coverage is measured.
- The scheduler's dispatch proof is bounded (32 cycles, depth 48). The
  unbounded proof did not finish, and its cover task does not reach the
  eviction cover point within depth 48, so the proof's environment is not shown
  to evict (`make formal`, sched_cover).
