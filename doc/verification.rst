Saone-SBM verification
======================

The block is verified at the top level by a SystemVerilog testbench with a C
reference model over DPI, both written from the interface specification
alone. Six units also have testbenches of their own, and bound checkers carry
the handshake, FIFO and invariant assertions of every unit. Formal proofs at
small sizes and a mutant table complete the plan.

Top-level testbench
-------------------

The testbench (``dv/tb/``) instantiates ``sbm_top`` with the parameters of the
run and drives it as the neighbours of the block would.

* Pipe drivers offer descriptors on the four pipes with configurable load and
  port, class and length distributions (uniform, skewed, Zipfian, fixed 64,
  129 and 9,216 bytes, malformed), or directed sequences.
* Write-address acceptors take ``m_wr`` beats under random backpressure. A
  packet-buffer model writes a pattern derived from the packet and the cell
  index into each accepted cell.
* Scheduler models issue dequeue requests per port (random or directed
  classes) and take ``m_deq`` beats under random backpressure. Each cell is
  read ``READ_LATENCY`` cycles after its beat and compared with the pattern
  written for that packet and index.
* A scoreboard keeps the owner of every cell (free, in flight, queued, being
  read). An address given out on ``m_wr`` must be free and not read in the
  last ``READ_LATENCY`` cycles. A dequeued packet must be the oldest
  surviving packet of its queue in commit order, with its cells in address
  order. An eviction must name a whole committed packet of its queue that has
  not started.
* Every verdict, commit, request, start, empty response, eviction and free is
  passed to the reference model, and a non-zero return fails the run with the
  model's one-line reason.
* A cycle watchdog fails a run that makes no progress for ``NUM_CELLS / 2 +
  4000`` cycles and prints the state.
* Every test ends by draining the block, checking that every cell is free in
  the scoreboard and in ``FREE_CELLS``, and then admitting exactly
  ``NUM_CELLS`` cells without a push-out or drop (the leak check).

Reference model
---------------

``dv/model/sbm_model.c`` implements the specification's cell-level
priority-aware LQD and Dynamic Threshold. It keeps the state as the ports
show it, with each event applied in the cycle the port shows it. Because the
block may see events later (the staleness windows of the specification), a
verdict is checked against a high and a low bound of the state: an ``ADMIT``
must fit the optimistic visible free count, a push-out or drop must not fit
the pessimistic one, the victim port must be able to win under some
combination of port lengths in the window, and the victim class must be the
lowest class with an offer under the own-port rule. The model then applies
the block's actual verdict, so a legal deviation does not cascade.

The split of a deficit over classes is not visible at the ports. The model
keeps, for every push-out, the least claim the verdict implies and an
uncertain share that later evictions of the allowed classes may draw on.

The model counts verdict deviations, victim-port deviations and priority
inversions against the exact decision at the verdict. ``make model-test``
runs its directed self-test (``dv/model/test_model.c``), which includes
illegal verdicts that must be rejected and a random run of deliberately wrong
policies that must be caught.

Tests
-----

The runs are listed in ``dv/tests/list.tsv`` and run by ``make test``.
Unless stated, a run uses ``NUM_CELLS`` = 1024 so that the buffer fills
quickly.

============================ ===================================================================
Test                         What it covers
============================ ===================================================================
``smoke``                    Identification registers, sixteen packets, dequeue of each.
``random``                   All pipes and ports, mixed lengths, backpressure, repeated
                             push-out, malformed descriptors. Seeds 1 and 2, read latencies
                             1, 4 and 15, and one run at 65,536 cells.
``backpressure``             Heavy backpressure on write addresses and dequeue beats.
``malformed``                Lengths 0 and above 9,216, count and error status, irq.
``pushout_dequeue_meeting``  Push-out and dequeue reaching a one-packet queue, offsets
                             -6 to +6 cycles, including the same cycle.
``jumbo_two_classes``        A 9,216-byte arrival that needs victims from two classes.
``four_arrivals``            Four same-cycle arrivals to the longest port.
``equal_ports``              Equal port lengths, ties to the lower index.
``own_port_longest``         The arrival's own port is the longest.
``reset_full``               Reset with a full buffer and evictions in flight, an APB access
                             in the first cycle after reset, and a descriptor and a dequeue
                             request held through reset that must be taken in the first
                             cycle after initialization.
``dr1`` to ``dr5``           The cases of the first design review.
``r1_same_queue_reuse``,     Cases R-1, R-2, R-4 and R-6 of the second reading of the plan.
``r2_claim_stream``,
``r4_surplus_reuse``,
``r6_resv_overshoot``
``random_init_*``            Smoke, random and reset tests from a random initial state of
                             every register in the block.
``dt_*``                     Drop-tail build: smoke, random (also at 65,536 cells), alpha
                             2^-4 and 2^4, reservations under load, alphas and reservations
                             rewritten during traffic.
``csr_registers``            Every register's reset value and access, byte strobes, every
                             PSLVERR case, sticky and write-one-to-clear status, irq, an
                             access in the first cycle after reset. Both builds.
``csr_counters``             Counters and occupancy registers against counts kept from the
                             port events. Both builds.
============================ ===================================================================

Corner cases of the requirements
--------------------------------

======================================================== ===============================
Case                                                     Test
======================================================== ===============================
Push-out and dequeue on a one-packet queue, same cycle   ``pushout_dequeue_meeting``
9,216-byte arrival with victims from two classes         ``jumbo_two_classes``
Four same-cycle arrivals to the longest port             ``four_arrivals``
Equal port lengths                                       ``equal_ports``
Reset with a full buffer and evictions in flight         ``reset_full``
Access in the first cycle after each reset               ``reset_full``, ``csr_registers``
Random initial state                                     ``random_init_*``
======================================================== ===============================

Targets
-------

The runs of ``dv/tests/targets.tsv`` measure the requirements' targets and
print one ``TARGET`` line each. A missed target is reported, not failed. A
short run of each is also in ``make test``.

=============================== ===================================================================
Target                          Measurement
=============================== ===================================================================
Ingress ready (target 1)        129-byte packets on all four pipes at full load, classes 1 to 7 over
                                a class-0 backlog that is refilled in rounds, so that the buffer
                                stays full and arrivals push out. Ready of pipe 0 is counted after
                                the free count reaches zero, over 500,000 cycles at 1,024 cells and
                                200,000 cycles at 65,536 cells.
Fragmentation (target 2)        Bursts of 100 to 400 cycles at full load on all pipes to one port,
                                gaps of 30 to 150 cycles, dequeue requests at 70 %. The burst port
                                is uniform, skewed (half to port 0) or Zipfian (weight 1/k). An
                                arrival counts when it is dropped or pushed out while the model's
                                free cells covered it, the metric of "OBM: Optimal Shared Packet
                                Buffer Management in Switches" (Evaluation).
Priority inversions (target 3)  Classes 0, 3 and 7 on skewed and Zipfian ports. Evictions that the
                                model's exact state at the verdict would not take, over all
                                evictions.
Verdict latency (target 4)      Checked on every verdict of every run.
Throughput (target 5)           Cells delivered by the block against an ideal exact model
                                (``dv/model/sbm_ideal.c``) fed with the same accepted descriptors
                                and dequeue requests, with frees after ``READ_LATENCY`` and no
                                staleness.
=============================== ===================================================================

Unit testbenches
----------------

==================== ============================================================================
Testbench            What it checks
==================== ============================================================================
``tb_admit``         Admission and occupancy against hand-computed policy cases, both builds.
``tb_free_cells``    Free-cell manager against a cell scoreboard: uniqueness, recombination,
                     same-chunk frees and pops, credits, allocation of every cell after a full
                     free.
``tb_addr_tree``     Address tree with the free-cell manager: beats, packet order, two-cell beats,
                     backpressure, ``tree_afull`` at reset.
``tb_link_mem``      Link memory against a queue model: appends, commits, detaches, walks of
                     dequeued packets, evictions, reuse of just-freed cells, resets.
``tb_dequeue``       Dequeue ports against stand-ins of occupancy and link memory, and the
                     push-out engine against a stand-in walk.
``tb_csr``           Registers, strobes, PSLVERR rules, counters, irq, against a register model.
==================== ============================================================================

Formal
------

``make formal`` runs SymbiYosys on small instances (``formal/README.rst``):
a full proof of the FIFO's order and of nothing lost or duplicated, and
bounded proofs of the free-cell manager's exclusive ownership (16 cells,
depth 16), admission's free-count and count invariants (256 cells, depth 5)
and the link memory's queue lock (16 cells, depth 20). Each property is also
a concurrent assertion that runs in simulation.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults drawn across the units.
They are deliberate test bugs, applied to copies of the RTL by ``make
mutants`` and run against the named test. ``dv/mutants/README.rst`` gives the
rules.

Planned
-------

These cases wait for the full-rate units and are not yet in the list.

* One hot queue of one-cell runs is the victim of every 129-byte arrival on
  four pipes, and of every 64-byte arrival, with nothing dequeued. Ingress
  ready must stay at the target while the ports level (review case R-3).
* Claims on four queues at once, four eviction events in one cycle
  (DR-6, DR-7).
* Sixteen frees and eight allocations per cycle, with frees to one chunk in
  the same cycle (DR-10).

Known weaknesses
----------------

* The model cannot see how a deficit is split over classes, and evictions
  have no deadline in the specification, so under long overload its bounds of
  the free count and port lengths widen and the over-admission and
  victim-port checks lose strength.
* The commit and start windows of the present implementation are long
  (2,048 and 256 cycles), which loosens the checks of empty responses and
  eviction order by the same amount.

Cover points
------------

The cover points of the test plan are cover properties in
``dv/checkers/sbm_cover.sv``, which is bound to ``sbm_top`` and reads its
ports only. An arrival's egress port is not carried by its verdict, so the
checker keeps the port of every descriptor handshake per pipe until the
verdict of that descriptor. Every point is sampled outside reset, except the
reset point itself. The cover property of point ``NAME`` is labelled
``cover_NAME``.

Each run of the simulator prints a ``cover NAME HITS`` line per point of its
build at the end of the run. ``make coverage`` lists every point with its hits
over all runs and fails when a point is never hit and has no exclusion
(``dv/coverage/README.rst``).

============================ ================================================= =============================
Cover point                  What it shows                                     Test
============================ ================================================= =============================
``four_descriptors``         Descriptor handshakes on all four pipes in one    ``four_arrivals``
                             cycle.
``verdict_admit``            An ``ADMIT`` verdict.                             ``smoke``
``verdict_pushout``          An ``ADMIT_PUSHOUT`` verdict (SBM-PO).            ``random``
``verdict_drop_policy``      A ``DROP_POLICY`` verdict (SBM-PO).               ``own_port_longest``
``verdict_drop_threshold``   A ``DROP_THRESHOLD`` verdict (SBM-DT).            ``dt_random``
``verdict_drop_malformed``   A ``DROP_MALFORMED`` verdict.                     ``malformed``
``pushout_other_port``       A push-out whose victim port is not the           ``equal_ports``
                             arrival's port.
``pushout_own_port``         A push-out whose victim port is the arrival's     ``own_port_longest``
                             port.
``four_pushouts_one_victim`` Four ``ADMIT_PUSHOUT`` verdicts in one cycle      ``four_arrivals``
                             that name the same victim port.
``pushout_meets_dequeue``    A push-out verdict and a dequeue handshake on     ``pushout_dequeue_meeting``
                             its victim port in the same cycle.
``evict_max_cells``          An eviction event of 72 cells.                    ``random``
``evict_one_cell``           An eviction event of one cell.                    ``r1_same_queue_reuse``
``wr_two_cells``             A write handshake with ``m_wr_count`` = 2.        ``random``
``wr_backpressure_N``        ``m_wr_valid`` high and ``m_wr_ready`` low on     ``backpressure``
                             pipe N, one point per pipe.
``deq_backpressure_N``       ``m_deq_valid`` high and ``m_deq_ready`` low on   ``backpressure``
                             port N, one point per port.
``deq_empty``                The handshake of an empty dequeue response.       ``random``
``deq_max_cells``            The last handshake of a response whose packet     ``jumbo_two_classes``
                             has 72 cells (9,089 to 9,216 bytes).
``reset_during_transfer``    ``rst_n`` falls after a cycle with a write beat   ``reset_full``
                             or an eviction event.
``apb_error``                An APB access answered with ``s_apb_pslverr``.    ``csr_registers``
``irq``                      ``irq`` high.                                     ``malformed``
============================ ================================================= =============================

In ``four_arrivals`` the first of the four arrivals still fits the free cells,
so that run gives three push-outs in its cycle. ``four_pushouts_one_victim``
is reached by ``random_65536``, ``reset_full`` and the short target runs.
