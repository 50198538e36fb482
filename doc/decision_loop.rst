Committed-prefix decision loop
==============================

The committed-prefix loop decides up to four arrivals a cycle against the
exact state. It evaluates every decision position in parallel from the state
at the start of the cycle, under a speculation that holds for nearly every
push-out at full rate. The positions then commit in order while the
speculation holds, and the first position that cannot be decided, or that
follows a position which broke the speculation, is deferred to the next cycle
with every position after it. Decisions stay exact, and deferral costs only
verdict latency.

The RTL does not yet implement this loop. ``sbm_admit_loop`` and
``sbm_admit_step`` still chain four exact decisions in one cycle, which misses
the 400 MHz clock by about 10 ns. The rule is first run as a cycle-level C
model (``dv/model/loop/``), described below, and the figures on this page come
from that model alone.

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
``whole(q)``        ``W(q)`` holds every eligible packet of the queue.
``resv(c)``         Class reservation.
``H``               Per arrival, the lagged hold ``U - own``.
=================== ===========================================================

Arrivals are placed in positions 0 to 3 oldest first by descriptor handshake,
and arrivals of the same age in pipe order. A deferred arrival keeps its
pipe's decision register, so it is older than every new arrival and goes
first in the next cycle.

Speculation
-----------

Every position is evaluated as if each earlier position that pushes out takes
exactly its deficit (no surplus), no earlier position drops, and no earlier
take empties its class or spans two classes. Under this speculation the
evaluation splits into steps that need no result of an earlier position
except its victim port and its free remainder.

1. **Upfront terms**, from the registered descriptors: the cells ``n`` of each
   arrival, the own-port increments of it and its predecessors, and for
   every port pair ``(p, q)`` and every pattern of the predecessors' victims
   (each ``p``, ``q`` or another port, so 1, 3, 9 and 27 patterns for
   positions 0 to 3) the constant that the pattern adds to the pair
   difference. A pushing-out predecessor is counted in the constant as
   freeing its whole arrival.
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
4. **Victim chain.** Position 0 takes the port that beats all others. Each
   later position selects its pair results with the victims of the positions
   before it, so the chain is four selections deep. This keeps the exact
   alternation between tied ports.
5. **Covers.** For each position and each candidate port, the class is the
   lowest allowed class with a non-zero offer. The cover is formed at every
   offset that earlier claims of the cycle on that port can leave (one per
   subset of the earlier positions, so 1, 2, 4 and 8), taking window entries
   newest first until the deficit is covered or the class offer is reached.
   The victim selects one cover. Position 0 may take from several classes.
   Later positions form single-class covers only.
6. **Commit.** Positions commit in order. A position commits when its cover
   exists, and its own result decides whether the speculation holds for the
   positions after it.

Deferral
--------

A position is deferred, with every position after it, for one of the causes
below. Each deferred arrival counts once per cycle under the cause of the
position that stopped the prefix.

=================== ===========================================================
Cause               Condition
=================== ===========================================================
surplus             An earlier position of the cycle took more than its deficit.
drop                An earlier position dropped.
class emptied       An earlier take left its class with no offer.
two classes         Position 0 took from two classes.
window short        The cover needs more entries than the window holds from its
                    offset, and ``whole(q)`` is false.
complex             A later position needs a second class, or its offset lies
                    inside a packet that an earlier fallback split.
=================== ===========================================================

A drop is decided at any position, from the sum of the allowed offers, and
then stops the prefix. Position 0 always commits unless its window is short.

Fallback
--------

A window-short or complex arrival takes the fallback in three cases: at its
last decision cycle, when an arrival held behind it (in any pipe, counted in
decision order at one decision a cycle) would miss the verdict bound after one
more deferral, and when its victim window already holds ``K`` entries, because
the refill cannot add to a full window. The fallback decides the verdict, the
victim port and the class from the counters, takes the window entries from
its offset, and claims the rest of the deficit in cells below the window. The
packets below are evicted whole. The last one, the straddler, keeps its
uncovered cells in ``len``, ``elig`` and ``plen`` until its eviction report,
which the model places 24 cycles after the decision. Until then a later claim
that reaches the straddler takes its cells one at a time before the packets
below it, and dequeue starts on the queue wait. A fallback that takes exactly
its deficit holds the speculation, so the positions after it on other queues
still commit, and a later fallback of the same cycle on the same queue
continues in cells after it.

The fallback takes the same packets that the exact policy would take. It
deviates only while a straddler is outstanding, because the exact policy frees
the uncovered cells at once. Every decision made while a straddler is
outstanding that differs from the exact decision is counted as an inversion.

Ingress and verdict bound
-------------------------

A descriptor accepted in cycle ``t`` is decided in cycle ``t + 2`` at the
earliest, and its verdict comes two cycles after its decision. Every verdict
must come within eight cycles of its descriptor, so the last decision cycle is
``t + 6``. Each pipe holds its decision register, one decode register and a
skid buffer of two descriptors. ``s_desc_ready`` is low when the pipe holds
four descriptors or when its oldest descriptor has two or fewer decision
cycles left after the present one.

Window refill
-------------

Eligible packets are kept as packet descriptors in blocks of eight consecutive
PDs. The refill walks back from the oldest window entry, one block per read,
and returns the PDs of that block below the entry. Reads take three cycles,
and up to four block reads a cycle are issued across queues, queues with a
window-short arrival first, then round robin. A queue issues reads while its
window and the entries in flight are fewer than ``K``. A commit pushes onto
the top of the window, and the entry it pushes off the bottom stays eligible
and is refilled later. A claim pops entries from the top. Reads in flight are
dropped when the window bottom moves for another reason (a commit into a full
window, a fallback, a straddler removed below the window).

Model
-----

The model keeps the exact state, with every eligible packet of every queue in
commit order, and evaluates the loop on it each cycle. Each step of the loop
is one function in ``sbm_loop.c``.

========================= =====================================================
Function                  Loop part
========================= =====================================================
``upfront_terms``         Own-port increments, length adjustments, pattern
                          constants.
``free_prefix``           ``F(k)``, ``vis(k)``, admit or deficit.
``pair_compares``         Every pair compare for every pattern.
``victim_chain``          The four selections.
``lowest_classes``        Lowest allowed class with an offer, per position and
                          port.
``covers``, ``port_take`` Covers per position, port and offset.
``commit_prefix``         Commit, deferral cause, fallback.
``loop_serial_decide``    The serial reference.
========================= =====================================================

``loop_run.c`` drives the loop. Pipes offer descriptors at line rate
(200 Gb/s with 20 bytes of overhead a packet, 62.5 bytes a cycle), admitted
packets commit ``4 + ceil(n/2)`` cycles after their decision in verdict order
per pipe, an egress process starts head packets by strict class priority at a
set rate of cells per port and cycle and frees each cell four cycles after its
read, and the refill and straddler reports run as above. Reservations are
supported, with ``U`` and ``own`` taken from the queue lengths four cycles
earlier.

Every committed decision is checked against ``loop_serial_decide``, a plain
serial implementation of the policy, on the same state: the verdict, the
victim port, the victim class and the list of packets taken must agree. A
difference while no straddler is outstanding is a failure, and the run prints
the cycle, the arrival and both results. The model also checks, every cycle,
that ``F`` plus every queue length plus the cells of started packets not yet
freed equals ``NUM_CELLS``, that ``F`` is never negative, that every port
length is the sum of its queue lengths and that no held descriptor has passed
its last decision cycle, and every 4,096 cycles that each queue's list holds
exactly its eligible cells. Every verdict later than eight cycles after its
descriptor fails the run.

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
=================== ==================================================================

Results
-------

The figures below were measured by ``make loop-model LOOP_CYCLES=1000000``
(seed 1, 1,000,000 cycles a scenario, about two minutes). The default
``make loop-model`` runs 100,000 cycles a scenario in about 15 seconds. Each
budget line of the log prints ``MET`` or ``MISSED``. A missed budget is
reported as a figure, and only a mismatch, a failed invariant or a late
verdict fails ``make loop-model``.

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
     - 99.995
     - 0.0011
     - 14.50
     - 0.191
     - 0.172
     - 8
   * - ``fallback_jumbo``
     - 0.0538
     - 0.0538
     - 99.14
     - 0.0163
     - 71.65
     - 29.42
     - 29.35
     - 8
   * - ``random_resv``
     - 0.0989
     - 0.0989
     - 99.998
     - 0.0006
     - 12.68
     - 0.056
     - 0.008
     - 8

Every scenario passed its checks, with no mismatch and no verdict later than
eight cycles. The budgets compare as follows.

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
     - 0.172 %
     - met
   * - Every scenario
     - Verdict within eight cycles of its descriptor
     - at most 8
     - met

In the first six scenarios no arrival was deferred. Every take is one packet
of exactly the deficit, no round runs its victim class empty, and the
refill keeps the hot queue's window ahead of 2.98 claims a cycle. In
``stress_mix`` the deferrals per cycle were 0.0004 for a surplus, 0.0003 after
a drop, 0.0002 after a take from two classes and 0.0001 each for a short
window and a complex position. The buffer held 50 free cells on average, so
most small arrivals were admitted from cells freed by the egress. In
``fallback_jumbo`` most 72-cell arrivals fall back, as intended, and an
inversion follows nearly every fallback there, because the next claim on the
victim queue meets its straddler.

The figures of the other seeds, measured by ``build/loop/loop_run --scenario
NAME --seed N --cycles 1000000`` for seeds 2 to 5, stayed within these ranges:
``stress_mix`` 0.076 % to 0.151 % inversions and 0.164 % to 0.245 %
fallbacks, ``fallback_jumbo`` 28.7 % to 29.2 % inversions, ``random_resv`` at
most 0.008 % inversions, and a worst verdict latency of at most eight cycles
in every run.

Refill sensitivity
------------------

With the hot queue, ``build/loop/loop_run --scenario hot_queue --read-latency
N --cycles 200000`` shows the read latency that ``K`` = 16 can hide. At five
cycles or fewer no arrival is deferred. At six cycles and more (6, 8 and 12
were run) the window runs dry, 99.97 % of the push-outs fall back and 0.28
arrivals a cycle are deferred, while the decisions still keep up (2.976 a
cycle). One block read a cycle at the default latency of three cycles is
enough.

Not covered
-----------

The model measures the loop's decisions, not its timing. The 2,500 ps budget
of the loop alone and its area need a synthesis of the loop RTL, which does
not exist yet. The push-out engine, its lanes and eviction events, the
address tree and the free-cell manager are not modelled. Admitted packets
commit after a fixed delay, named packets need no walk, and the straddler's
report comes after a fixed 24 cycles. Packet data and cell addresses are not
modelled, so the scattering of cells after turnover plays no part. The DT
build is not modelled.
