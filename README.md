# Saone-SBM

Saone-SBM is the shared-buffer packet manager of one switch slice. It manages
65,536 cells of 128 bytes for four ingress pipes, eight egress ports and 64
queues (eight classes per port). For every arriving packet it decides to
admit it, admit it by pushing out stored packets (priority-aware Longest Queue
Drop), or drop it. It hands admitted packets their cell addresses, links them
into their queues and returns their addresses when the egress scheduler
dequeues them. Two builds come from one RTL: SBM-PO (push-out) and SBM-DT
(drop-tail Dynamic Threshold).

```
                 descriptors x4                        APB4
                      |                                  |
                +-----v------+   claims   +----------+  +-----v-----+
 verdicts x4 <--| sbm_admit  |----------->| sbm_push |  | sbm_csr   |--> irq
                | decisions  |<-----------| out      |  | sbm_stats |
                +--+-----+---+  reports   +----+-----+  +-----------+
        admitted   |     | deltas              | evict walks, events x4
                   |  +--v------------+        |
                   |  | sbm_occupancy |        |
                   |  | counts, grants|        |
                   |  +--^------------+        |
          +--------v-----+  | starts    +------v--------+
          | sbm_addr_tree|  |           | sbm_link_mem  |
          | write seq x4 |--+---------->| runs, queues  |
          +--^------+----+  appends     +--^------------+
             |      |                      | detach, run reads
   allocate  |      v m_wr x4           +--+----------+
          +--+-----------+   frees      | sbm_dequeue |--> m_deq x8
          |sbm_free_cells|<-------------| 8 ports     |<-- s_deq x8
          +--------------+              +-------------+
```

## Features

- Four descriptors and four verdicts per cycle, decided in pipe order against
  one exact state. Verdict two cycles after the descriptor.
- Priority-aware LQD: victim port is the longest port counting in-flight
  admissions and the arrival, classes drained from 0 upward, own-port rule,
  per-class reservations with a visible free count that never goes negative.
- Claims in cells, served by evicting whole committed packets from the queue
  tail. Surplus cells return to the free count when their cells are back.
- Cell addresses in runs of up to four contiguous cells inside a four-cell
  chunk, per-queue open chunks, a chunk list with merged free masks.
- Dequeue of whole packets per egress port, cells freed after the packet
  buffer's read latency.
- APB4 registers: identification, status, free count, reservations, alphas,
  per-port and per-queue occupancy, per-queue admission, drop and push-out
  counters, malformed count, error status and interrupt.
- SBM-DT build with per-class alpha from 2^-4 to 2^4.

The specification is [doc/interface.rst](doc/interface.rst). The unit design is
in [doc/design.rst](doc/design.rst) and the review of the plan in
[doc/design_review.rst](doc/design_review.rst). The register header for
software is [sw/sbm_regs.h](sw/sbm_regs.h).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL, `sbm_defs.vh`, file lists `sbm_po.f` and `sbm_dt.f`, lint waivers |
| `dv/` | Testbench, bound checkers, C reference model, unit testbenches, test list, mutants |
| `doc/` | Specification, design, design review |
| `sw/` | C register header |
| `tools/` | Everything that names the simulator, synthesis, layout and equivalence tools |
| `scripts/` | Test runner, file-list and mutant scripts |

## Build and test

The test command is:

```
make ci
```

It runs `make lint test elab formal formal-sim mutants coverage`.
`make lint` runs Verilator `-Wall` and slang on both builds (and at the
reduced size of the tests) and slang on the testbenches. `make test`
runs the model self-test, the unit testbenches and every run of
`dv/tests/list.tsv` (both builds, short measurements of the targets
included), and ends with an `N passed, M failed` line. `make elab` runs the
synthesis tool's lint on both builds. `make formal` runs the proofs of
`formal/` and `make formal-sim` runs the same properties as assertions in
simulation. `make mutants` runs the mutant table of the units listed in
`dv/mutants/units.txt`. `make coverage` runs the test list under Verilator and
requires 90 % of the RTL's lines and branches. Outside CI, `make targets`
measures the requirements' targets at full length, `make synth` synthesizes
the full design and `make sim TEST=name SEED=n` runs one test. The tools and their versions are
listed in [tools/README.rst](tools/README.rst). CI runs `.ci/run`, which
installs missing packages and calls the test command.

## Results

| Figure | Value | Measured by |
|---|---|---|
| Verdict latency | 2 cycles after the descriptor (limit 8) | `make targets`, every run |
| Ingress ready, 129-byte push-out load | 2.67 % of 500,000 cycles at 1,024 cells, 3.55 % of 200,000 cycles at 65,536 cells (target 99.9 % of 1,000,000) | `make targets` |
| Fragmentation overhead | uniform 0.042 %, skewed 0.078 %, Zipfian 0.0094 % (targets 0.5 %, 0.2 %, 0.2 %) | `make targets` |
| Priority inversions, three-class mix | 44.6 % of evictions (target 0.5 %) | `make targets` |
| Throughput against the ideal model | 23.9 % short (target within 1 %) | `make targets` |
| Worst setup slack at 400 MHz, full size | -25,408 ps | `make synth` |
| Cells, registers, area, full size | 275,785 cells, 31,936 registers, 262,307 um2 of which 227,856 um2 in 112 RAM macros | `make synth` |
| Initialization sweep | 258 cycles at 1,024 cells | `make test` |
| RTL line and branch coverage | 99.5 % of Verilator's line points, 100 % of its branch points | `make coverage` |
| Mutants | 26 killed, 2 proved equivalent, 2 waived of 30 | `make mutants` |
| Formal | FIFO order and no loss or duplication (full proof), free-cell ownership (depth 16), admission counts (depth 5), queue lock (depth 20) | `make formal` |
| CI on a clean clone | about 8.5 minutes on 8 cores | `.ci/run` |

The target figures and their set-ups are described in
[doc/verification.rst](doc/verification.rst) and the synthesis run in
[doc/synthesis.rst](doc/synthesis.rst). No layout (`make pnr`) has been run.

## Known issues

| Item | Reason |
|---|---|
| Ingress ready, inversions and throughput targets missed | The free-cell manager hands out one cell per cycle, the push-out engine runs one eviction walk at a time on lane 0, and the link memory has one port. Banked allocation, four eviction lanes, a banked link memory and the address tree of the architecture are not built yet (design review DR-6, DR-7, DR-10, R-3). |
| Timing at 400 MHz missed by 25.4 ns | The four decisions of a cycle, with their port maximum and class offers, are one combinational path (design review DR-8). |
| `r4_surplus_reuse` fails | Claims are counted in cells, so arrivals that follow a claim cannot use the surplus of the packet it will evict, and each pushes out its own victim (design review R-4). |
| Long commit and start windows | The single-port link memory makes commits wait up to 688 cycles and starts up to 164 cycles under load (measured by `make test` runs), so the specification's windows are 2,048 and 256 cycles and the testbench's checks of empty responses and eviction order are loose by as much. |
| No eviction deadline | The specification gives none, so under long overload the model's bounds of the free count and port lengths widen and its over-admission and victim-port checks weaken. |
| `prev2` never read | Every run entry carries `prev2`, but the present eviction walk reads one run per cycle. Synthesis removes its 32 link RAM macros. |
| Runs hold one packet | The run format can hold the end of one packet and the start of the next, but the run builder closes a run at every packet end. |
| Layout, gate-level simulation and equivalence | `make pnr`, the netlist simulation and the equivalence check of a routed netlist have not been run. |
| Coverage points | Verilator's line points are blocks of statements, so 99.5 % of them is weaker than it reads. |
| Bounded proofs are shallow | The admission proof reaches depth 5 and the free-cell proof depth 16 (`formal/README.rst`). |
