Saone-SBM verification
======================

The block is verified at the top level by a SystemVerilog testbench with a C
reference model over DPI, both written from the interface specification
alone. The model decides every arrival exactly, so verdicts, first beats and
evictions are compared with it and not with bounds. Seven unit testbenches,
bound checkers on every unit, formal proofs at small sizes and a mutant table
complete the plan.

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
* The testbench keeps the requests that each port holds, in request order,
  from the handshake to the handshake of the last beat. In every cycle
  ``s_deq_ready`` must be high exactly when the sweep has ended and fewer
  than ``DEQ_REQUESTS`` requests were held at the end of the cycle before.
  ``m_deq_start`` marks the oldest request not yet started, and a beat that
  is not taken must stay valid and unchanged in the next cycle.
* A scoreboard keeps the owner of every cell (free, in flight, queued, being
  read). An address given out on ``m_wr`` must be free and not read in the
  last ``READ_LATENCY`` cycles. A response must start a packet queued on its
  port and class, with its cells in address order, and no packet of a queue
  may start after a younger packet of that queue has started. An eviction
  must name the first cell and the cells of a whole queued packet of its
  queue. Every packet record the link memory writes must go to a free cell
  or to a cell of a packet of the writing queue (a white-box check on the
  record write queue's pushes).
* Every descriptor, verdict, write address, request, first beat, non-empty
  beat, eviction and reservation or alpha write is passed to the reference model in the
  cycle it is seen. The model's tick at the end of each cycle returns
  non-zero on an error, and the run fails with the model's one-line reason.
* A cycle watchdog fails a run that makes no progress for ``NUM_CELLS / 2 +
  4000`` cycles and prints the state.
* With ``+EVICT_TRACE`` the testbench prints every cycle that has push-out
  verdicts or eviction events, with the victim queue of each verdict, the
  lane, queue, first cell and cell count of each event, and
  ``s_desc_ready``.
* Every test ends by draining the block. The testbench then checks that every
  cell is free in the scoreboard and in ``FREE_CELLS``, that the model has
  seen every expected eviction, and that ``NUM_CELLS`` cells are admitted
  without a push-out or drop (the leak check).

Reference model
---------------

``dv/model/sbm_model.c`` holds the exact state of the specification's
decision cycles (queue and port lengths, eligible counts, windows, claimed
regions, commit counts, ``F``) and runs two cycles behind the ports, when
every event that a decision cycle needs is known. It checks the following.

* Each verdict exactly (code, victim port and victim class), in the cycle
  ``VERDICT_LATENCY`` after its descriptor.
* Each start against the start rule, decided on ``S(g-1)`` for the start
  cycle ``g`` that ``m_deq_start`` shows in ``g + 1``, however late the first
  beat comes. This includes the wait on a named head and the empty answer
  near a claimed region. A start must fall in ``s + 2`` to ``s +
  START_WINDOW`` of its request and after the port's previous start.
* Each first beat against its start's decision, in exactly cycle
  ``max(g + 2, l + 1)``, where ``l`` is the last beat's handshake of the
  port's previous response. A port may hold at most ``DEQ_REQUESTS``
  requests, and a reset drops them.
* Each eviction against the set of packets that the claims of its queue
  must evict, each exactly once and never in the cycle of its claim's
  verdict, and no event of a queue's claim before every event of its older
  claims on that queue. A claim's beyond cells less the credit it takes from
  unreported straddlers of the queue decide its set. At the end of the test
  no expected eviction may be missing.
* The eviction deadline. Every packet that a claim names or takes beyond a
  window must have its event no later than ``EVICT_WINDOW`` cycles after the
  claim's verdict. The oldest claimed packet still without its event is
  checked in every cycle, before the events of that cycle are matched, and
  again at the end of the test. The testbench passes the specification's
  value for the run's ``NUM_CELLS`` unless the run gives ``+EVICT_WINDOW=N``.
* The count and last flag of each packet's addresses, with none before the
  verdict cycle and none for a dropped packet.
* Its own invariants. ``F`` plus the queued and read cells equals
  ``NUM_CELLS``, and windows and regions stay consistent.

For every arrival that does not fit the visible free cells the model also
decides exact priority-aware LQD on its state, as the specification defines
it for inversions, and marks the packets that exact LQD would evict. Every
packet that the verdict names or covers beyond a window and that is not
marked counts as an inversion. The model also counts push-outs whose victim
port or class differs from exact LQD on the state without the straddlers'
cells freed (victim deviations), push-outs that exact LQD admits into free
cells (surplus evictions), policy drops that exact LQD admits or pushes out
(deviating drops) and beyond-window decisions. ``sbm_model_decide()`` exposes the decision function on an explicit
state for the decision-path unit testbench. ``make model-test`` runs the
directed self-test ``dv/model/test_model.c``, which includes illegal
verdicts, starts and evictions that must be rejected.

Tests
-----

The runs are listed in ``dv/tests/list.tsv`` and run by ``make test``.
Unless stated, a run uses ``NUM_CELLS`` = 1024 so that the buffer fills
quickly.

A run that fails for a known reason is listed in ``dv/tests/known_issues.tsv``
with the check it fails and the reason. An error line is a line of the run's
log in which the simulator reports an error, which is every failed check of
the testbench, failed assertion and ``$fatal``. A listed run is counted as
known, and not as failed, only when it ran to its end (it built, met no time
limit and printed its ``N passed, M failed`` line), logged at least one error
line, and every error line matches the entry's check, an extended regular
expression. Any other failure of a listed run is counted as failed, and so
is a listed run whose entry does not have exactly three fields. ``make test``
and ``make coverage`` apply the same rule through ``scripts/known_issue.sh``.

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
``surplus_same_cycle``       Arrival 0 names a 72-cell packet and arrivals 1 to 3 of the
                             same cycle fit in its surplus. One more cell then names the
                             next packet.
``equal_ports_in_cycle``     Each decision of a cycle changes the longest port, with ties
                             to the lower index, also with the arrival's own port in the tie.
``start_claim_meeting``      A start and a claim on a one-packet queue, the request from 10
                             cycles before to 6 cycles after the descriptor (DR-13).
``commit_during_eviction``   A commit to the victim queue lands while the claim's packets
                             are evicted. A commit counts from the decisions two cycles later.
``dr14_beyond_window``       A jumbo arrival against 16 one-cell packets in the window and
                             56 cells beyond it above a 10-cell head, then a dequeue request
                             for that queue (DR-14).
``hot_queue_window``         Claims drain the window of a hot queue while the packets tracked
                             below it and new commits refill the window.
``window_refill_region``     A beyond-window claim over the 16 packets tracked below the
                             window, then 24 one-cell commits above the claimed region, 8 of
                             which end below the window. Two-cell claims drain the window
                             until they name those 8 after the refill.
``reset_claims``             Reset with claims outstanding (two beyond a window), then
                             arrivals and requests in the first cycle after initialization.
``dr15``                     Port 0 far longer than port 1, drained until it leads the
                             others by less than one cycle of changes, at 8,192 cells (DR-15).
``dr16_tied_64``,            Ports 0 and 1 tie as the longest on a full buffer and four
``dr16_tied_129``            class-7 arrivals a cycle go to ports 2 to 7. Every victim must
                             be the exact one, and the victims alternate (DR-16).
``four_longest_pushout``     Four same-cycle arrivals to the longest port, all four pushing
                             out of lower classes of that port.
``equal_ports_pushout``      Ports 0 to 6 of equal length, four same-cycle arrivals to
                             port 7 that all push out, ties to the lower index and then in
                             turn as the lengths change. With all eight ports equal an
                             arrival's own cells make its port the longest, so no tie would
                             be seen.
``jumbo_one_cell_victims``   A 9,216-byte arrival whose victim port holds one-cell packets
                             in its two lowest classes, so the claim takes 40 and 32 one-cell
                             packets from two classes.
``dr17_straddler``           Eight one-cell packets above P (54 cells), S (72) and H (5), with
                             and without older packets below, a 72-cell arrival that reaches
                             beyond the window so that S straddles, a dequeue request on the
                             queue and two later arrivals (DR-17).
``decision_cases``           The directed cases of ``dv/tests/cases/decisions.tsv``, worked
                             by hand at 1,024 cells: beyond claims after a beyond claim,
                             reservations in the offer, own-port classes, malformed
                             descriptors between claims.
``config_timing``            A reservation or alpha write counts from the decisions two
                             cycles after its access, and the held-back total ``RESV_LAG``
                             cycles later. Both builds (``config_timing_dt``).
``random_init_*``            Smoke, random and reset tests from a random initial state of
                             every register in the block.
``dt_*``                     Drop-tail build: smoke, random (also at 65,536 cells), alpha
                             2^-4 and 2^4, reservations under load, alphas and reservations
                             rewritten during traffic.
``csr_registers``            Every register's reset value and access, byte strobes, every
                             PSLVERR case, sticky and write-one-to-clear status, irq, an
                             access in the first cycle after reset and during the sweep.
                             Both builds.
``csr_counters``             Counters and occupancy registers against counts kept from the
                             port events. Both builds.
``target_*_short``           Short runs of the targets below.
``reset_full_rate``,         Two rounds in which every pipe offers a descriptor in every cycle
``reset_full_65536``         until the buffer is full. Reset comes in a cycle with an eviction
                             event while the model still holds claimed packets without their
                             events, and traffic with push-out follows. At 1,024 cells the
                             rounds of ``reset_full`` come first, and at 65,536 they are left
                             out because they take too long to fill the buffer.
``hot_queue_129``,           Port 0 class 0 holds seven eighths of the buffer in one-cell
``hot_queue_64``             packets, and every pipe sends a 129-byte or a 64-byte arrival to
                             the other ports in every cycle. The evicted packets per cycle over
                             the steady part must reach 1.68 and 2.98. At 8,192 cells.
``line_rate_64``             Every queue of ports 0 to 3 holds one-cell packets, and 64-byte
                             class 7 arrivals to ports 4 to 7 come on every pipe in every
                             cycle, so each claims one packet of a window. A round ends before
                             the windows run dry. Every pipe must be ready in 99.9 % of 20,000
                             cycles, and nine tenths of the arrivals must push out.
``four_queue_claims``        Four ports of equal length and arrivals to the other four, so that
                             the four claims of a cycle name four queues (DR-6, DR-7). Four
                             eviction events must appear in one cycle, every lane must be used,
                             and some cycle must carry events of all four claimed queues.
``head_reuse``,              A head packet of 1 to 72 cells starts with at most two other cells
``head_reuse_latency1``      free, alone or with a packet behind it, and an arrival to the same
                             queue follows 0 to ``READ_LATENCY`` + 4 cycles after its first
                             beat. The queue must then give the packet behind the head and the
                             arrival in order. At least one arrival must take a cell of the
                             head and commit while the head is read. Read latencies 4 and 1.
``start_claim_consecutive``  A start and a claim on a one-packet queue of 1 to 72 cells, with
                             claims of one cell, of the packet's cells and of more. The start
                             comes one cycle before, in the cycle of, or one cycle after the
                             claim's decision, each at least five times (DR-13).
``reset_lanes``              Reset in a cycle with events of four victim queues while each still
                             has claims left, so four walks are under way, then traffic with
                             push-out. A round that reaches no such cycle is reset anyway and
                             fails.
``walk_meets_dequeue``       The class 0 queues of ports 0 to 3 claimed down to their heads by
                             four arrivals in one cycle, with dequeue requests from six cycles
                             before to twelve after the descriptors, in four variants (named
                             packets, one named 10-cell head, a head taken beyond the window,
                             the head as straddler). A head either starts by the claim's
                             decision and is never evicted, or is evicted with an empty
                             response. Both kinds of meeting must occur.
``lanes_random``,            Full-load random traffic on hot classes of all ports, 4 x 6,000
``lanes_random_seed2``       cycles. It reports events per cycle and the time from a push-out
                             verdict to the last event its claim implies, against
                             ``EVICT_WINDOW``, and fails on any
                             unexplained event or claimed cell left unevicted, or when no
                             cycle has push-outs on four victim queues. Seed 2 failed the
                             record write check before splices skipped an evicted tail.
``old_head_wrap``            A packet stays at the head of queue 0 while more than 65,536 newer
                             packets commit behind it and are pushed out or dequeued, so the
                             tail takes the head's commit number. The head must then start
                             as the oldest packet.
``claim_beyond_wrap_33000``, A one-cell packet A stays the bottom of queue 0 while 33,000 (or
``claim_beyond_wrap_66000``  66,000) newer one-cell packets commit to the queue and are named
                             again by claims of ports 1 to 7, and port 0 is never dequeued.
                             The window is then named empty, a class 7 reservation hides the
                             free cells, and a one-cell arrival claims one cell beyond the
                             window, which only A covers. A's event (queue 0, its first cell,
                             one cell) must come within ``EVICT_WINDOW``, while five packets
                             commit to queue 0 above the claim.
``claims_order_mixed``       Bursts of four arrivals a cycle against victim ports whose packets
                             hold one to seven cells in an irregular order, so that records of
                             one cycle and of consecutive cycles claim the same queue next to
                             claims on other queues and ports. In directed cycles the older
                             records of a cycle name the window of a queue and a younger one
                             claims beyond it. A walk that starts from the packets of another
                             claim evicts a different set of packets, which the model rejects.
                             The run counts records per cycle, repeated queues, beyond-window
                             claims and events per cycle, and fails when a case is not reached.
``shared_chunk_eviction``    One-cell packets of queue 8 that share chunks. Claims evict the
                             newest one to three of them and keep the older ones, which are
                             read back and whose cells then go to new packets of the same
                             queue. The head is requested from four cycles before to eight
                             after a claim on the packets above it, so it is read while their
                             walk runs. Two records of one cycle name the window and claim
                             beyond it, above three one-cell packets that stay.
``dispatch_reset``           Reset while claims of three or more verdict cycles are unevicted,
                             one queue has claims of two or more of them and all four lanes
                             carried an event in the last 16 cycles. The same queues then take
                             the same packets again and must stay full for ``START_WINDOW``
                             cycles without an event, with the occupancy and push-out
                             registers matching, before claims on them follow.
``free_port_contention``     Ports 0 to 3 start full of 72-cell packets that share chunks,
                             then every pipe sends an arrival in every cycle, half of them of
                             one to three cells, to ports 4 to 7 and 0 to 3 in turn for eight
                             rounds of 500 cycles, with dequeue on several ports. Claims evict
                             whole packets, so evicted runs wait for the free port while
                             dequeue runs and allocations go on. Counted from the ports, every
                             round needs an eviction event per 100 cycles, and the whole run
                             25 evicted runs, 40 dequeued runs, 250 allocated cells and 10
                             cycles with evicted runs waiting, a dequeue run and an allocation
                             per 100 cycles.
``offer_after_beyond_*``     Queue 0 holds 200 one-cell packets and a class 7 reservation hides
                             the free cells. A 20-cell arrival to port 1 names the window of
                             queue 0 and claims 4 cells beyond it, and a one-cell arrival to
                             port 1 follows in the same cycle or 1 to 3 cycles later (``_0`` to
                             ``_3``), or in the same cycle with 20 one-cell packets in queue 1
                             (``_higher``). Queue 0 still holds 180 eligible cells, so the
                             second arrival must push out one more packet of queue 0 (victim
                             0/0), and 21 cells of queue 0 and none of queue 1 are evicted.
``reset_apb_in_reset``       ``rst_n`` low for 3 to 6 cycles while an APB master that is not reset
                             with the block writes ``IRQ_ENABLE`` with its access phase one or two
                             cycles before ``rst_n`` rises, and holds the write until
                             ``s_apb_pready``. The write must complete in the second cycle with
                             ``rst_n`` high and take effect. Both builds (``_dt``).
``reset_apb_setup``          The same write with its setup phase in the last cycle with ``rst_n``
                             low and its access phase in the first with it high. Both builds.
``reset_edge_handshakes``    On an idle block, a descriptor, a dequeue request and the access
                             phase of an APB write in the cycle whose closing edge is the first
                             to sample ``rst_n`` low, for resets of 2 to 6 cycles. Each source
                             holds its transfer. The descriptor and the request must be taken
                             once, in the cycle their readies rise after the sweep, and get one
                             verdict and one response, and the write must take effect. Both
                             builds.
``reset_one_cycle``          Push-out traffic at 256 cells for 300 to 1,500 cycles, then ``rst_n``
                             low for exactly one cycle after a cycle with an eviction event, with
                             fewer than 72 cells free and claimed packets not yet evicted, in
                             three rounds. An APB read set up in the first cycle with ``rst_n``
                             high must complete with no wait state. With 2 % malformed
                             descriptors in the traffic, the counter registers are compared
                             after each round with the verdicts and events since the reset.
                             Seeds 1 to 3.
``rate_ingress_jumbo``       A 9,216-byte descriptor on every pipe in every cycle, random
                             ports and classes, no dequeue. Addresses a cycle per pipe while
                             cells are free (see Rates). Both builds.
``rate_ingress_64``,         Descriptors of 64 or 129 bytes at each pipe's 200 Gb/s on an
``rate_ingress_129``         empty buffer, every committed packet requested at once. Decisions
                             a cycle against the offer and descriptor ready (see Rates). Both
                             builds, and the 64-byte run also at ``READ_LATENCY`` 15.
                             ``rate_ingress_one_queue_64`` and ``_129`` send every descriptor
                             to one queue (both builds), and ``rate_ingress_few_queues_64`` and
                             ``_129`` to two, three and four queues of distinct ports in three
                             rounds (PO build).
``rate_dequeue_64``,         Every port backlogged with 64-byte or 129-byte packets and
``rate_dequeue_129``         requested whenever it is ready. Packets a cycle per port (see
                             Rates). Both builds, and the 64-byte run also at
                             ``READ_LATENCY`` 15. In ``rate_dequeue_64_one_class`` all packets
                             of a port are in one class, so that every start advances the head
                             of one queue.
``deq_held_requests``        Requests to full and empty classes of every port under heavy
                             dequeue backpressure, so that ports hold four requests, first
                             beats wait for the response ahead and empty responses lie between
                             packets, each case counted and required. Then a reset while every
                             port holds four requests with a first beat not taken, after which
                             no beat or start may appear. Both builds.
============================ ===================================================================

Every reset test also counts, per reset, the cycles with ``rst_n`` low in
which a ready output is high and the cycles from the first with ``rst_n`` low
until the readies rise in which a valid output is high, and checks that
``s_desc_ready`` and ``s_deq_ready`` rise in cycle ``r + NUM_CELLS / 64 + 1``,
where ``r`` is the first cycle with ``rst_n`` high. After the held APB
transfer it reads ``STATUS`` back to back until bit 0 is set, starting zero or
one cycle later in alternate trials so that some read completes in the cycle
before the rise. Bit 0 must be 0 in every read that completes before that
cycle and 1 from it, and each trial must have reads on both sides.

Rates
-----

The rate tests load one side of the block at its line rate, at 16,384
cells, with every write and dequeue beat accepted in the cycle it is valid.
The scoreboard and the model check every verdict, address, response and
byte throughout, so a run is not a rate measurement alone. A window is
counted at the rising edges after start-up, and each figure is printed as a
``RATIO`` line. A failing check names the test first (for example
``rate_ingress_64: ...``).

A pipe's 200 Gb/s counts 20 bytes of preamble and gap a packet, so a pipe is
offered a 64-byte descriptor every 1.344 cycles on average and a 129-byte
descriptor every 2.384. The offer is made by a credit of 62.5 bytes a cycle,
not drawn at random, and an offer that the pipe cannot present at once waits
in the source. A port's 100 Gb/s gives 0.372 one-cell and 0.210 two-cell
packets a cycle.

=============================== ====================================== ==================================
Run                             Window                                 Passes when
=============================== ====================================== ==================================
``rate_ingress_jumbo``          1,200 cycles, from 144 cycles after    Every pipe takes at least 1.99
                                the last pipe's first address beat.    addresses a cycle (2.00 required).
                                At its end the model must still hold   The run fails if any verdict is not
                                72 free cells.                         ``ADMIT``.
``rate_ingress_64``,            6,000 cycles, from 200 cycles after    The descriptors taken in the window
``rate_ingress_129``            the sweep. Random ports and classes.   reach those offered in it less two
                                Each committed packet is requested     a pipe (2.976 and 1.678 a cycle
                                on its port, presented two cycles      offered), and ``s_desc_ready`` is
                                after its last address behind the      high in at least 99.9 % of cycles.
                                port's earlier requests.
                                                                       Any verdict other than ``ADMIT``
                                                                       fails the run.
``rate_ingress_one_queue_64``,  6,000 cycles as above, at 65,536       As above, in every round. Any
``rate_ingress_one_queue_129``, cells, which hold what the queues gain verdict other than ``ADMIT`` fails
``rate_ingress_few_queues_64``, in the window. Every descriptor names  the run.
``rate_ingress_few_queues_129`` one queue, or in the few-queue runs
                                one of two, three or four queues of
                                distinct ports. The queues are drawn
                                once from the seed. The few-queue runs
                                have three rounds, each with its own
                                reset and window.
``rate_dequeue_64``,            2,500 cycles, from 64 cycles after     Every port carries at least 0.372
``rate_dequeue_129``,           the first request, or fewer once a     (64 bytes) or 0.210 (129 bytes)
``rate_dequeue_64_one_class``   port has no class with more than 8     non-empty responses a cycle. A
                                packets. Three quarters of the buffer  window shorter than 1,000 cycles
                                is filled first. A request is always   voids and fails the run.
                                valid, for a random class with more
                                than 8 packets.
=============================== ====================================== ==================================

Corner cases of the requirements
--------------------------------

======================================================== ===============================
Case                                                     Test
======================================================== ===============================
Push-out and dequeue on a one-packet queue, same cycle   ``pushout_dequeue_meeting``,
                                                         ``start_claim_meeting``,
                                                         ``start_claim_consecutive``
9,216-byte arrival with victims from two classes         ``jumbo_two_classes``,
                                                         ``jumbo_one_cell_victims``
Four same-cycle arrivals to the longest port             ``four_arrivals``,
                                                         ``four_longest_pushout``
Equal port lengths                                       ``equal_ports``,
                                                         ``equal_ports_in_cycle``,
                                                         ``equal_ports_pushout``,
                                                         ``dr16_tied_64``
Surplus used by later arrivals of the same cycle         ``surplus_same_cycle``
Claim beyond a window                                    ``dr14_beyond_window``,
                                                         ``decision_cases``
Reset with a full buffer and evictions in flight         ``reset_full``, ``reset_claims``,
                                                         ``reset_full_rate``,
                                                         ``reset_full_65536``,
                                                         ``reset_lanes``, ``reset_one_cycle``
Access in the first cycle after each reset               ``reset_full``, ``csr_registers``,
                                                         ``reset_one_cycle``
Transfers held through a reset or at its first edge      ``reset_apb_in_reset``,
                                                         ``reset_apb_setup``,
                                                         ``reset_edge_handshakes``
Random initial state                                     ``random_init_*``
Named and beyond claims of one queue in one cycle        ``claims_order_mixed``,
                                                         ``shared_chunk_eviction``
Eviction that leaves older packets of its chunk          ``shared_chunk_eviction``
Reset with claim records of several cycles waiting       ``dispatch_reset``
======================================================== ===============================

Targets
-------

The runs of ``dv/tests/targets.tsv`` measure the requirements' targets and
print one ``TARGET`` line each. A missed target is reported, not failed,
except target 3, whose runs fail when the figure is above 0.5 %. A
figure whose set-up did not hold, for example a buffer that never filled, is
void. Its line reads ``missed, void:`` with the reason, and the run fails. A
short run of each target is also in ``make test``.

=============================== ===================================================================
Target                          Measurement
=============================== ===================================================================
Ingress ready (target 1)        129-byte packets on all four pipes at full load, classes 1 to 7 over
                                a class-0 backlog that is refilled in rounds, so that the buffer
                                stays full and arrivals push out. At full load every pipe offers a
                                descriptor in every cycle, which is more than its 200 Gb/s (0.42
                                descriptors a cycle with 20 bytes of preamble and gap). An offer
                                made while the pipe still holds a descriptor waits in the source
                                until that handshake and is never lost, so valid is high in every
                                cycle. Ready of pipe 0 is counted after
                                the free count reaches zero and a push-out is seen, summed over
                                rounds to 500,000 cycles at 1,024 cells and 1,000,000 at 65,536
                                cells (``target_ingress_full``).
Fragmentation (target 2)        The buffer is first filled at full load with no dequeue requests.
                                Bursts of 100 to 400 cycles at full load on all pipes to one port
                                follow, with gaps of 30 to 150 cycles and dequeue requests at 2 %
                                on every port. That rate is below the bursts' arrival rate, so the
                                buffer stays full at 1,024 and at 65,536 cells. The burst port is
                                uniform, skewed (half to port 0) or Zipfian (weight 1/k). An arrival
                                counts when it is dropped or pushed out while the model's free
                                cells covered it, the metric of "OBM: Optimal Shared Packet Buffer
                                Management in Switches" (Evaluation). The figure is void unless at
                                least half of the measured arrivals found fewer than 72 cells free.
Priority inversions (target 3)  The three-class stress mix (``target_stress_mix``): every pipe
                                at full load, classes 0, 3 and 7 and lengths of 64, 129, 576,
                                1,500 and 9,216 bytes in equal shares, dequeue below the arrival
                                rate with classes served by strict priority, and ports in four
                                phases of equal length (equal loads, two tied victim ports fed
                                by the other six, half of the traffic to port 0, Zipfian). The
                                run fails unless most measured arrivals meet a full buffer. The
                                figure is the model's priority inversions (evicted packets,
                                named or covered beyond a window, that exact LQD on the same
                                state would not evict, as the specification defines them) over
                                push-out verdicts, 100,000 cycles at 1,024 cells in
                                ``make test`` and 1,000,000 at 65,536 cells in ``make targets``
                                (``target_stress_mix_full``). The run also prints the evicted
                                packets, the victim deviations, surplus evictions and deviating
                                drops over push-out verdicts, the share of beyond-window
                                decisions and the decisions per cycle. The older mix
                                ``target_inversions`` (classes 0, 3 and 7 on skewed and Zipfian
                                ports) stays in both lists and is measured the same way.
Verdict latency (target 4)      Checked on every verdict of every run.
Throughput (target 5)           Cells delivered by the block over one offered trace, against the
                                ideal model on the same trace. The difference either way must be
                                at most 1 % of the ideal model's cells.
=============================== ===================================================================

The stress mix of target 3 offers a descriptor on every pipe in every cycle,
at full load as in target 1, with class 0, 3 or 7 and a length of 64, 129,
576, 1,500 or 9,216 bytes drawn with equal chances. A port with no request
valid or in progress raises a request in 1 % of cycles, for its highest
non-empty class in the testbench's queues. Before the measurement the buffer
is filled from empty under the rules of phase 0 until the model holds fewer
than 72 free cells, and that fill is not measured. Each phase then lasts a
quarter of the run, 25,000 cycles at 1,024 cells and 250,000 at 65,536. The
figure depends on the phase length, so it holds only for these lengths.

===== ================ ========================================================= ===========
Phase Name             Arrival port                                              Not served
===== ================ ========================================================= ===========
0     ``equal``        Uniform over the eight ports.                             None
1     ``tied_pair``    The shorter of ports 0 and 1 (port 0 on a tie), by the    0 and 1
                       model's port lengths, while it holds fewer than 144 cells
                       more than the longest of ports 2 to 7, and otherwise one
                       of ports 2 to 7, drawn uniformly. Ports 0 and 1 stay tied
                       as the longest, and the other six take their cells.
2     ``half_port0``   Port 0 with one half, otherwise one of ports 1 to 7,      None
                       drawn uniformly.
3     ``zipf``         Port ``k`` with weight ``1 / (k + 1)``.                    None
===== ================ ========================================================= ===========

The ideal model (``dv/model/sbm_ideal.c``) applies the exact policy with the
block's timing removed. An admitted packet is queued at once, a request is
answered at once, and the packet's cells are free ``READ_LATENCY`` cycles
later. The trace is drawn ahead of the block and does not depend on its
state:

* Each pipe offers descriptors at a set share of its 200 Gb/s, counting 20
  bytes of preamble and gap a packet, with ports from the phase's profile and
  uniform classes.
* Each port offers requests at a set rate. The class is drawn among the
  ideal model's non-empty queues of the port, as a work-conserving scheduler
  of the ideal switch would choose it.

The ideal model takes every descriptor and request in the cycle it is
offered. Valid must stay high until the handshake, so a descriptor offered
while its pipe still holds an earlier one that ready has not taken is lost
to the block. It still goes to the ideal model. Requests wait in order for
their port, so the block answers every request of the trace, some of them
later than the ideal model. The figure is void if the two disagree on the
number of requests or offered descriptors, or if the ideal model breaks an
invariant. The trace has four phases of equal length:

===== =========== ================= ========== =================================
Phase Ports       Lengths           Arrivals   Requests (of a port's 100 Gb/s)
===== =========== ================= ========== =================================
0     Uniform     Mixed             100 %      75 %
1     Skewed      1 to 9,216 bytes  100 %      75 %
2     Zipfian     Mixed             100 %      30 %
3     Uniform     Mixed             50 %       100 %
===== =========== ================= ========== =================================

The mixed lengths are 64 bytes (40 %), 129 bytes (15 %), 65 to 1,500 bytes
(25 %) and 9,216 bytes (20 %). Request rates are set from the phase's mean
packet on the wire (2,103 or 4,629 bytes). Write and dequeue beats are
accepted in 90 % of cycles.

Unit testbenches
----------------

Each is run by ``make sim TEST=unit_NAME`` and by ``make unit``.

==================== ============================================================================
Testbench            What it checks
==================== ============================================================================
``tb_decision``      ``sbm_admit`` with ``sbm_occupancy`` at 256 cells against the model's
                     decision function, on random states with many port and class ties, one-cell
                     packets, jumbo arrivals, hot queues, reservations, slow walks and a
                     reset in the middle of the run, plus directed cases (surplus reuse, claims
                     in consecutive cycles, start and claim meetings, a beyond claim above a long
                     head, starts below a claimed region, a head that starts once the claim
                     under it is served while a later claim is outstanding). The testbench keeps
                     its own tracked lists. It fails unless every case it counts was reached (beyond-window
                     decisions, ties, windows of 0, 1, 15 and 16 entries, starts with a region
                     open, among others), and unless the random phases alone reach claims on
                     a full tracked list, fall-off from the list, refills and refilled claims.
``tb_admit``         The same two units in both builds, driven by the same stimulus, against
                     the model's decision function: directed cases and random traffic with
                     named and beyond reports and waits on a named head. The testbench keeps
                     its own tracked lists and checks every window against them. A directed
                     case starts a queue in the cycle a straddler's report is registered with
                     nothing eligible under it, and fails unless that start is answered empty
                     and the case was reached.
``tb_free_cells``    Free-cell manager against a cell scoreboard: every free cell in exactly one
                     place, the exact ``fc_free_cells``, two frees meeting the pop of their
                     chunk, sixteen cells freed in one cycle, eight cells granted in every
                     cycle of a window, allocation of every cell after a full free, at 256,
                     1,024 and 4,096 cells. The rates of the design notes are measured at
                     4,096 cells.
``tb_addr_tree``     Address tree with the free-cell manager: beats, packet order, two-cell beats,
                     backpressure, ``tree_afull`` at reset.
``tb_link_mem``      Link memory with the push-out engine against a queue model: appends,
                     commits in ticket order on every queue, starts, reads of started packets,
                     claims with named packets and beyond cells, events in service order,
                     reuse of just-freed cells, resets. A packet stays at the bottom of its
                     queue while 32,784 newer ones commit and are evicted by name, and a claim
                     with only beyond cells and three newer packets above it must take it. The
                     claims' ``S`` never falls on a queue. Searches with ``S`` at or one below
                     the commits sent settle in the cycle of a splice on their queue, and the
                     case fails unless one such settle cycle was reached. 64 one-cell packets
                     from four pipes must splice within 40 cycles, and two-address beats on
                     cells in chunk order must pass the builders at 1.9 addresses a cycle per
                     pipe or more. Four slots hold old tails on record bank 5 while two pipes
                     refill queues 0 and 1 with one-cell packets on that bank, and the case
                     fails unless slots were held back for the bank.
``tb_dequeue``       Dequeue ports against stand-ins of occupancy and link memory: start timing,
                     beats, reads, frees after ``READ_LATENCY``.
``tb_csr``           Registers, strobes, PSLVERR rules, counters, irq, against a register model.
==================== ============================================================================

Checkers
--------

The checkers in ``dv/checkers/`` are bound to the units and listed in
``checkers.f``, so every top-level and unit run that builds a unit also
checks it. They hold the concurrent assertions of the handshakes, FIFOs and
invariants. A property that looks across an edge starts only at an edge that
samples ``rst_n`` high and needs ``rst_n`` high at every edge it spans, and a
bounded wait ends at a reset edge, because ``disable iff`` alone no longer
holds one edge after a reset of one cycle.

================================== =============================================================
Checker                            Main properties
================================== =============================================================
``sbm_admit_checker``              Ready and verdicts quiet in reset, ``F`` within bounds, a
                                   verdict four cycles after each handshake, admissions and
                                   claim records consistent with the codes.
``sbm_occupancy_checker``          ``elig <= len <= NUM_CELLS``, window entries and pops within
                                   range, start answers only for requests, never both kinds,
                                   never beyond the eligible cells, never on a named head.
``sbm_free_cells_checker``         Free count and credit bounds, ready buffer room, nothing
                                   before ``init_done``, held requests and frees, one chunk
                                   per bank merge, list room and flags, no double free.
``sbm_addr_tree_checker``          Request queue room, requests that only grow until granted,
                                   deliveries in order into reserved slots, write beats held
                                   with legal and distinct cells, appends equal to the beats.
``sbm_link_mem_checker``           A beat taken in every cycle its builder is free, builder
                                   writes and finished packets held until taken, splices of one
                                   cycle on different record banks and of one queue in ticket
                                   order, commit slots filled only when free,
                                   one link RAM grant per cycle, walks and runs held per lane,
                                   no two walkers on one queue, unlinks of one cycle on
                                   different queues and record banks, a held unlink only for
                                   a conflict and granted within four offered cycles, at most
                                   one successor read per cycle and alone, one read per record
                                   bank, record writes with room, head valid rules, unlinks
                                   apart from starts and head advances, at most 40 commits
                                   counted and not spliced under a walk, the newest named
                                   packet at the tail exactly when nothing was spliced above
                                   the claim, no search passing the head, each record a
                                   search passes numbered ``S + newer_reg - 1`` from the tail
                                   sampled with ``P``, a splice in the settle cycle placed
                                   above that tail, a commit slot held back for its record
                                   bank in at most three cycles with room.
``sbm_pushout_checker``            Claim FIFO room and ``po_claim_afull``, walks issued only
                                   from the four oldest records and each class once, a class
                                   never issued while an older record's class of its queue
                                   waits, the head record issuing when no lane holds its walks,
                                   no two lanes on one queue, busy queues the OR of the lanes,
                                   one event per lane and cycle only after that lane's packet,
                                   reports equal to their events, beyond reports summing to the
                                   claim, run buffer room and release per lane.
``sbm_dequeue_checker``            Start two or more cycles after the request, first beat
                                   exactly two cycles after the answer, beats held, empty beat
                                   shape, frees after ``READ_LATENCY``.
``sbm_csr_checker``                APB protocol, the cycle of ``s_apb_pready``, register
                                   rules.
``sbm_top_checker``                Port rules: readies, valids and victim fields low with
                                   ``rst_n`` low, valids low until the readies rise after a
                                   reset, verdict latency and fields, write beats, eviction
                                   lanes, dequeue requests and beats.
================================== =============================================================

Assertion probes 
~~~~~~~~~~~~~~~~

The assertions of the dispatcher window, the successor-read turn, the free
port's pop hold and the walk's sample of ``P`` and the tail were probed
outside CI. Each probe applied one one-line fault to a copy of the RTL and
ran one test on the copy with seed 1 (40 faults in all). The faults are deliberate test bugs and never enter the
product. The unchanged design passed every test used. The results are listed
below; "first" means no other check fired earlier.

=========================== ================================================ =========================== ==================================
Assertion                   Fault in the copy                                Test                        Result
=========================== ================================================ =========================== ==================================
``a_head_select``           head search stops one record short               ``four_queue_claims``       first, cycle 356
``a_pop_in_window``         a record counted done outside the window         ``four_queue_claims``       first, cycle 8
``a_pop_all_issued``        blocked classes ignored by the pop test          ``claims_order_mixed``      first, cycle 457
``a_head_progress``         lane budget compare one short                    ``four_queue_claims``       first, cycle 356
``a_issue_in_window``       pending not gated by the window (two faults)     ``four_queue_claims``       after ``a_pop_all_issued``, cycles
                                                                                                         477 and 487
``a_issue_from_record``     class field of record 0 used for every class     ``claims_order_mixed``      first, cycle 474
``a_issue_once``            served flags not updated on a pick               ``claims_order_mixed``      first, cycle 498
``a_claim_order``           older-record search starts at record 1           ``claims_order_mixed``      first, cycle 457
``a_issues_apart``          lane rank compare ``<=`` for ``==``              ``four_queue_claims``       first, cycle 355
``a_claim_afull``           almost-full threshold one later                  ``four_queue_claims``       first, cycle 357
``a_claim_room``            admission ignores ``po_claim_afull``             ``four_queue_claims``       first, cycle 363
``a_succ_unlink_bound``     successor turn flag ignored                      ``lanes_random``            first, cycle 9616
``a_register_unlink_bound`` unlinks held on any successor want               ``lanes_random``            after ``a_succ_unlink_bound``, 9368
``a_start_settled``         walk starts before its records settle            ``lanes_random``            first, cycle 8746
``a_interior_entry``        interior entry taken without its grant           ``lanes_random``            first, cycle 245
``a_event_alone``           packet event raised on a run's last cell         ``lanes_random``            first, cycle 275
``a_search_from_tail``      search passes one record more than ``P - S``     ``unit_link_mem``           first, cycle 661
``a_settle_splice_above``   walk's tail view taken after the cycle's splice  ``unit_link_mem``           with ``a_named_place``, cycle 304
``a_evict_newest``          walk's ``P`` view taken after the cycle's splice ``tb_link_mem`` with twin   after ``a_named_place``, 911
``a_slot_wait``             bank rule of the waited slot, then the lower one ``unit_link_mem``           first, tb cycle 2147
``a_splice_banks_apart``    bank test on the tail before the cycle's unlink  ``lanes_random``            first, cycle 9882
``a_first_taken``           pop hold read at the wrong bank (two faults)     ``unit_free_cells``         first, cycles 156 and 988
``a_merge_progress``        source pointer wraps one early                   ``unit_free_cells``         after ``a_first_taken``, 14217
``a_succ_turns``            turn flag never set, rotation inverted, wrong    ``lanes_random``,           not fired
                            request vector (three faults)                    ``unit_link_mem`` and four
                                                                             more
=========================== ================================================ =========================== ==================================

Cover points
------------

The cover points of the test plan are cover properties in
``dv/checkers/sbm_cover.sv``. Module ``sbm_cover`` is bound to ``sbm_top``
and reads its ports only. An arrival's egress port is not carried by its
verdict, so the checker keeps the port of every descriptor handshake per pipe
until the verdict of that descriptor. Module ``sbm_model_cover`` takes four
one-cycle flags from the testbench for cases that only the model sees. Every
point is sampled outside reset, except the reset point itself. The cover
property of point ``NAME`` is labelled ``cover_NAME``.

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
``pushout_meets_start``      A push-out verdict and the first beat of a        ``start_claim_meeting``
                             packet on its victim port in one cycle, so a
                             start and a claim decided in one cycle.
``evict_max_cells``          An eviction event of 72 cells.                    ``random``
``evict_one_cell``           An eviction event of one cell.                    ``r1_same_queue_reuse``
``evict_four_lanes``         Eviction events on all four lanes in one cycle.   ``walk_meets_dequeue``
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
``beyond_window_decision``   A claim that goes beyond a window (model).        ``dr14_beyond_window``
``surplus_same_cycle``       A later arrival of a cycle admitted from the      ``surplus_same_cycle``
                             surplus of an earlier one (model).
``start_claim_meeting``      A start and a claim on one queue in one decision  ``start_claim_meeting``
                             cycle (model).
``refilled_claim``           A claim that names a packet which entered its     ``hot_queue_window``,
                             window by the refill (model).                     ``window_refill_region``
============================ ================================================= =============================

In ``four_arrivals`` the first of the four arrivals still fits the free cells,
so that run gives three push-outs in its cycle. ``four_pushouts_one_victim``
is reached by ``random_65536``, ``reset_full`` and the short target runs.

Formal
------

``make formal`` runs SymbiYosys on small instances (``formal/README.rst``),
eight tasks in all. The FIFO has a full proof of order and of nothing lost
or duplicated. The free-cell manager has bounded proofs at 128 cells of the
exclusive ownership of a watched cell (depth 11) and of the bank and list
bookkeeping (depth 15). The link memory harness, at 16 cells with its four
walkers, checks splices in commit order, heads, walks and evicted packets
(``walk``, depth 10), the head and tail registers and the records' links
(``lists``, depth 11), commit order with two pipes (``pipes``, depth 8),
the splice count, tail and records that a chain of one queue leaves
(``chain``, depth 9), and reaches its cover points, among them a chain on an
empty queue and two lanes evicting in one cycle (``cover``, depth 11).

The admission and occupancy properties have no proof. They (``F`` within
bounds, conservation of cells, ``elig <= len``, verdict latency, no packet
named twice, the start rule near a claimed region) are checked as concurrent
assertions in ``make formal-sim``, on random legal stimulus at 256 cells.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 58 one-line faults drawn across the units
(admission 6, occupancy 7, free cells 7, address tree 1, tree pipe 5, link
memory 15, push-out 10, dequeue 4, registers 2, statistics 1). These are
deliberate test bugs. They are
applied to copies of the RTL by ``make mutants`` and run against the named
test, which must fail. ``dv/mutants/README.rst`` gives the rules. A survivor
counts only when its proof in ``dv/mutants/equivalence/`` shows it
equivalent, and ``dv/mutants/waived.tsv`` holds the two waived rows with
their reasons.

Runs on the present RTL
-----------------------

The figures below come from the logs of one ``make test`` on the present
RTL, each run with its seed in ``dv/tests/list.tsv`` (seed 1 unless the row
says otherwise). The rows of seed 2 and 3 of ``claims_order_mixed``,
``shared_chunk_eviction`` and ``dispatch_reset`` were run with ``make sim
TEST=name SEED=n``, and the row ``random``, window of 2, with the arguments
of ``random`` and ``+EVICT_WINDOW=2`` through ``scripts/tests.sh one``. The
other runs of ``make test`` pass and have no figure recorded here. The
figures of the targets, ``make formal``, ``make formal-sim``, ``make
mutants`` and ``make coverage`` are in the README.

============================== =========== ==================================================
Run                            Result      Note
============================== =========== ==================================================
``model-test``                 Passes      300 checks. An event in the last cycle of an
                                           eviction window is accepted, and an event a
                                           cycle later or none at all is rejected.
``unit_decision``              Passes      Without ``+CLAIM_HOLD``. 151,756 decisions,
                                           6,665 push-outs, 103 beyond a window, 126
                                           refilled packets named.
``surplus_same_cycle``         Passes
``equal_ports_in_cycle``       Passes
``start_claim_meeting``        Passes
``commit_during_eviction``     Passes
``dr14_beyond_window``         Passes
``hot_queue_window``           Passes      89 claims on port 1, 38 beyond the window, 16
                                           refilled packets named.
``window_refill_region``       Passes      8 packets named after a refill.
``reset_claims``               Passes
``dr15``                       Passes
``decision_cases``             Passes      4 cases of ``dv/tests/cases/decisions.tsv``.
``config_timing``              Passes
``config_timing_dt``           Passes
``reset_full_rate``            Passes      Reset with 11 claimed packets not yet evicted in
                                           each of the two rounds.
``reset_full_65536``           Passes      Reset with 2 and 27 claimed packets not yet
                                           evicted. The buffer filled in about 10,000
                                           cycles.
``hot_queue_129``              Fails       0.2856 evicted packets per cycle (1,224 packets
                                           of 612 push-outs, 97 % of the push-outs beyond
                                           the window), required 1.68.
``hot_queue_64``               Fails       0.2000 evicted packets per cycle (852 packets of
                                           852 push-outs), required 2.98.
``line_rate_64``               Fails       Every pipe ready in 20.04 % of 20,000 cycles
                                           (4,008), with all 16,500 measured arrivals
                                           pushing out and at most four events in a cycle.
``four_queue_claims``          Fails       8-cell round: no cycle with events of four
                                           queues, 23 cycles with two events and 2 with
                                           one. 1-cell round: one cycle with events of
                                           four queues.
``head_reuse``                 Passes      38 of 48 arrivals took a cell of the head, 20
                                           of them committed while the head was read.
``head_reuse_latency1``        Passes      Seed 2. 43 of 48 arrivals took a cell of the
                                           head, 21 of them committed while the head was
                                           read.
``start_claim_consecutive``    Passes      Each order of start and claim 30 times.
``reset_lanes``                Fails       Rounds 0 and 2 have events of at most two
                                           victim queues in one cycle while all four had
                                           claims left (cycles 361 and 14,340). Round 1
                                           has events of all four in cycle 7,289.
``walk_meets_dequeue``         Passes      A request waited at most 55 cycles for its
                                           start behind a walk.
``lanes_random``               Passes      24,000 cycles: one event in 3,182 cycles, two in
                                           600, three in 59, four in 4. Eviction time from
                                           a verdict to the last event of its claim at
                                           most 529 cycles, mean 47.5.
                                           ``lanes_random_seed2`` (seed 2): at most 467
                                           cycles, mean 53.9.
``random``, window of 2        Fails       As it must, with ``+EVICT_WINDOW=2``. The model
                                           stops in cycle 368, as packet 125 of queue 53,
                                           claimed with the verdict of cycle 365, has no
                                           event by cycle 367.
``old_head_wrap``              Passes      65,580 commits to queue 0 behind its head.
``claims_order_mixed``         Passes      Seeds 1 and 2. 44 and 43 cycles with four
                                           push-outs, 87 and 84 with a victim queue named
                                           by two or more records, 26 and 24 beyond-window
                                           claims, 13 of each after named entries of their
                                           cycle.
``shared_chunk_eviction``      Passes      Seeds 1 and 2, whose stimulus is the same. 10
                                           evicted packets shared a chunk with a kept
                                           packet, and 12 heads were read while the walk
                                           above them ran.
``dispatch_reset``             Passes      Seeds 1 and 2. Each of the three resets came
                                           with claims of up to 10 verdict cycles
                                           unevicted, up to 7 (seed 1) and 6 (seed 2) of
                                           them on one queue.
``reset_apb_in_reset``         Passes      Both builds. Each of the 8 writes completes in the
                                           second cycle with ``rst_n`` high and takes effect.
``reset_apb_setup``            Passes      Both builds, 4 writes.
``reset_edge_handshakes``      Passes      Both builds, 4 resets. The held descriptor and
                                           request are taken once, in the cycle the readies
                                           rise.
``reset_one_cycle``            Passes      Seeds 1 to 3, with 0 to 15 cells free and 1 to
                                           18 claimed packets unevicted at the resets.
``claim_beyond_wrap_33000``    Passes      33,000 commits to queue 0, A the first of them.
                                           A's event came 86 cycles after the claim's
                                           verdict.
``claim_beyond_wrap_66000``    Passes      66,002 commits to queue 0, A the first of them.
                                           A's event came 94 cycles after the claim's
                                           verdict.
``offer_after_beyond_0`` to    Pass        The second arrival, decided 0 to 3 cycles after
``offer_after_beyond_3``,                  the first, pushes out one more packet of queue 0
``offer_after_beyond_higher``              (21 cells), also with packets in queue 1.
``target_stress_mix_short``    Fails       Priority inversions 0.5038 % of 4,367 push-outs
                                           (22 of 11,511 evicted packets) against 0.5 %:
                                           17 in the tied-pair phase (1.78 % of its 955
                                           push-outs) and 5 in the Zipfian phase (0.50 %
                                           of 1,003). Victim deviations 0, surplus
                                           evictions 9.
``target_inversions_short``    Passes      Priority inversions 0.00 % of 562 push-outs (none
                                           of 1,517 evicted packets), against 0.5 %.
``rate_ingress_jumbo``         Passes      Both builds. 2.0000 addresses a cycle on every
                                           pipe.
``rate_ingress_64``            Passes      Both builds and ``READ_LATENCY`` 15 in each.
                                           2.9760 decisions a cycle against 2.9767 offered,
                                           descriptor ready in 100 % of cycles.
``rate_ingress_129``           Passes      Both builds. 1.6780 decisions a cycle against
                                           1.6780 offered, descriptor ready in 100 % of
                                           cycles.
``rate_ingress_one_queue_64``  Passes      Both builds, queue 6/5. 2.9760 decisions a cycle
                                           against 2.9767 offered, descriptor ready in
                                           100 % of cycles.
``rate_ingress_one_queue_129`` Passes      Both builds, queue 6/5. 1.6780 decisions a cycle
                                           against 1.6780 offered, descriptor ready in
                                           100 % of cycles.
``rate_ingress_few_queues_64`` Passes      With two, three and four queues 2.9760 decisions
                                           a cycle against 2.9767 offered, descriptor ready
                                           in 100 % of cycles. ``rate_ingress_few_queues_129``
                                           gives 1.6780 against 1.6780 and ready in 100 % of
                                           cycles with each number of queues.
``rate_dequeue_64``            Passes      Both builds and ``READ_LATENCY`` 15 in each.
                                           0.7072 packets a cycle on the slowest port over
                                           1,964 cycles (0.7216 over 1,918 at
                                           ``READ_LATENCY`` 15), each window ending when a
                                           port ran short of packets.
``rate_dequeue_64_one_class``  Passes      Both builds. 0.5000 packets a cycle on the
                                           slowest port over 2,500 cycles.
``rate_dequeue_129``           Passes      Both builds. 0.4971 packets a cycle on the
                                           slowest port over 1,360 cycles.
``deq_held_requests``          Passes      Both builds. 3,944 port cycles with four
                                           requests held, 447 first beats after the
                                           response ahead, 384 empty responses.
============================== =========== ==================================================

Known weaknesses
----------------

* Some rules of the specification have no check. The testbench does not
  bound the time from a verdict to the packet's last
  address. It checks that an address is free at its handshake, not in the
  first cycle it is presented, and it compares ``PUSHOUTS``, ``MALFORMED``
  and ``ERR_STATUS[0]`` with the port events only after traffic stops.
* ``lanes_random`` asks a port for a new request only when it holds none,
  because its own account of the starts of each decision cycle needs the
  first beat two cycles after the start. Several held requests are reached
  by the other random runs and the dequeue rate tests.
* A dequeue response may pause between beats, and the specification gives
  no bound on the pause, so a response that stalls after its first beat is
  found only by the testbench's watchdog.
* No assertion checks that a head advance uses a head record read after
  the last write to that record, and no directed case puts an unlink in the
  cycle in which a read-ahead record returns. The design excludes a stale
  record by the rules in doc/design.rst, which only random meetings of
  walks and starts exercise.
* ``EVICT_WINDOW`` is a worst case over all traffic, 16,035,696 cycles at
  1,024 cells, and no run is that long. The longest time measured from a
  verdict to its claim's last event is 529 cycles (``lanes_random``), so a
  slow eviction fails a run only with a smaller ``+EVICT_WINDOW``, and a
  missing one is still found at the end of a test.
* The start window is 2,048 cycles, the value of the present
  implementation, so a start that waits long on a slow eviction walk fails
  a run only after that many cycles.
* In ``formal-sim`` a start rarely meets a claimed region whose head is
  larger than the cells below it, so the start rule near regions is weakly
  exercised there. ``tb_decision`` and the model cover it.
* Four walks that start together end apart once a packet's cells lie in
  several runs, because a walk waits for the link entries of its interior
  runs. ``four_queue_claims`` reaches four events of four queues in one
  cycle once with one-cell packets but not with eight-cell packets, and
  ``reset_lanes`` asks for it after random traffic and fails.
* ``a_succ_turns`` was not shown to fire. Of three faults in the turn
  rotation, two change nothing visible, because each lane makes about one
  successor read a walk and a lone read is granted at once, and the third
  starves the reads, which the bounded-wait assertions catch first. Only a
  fault that starves one lane while the others keep reading would reach it.
* ``a_merge_progress`` fired only after ``a_first_taken``, which checks the
  same turn with an earlier deadline. The two pop-hold faults of the free
  port pass ``random``, ``shared_chunk_eviction``, ``four_queue_claims``,
  ``random_latency1`` and ``target_ingress_short``. ``lanes_random``,
  ``reset_full_rate`` and ``free_port_contention`` catch both, and
  ``line_rate_64`` one of them. ``free_port_contention`` catches them only
  with its paired fill, in which two packets of one queue share chunks.
* The model checks the set of packets each claim evicts and that the claims
  of one queue are served in decision order. The order of events within a
  claim and across queues is free and is not checked.
* The throughput set-up was settled after three short runs. With classes
  drawn uniformly the figure depended on how each side spread its cells
  over classes, and the ideal model was no upper bound (-3.10 % and
  +15.92 % in two variants). The kept set-up draws each request's class
  among the ideal model's non-empty queues of the port.
* The ideal model has no commit latency, so in the short run it holds
  packets that the block has not yet linked, and the block answers more
  requests empty. Most of the short run's shortfall comes from that.
* In ``target_fragmentation_uniform_full`` 53.07 % of the measured
  arrivals met a full buffer, just above the validity limit of half, so
  the buffer hovers near full. A lower dequeue load was not run.
* The full-size rows of ``make targets`` were run before the link memory
  applied several unlinks a cycle.
* In ``target_ingress_full`` every policy drop (816,802) is an arrival that
  the exact policy would have admitted by push-out. The model accepts them
  as legal within its bounds.
* The ingress figure at full size is summed over its rounds (11 in the
  last run). The cycles
  that refill and drain the buffer between rounds are not counted.
* A queue that takes no commits can name at most its 32 tracked packets,
  because the window is refilled only from the tracked list. Once they are
  claimed, each claim on the queue goes beyond the window and holds every
  later claim until its report, so the other arrivals are dropped by policy.
  The rates that ``hot_queue_129`` and ``hot_queue_64`` require cannot be
  reached in that scenario even by an engine with four lanes.
