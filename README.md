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
                 descriptors x4                            APB4
                      |                                      |
                +-----v------+  claim records  +--------+ +-----v-----+
 verdicts x4 <--| sbm_admit  |---------------->| sbm_   | | sbm_csr   |--> irq
                | 4 exact    |<----------------| pushout| | sbm_stats |
                | decisions  |  reports        +---+----+ +-----------+
                +--+-----^---+                     | walks, events x4
          admitted |     | state S(X-1)            |
                   |  +--+-------------+           |
                   |  | sbm_occupancy  | starts    |
                   |  | lengths,windows|------+    |
                   |  +--^-------------+      |    |
          +--------v-----+  | commits   +------v----v---+
          | sbm_addr_tree|--+---------->| sbm_link_mem  |
          | 2 cells/pipe |  appends     | packet records|
          +--^------+----+              +--^------------+
             |      |                      | heads, run reads
   allocate  |      v m_wr x4           +--+----------+
          +--+-----------+   frees      | sbm_dequeue |--> m_deq x8
          |sbm_free_cells|<-------------| 8 ports     |<-- s_deq x8
          |  16 banks    |              +-------------+
          +--------------+
```

## Features

- Four descriptors and four verdicts per cycle, decided in pipe order against
  an exact state that the specification defines cycle by cycle. The verdict
  comes exactly four cycles after the descriptor.
- Priority-aware LQD: the victim port is the longest port counting in-flight
  admissions and the arrival, classes are drained from 0 upward, the own-port
  rule holds, and per-class reservations give a visible free count that never
  goes negative.
- Claims name whole packets from a window of the newest 16 packets of each
  queue, and their surplus is free budget at the decision, usable by the next
  arrival of the same cycle. A deficit beyond the window is claimed in cells
  below it, and the straddling packet is evicted whole. Every allowed class
  offers all its eligible cells, also while claims beyond its window are
  outstanding, and a straddler's uncovered cells go first to the later
  claims on its queue.
- Two cell addresses a cycle into the link memory on every pipe, and up to
  four packets committed a cycle, in pipe order.
- Cell addresses in runs of up to four contiguous cells inside a four-cell
  chunk, per-queue open chunks, and a free-cell manager of 16 banks that
  gives eight allocations and takes sixteen freed cells per cycle.
- Queues linked packet to packet through packet records, so an eviction
  walk jumps to the packet a claim names and a commit is never held by it.
- Four eviction lanes, each with its own walker in the link memory, walking
  four queues at once and reporting on four event lanes.
- Dequeue of whole packets per egress port. A port holds up to four
  requests and answers them back to back, and cells are freed after the
  packet buffer's read latency.
- APB4 registers: identification, status, free count, reservations, alphas,
  per-port and per-queue occupancy, per-queue admission, drop and push-out
  counters, malformed count, error status and interrupt.
- SBM-DT build with per-class alpha from 2^-4 to 2^4.

The specification is [doc/interface.rst](doc/interface.rst). The unit design is
in [doc/design.rst](doc/design.rst) and the review of the plan in
[doc/design_review.rst](doc/design_review.rst). The committed-prefix rule
that is to replace the chained decision loop, with its C model and figures,
is in [doc/decision_loop.rst](doc/decision_loop.rst). The register header for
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

It runs `make lint elab` side by side, then `make test formal formal-sim
mutants coverage`.
`make lint` runs Verilator `-Wall` and slang on both builds (and at the
reduced size of the tests) and slang on the testbenches. `make test`
runs the model self-test, the decision-loop model (`make loop-model`), the
unit testbenches and every run of
`dv/tests/list.tsv` (both builds, short measurements of the targets
included), and ends with an `N passed, M failed` line. `make elab` runs the
synthesis tool's lint on both builds. `make formal` runs the proofs of
`formal/` and `make formal-sim` runs the same properties as assertions in
simulation. `make mutants` runs the mutant table of the units listed in
`dv/mutants/units.txt`. `make coverage` runs the test list under Verilator and
requires 90 % of the RTL's lines and branches. Outside CI, `make targets`
measures the requirements' targets at full length, `make synth` synthesizes
the full design, `make synth-loop` synthesizes the decision loop alone,
`make pnr` lays the block out unit by unit and checks routing and timing at
both corners (doc/layout.rst), and `make sim TEST=name SEED=n` runs one test. The tools and their versions are
listed in [tools/README.rst](tools/README.rst). CI runs `.ci/run`, which
installs missing packages and calls the test command.

## Results

| Figure | Value | Measured by |
|---|---|---|
| Verdict latency | exactly 4 cycles on each of 22,728 verdicts (limit 8) | `make test` (`target_stress_mix_short`), and asserted in every run |
| Priority inversions, three-class stress mix | 0.5038 % of 4,367 push-outs (22 of 11,511 evicted packets that exact LQD would not evict, 17 of them in the tied-pair phase and 5 in the Zipfian phase) over 100,000 cycles at 1,024 cells (target 0.5 %, missed) | `make test` (`target_stress_mix_short`, a listed known failure) |
| Priority inversions, stress mix at full size | 15.63 % of 28,229 push-outs (4,413 of 83,417 evicted packets that exact LQD would not evict) over 1,000,000 cycles at 65,536 cells, 73.4 % of arrivals meeting a full buffer (target 0.5 %, missed). No victim deviation, surplus evictions 9.23 % and deviating drops 2.81 % of push-outs | `make targets` (`target_stress_mix_full`) |
| Priority inversions, older three-class mix | 0.00 % of 562 push-outs (none of 1,517 evicted packets) over 20,000 cycles at 1,024 cells (target 0.5 %, met); 0.53 % of 16,490 push-outs (88 of 41,138 evicted packets) over 600,000 cycles at 1,024 cells (missed) | `make test` (`target_inversions_short`), `make targets` (`target_inversions`) |
| Ingress ready, 129-byte push-out load | 16.01 % of 8,000 cycles and 15.93 % of 500,000 cycles at 1,024 cells, 99.2 % and 99.1 % of arrivals pushing out (target 99.9 % of 1,000,000) | `make test` (`target_ingress_short`), `make targets` (`target_ingress`) |
| Ingress ready, full size and length | 15.90 % of 1,000,000 cycles at 65,536 cells, and 15.91 % of 200,000, every arrival pushing out (target 99.9 %) | `make targets` (`target_ingress_full`, `target_ingress_65536`) |
| Ingress ready, 64-byte line rate | 20.04 % of cycles at 1,024 cells, every arrival pushing out (target 99.9 %) | `make test` (`line_rate_64`, a listed known failure) |
| Hot queue of one-cell packets | 0.286 evicted packets per cycle with 129-byte arrivals (needed 1.68), 0.200 with 64-byte arrivals (needed 2.98), at 8,192 cells | `make test` (`hot_queue_129`, `hot_queue_64`, listed known failures) |
| Throughput against the ideal model | 30.8 % short over 20,000 cycles and 30.2 % short over 600,000 cycles at 1,024 cells (target within 1 % either way) | `make test` (`target_throughput_short`), `make targets` (`target_throughput`) |
| Fragmentation overhead | skewed 0.0 % of 9,100 arrivals and uniform 0.0 % of 7,624 over 60 bursts at 1,024 cells, with 97.2 % and 96.0 % of arrivals meeting a full buffer; over 1,200 bursts skewed 0.0000 % of 186,268, Zipfian 0.0000 % of 149,720 and uniform 0.0000 % of 123,196, with 98.0 %, 97.2 % and 95.1 % meeting a full buffer (targets 0.2 % and 0.5 %) | `make test` (`target_fragmentation_short`, `target_fragmentation_uniform_short`), `make targets` (`target_fragmentation_skewed`, `target_fragmentation_zipf`, `target_fragmentation_uniform`) |
| Throughput against the ideal model, full size | 10.13 % short of the ideal model over 1,000,000 cycles at 65,536 cells (1,008,074 cells delivered against 1,121,729; target within 1 % either way, missed) | `make targets` (`target_throughput_full`) |
| Fragmentation overhead, full size | skewed 0.0000 % of 173,128 arrivals and Zipfian 0.0000 % of 177,768 (target 0.2 %), each over 3,000 bursts at 65,536 cells with 59.0 % and 54.7 % of arrivals meeting a full buffer. The uniform run is void and fails: 44.3 % of its 180,016 arrivals met a full buffer, and at least half must | `make targets` (`target_fragmentation_skewed_full`, `target_fragmentation_zipf_full`, `target_fragmentation_uniform_full`) |
| Worst setup slack at 400 MHz, full size, by unit | -9,477 ps in the decision loop (`admit`), -431 ps `link_mem`, -386 ps `occupancy`. The other six units meet the clock: `free_cells` by 58 ps, `pushout` 286 ps, `stats` 311 ps, `addr_tree` 431 ps, `csr` 524 ps, `dequeue` 976 ps | `make synth` (doc/synthesis.rst) |
| Worst setup slack of paths from `rst_n`, full size | 360 ps (`link_mem`) to 1,707 ps (`admit`), no failing path, so the reset is not registered | `make synth` |
| Decision loop alone, full size | -8,584 ps, 233 logic levels, 66,743 um2 | `make synth-loop` |
| Committed-prefix decision rule, C model | Over 1,000,000 cycles at 65,536 cells: 1.68 decisions per cycle and ingress ready 100 % with 129-byte arrivals all pushing out, 2.98 decisions per cycle at 64-byte line rate with equal ports, tied victim ports and one hot victim queue, 0.006 % inversions on the model's stress mix, every verdict within 8 cycles and every decision equal to a serial reference. Not yet in the RTL (doc/decision_loop.rst) | `make loop-model LOOP_CYCLES=1000000` |
| Layout at 400 MHz, by unit | Routed with no unrouted net and no router violation, worst setup slack 190 ps (`pushout`) to 1,121 ps at the slow corner and worst hold slack 21 ps or more at both corners, in `csr`, `addr_tree`, `dequeue`, `stats` and `pushout` at full size. `free_cells`, `link_mem`, `admit` and `occupancy` do not pass or were not laid out on the present RTL (Known issues, doc/layout.rst) | `make pnr-unit-UNIT` |
| Cells, registers, area, full size | 2,516,246 cells, 197,506 registers, 881,201 um2 over the nine units, of which 549,826 um2 in 208 RAM macros (176 in the block as a whole) | `make synth` |
| Free-cell manager rates | 8.00 allocations and up to 27.2 freed cells per cycle, eight grants in every cycle of a measured window, sixteen cells freed in one cycle | `make sim TEST=unit_free_cells` (4,096 cells) |
| Mutants | 58 rows of the tested units: killed or proved equivalent, two waived | `make mutants` |
| Formal | FIFO order and no loss or duplication (full proof), free-cell ownership and chunk listing (depths 11 and 15), link-memory splice order, chained splices of one queue, walks on four lanes, head records and links (depths 10 and 11 with one append pipe, 8 and 9 with two) | `make formal` |
| Ingress rate, every arrival admitted | 2.976 decisions a cycle over four pipes against 2.977 offered at 64 bytes and 1.678 against 1.678 at 129 bytes, descriptor ready in 100 % of cycles (99.9 % required), with the arrivals spread over all 64 queues at 16,384 cells, and the same figures with every arrival to one queue, or to two, three or four queues of different ports, at 65,536 cells; 2.00 addresses a cycle per pipe with 9,216-byte packets (2.00 required); in both builds (the few-queue runs in the push-out build) | `make test` (`rate_ingress_64`, `rate_ingress_129`, `rate_ingress_one_queue_64`, `rate_ingress_one_queue_129`, `rate_ingress_few_queues_64`, `rate_ingress_few_queues_129`, `rate_ingress_jumbo`) |
| Dequeue rate per port | 0.707 one-cell packets a cycle on the slowest port (0.372 required), 0.500 with one class a port, and 0.497 two-cell packets (0.21 required), at 16,384 cells, in both builds | `make test` (`rate_dequeue_64`, `rate_dequeue_64_one_class`, `rate_dequeue_129`) |

The target figures and their set-ups are described in
[doc/verification.rst](doc/verification.rst) and the synthesis runs in
[doc/synthesis.rst](doc/synthesis.rst). The figures of `make test` come from
its short runs at 1,024 cells. Every row of `make targets`, at 1,024 and at
65,536 cells, was run on the present design in one run of the target, eight
runs side by side, each in 7 to 27 minutes. It ended with 10 runs passed and
3 failed: `target_inversions` and `target_stress_mix_full` miss target 3, and
`target_fragmentation_uniform_full` is void. The synthesis rows by unit come from one
`make synth` run of the present RTL, and the loop row from `make synth-loop` on
the same RTL. The layout
rows come from `make pnr-unit-UNIT` runs of single units, on the RTL that doc/layout.rst names for each.
`make synth` builds the block unit by unit,
because the whole block in one run did not fit beside other work in the
machine's memory.

## Known issues

| Item | Reason |
|---|---|
| Timing at 400 MHz missed by 9.5 ns | Synthesized unit by unit at full size, the decision loop (`admit`) misses the clock by 9,477 ps, `link_mem` by 431 ps and `occupancy` by 386 ps (doc/synthesis.rst). The specification decides the four arrivals of a cycle in pipe order, each on the state left by the one before, so the loop is a one-cycle recurrence of four exact decisions that cannot be pipelined without changing the timing at the ports. Its steps find window stops by compares and form per-port sums before the victim pick. In `link_mem` the worst paths run from a walker's state through the unlink and splice decision into the forward record registers of the record banks, and in `occupancy` from the decision's region cells (input `dec_region_cells`, behind its 500 ps port budget) into the window entries. In the DT build `admit` missed by 1,949 ps before these changes and was not run again. The committed-prefix loop (doc/decision_loop.rst, `make loop-model`) would change the interface timing and has no RTL in the block (design review DR-8, DR-11, DR-20). |
| Ingress ready and throughput targets missed | The push-out engine has four lanes and starts up to four walks a cycle, but a lane evicts one packet at a time, runs never span packets, and a walk of one one-cell packet holds its lane for five cycles. A hot queue is served by one lane at about a ninth of the rate it needs (R-3). Unlinks of walkers on different queues are applied in one cycle, but after random traffic a packet's cells lie in several runs and walks of the four lanes drift apart (DR-7). The reclaimed-cell path of the address tree is not built. The tests `hot_queue_129`, `hot_queue_64`, `line_rate_64`, `reset_lanes` and `four_queue_claims` fail and are listed in `dv/tests/known_issues.tsv`. In `four_queue_claims` the four lanes fall into two pairs one cycle apart after the interior runs of two walkers' first walks meet on one link RAM bank, so the eight-cell round never has events of the four queues in one cycle. |
| Throughput set-up | The ideal model takes every offered descriptor in its offer cycle, and a descriptor offered while its pipe still holds an untaken one is lost to the block. Each dequeue request's class is drawn among the ideal model's non-empty queues of its port. This set-up was chosen after two others gave -3.10 % and +15.92 % on the short run, with the ideal model no upper bound. The block admits nearly the cells the ideal model admits (1,530,344 against 1,543,464 in the full-size run) but delivers fewer; where the difference arises was not traced. On the single-walk design the full-size run found the evicted-tail record fault (fixed, checked by the testbench's record-write check and `lanes_random_seed2`), and a head left in place while 65,536 newer packets commit behind it is fixed and covered by `old_head_wrap`. |
| Full buffer in the uniform run | The burst workloads fill the buffer first and then dequeue at 2 %. In `target_fragmentation_uniform_full` only 44.3 % of the measured arrivals met a full buffer, below the validity limit of half, so its figure is void and the run fails. The workload does not keep the buffer full at 65,536 cells with uniform burst ports. |
| Priority inversions | A priority inversion is an evicted packet that exact LQD on the model's state would not evict, counted over push-out verdicts (doc/interface.rst). The three-class stress mix misses the target at both sizes (Results), and `target_stress_mix_short` fails and is listed in `dv/tests/known_issues.tsv`. The older mix meets it. In the stress mix no push-out takes another victim port or class than exact LQD. |
| Long start window | A start waits while its queue's oldest linked packet is named by a claim not yet evicted, behind the walks queued before that claim. The link memory's own share of a start's wait is bounded (264 cycles for a head advance, 1,875 for a splice, derived in doc/design.rst), but the wait behind walks has no small bound, so the specification's `START_WINDOW` stays at 2,048 cycles, a test limit rather than a derived bound (in `random` a first beat came at most 401 cycles after its request). |
| Window refill from 32 tracked packets | Each queue tracks its newest 32 eligible packets and refills its window of 16 from them, not from the link memory. A hot queue that receives no commits runs out after 32 claimed packets, and later deficits are claimed in cells below the window, which one lane serves one claim at a time. |
| Loose eviction deadline | `EVICT_WINDOW` is 608,856 + 15,080 × (`NUM_CELLS` − 1) cycles (16,035,696 at 1,024 cells), derived in doc/design.rst, while the longest time seen from a verdict to its claim's last event is 529 cycles (`lanes_random`). Most of it is the beyond-only search from the tail. A walk's successor read and the push-out free port take turns with the unlinks and pops they meet, so both waits are bounded, and checker assertions hold them to their terms. The model checks the deadline at the ports and two checker assertions check it per claim record and lane, but at the stated value neither can fire within a test's length. |
| Beyond-window walk from the tail | A claim with only beyond-window cells walks down from the queue's tail past packets committed after it, one packet record read at a time, which is a search of a RAM (design review RT-7). |
| Dequeue response gaps and read-ahead | The specification gives no bound on the pause between beats of a dequeue response, so a stalled response is found only by the watchdog (RT-5). The head record read ahead for the next start is kept from going stale after an unlink by rules of the design that no assertion or directed case checks (RT-4). |
| Admission proof not run | The proof front end builds the rebuilt decision loop with combinational loops and multiple drivers, and the model was not ready within the time limit, so the admission properties run only as assertions in simulation (`make formal-sim`). |
| Run entry fields unused | Run entries link only the runs of one packet, forward, so the run entry's `prev` and `prev2` fields are never read, and synthesis removes the macros that would hold them. |
| Runs hold one packet | The run format can hold the end of one packet and the start of the next, but the run builder closes a run at every packet end. |
| CI time on two cores | `.ci/run` took 48 minutes (2,888 s) on a clean clone on an 8-core machine: the test stage about 21 minutes, formal about 12 (its longest task, `lists`, 694 s), then mutants and coverage. That is above the half-hour aim on eight cores, so a two-core machine would need well over an hour. The longest runs of the test stage (`old_head_wrap`, `reset_full_65536`, `start_claim_consecutive`, `pushout_dequeue_meeting`) have no shorter form that still reaches their case. |
| Layout | `make pnr` fails. `csr`, `addr_tree`, `dequeue`, `stats` and `pushout` pass every check on the present RTL. `free_cells` did not route clean on the RTL before its last change (3,004 router violations at the pins of its 48 register-file macros when the run was stopped). `link_mem` at 4,096 cells was stopped after its clock tree at -651 ps of setup slack. `occupancy` at 4,096 cells routed with no violation on the RTL before its last change but missed setup by 494 ps and hold by 35 ps (slow corner) and 74 ps (fast corner). `admit` at 4,096 cells ended in the detailed route with 4,287 router violations, at -14,060 ps of setup slack after the clock tree, also on the earlier RTL (doc/layout.rst). |
| Netlist checks not run on the present RTL | The routed netlists of `csr`, `stats`, `addr_tree`, `dequeue` and `pushout` are proved equal to their RTL (`csr` and `pushout` on the present RTL). The netlist test (`dr1`) and the reset check from X passed on the RTL before the timing changes of `admit`, `occupancy`, `link_mem`, `pushout`, `free_cells` and `csr` and were not run again, and the four units without a routed netlist have no equivalence result (doc/netlist_checks.rst). |
| Coverage points | Verilator's line points are blocks of statements, so a high share of them is weaker than it reads. `make coverage` reaches 99.8 % of line points (476 of 477) and 99.6 % of branch points (727 of 730) of the RTL, and all 36 cover points, with the runs that are not left out as adding no point (dv/coverage/README.rst). |
| Bounded proofs are shallow | The free-cell proof reaches depths 11 and 15. The link-memory proof reaches depth 10 for walks and 11 for lists with one append pipe, 8 for splice order and 9 for chained splices with two. The walk and splice-order tasks ran to depths 11 and 9 before splices were chained, and ran past the time limit there afterwards (`formal/README.rst`). |
