Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it. They worked concrete cases through the plan and reported only
faults they could show. A second reading of the plan added cases R-1 to R-6,
the review of the decision-path revision added DR-11 to DR-15, the review of
the committed-prefix revision added DR-16 to DR-20, the review of the
rule that makes that revision concrete (doc/decision_loop.rst) added CP-1 to
CP-8, the review of offers that outstanding beyond-window claims no longer
limit added OC-1 to OC-8, the review of the rate and reset revision
added RT-1 to RT-11, and the review of chained splices added CS-1 to CS-3.
Each row
gives the failing case, its severity, the fix (or the reason there is
none) and the test or run that covers it. Tests are top-level runs named as in
``dv/tests/list.tsv`` unless a unit testbench is named.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A run holds the end of P1 and the start of P2. P1 is dequeued, its
       first cell is freed and reused by another queue, and a later walk of
       P2 follows a pointer to that cell.
     - high
     - Head and tail packet records are held in per-queue registers and
       never read from the RAM. Queues are linked packet to packet through
       packet records, runs link only the runs of one packet, and runs do
       not span packets in the present RTL. A one-packet queue is told by
       the commit sequence numbers of its head and tail records, never by
       cell addresses, so a started head's first cell reused as the new
       tail of the same queue cannot empty it.
     - ``dr1``, ``r1_same_queue_reuse``, ``head_reuse``,
       ``head_reuse_latency1``, unit ``tb_link_mem`` (reused head cell)
   * - DR-2
     - A commit splices after a tail that an eviction is unlinking.
     - high
     - One owner of head and tail state (link memory). In one cycle the head
       advance, the unlink and the splice are applied in that order, each on
       the state the previous one left. A claim names its packets, so a
       commit after it lands above them and is never held by a walk.
     - ``dr2``, ``commit_during_eviction``, unit ``tb_link_mem``
   * - DR-3
     - Reservation 64 on an empty queue with F = 64 lets a 72-cell arrival in
       without a claim.
     - high
     - Visible free count ``F - (U - own)`` clamped to ``[0, F]``.
       Reservation writes beyond the buffer are refused.
     - ``dr3``, unit ``tb_admit``
   * - DR-4
     - A 72-cell victim evicted for a 2-cell claim keeps its surplus while
       more claims land on the queue.
     - high
     - Claims name whole packets from the victim queue's window, and the
       surplus is free budget at the decision. Only a packet straddling a
       beyond-window claim returns its surplus at its report, exactly two
       cycles after the eviction event.
     - ``dr4``, ``r4_surplus_reuse``, ``surplus_same_cycle``
   * - DR-5
     - Two frees to one chunk, or a free and a pop, read the same old mask.
     - high
     - 16 banks, each a read-modify-write pipeline with forwarding of its
       last write. Frees of one chunk in one cycle merge into one bank
       operation, and frees of a chunk being popped merge into the pop.
     - ``dr5``, unit ``tb_free_cells``, formal ``free_cells``
   * - DR-6
     - One walk at a time cannot sustain 1.68 claims per cycle on different
       queues.
     - high
     - Four walks on four queues. Built: four lanes, each with its own walker
       and record reads in the link memory. The dispatcher starts up to four
       walks a cycle from the four oldest claim records and keeps the claims
       of one queue in decision order.
     - ``four_queue_claims``, ``claims_order_mixed``, ``dispatch_reset``,
       ``lanes_random``, ``walk_meets_dequeue``, unit ``tb_link_mem`` (four
       claims in one cycle), formal ``link_mem``; ``reset_lanes`` fails
       (listed in the known issues)
   * - DR-7
     - Two event lanes cannot report four evicted packets per cycle.
     - high
     - Four event lanes at the ports, one per walker. The four claims of one
       cycle start their walks together, so alike walks on four queues give
       four events in one cycle (``four_queue_claims``, one such cycle), and
       so do walks of different lengths (``lanes_random``,
       ``walk_meets_dequeue``). Unlinks of walkers on different queues and
       record banks are applied in one cycle. After random traffic the walks
       differ in length, because a packet's cells lie in several runs, so
       the lanes drift apart.
     - ``four_queue_claims``, ``lanes_random``, unit ``tb_link_mem``,
       ``walk_meets_dequeue`` and the cover point ``evict_four_lanes``;
       ``reset_lanes`` fails (listed in the known issues)
   * - DR-8
     - Four dependent decisions with an 8-way maximum take about 40 ns.
     - high
     - Superseded by DR-11. The decisions are exact, and the loop passes
       narrow changes between the four arrivals, but it is still a chain.
     - ``make synth-loop``, see DR-11. Listed in the known issues.
   * - DR-9
     - Victim candidates corrected only for same-cycle arrivals pick a wrong
       port when ports are near equal.
     - medium
     - Decisions use the exact port lengths of the cycle, with the changes
       of earlier arrivals of the same cycle, and the testbench compares
       every victim port exactly.
     - ``equal_ports``, ``equal_ports_in_cycle``, unit ``tb_decision``
   * - DR-10
     - The chunk mask in single-port macros gives 8 accesses per cycle
       against 32.
     - medium
     - 16 banks of 1R1W storage, frees by run piece, eight allocations and
       sixteen frees per cycle (measured 8.00 and 27.2 cells per cycle in the
       unit testbench).
     - unit ``tb_free_cells``

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R-1
     - The first cell of a partly dequeued head run is reused by the same
       queue for a later run, and an eviction walk that compares a ``prev``
       pointer with the head's original first cell takes the wrong
       predecessor.
     - high
     - A started packet leaves its queue at the start and the head record
       moves to the next packet, so the head run is never partly dequeued.
       The walk follows packet records, never a freed cell.
     - ``r1_same_queue_reuse``, ``dr1``
   * - R-2
     - Commits held for a whole stream of claims on one queue fill a pipe's
       commit store, and the pipe, the walk and the commit wait on each other.
     - high
     - Commits are never held by walks, and evicted cells go to the free
       list, so a walk never waits for a pipe.
     - ``r2_claim_stream``, ``dr2``, ``commit_during_eviction``
   * - R-3
     - One hot queue served by one walk reading two runs per cycle cannot
       level 51,800 one-cell runs at 3.36 cells per cycle.
     - high
     - Not built yet. A lane evicts one packet at a time and runs never
       span packets, so the one lane on the hot queue evicts 0.168 one-cell
       packets per cycle against 1.68.
     - ``hot_queue_129``, ``hot_queue_64`` (both fail, listed in the known
       issues)
   * - R-4
     - Claims in cells ignore the rest of the evicted packet, so seven
       arrivals each claim a cell of a different 72-cell packet where one
       eviction suffices.
     - high
     - Fixed. Claims name whole packets and their surplus is free budget at
       the decision, so the later arrivals use it.
     - ``r4_surplus_reuse`` (one eviction), ``surplus_same_cycle``
   * - R-5
     - Target 3 counts only wrong classes, hiding wrong victim ports.
     - medium
     - The testbench compares every verdict exactly, and counts as an
       inversion every evicted packet that exact LQD on the same state would
       not evict, so a wrong victim port, class or packet is counted.
     - ``target_inversions_short``, ``target_stress_mix_short`` and
       ``make targets``.
   * - R-6
     - A whole-packet eviction takes a reserved class far below its
       reservation.
     - medium
     - A reserved class offers only ``len - resv - 71`` cells at most.
     - ``r6_resv_overshoot``, unit ``tb_admit``, model self-test.

Review of the decision-path revision
------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-11
     - A serial loop of four decisions needs about 4.8 ns against 2.5 ns.
     - high
     - Not met. The loop was synthesized alone at full size. The first
       build, a plain chain of four exact decisions, missed by 18.3 ns. The
       present loop passes narrow changes between the arrivals and misses
       by 10,071 ps (69,095 um2, 603,445 cells). Partial carry-select
       structures reached -9,330 ps at best, for 50 % more area, and were
       not kept. The full carry-select chain is not built.
     - ``make synth-loop``. Listed in the known issues.
   * - DR-12
     - A window packet claimed in one cycle is claimed again in the next,
       from a precompute two cycles old.
     - high
     - The loop pops the claimed entries from the windows in its own cycle,
       and the next cycle's decisions read the windows after the pops.
     - Assertion in ``sbm_admit_checker.sv``, unit ``tb_decision``,
       ``hot_queue_window``
   * - DR-13
     - A start and a claim on a one-packet queue in the same or consecutive
       cycles both take the packet.
     - high
     - Starts are granted from registers and applied before the arrivals of
       the same cycle. A start waits while the link memory's head is a named
       packet not yet evicted.
     - ``start_claim_meeting``, ``start_claim_consecutive``, unit
       ``tb_decision``, unit ``tb_admit``
   * - DR-14
     - A deficit beyond the window above a long head packet, then a dequeue
       of that packet.
     - high
     - A claimed region in cells below the window. Starts only below it, and
       the straddling packet is evicted whole with its surplus returned at
       its report.
     - ``dr14_beyond_window``, ``window_refill_region``, unit
       ``tb_decision``
   * - DR-15
     - Saturated incremental port differences drift from the truth.
     - medium
     - Port differences are formed every cycle from the exact lengths, and
       only the copy the loop uses is saturated.
     - ``dr15``

Review of the committed-prefix revision
---------------------------------------

The decision path is planned as a committed-prefix loop with deferral. Its
rule and its cycle-level C model (``make loop-model``) are built, and the
RTL still carries the chained loop of DR-11, so the rows below name what
covers the model and what covers the present RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-16
     - Ports 0 and 1 tie as the longest and four class-7 arrivals a cycle go
       to ports 2 to 7. A victim guessed from the start state names port 0
       four times, where the exact victims alternate.
     - high
     - Victim ports from pattern compares selected by the predecessors'
       victims, so the alternation is exact and all four commit. In the
       model position 1 is formed for every outcome of position 0. The
       present RTL decides the four arrivals in a chain and is exact, at
       0.46 decisions a cycle in this case, because the push-out engine
       limits the rate.
     - ``make loop-model`` (``tied64``, ``tied129``: 2.98 and 1.68
       decisions a cycle, victims alternate, all four commit);
       ``dr16_tied_64``, ``dr16_tied_129``
   * - DR-17
     - A 72-cell arrival falls back below a window of one-cell packets, S
       straddles with 62 uncovered cells, a start and two later arrivals
       follow.
     - high
     - Fallback only at the verdict bound, later claims served from the
       straddler first, starts below it. The window extension of CP-6
       names P and S within the bound in the model. In the present RTL the
       case is a beyond-window claim with its region.
     - ``make loop-model`` (``dr17``, equal to the exact policy);
       ``dr17_straddler``, ``dr14_beyond_window``
   * - DR-18
     - A claim in cycle t and a start on the same one-packet queue in t+1
       (or t) both take the packet.
     - high
     - Claim state registered in the decision's own cycle, starts applied
       first in their cycle. The present RTL does both.
     - ``start_claim_meeting``, ``start_claim_consecutive``
   * - DR-19
     - A hot queue of one-cell packets from reclaimed cells takes 2.98 claims
       a cycle, and a walk over runs refills two packets a round trip.
     - high
     - Packet descriptors in blocks of eight, one block read refills eight
       packets. Not built in the RTL. In the model a read latency of up to
       five cycles keeps the window of 16 supplied.
     - ``make loop-model`` (``hot_queue``, ``hot_queue129``); in the RTL
       ``hot_queue_129`` and ``hot_queue_64`` fail (known issues)
   * - DR-20
     - The guess-and-check loop still chains the free prefix, the cumulative
       deficit, the cover and the port compares, about 4.0 ns.
     - high
     - Covers per arrival and candidate port in parallel, pattern constants
       off the loop. The C model of the rule came first, as planned. The
       loop RTL is not in the block, and ``make synth-loop`` still times the
       chained loop.
     - ``make loop-model``; ``make synth-loop`` (listed in the known issues)

Review of the committed-prefix rule
-----------------------------------

The rule of doc/decision_loop.rst and its model were reviewed by working
cases through the model. Every row was reproduced with the model, fixed in
the rule, and each fix was shown to be needed by removing it in a copy of
the model, except where the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CP-1
     - A queue holds the buffer and 64-byte class-0 arrivals go to its own
       port on four pipes. Each is dropped, each drop stops the prefix, and
       a verdict comes nine cycles after its descriptor.
     - high
     - A drop on its own port with nothing visible and no reservation keeps
       the speculation and takes no claim offset.
     - ``make loop-model`` (``own_port_drop``, 2.98 decisions a cycle)
   * - CP-2
     - 129-byte arrivals on three-cell victims leave a surplus on most
       push-outs, the prefix stops, 1.50 decisions a cycle against 1.68, and
       verdicts reach nine cycles.
     - high
     - Position 1 is formed for every outcome of position 0, so two
       decisions commit every cycle, and ready is derived from that rate.
       64-byte arrivals on two-cell victims are then decided at two a cycle
       against 2.98 offered, within the bound (listed in the model's open
       faults).
     - ``make loop-model`` (``target1_3cell``, ready 100 %)
   * - CP-3
     - Mixed traffic: an emptied class or a two-class take stops every later
       position, 1.46 decisions a cycle and verdicts at 17 cycles.
     - high
     - Such a take stops only later positions on the same port. Removing
       this stop in a copy caused no mismatch in 50,000 cycles, so the
       scenarios do not show that it is needed.
     - ``make loop-model`` (``chaos1`` to ``chaos3``)
   * - CP-4
     - One jumbo arrival on a hot queue. Each fallback drops the refill reads
       in flight and the window never recovers (93 % of push-outs fall
       back, starts refused for 13,996 cycles).
     - high
     - A fallback trims the reads in flight by the packets it claimed.
     - ``make loop-model`` (``hot_queue_jumbo``)
   * - CP-5
     - With a straddler report 200 cycles after its claim, starts wait on
       every outstanding straddler of the queue for up to 3,938 cycles.
     - high
     - A start waits only if the head packet is the straddler. The report
       latency is a parameter of the model, up to 300 cycles.
     - ``make loop-model`` (``late_report``)
   * - CP-6
     - DR-17 with a full window: the fallback is forced at once and a class-0
       arrival is dropped where the exact policy admits it.
     - medium
     - A window-short arrival on a full window borrows a two-block
       extension and falls back only at its last decision cycle. One
       extension is shared, so a second such queue still falls back (model
       open faults).
     - ``make loop-model`` (``dr17``)
   * - CP-7
     - The model's hold check misses a descriptor deferred in its last
       cycle, and decisions made while a straddler is outstanding are not
       checked.
     - low
     - The check uses ``<=``, and every decision is checked against a
       serial reference on the loop's own view. No scenario now defers a
       descriptor in its last cycle, so the changed hold check was not
       shown to matter.
     - ``make loop-model``
   * - CP-8
     - The rule changes the decision and verdict timing of the interface
       without saying so, and is silent on reset.
     - low
     - doc/decision_loop.rst states the change and the reset of every held
       structure. doc/interface.rst changes when the loop is built.
     - Documents

Review of outstanding beyond-window claims
------------------------------------------

Offers are no longer limited to the window while a beyond-window claim on the
queue is outstanding, so several such claims on one queue can be outstanding
at once.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - OC-1
     - Claim C1 on a queue ends inside packet S, whose two uncovered cells
       stay eligible until its report. Claim C2 on the same queue, decided
       before that report, counts those cells among the eligible cells it
       takes. C1's walk evicts S, so C2's walk can never cover them: either a
       claim keeps beyond cells that no packet holds and never ends, or the
       cells are counted both as surplus and as C2's cover.
     - high
     - A straddler's uncovered cells go first to the later claims on its
       queue, ``min(s, Xl)`` with ``Xl`` counting the claims of the cycle
       after the report, in decision order, and only the rest is surplus.
       Each claim's walk covers its beyond cells less the credit it
       received, which is complete before its first event. Occupancy
       computes the credit, admission takes it off ``F``, and the push-out
       engine takes it off the next walks of the queue, holding the queue
       two cycles after an unlink so that the credit is in first.
     - unit ``tb_admit`` (``test_straddler_credit``, random), unit
       ``tb_decision`` (random), ``formal-sim`` admission harness,
       push-out checker (``a_credit_while_held``, ``a_carry_one_leftover``)
   * - OC-2
     - Two claims on one queue served out of decision order, or a credit
       handed to a later claim before an earlier one, evict other packets
       and reach another state.
     - medium
     - Claims of one queue are served one at a time in decision order, so
       every event of a claim on the queue comes in an earlier cycle than
       every event of a later claim on it, and the credit follows the same order. The
       specification states both.
     - push-out checker (``a_claim_order``), ``claims_order_mixed``, unit
       ``tb_decision``
   * - OC-3
     - A straddler's event comes before the other events of its own claim.
       A credit taken as ``X(q)`` less the straddler's cover would then
       count the claim's own outstanding cells and credit too much.
     - medium
     - ``Xl`` is defined over the later claims only, so the state is the
       same whatever the order of a claim's events. The hardware computes it
       as ``X(q)`` less the cover, which is equal because the straddler is
       the last event of its walk.
     - The specification. No run reaches another order, because the
       push-out engine reports the straddler last.
   * - OC-4
     - ``EVICT_WINDOW`` counted at most 64 beyond-only searches ahead of a
       claim, one per queue. With several claims per queue every one of the
       260 walks counted can search from the tail.
     - medium
     - The bound counts a search for every walk, and the two cycles of the
       queue hold: ``608,856 + 15,080 x (NUM_CELLS - 1)``, 16,035,696 cycles
       at 1,024 cells.
     - push-out checker (``a_evict_window_issue``, ``a_evict_window_walk``),
       the model's deadline check at the ports
   * - OC-5
     - In the cycle a straddler's report is registered the link memory may
       show the head past it. With several claims the cells below no longer
       show whether the straddler is the oldest eligible packet, so an empty
       answer could be wrong.
     - low
     - The start waits that cycle and is answered from the counts of the
       next, which no longer hold the straddler.
     - unit ``tb_admit`` (``test_straddler_start``)
   * - OC-6
     - A queue holds A4, B4 and C4 outside its window. C1 takes 4 beyond
       cells (C), so the cells below are 8. Forty one-cell packets D1 to D40
       commit, A and B start and the count falls to 0. Before C1 is served,
       C2 names D25 to D40 and takes D24 beyond the window. One count that
       only takes the smaller value stays 0 after C1 is served, so D1, which
       no claim evicts, is answered empty. Under steady push-out from the
       queue every new claim comes before the region ends and the queue
       never starts a packet.
     - high
     - Four region entries per queue in decision order, each with the cells
       its claims owe and its own count. A claim merges the entries whose
       counts are not below its own and an entry leaves when its claims are
       paid, so C1's entry leaves at its event and D1 starts against C2's
       count of 23. A fifth group joins the newest entry and only delays
       starts.
     - unit ``tb_decision`` (random, every start against the C rules),
       model test (``region:`` cases)
   * - OC-7
     - The state defined eligible cells and packets as neither started nor
       claimed, but a beyond claim holds a count and the start rule lets
       any packet that no claim names or evicts start. The invariant of the
       cells below was written over the eligible cells under a straddler,
       which is false at once (A4, B4, C4 with a 6-cell claim leaves 6 below
       and 4 under B).
     - medium
     - The state takes the definition of the dequeue section, and the
       invariant reads ``cells_below(q) < cells(P) + e`` for every packet
       ``P`` that an outstanding claim evicts, with ``e`` the eligible cells
       under ``P``.
     - The specification.
   * - OC-8
     - Z4, A2, B4, C4 and ``F = 0``. C1 takes 6 beyond cells with straddler
       B, and C2 takes 4 before B's report. Read at C2's decision, its top
       four eligible cells are two of B and A, so B counts as an inversion.
       Read by its events, C2's target after credit is 2 and it evicts A
       alone, as exact LQD does.
     - medium
     - The packets a verdict covers beyond a window are those of its
       claim's eviction events on each queue, after credit.
     - ``target_inversions_short``, ``target_stress_mix_short``

Review of the rate and reset revision
-------------------------------------

The revision that lets a link builder take a beat a cycle and the link
memory commit up to four packets a cycle, lets a dequeue port hold four
requests, counts the packets spliced above a beyond-window claim instead of
comparing commit numbers, and makes every port idle in reset was reviewed
from the requirements, the specification and the design description alone.
The rows of the offer rule without the window limit that came from the same
review are OC-6 onward.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RT-1
     - Four commit slots hold packets whose old tails lie in one record
       bank, and two pipes refill two of the slots with packets whose old
       tails stay in that bank. With the rule that a slot that waited goes
       first, then the lower slot, the two refilled slots take turns and
       the other two wait without bound, so the splice bound and every
       bound built on it fail.
     - high
     - Among slots whose old tails share a record bank, the oldest ticket
       goes first, so a slot waits at most three cycles with record room.
     - Unit ``tb_link_mem`` (four old tails in one bank), checker
       ``a_slot_wait``
   * - RT-2
     - A walk unlinks the tail of queue A in the cycle in which one slot
       splices onto A and another onto B, whose tail lies in the bank of
       A's new tail. A bank check on the tails before the unlink lets two
       record writes into one bank.
     - medium
     - The bank check already used the tail that the unlink leaves. The
       design description now says so.
     - Checker ``a_splice_banks_apart``, ``lanes_random`` (a copy whose
       check reads the tail before the unlink fails there; the unit
       testbench does not reach the case)
   * - RT-3
     - Four requests of one port for one class: the first waits for a
       splice and the next three for a head advance each, so the fourth
       may start 2,669 cycles after its handshake, beyond a
       ``START_WINDOW`` counted from the handshake.
     - medium
     - The start window is counted from the request's turn,
       ``g(k) <= max(s(k) + 2, g(k-1) + 1) + START_WINDOW``.
     - Model and top checker, every run with dequeue
   * - RT-4
     - A queue's head record is read ahead for its next start. A walk
       unlinks the packet after that record in the cycle in which the read
       returns, so the returned record still points at the evicted packet.
       If kept, the head would later advance onto evicted cells.
     - medium
     - A read granted in the cycle before the unlink is dropped by the
       unlink of the return cycle, and one granted in the unlink cycle is
       dropped through its wait flag. A head advance in the return cycle is
       excluded only because no start is granted while the queue is held by
       its walk. This was checked by reading the RTL. No assertion ties the
       rules together and no directed case places the unlink in the return
       cycle (listed in the known weaknesses).
     - ``walk_meets_dequeue``, ``start_claim_meeting``, ``lanes_random``,
       ``random`` (random meetings only)
   * - RT-5
     - The specification lets later beats of a response be separated by
       cycles without ``m_deq_valid`` and gives no bound, so a response that
       stalls after its first beat breaks no stated rule.
     - medium
     - None in this revision. The gap is bounded in the design by the link
       RAM wait, the grant and data cycles and the free-queue wait, but the
       bound is not stated or checked (listed in the known weaknesses).
     - None; a stall ends a run on the testbench's watchdog
   * - RT-6
     - A splice on the queue lands in the cycle in which a beyond-only walk
       samples its splice count P and the tail. If the two came from
       different sides of the splice, the walk would stop one packet too
       high or too low.
     - medium
     - The walker takes P and the tail from registers updated at the same
       edge, before that cycle's splice, which the design description now
       states.
     - Checkers ``a_search_from_tail`` and ``a_settle_splice_above``, unit
       ``tb_link_mem`` (splices in the settle cycle)
   * - RT-7
     - A claim with only beyond-window cells passes the packets committed
       after it one record read at a time, up to 65,535 reads, which is a
       search of a RAM.
     - high
     - None in this revision. The walk could start from a first cell kept
       per claim, as the design description notes. Listed in the README's
       known issues (beyond-window walk from the tail).
     - ``claim_beyond_wrap_33000``, ``hot_queue_window`` (the walk is
       exact, not fast)
   * - RT-8
     - In the first cycle with ``rst_n`` low the valid outputs still showed
       the state from before the reset, so an ``m_wr`` or ``m_deq``
       handshake could complete at the edge that resets the block.
     - medium
     - Every valid output and the victim fields are gated with ``rst_n`` at
       the top, and stay low until the readies rise. A descriptor taken in
       ``t`` with ``t + 4 >= e`` gets no verdict.
     - ``reset_one_cycle``, ``reset_edge_handshakes``, top checker
   * - RT-9
     - The rule that an APB transfer with ``rst_n`` high in its setup phase
       completes in its first access cycle is false for a setup phase in
       the last cycle before a reset.
     - low
     - The rule names the setup phase and the first access cycle.
     - ``reset_edge_handshakes``
   * - RT-10
     - ``STATUS[0]`` had no stated value in reads before the sweep ends, and
       the counter read rules would count events from before a reset.
     - low
     - ``STATUS[0]`` reads 0 until the readies rise, and the counters count
       only events since the last reset.
     - The reset tests (``STATUS`` read on both sides of the rise),
       ``reset_one_cycle`` (counters after each round)
   * - RT-11
     - The bound on the wait for a packet's last address and the number of
       packets committed but not spliced were derived for each change
       alone.
     - low
     - The wait for the last address is stated with the ``EVICT_WINDOW`` of
       the offer rule (16,093,940 cycles at 1,024 cells), and the checker
       holds the packets committed but not spliced to 40 with four commit
       slots.
     - Checker ``a_splice_lag``; the wait bound is derived, not checked

Review of chained splices
-------------------------

The change that lets the commit slots hold several packets of one queue and
splices them in one cycle as a chain, with packet records banked by the low
cell bits, was reviewed from the requirements, the specification and the
design description alone, before its description was final.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CS-1
     - The draft decided the head-register cases (lead on an empty queue,
       old tail held as the head) on the queue's state before the cycle. A
       start that empties a one-packet queue, an unlink that evicts the
       whole queue, or a start that makes the old tail the head, each in the
       cycle of a chain, then leaves the queue without a head or with a head
       whose ``next`` is empty.
     - high
     - Every case is decided on the state that the cycle's head advance and
       unlink leave, the state the lead is spliced on. The second member of
       a chain whose lead became the head sets the head's ``next`` in the
       head registers.
     - ``unit_link_mem`` (chains beside a start that empties the queue or
       makes the old tail the head, beside an unlink that empties it, each of
       two to four packets)
   * - CS-2
     - A walker whose newest evicted packet is the tail learns only the
       lead of a chain. If it took its successor to be in the tail registers,
       it would unlink from the registers while the lead's record, still
       pointing at the freed tail, sits in the record RAM.
     - high
     - None needed in the design. The walker compares its successor with the
       tail registers in every cycle, so a lead that is not the newest of
       its chain is read from the record RAM, from the cycle after the
       splice, before the unlink. The description now says so.
     - ``unit_link_mem`` (chains of two to four behind an evicted tail, on
       queues of one and two packets)
   * - CS-3
     - No failing case. Record banks by the low cell bits separate the cells
       of one chunk, but the old tail of a cycle can share a bank with a
       member from another chunk, which holds the rest of the chain back a
       cycle. The margin of about 3.4 splices a cycle against 2.976 was
       judged too thin to rest on the argument.
     - low
     - Settled by measurement at the top level.
     - ``rate_ingress_one_queue_64``, ``rate_ingress_one_queue_129``,
       ``rate_ingress_few_queues_64``, ``rate_ingress_few_queues_129``
