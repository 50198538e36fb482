Committed-prefix decision loop
==============================

The committed-prefix loop decides up to four arrivals a cycle against the
exact state. Positions 0 and 1 are decided exactly whatever the outcome of
position 0, so at least two arrivals are decided every cycle. Positions 2 and
3 are evaluated in parallel from the state at the start of the cycle, under a
speculation that holds for nearly every push-out at full rate, and they
commit only while it holds. An arrival that is not decided in a cycle is
deferred to the next one. Decisions stay exact, and deferral costs only
verdict latency, which a ready guard derived from the guaranteed rate keeps
within eight cycles of the descriptor.

The RTL does not yet implement this loop. ``sbm_admit_loop`` and
``sbm_admit_step`` still chain four exact decisions in one cycle, which misses
the 400 MHz clock by about 10 ns. The rule is first run as a cycle-level C
model (``dv/model/loop/``), and the figures on this page come from that model
alone.

Change to the interface
-----------------------

``interface.rst`` decides a descriptor accepted in cycle ``t`` in cycle
``t + 2``, gives its verdict in cycle ``t + 4`` and decides the arrivals of a
cycle in pipe order. The loop changes this timing as listed below.
``interface.rst`` keeps the present timing until the loop is built in RTL, and
is updated with it.

* A descriptor accepted in cycle ``t`` is decided in cycle ``t + 2`` at the
  earliest and in cycle ``t + 6`` at the latest. Its verdict comes two cycles
  after its decision, so in cycles ``t + 4`` to ``t + 8``.
* The arrivals of a cycle are decided oldest first by descriptor handshake,
  and arrivals of the same age in pipe order. A deferred arrival is older
  than every new one, so it goes first in the next cycle.
* ``s_desc_ready`` follows the ready guard described below. It stays the same
  on the four pipes.
* Verdicts on one pipe stay in descriptor order, because a pipe presents only
  its oldest descriptor to the loop.

State and order
---------------

The loop reads the following registers at the start of decision cycle ``X``,
after the dequeue starts granted in ``X`` have removed their head packets.

=================== ===========================================================
State               Contents
=================== ===========================================================
``F``               Free budget.
``plen(p)``         Port length, in-flight admissions included.
``len(q)``          Queue length, in-flight admissions included.
``elig(q)``         Cells of committed packets, neither started nor claimed.
``W(q)``            The newest eligible packets of the queue, at most
                    ``K`` = 16, newest first, each with its cell count.
                    The queue that holds the extension has up to 32.
``whole(q)``        ``W(q)`` holds every eligible packet of the queue.
``resv(c)``         Class reservation.
``H``               Per arrival, the lagged hold ``U - own``.
=================== ===========================================================

Each pipe presents its oldest descriptor, and the presented descriptors that
were accepted at least two cycles earlier take positions 0 to 3 in age order.

Positions 0 and 1
-----------------

Position 0 is decided from the start state. For each candidate victim port
its cover is formed in parallel, taking whole window entries newest first
from the lowest allowed class with an offer, and moving on to the next class
when a class offer is reached. The victim selects one cover, which gives the
verdict, the take, the surplus and the class or classes taken.

Position 1 is formed once for each outcome of position 0. The outcomes are
the admission and, for each of the eight candidate victims, the push-out or
drop that the port's cover gives, all known from the start state. An outcome
fixes the free budget seen by position 1 (``F - n(0)`` after an admission,
``F - vis(0) + s(0)`` after a push-out, ``F`` after a drop), the port scores
(``n(0)`` more on the own port unless position 0 dropped, and the take of
position 0 less on its victim), and on the victim port the class and entry
where the take of position 0 ended. From these, position 1 forms its
``vis``, its victim and its cover, which may span several classes as at
position 0. The victim of position 0 then selects one of the nine results.

The outcome form replaces the speculative form of position 1 (three patterns
of 28 pair compares and two covers per port). It needs nine free prefixes
with their clamps, 9 x 28 = 252 pair compares, and per port one continuation
cover that starts where the cover of position 0 on that port ended and may
cross into the next class. On the other ports position 1 uses its offset-0
covers as in the speculative form, with a second copy on the own port of
position 0 where a reservation makes the offer depend on whether position 0
dropped. The final
selection is a 9:1 multiplexer on the victim of position 0, so the result of
position 1 is ready one selection after position 0. The pair constants of
position 1 stay below 290 (two arrivals and a take of at most 143 cells),
inside the saturation at 1,023. None of this has been synthesized.

Positions 2 and 3
-----------------

Positions 2 and 3 are evaluated as if each earlier position that pushes out
takes exactly its deficit (no surplus), no earlier position drops, and no
earlier take empties its class or spans two classes. Under this speculation
the evaluation splits into steps that need no result of an earlier position
except its victim port and its free remainder.

1. **Upfront terms**, from the registered descriptors: the cells ``n`` of each
   arrival, the own-port increments of it and its predecessors, and for
   every port pair ``(p, q)`` and every pattern of the predecessors' victims
   (each ``p``, ``q`` or another port, so 9 and 27 patterns for positions 2
   and 3) the constant that the pattern adds to the pair difference. A
   pushing-out predecessor is counted in the constant as freeing its whole
   arrival.
2. **Free prefix.** ``F(0) = F``, ``vis(k) = clamp(F(k) - H(k), 0, F(k))``.
   An arrival with ``vis(k) >= n(k)`` is admitted and ``F(k+1) = F(k) - n(k)``.
   Otherwise it pushes out with deficit ``d(k) = n(k) - vis(k)`` and
   ``F(k+1) = F(k) - vis(k)``.
3. **Pair compares.** For each position, pair and pattern the compare is the
   saturated start-state difference ``plen(p) - plen(q)`` (saturated at
   1,023, above any sum the constants and remainders reach), plus the
   pattern constant, plus the free remainders ``vis(j)`` of the pushing-out
   predecessors whose victim the pattern names. Port ``p`` beats ``q`` on a
   positive result, or on zero when ``p < q``.
4. **Victim chain.** Each position selects its pair results with the victims
   of the positions before it. This keeps the exact alternation between tied
   ports.
5. **Covers.** For each position and each candidate port, the class is the
   lowest allowed class with a non-zero offer. The cover is formed at every
   offset that earlier claims of the cycle on that port can leave (one per
   subset of the earlier positions, so 4 and 8), taking window entries newest
   first until the deficit is covered or the class offer is reached. The
   victim selects one cover. Positions 2 and 3 form single-class covers only.

Positions 2 and 3 select with the victim of position 1 from the outcome form.
The model still forms the pattern chain for position 1 as a cross-check.
Whenever position 0 kept the speculation, the chain's victim must equal the
outcome form's, or the run fails.

Commit
------

Positions commit in order. Positions 0 and 1 commit unless their own cover
is window short or complex and they may be deferred (see Fallback). Position
2 or 3 commits when its cover exists and every earlier position kept the
speculation, with the exceptions below. The first decision that breaks the
speculation still commits, because its own decision is exact.

* A drop on the arrival's own port, with nothing visible (``vis`` = 0) and
  no reservation on its class, keeps the speculation. The pattern constants
  already count it as freeing its whole arrival with no remainder, which
  equals a drop, so it only has to be left out of the claim offsets of later
  positions on that port.
* A take that empties its class, or that spans two classes, without a
  surplus, changes only covers on its victim port. A later position whose
  victim is that port is deferred, and the other positions commit.

Deferral
--------

A deferred position defers every position after it. Each deferred arrival
counts once per cycle under the cause of the position that stopped the
prefix.

=================== ===========================================================
Cause               Condition
=================== ===========================================================
surplus             An earlier position took more than its deficit.
drop                An earlier position dropped, other than an own-port drop
                    with nothing visible.
class emptied       An earlier take on the same victim port left its class with
                    no offer.
two classes         An earlier take on the same victim port spanned two
                    classes.
window short        The cover needs more entries than the window holds from its
                    offset, and ``whole(q)`` is false.
complex             Position 2 or 3 needs a second class, or its offset lies
                    inside a packet that an earlier fallback split.
=================== ===========================================================

Ready guard
-----------

Positions 0 and 1 commit whatever position 0 decides, so each cycle the loop
decides at least the two oldest presented descriptors that are due. The only
exception is a window-short or complex deferral, which is allowed only when
the arrivals held behind it still meet their bound at one decision a cycle.

``s_desc_ready`` is derived from that rate. Each cycle the guard takes the
descriptors held in the four pipes, adds one new descriptor to every pipe,
and schedules them at two decisions a cycle, oldest first, at most one per
pipe a cycle, and none earlier than two cycles after its handshake. The
pipes are ready only if every descriptor of that schedule is decided by its
last decision cycle (``t + 6``) and no pipe is full. The guard reads
registered pipe state only: at most 16 held descriptors, each with its pipe
and an age from 0 to 6. The model steps the schedule cycle by cycle.

A guard derived from a higher rate than the loop guarantees does not hold the
bound. With 64-byte arrivals on two-cell victims every push-out has a
surplus, only two positions commit, and ``loop_run --scenario line64_equal
--victim-cells 2 --guard-rate 3`` holds a descriptor past its last decision
cycle within 17 cycles.

Fallback
--------

A window-short or complex position takes the fallback in three cases: at its
last decision cycle, when an arrival held behind it (in any pipe, counted in
decision order at one decision a cycle) would miss the verdict bound after
one more deferral, and when its window is full and cannot be extended (see
Extension). The fallback decides the verdict, the victim port and the class
from the counters, takes the window entries from its offset, and claims the
rest of the deficit in cells below the window. The packets below are evicted
whole. The last one, the straddler, keeps its uncovered cells in ``len``,
``elig`` and ``plen`` until its eviction report. Until then a later claim
that reaches the straddler takes its cells one at a time before the packets
below it. A fallback that takes exactly its deficit keeps the speculation, so
the positions after it on other queues still commit, and a later fallback of
the same cycle on the same queue continues in cells after it.

A fallback claims the packets at the bottom of the window, and the block
reads in flight for that queue are cut to the packets below the new bottom
instead of being dropped. The refill therefore continues, and a hot queue
does not fall back again and again for want of window entries.

The fallback takes the same packets that the exact policy would take. It
deviates only while a straddler is outstanding, because the exact policy
frees the uncovered cells at once. Every decision that differs from the
exact policy is counted as an inversion.

Extension
---------

A window-short position whose window is full (``K`` entries, and no earlier
claim of the cycle on that queue) cannot be helped by the refill. The loop
then lends its queue the extension, two blocks (16 PDs) read below the window
like a refill, and defers the arrival. While the queue holds the extension
its window may grow to 32 entries, so the arrival is decided exactly once its
cover fits, or takes the fallback at its last decision cycle. There is one
extension. A full window on another queue while it is lent takes the fallback
at once. The extension is returned when its arrival is decided, and the
queue's window is then cut back to ``K`` entries and its reads in flight are
dropped.

Straddlers and dequeue starts
-----------------------------

Every claimed cell of a queue lies above its straddlers, because claims take
packets newest first. A dequeue start therefore proceeds unless the head
packet is itself a straddler, and it then waits for that straddler's report
only. The RTL must still keep a start from reading a claimed cell, with the
claimed-region check of the push-out engine.

The eviction report of a straddler may come up to 300 cycles after its
fallback decision. The model reports after 24 cycles by default, and
``late_report`` runs 300. A later report raises inversions, because later
claims meet the straddler, and the number of straddler records held. No start
was refused in any scenario (``late_report`` sweep below).

Window refill
-------------

Eligible packets are kept as packet descriptors in blocks of eight consecutive
PDs. The refill walks back from the oldest window entry, one block per read,
and returns the PDs of that block below the entry. Reads take three cycles,
and up to four block reads a cycle are issued across queues, queues with a
window-short arrival first, then round robin. A queue issues reads while its
window and the entries in flight are fewer than ``K`` (32 with the
extension). A commit pushes onto the top of the window, and the entry it
pushes off the bottom stays eligible and is refilled later. A claim pops
entries from the top. Reads in flight are dropped when the window bottom
moves for another reason than a claim (a commit into a full window, a
straddler removed below the window, the extension returned).

Reset
-----

Reset clears every structure the loop holds, and none relies on an initial
value.

======================== =======================================================
Structure                State after reset
======================== =======================================================
Pipe registers           Decision, decode and skid registers empty, and
                         ``s_desc_ready`` low until the initialization sweep
                         ends.
Ready guard              No descriptor held, so it passes once the pipes are
                         enabled.
Windows                  Empty, with ``whole(q)`` set, because every queue is
                         empty.
Block reads              None in flight. A read returning across reset is
                         discarded by its queue's read tag.
Extension                Free.
Straddler records        None.
Registered corrections   ``F`` and ``plen`` corrections zero.
Lagged lengths           Zero, so no hold is applied until reservations are
                         written.
======================== =======================================================

The model starts every round from this state (``loop_state_init`` and a
cleared pipe array). Reset in the middle of traffic is not modelled.

Model
-----

The model keeps the exact state, with every eligible packet of every queue in
commit order, and evaluates the loop on it each cycle. Each step of the loop
is one function in ``sbm_loop.c``.

=========================== ===================================================
Function                    Loop part
=========================== ===================================================
``upfront_terms``           Own-port increments, length adjustments, pattern
                            constants.
``free_prefix``             ``F(k)``, ``vis(k)``, admit or deficit.
``pair_compares``           Every pair compare for every pattern.
``victim_chain``            The selections of the pattern chain.
``lowest_classes``          Lowest allowed class with an offer, per position and
                            port.
``covers``, ``port_take``   Covers per position, port and offset.
``second_position``         Position 1 on the outcome of position 0.
``commit_prefix``           Commit, deferral cause, fallback, extension request.
``trim_reads``              Reads in flight cut after a fallback.
``loop_view_decide``        The serial reference on the loop's own view.
``loop_serial_decide``      The exact policy.
=========================== ===================================================

``loop_run.c`` drives the loop. Pipes offer descriptors at line rate
(200 Gb/s with 20 bytes of overhead a packet, 62.5 bytes a cycle), admitted
packets commit ``4 + ceil(n/2)`` cycles after their decision in verdict order
per pipe, an egress process starts head packets by strict class priority at a
set rate of cells per port and cycle and frees each cell four cycles after its
read, and the refill, the extension and the straddler reports run as above.
Reservations are supported, with ``U`` and ``own`` taken from the queue
lengths four cycles earlier.

Every committed decision is checked twice. ``loop_view_decide`` applies the
policy serially to the state the loop sees, with straddler cells still held
and taken one at a time, and with a fallback's cells below the window taken
up to the offer. The verdict, the victim port and class, the packets taken,
``vis``, the take and the surplus must agree with it, or the run fails with
the cycle, the arrival and the results. ``loop_serial_decide`` is the exact
policy, and a decision that takes other packets than it is counted as an
inversion. The run also fails when the pattern chain and the outcome form
name different victims for position 1.

The model checks, every cycle, that ``F`` plus every queue length plus the
cells of started packets not yet freed equals ``NUM_CELLS``, that ``F`` is
never negative, that every port length is the sum of its queue lengths, that
no window exceeds its limit, and that no descriptor is still held after its
last decision cycle has been evaluated. Every 4,096 cycles it checks that
each queue's list holds exactly its eligible cells. Every verdict later than
eight cycles after its descriptor fails the run.

``--corrupt-pattern`` drops the predecessors' victim terms from the pattern
constants. ``make loop-model`` runs the tied 64-byte case with it and passes
only if the check fails with a mismatch.

Scenarios
---------

Every scenario uses 65,536 cells. The cases that need a full buffer of a
given shape run in rounds. Each round starts from that buffer and ends when
the premise no longer holds, and the descriptors still held then are
discarded.

=================== ==================================================================
Scenario            Traffic
=================== ==================================================================
``target1``         129-byte packets at line rate on every pipe, classes 1 to 7, ports
                    uniform. Each round starts with every port's class 0 full of
                    two-cell packets and ends when that backlog falls to 4,096 cells.
                    No egress, so every arrival pushes out.
``line64_equal``    As ``target1`` with 64-byte packets and one-cell victims.
``tied64``          Ports 0 and 1 hold 32,768 cells each in class 0, every arrival is
                    class 7 to ports 2 to 7 at 64-byte line rate. A round ends when a
                    fed port comes within 144 cells of the tied ports.
``tied129``         As ``tied64`` with 129-byte packets.
``hot_queue``       Queue 0 (port 0, class 0) holds the whole buffer in one-cell
                    packets, 64-byte class 7 arrivals go to ports 1 to 7, so every
                    claim lands on that queue.
``hot_queue129``    As ``hot_queue`` with two-cell packets and 129-byte arrivals.
``stress_mix``      Classes 0, 3 and 7 in equal shares, lengths 64, 129, 576, 1,500
                    and 9,216 bytes in equal shares, every pipe at line rate, egress
                    0.1 cells a cycle per port by strict priority. Ports in four
                    equal phases: uniform, ports 2 to 7 only, half to port 0, and
                    Zipfian.
``fallback_jumbo``  Port 0 class 0 holds half the buffer in one-cell packets with a
                    larger packet one time in ten, ports 1 to 7 hold the rest in
                    class 1. Arrivals are class 7 to ports 1 to 7, 64 or 9,216 bytes
                    in equal shares, so most 72-cell deficits need the fallback.
``random_resv``     Lengths from 64 to 9,216 bytes, every class and port, egress 0.15
                    cells a cycle per port, reservations of 64 cells on class 3 and
                    200 on class 5.
``own_port_drop``   As ``hot_queue`` with every arrival class 0 to port 0, so each
                    arrival is dropped on its own port with nothing visible.
``target1_3cell``   As ``target1`` with three-cell victims, so push-outs with a
                    surplus of one and two cells alternate with admissions.
``chaos1`` to       Mixed traffic on seeds 1 to 3 (the run seed plus 0, 1 and 2):
``chaos3``          small packets with 0.5 % large ones, half of them jumbo, a
                    quarter of the arrivals to ports 0 and 1, every class,
                    reservations as in ``random_resv``, egress 0.05 cells a cycle
                    per port, victims mostly one-cell packets.
``hot_queue_jumbo`` As ``hot_queue`` with one-cell and two-cell victims alternating,
                    egress on port 0 only at 0.5 cells a cycle, and one 9,216-byte
                    arrival on pipe 0 at cycle 1,000. Fallbacks may be at most 1 %
                    of push-outs.
``late_report``     As ``fallback_jumbo`` with egress on port 0 only at 0.5 cells a
                    cycle and straddler reports after 300 cycles. No start may wait
                    longer than the report latency.
``dr17``            Queue 0 ends in packets of 5, 72 and 54 cells under sixteen
                    one-cell packets, with ``F`` = 0. A 72-cell arrival in cycle 0 is
                    followed by a two-cell class 0 arrival to port 0 in cycle 3, and
                    every decision must equal the exact policy.
=================== ==================================================================

The scenarios from ``own_port_drop`` on are the cases that the fixes on this
page address. They fail the run on a missed budget as well as on a
mismatch, a failed invariant or a late verdict. ``loop_run.c`` keeps a list of
known failures, each with its reason, which ``make loop-model`` reports by
name without failing. The list is empty at present.

Results
-------

The figures below were measured by ``make loop-model LOOP_CYCLES=1000000``
(seed 1, 1,000,000 cycles a scenario, ``dr17`` 64 cycles). The default
``make loop-model`` runs 100,000 cycles a scenario in about 20 seconds, and
the full length takes about four minutes. Each budget line of the log prints
``MET`` or ``MISSED``.

The decision budgets are the line-rate demand of four pipes (1.678 decisions a
cycle at 129 bytes and 2.976 at 64 bytes), less 0.1 %.

.. list-table::
   :header-rows: 1
   :widths: 16 9 9 9 9 10 10 10 9

   * - Scenario
     - Offered per cycle
     - Decided per cycle
     - Ready, all pipes (%)
     - Deferrals per cycle
     - Push-outs (% of decided)
     - Fallbacks (% of push-outs)
     - Inversions (% of push-outs)
     - Worst verdict latency
   * - ``target1``
     - 1.6778
     - 1.6776
     - 100.0
     - 0
     - 100.0
     - 0
     - 0
     - 4
   * - ``line64_equal``
     - 2.9760
     - 2.9757
     - 100.0
     - 0
     - 100.0
     - 0
     - 0
     - 4
   * - ``tied64``
     - 2.9760
     - 2.9756
     - 100.0
     - 0
     - 100.0
     - 0
     - 0
     - 4
   * - ``tied129``
     - 1.6778
     - 1.6775
     - 100.0
     - 0
     - 100.0
     - 0
     - 0
     - 4
   * - ``hot_queue``
     - 2.9760
     - 2.9757
     - 100.0
     - 0
     - 100.0
     - 0
     - 0
     - 4
   * - ``hot_queue129``
     - 1.6778
     - 1.6776
     - 100.0
     - 0
     - 100.0
     - 0
     - 0
     - 4
   * - ``stress_mix``
     - 0.1086
     - 0.1086
     - 100.0
     - 0.0002
     - 14.66
     - 0.0063
     - 0.0063
     - 8
   * - ``fallback_jumbo``
     - 0.0540
     - 0.0539
     - 99.959
     - 0.0468
     - 66.82
     - 16.70
     - 15.96
     - 8
   * - ``random_resv``
     - 0.0989
     - 0.0989
     - 100.0
     - 0
     - 12.56
     - 0
     - 0
     - 7
   * - ``own_port_drop``
     - 2.9762
     - 2.9762
     - 100.0
     - 0
     - 0
     - 0
     - 0
     - 4
   * - ``target1_3cell``
     - 1.6778
     - 1.6776
     - 100.0
     - 0.2661
     - 66.68
     - 0
     - 0
     - 5
   * - ``chaos1``
     - 1.4739
     - 1.4739
     - 99.986
     - 0.0859
     - 42.68
     - 0.1771
     - 0.5149
     - 8
   * - ``chaos2``
     - 1.4821
     - 1.4821
     - 99.986
     - 0.0867
     - 42.60
     - 0.1813
     - 0.5444
     - 8
   * - ``chaos3``
     - 1.4755
     - 1.4755
     - 99.987
     - 0.0858
     - 42.62
     - 0.1843
     - 0.5503
     - 8
   * - ``hot_queue_jumbo``
     - 2.9759
     - 2.9755
     - 99.969
     - 0.5825
     - 55.47
     - 0.0004
     - 0.0001
     - 6
   * - ``late_report``
     - 0.0542
     - 0.0541
     - 99.980
     - 0.0332
     - 48.52
     - 14.37
     - 15.65
     - 8
   * - ``dr17``
     - 0.0312
     - 0.0312
     - 100.0
     - 0.0469
     - 50.00
     - 0
     - 0
     - 7

Every scenario passed its checks, with no mismatch against the loop's own
view, no failed invariant and no verdict later than eight cycles. The budgets
compare as follows.

.. list-table::
   :header-rows: 1
   :widths: 18 40 22 10

   * - Scenario
     - Budget
     - Measured
     - Result
   * - ``target1``
     - Ingress ready on at least 99.9 % of cycles
     - 100.0 %
     - met
   * - ``target1``
     - 1.676 decisions a cycle
     - 1.6776
     - met
   * - ``line64_equal``
     - 2.973 decisions a cycle, every arrival pushing out
     - 2.9757
     - met
   * - ``tied64``
     - 2.973 decisions a cycle, victims alternate, all four commit
     - 2.9756, no break, 100 %
     - met
   * - ``tied129``
     - 1.676 decisions a cycle, victims alternate, all four commit
     - 1.6775, no break, 100 %
     - met
   * - ``hot_queue``
     - 2.973 evicted packets a cycle
     - 2.9757
     - met
   * - ``hot_queue129``
     - 1.676 evicted packets a cycle
     - 1.6776
     - met
   * - ``stress_mix``
     - Inversions at most 0.5 % of push-outs
     - 0.0063 %
     - met
   * - ``own_port_drop``
     - 2.973 decisions a cycle
     - 2.9762
     - met
   * - ``target1_3cell``
     - Ingress ready on at least 99.9 % of cycles, 1.676 decisions a cycle
     - 100.0 %, 1.6776
     - met
   * - ``hot_queue_jumbo``
     - Fallbacks at most 1 % of push-outs
     - 0.0004 %
     - met
   * - ``late_report``
     - No start waits longer than the report latency (300 cycles)
     - no start refused
     - met
   * - ``dr17``
     - Every decision equal to the exact policy
     - equal, verdicts after 7 cycles
     - met
   * - Every scenario
     - Verdict within eight cycles of its descriptor
     - at most 8
     - met

In the first six scenarios and in ``own_port_drop`` no arrival was deferred.
Every take is one packet of exactly the deficit, or a drop on the own port
with nothing visible, and the refill keeps the hot queue's window ahead of
2.98 claims a cycle. In ``target1_3cell`` every push-out has a surplus, which
defers the positions after position 1 (0.266 arrivals a cycle), and the loop
still decides 1.6776 a cycle with every verdict within five cycles. In the
``chaos`` scenarios the deferrals per cycle were about 0.033 after a drop,
0.029 after a surplus, 0.012 after an emptied class, 0.006 for a complex
position, 0.005 for a short window and 0.002 after a take of two classes.
In ``fallback_jumbo`` most deferrals are window-short arrivals waiting for
the refill or the extension (0.044 a cycle). Its fallbacks fell from 29.4 %
to 16.7 % of push-outs and its inversions from 29.4 % to 16.0 %, and
``stress_mix`` fell from 0.19 % fallbacks to 0.006 %, because a full window
now waits for the extension. At most four straddlers were outstanding at
once with the 24-cycle report and six in ``late_report``, and no dequeue
start was refused in any scenario.

The figures of other seeds, measured by ``loop_run --scenario NAME --seed N
--cycles 1000000`` for seeds 2 and 3, stayed within these ranges:
``stress_mix`` 0.0063 % to 0.032 % inversions and 0.0063 % to 0.019 %
fallbacks, ``fallback_jumbo`` 16.1 % to 16.6 % inversions, ``random_resv`` no
inversion, and a worst verdict latency of at most eight cycles in every run.
``loop_run --scenario chaos1 --seed N --cycles 300000`` for seeds 11 to 13
gave ready on 99.980 % to 99.984 % of cycles, 1.08 % to 1.14 % inversions, no
mismatch and a worst verdict latency of eight cycles.

Refill sensitivity
------------------

``loop_run --scenario hot_queue --read-latency N --cycles 200000`` shows the
read latency that ``K`` = 16 can hide.

=================== ============= ========================= ===================
Read latency        Deferrals     Fallbacks (% of           Worst verdict
(cycles)            per cycle     push-outs)                latency
=================== ============= ========================= ===================
3                   0             0                         4
5                   0             0                         4
6                   0.135         11.65                     5
8                   0.283         85.71                     5
12                  0.283         99.97                     5
=================== ============= ========================= ===================

At five cycles or fewer no arrival is deferred. Beyond that the window runs
dry and the loop falls back, while the decisions still keep up and every
verdict stays within five cycles. One block read a cycle at the default
latency of three cycles is enough.

Report latency
--------------

``loop_run --scenario late_report --report-latency N --cycles 200000``
(egress on the victim port) gives the following.

============ ================ ================ ============== ==================
Report       Fallbacks (% of  Inversions (% of Starts refused Straddlers
latency      push-outs)       push-outs)                      outstanding, most
============ ================ ================ ============== ==================
24           14.43            8.70             0              4
100          14.43            8.93             0              4
300          14.09            14.97            0              5
1,000        14.09            14.97            0              11
============ ================ ================ ============== ==================

Beyond a few hundred cycles the report latency no longer changes the
decisions, because later claims have taken the straddler's cells by then.
The straddler records needed grow with the latency. At 300 cycles
``late_report`` held at most six over 1,000,000 cycles (``make loop-model
LOOP_CYCLES=1000000``), so a table of eight records is enough for that
traffic.

Open faults
-----------

The following limits remain.

* The guaranteed rate is two decisions a cycle. Traffic in which every
  push-out has a surplus, such as 64-byte arrivals on two-cell victims,
  is decided at that rate only. ``loop_run --scenario line64_equal
  --victim-cells 2 --cycles 100000`` decides 1.9997 a cycle against 2.976
  offered, with ingress ready on 50.0 % of cycles and every verdict within
  eight cycles. Deciding a third position for every outcome of the first two
  would cost 81 copies of its logic.
* The ready guard is defined by the schedule it checks. The model steps that
  schedule, and a form for the RTL that needs no stepping has not been
  designed or proven.
* There is one extension. A full window on a second queue while it is lent
  still takes the fallback at once, with the inversion of the ``dr17`` case.
  This happened 3 times in ``loop_run --scenario chaos1 --cycles 1000000`` and
  never in ``fallback_jumbo`` or ``stress_mix`` over 1,000,000 cycles.
* A start below a straddler is safe only while every claimed cell lies above
  the straddler. The model keeps queues as packet lists, so the cell-level
  check is left to the RTL.
* ``interface.rst`` still states the present timing (see Change to the
  interface).

Not covered
-----------

The model measures the loop's decisions, not its timing. The 2,500 ps budget
of the loop alone and its area need a synthesis of the loop RTL, which does
not exist yet. The push-out engine, its lanes and eviction events, the
address tree and the free-cell manager are not modelled. Admitted packets
commit after a fixed delay, named packets need no walk, and the straddler's
report comes after a fixed latency. Packet data and cell addresses are not
modelled, so the scattering of cells after turnover plays no part. The DT
build is not modelled.
