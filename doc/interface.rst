Saone-SBM interface specification
=================================

Saone-SBM manages the shared packet buffer of one switch slice. The buffer
holds ``NUM_CELLS`` cells of 128 bytes (65,536 in the product). Four ingress
pipes present packet descriptors, eight egress ports draw packets on request
of an external scheduler, and 64 queues share the cells. For every arrival the
block decides whether the packet is admitted, admitted by pushing out stored
packets, or dropped. It hands an admitted packet its cell addresses, links the
packet into its queue, and returns the packet's addresses when the scheduler
dequeues it. Packet data never passes through the block.

This document states what is seen at the ports and registers. A testbench
written from it alone must be able to decide whether an observed behaviour is
legal.

Conventions
-----------

There is one clock, ``clk``, and one synchronous active-low reset, ``rst_n``.
Every port is sampled on the rising edge of ``clk``. A transfer on a
valid-ready stream happens in a cycle in which both valid and ready are high
(a handshake). Once valid is high it stays high, with its payload unchanged,
until the handshake. Ready may change freely and valid never depends
combinationally on ready.

Class 7 is the highest priority and class 0 the lowest. The queue index is
``port * 8 + class``. A cell address has ``CELL_W = log2(NUM_CELLS)`` bits.
Four aligned cells form a chunk.

A packet of ``length`` bytes occupies ``n = (length + 127) / 128`` cells
(integer division). A descriptor is malformed when its length is 0 or above
9,216 bytes. A well-formed packet therefore occupies 1 to 72 cells.

Parameters
----------

================ =========== =====================================================
Parameter        Default     Meaning
================ =========== =====================================================
``PUSHOUT``      1           1 builds SBM-PO (push-out LQD), 0 builds SBM-DT
                             (drop-tail Dynamic Threshold). The ports are the same.
``NUM_CELLS``    65536       Buffer cells, a power of two from 256 to 65,536.
``READ_LATENCY`` 4           Cycles the packet buffer needs to read a cell after
                             its dequeue handshake (1 to 15).
``DEQ_REQUESTS`` 4           Requests a dequeue port holds at once, fixed.
``EVICT_WINDOW`` 988876656   Longest time in cycles from a push-out verdict to
                             the last eviction event of its claim, derived from
                             the design and not settable. It is
                             ``608856 + 15080 * (NUM_CELLS - 1)``, 16,035,696
                             at 1,024 cells (see Evictions).
================ =========== =====================================================

Ports
-----

Signals of the four pipes and eight dequeue ports are packed vectors. Pipe
``i`` uses bits ``[i]`` of a one-bit signal and bits ``[i*W +: W]`` of a
``W``-bit signal, and likewise for dequeue port ``j`` and eviction lane ``k``.

================================ ===== ======== ===============================
Signal                           Dir   Width    Meaning
================================ ===== ======== ===============================
``clk``                          in    1        Core clock, 400 MHz.
``rst_n``                        in    1        Synchronous reset, active low.
``s_desc_valid``                 in    4        Descriptor valid, per pipe.
``s_desc_ready``                 out   4        Descriptor ready, per pipe.
``s_desc_port``                  in    4x3      Egress port of the packet.
``s_desc_class``                 in    4x3      Class of the packet.
``s_desc_length``                in    4x14     Packet length in bytes.
``m_verdict_valid``              out   4        Verdict valid, per pipe.
``m_verdict_code``               out   4x3      Verdict code.
``m_verdict_victim_port``        out   4x3      Victim port of a push-out.
``m_verdict_victim_class``       out   4x3      Lowest victim class.
``m_wr_valid``                   out   4        Write addresses valid.
``m_wr_ready``                   in    4        Write addresses ready.
``m_wr_count``                   out   4x2      Addresses in the beat, 1 or 2.
``m_wr_cell0``                   out   4xCELL_W First address of the beat.
``m_wr_cell1``                   out   4xCELL_W Second address of the beat.
``m_wr_last``                    out   4        Beat ends its packet.
``s_deq_valid``                  in    8        Dequeue request valid.
``s_deq_ready``                  out   8        Dequeue request ready.
``s_deq_class``                  in    8x3      Class to dequeue from.
``m_deq_valid``                  out   8        Dequeue beat valid.
``m_deq_ready``                  in    8        Dequeue beat ready.
``m_deq_cell``                   out   8xCELL_W Cell address to read.
``m_deq_first``                  out   8        First beat of a response.
``m_deq_last``                   out   8        Last beat of a response.
``m_deq_length``                 out   8x14     Packet length in bytes.
``m_deq_empty``                  out   8        Response has no packet.
``m_deq_start``                  out   8        A request of the port started in
                                                the cycle before.
``m_queue_nonempty``             out   64       Queue has a packet to start.
``m_evict_valid``                out   4        Eviction event, per lane.
``m_evict_queue``                out   4x6      Queue of the evicted packet.
``m_evict_cell``                 out   4xCELL_W First cell of the packet.
``m_evict_cells``                out   4x7      Cells of the packet.
``s_apb_psel``                   in    1        APB4 select.
``s_apb_penable``                in    1        APB4 enable.
``s_apb_pwrite``                 in    1        APB4 write.
``s_apb_paddr``                  in    12       APB4 byte address.
``s_apb_pwdata``                 in    32       APB4 write data.
``s_apb_pstrb``                  in    4        APB4 write strobes.
``s_apb_pprot``                  in    3        APB4 protection (ignored).
``s_apb_pready``                 out   1        APB4 ready.
``s_apb_prdata``                 out   32       APB4 read data.
``s_apb_pslverr``                out   1        APB4 error.
``irq``                          out   1        Level interrupt.
================================ ===== ======== ===============================

Verdict codes
-------------

==== ======================= ====================================================
Code Name                    Meaning
==== ======================= ====================================================
0    ``ADMIT``               Admitted into free cells.
1    ``ADMIT_PUSHOUT``       Admitted, stored packets are pushed out (SBM-PO).
2    ``DROP_POLICY``         Dropped by the push-out policy (SBM-PO).
3    ``DROP_THRESHOLD``      Dropped by the Dynamic Threshold (SBM-DT).
4    ``DROP_MALFORMED``      Dropped, length 0 or above 9,216 bytes.
==== ======================= ====================================================

The victim fields are meaningful with ``ADMIT_PUSHOUT`` only. They are zero
in every other cycle, including cycles without a verdict and reset.

Ingress
-------

Descriptors
~~~~~~~~~~~

Each pipe presents at most one descriptor per cycle on the ``s_desc`` stream.
``s_desc_port`` names the egress port and therefore, with ``s_desc_class``,
the queue. ``s_desc_ready`` is low during reset and the initialization sweep
and whenever internal queues cannot take four more descriptors. Ready is the
same on the four pipes.

Each pipe carries 200 Gb/s, counting 20 bytes of preamble and gap a packet.
With every pipe offered descriptors of any lengths at that rate, every
arrival admitted into free cells and ``m_wr_ready`` high, ``s_desc_ready``
must be high in at least 99.9 % of cycles.

Verdicts
~~~~~~~~

Every descriptor handshake produces exactly one verdict on the same pipe, in
descriptor order, unless a reset drops it (see Reset and initialization). The verdict of a descriptor accepted in cycle ``t`` appears
in cycle ``t + 4`` (``VERDICT_LATENCY`` = 4), for every arrival. The verdict
stream has no backpressure.

Write addresses
~~~~~~~~~~~~~~~

Every packet with verdict ``ADMIT`` or ``ADMIT_PUSHOUT`` receives exactly
``n`` cell addresses on its pipe's ``m_wr`` stream, in beats of one or two
addresses. Packets follow each other in verdict order on a pipe, and a beat
never mixes two packets. ``m_wr_last`` marks the beat that carries the
packet's last address. In a beat with ``m_wr_count`` = 2, ``m_wr_cell0``
precedes ``m_wr_cell1`` in the packet. The testbench writes the packet's data
into a cell in the cycle the cell's address is accepted.

The addresses of one packet are distinct. An address given out on ``m_wr`` is
free from the first cycle in which it is presented with ``m_wr_valid``, not
only from its handshake. In that cycle it belongs to no packet that is in
flight or queued, and any earlier read of it (see Dequeue) had its handshake
at least ``READ_LATENCY`` cycles before. A packet's addresses may be
delivered before, during or after its verdict cycle is long past. The first
beat of a packet appears no earlier than its verdict.

While ``m_wr_ready`` of its pipe is high, the last address of a packet with
its verdict in cycle ``v`` is accepted by cycle ``v + EVICT_WINDOW + 58244``
(16,093,940 cycles at 1,024 cells), so a longer wait is a hang. The bound is
derived from the design description. Every cell that the verdict counts on is
released at the ports by cycle ``v + EVICT_WINDOW``, because it is free, is
read, or belongs to a packet of a claim decided by then. The released runs of
the four eviction lanes then reach the free-cell manager within 5,140 cycles
(514 runs, one each 10 cycles). At most 16 packets wait on the pipe up to and
including this one. Each of their beats, at most 72 a packet, passes its link
builder within 20 cycles, and a builder holds one finished packet until it
is taken for its splice, which comes within 1,875 cycles of the packet's
last address, so the 16 packets take at most 16 x (72 x 20 + 1,875) = 53,040
cycles. The last 64 cycles cover the free-cell manager and the address
slots.

A packet is *in flight* from its verdict until its last address is accepted.
It then *commits*: it is appended to the tail of its queue and becomes
eligible for dequeue and eviction from the state that the admission policy
gives for a commit (``S(c+1)`` for a last address accepted in cycle ``c``).
Packets of one queue commit in the order of their last-address handshakes,
and packets whose last addresses are accepted in the same cycle on several
pipes commit in pipe order. Queue order is commit order. The order in which
the block delivers addresses to different pipes is free.

Admission policy (SBM-PO)
-------------------------

Decision cycles
~~~~~~~~~~~~~~~

A descriptor accepted in cycle ``t`` is decided in cycle ``t + 2``, its
decision cycle, and its verdict appears in cycle ``t + 4``. Decisions are
exact on a state that is defined cycle by cycle. ``S(X)`` is the state after
decision cycle ``X``. Decision cycle ``X`` starts from ``S(X-1)``, applies the
dequeue starts granted in cycle ``X`` (see Dequeue), and then decides the
arrivals of cycle ``X`` in pipe order, pipe 0 first. Each arrival sees the
state left by the one before it.

Events seen at the ports enter the state in fixed cycles. Every delay in the
following table is exact, not a bound.

=============== ========================================= =========================================
Event           Seen at the ports in cycle                Part of the state
=============== ========================================= =========================================
Commit          ``c``, the last ``m_wr`` handshake of     ``S(c+1)``, so the decisions and starts
                the packet                                of cycle ``c + 2`` see it
Dequeue free    ``h``, a non-empty ``m_deq`` handshake    ``F`` rises by one in
                                                          ``S(h + READ_LATENCY + 1)``
Beyond report   ``e``, the ``m_evict`` event of a packet  Its cover, credit and surplus in
                evicted for a beyond-window claim         ``S(e+1)``
Register write  ``w``, the last cycle of the APB access   Decisions from cycle ``w + 2`` on
                phase of a ``RESV`` or ``ALPHA`` write
Dequeue start   ``g + 1``, in which ``m_deq_start`` is    Applied in cycle ``g``, before the
                high for a start in ``g``                 arrivals of that cycle
=============== ========================================= =========================================

The held-back reservation total ``U`` and an arrival's own share ``own`` are
computed, for the decisions of cycle ``X``, from ``len(q)`` in ``S(X-4)`` and
the reservations used by the decisions of cycle ``X-4`` (``RESV_LAG`` = 4).

``F`` counts budget, not physical cells. Frees and surplus enter ``F`` in the
cycles above, and an address delivery may wait until the free-cell manager
holds the cell. Nothing about ``F`` depends on when cells reach the free list.

After reset and the initialization sweep every queue is empty,
``F = NUM_CELLS``, and there are no tracked entries and no claims.

State
~~~~~

The policy is defined on the following state.

* ``F``, the free count: cells that are free and not promised to an admitted
  packet.
* For each queue ``q``, its length ``len(q)``: cells of the packets admitted
  to ``q`` (in flight or committed), less the cells of started packets and
  the cells taken by claims.
* For each queue, its eligible cells ``elig(q)``: cells of the committed
  packets of ``q`` that are part of the state, less the cells of started
  packets and the cells taken by claims. An *eligible packet* is a committed
  packet of ``q`` that is neither named, started nor evicted, and the
  eligible packets of a queue are kept in commit order. A beyond-window claim
  holds a cell count, not particular cells. The packets it will evict are
  known only at its events, and every packet that the claims on ``q`` do not
  evict once their targets are covered stays eligible. ``elig(q)`` never
  exceeds ``len(q)``.
* For each queue, its tracked list ``T(q)`` and window ``W(q)`` (below), and
  ``O(q)``, the eligible cells outside the window, which is ``elig(q)`` less
  the cells of the window's packets.
* For each queue, its outstanding beyond-window cells ``X(q)``, summed over
  all claims on ``q``, and its region entries with ``cells_below(q)`` (see
  Claimed region).
* For each queue, ``commit_seq(q)``, the number of packets committed to ``q``
  since reset, modulo 2^16.
* For each port ``p``, its length ``plen(p)``, the sum of ``len`` over its
  eight queues.
* For each class ``c``, the reservation ``resv(c)`` from the ``RESV``
  registers. Each of the eight queues of class ``c`` has a reserved minimum of
  ``resv(c)`` cells.
* The held-back reservation total ``U``, the sum over queues of
  ``max(0, resv(class(q)) - len(q))``, with the lag given above.

Windows
~~~~~~~

Each queue keeps a tracked list ``T(q)`` of its newest eligible unclaimed
packets, at most ``TRACK`` = 32, each as its first cell and its cell count.
The list is in commit order with the newest packet on top. The window
``W(q)`` is the top ``min(WINDOW_PACKETS, |T(q)|)`` entries of ``T(q)`` in
every state, with ``WINDOW_PACKETS`` = 16. Tracked entries below the window
count in ``O(q)``.

A commit pushes its packet on top of ``T(q)``. When ``T(q)`` then holds 33
entries, its bottom entry leaves the list for good. That packet stays eligible
but is outside the window and never returns to it.

A claim pops entries from the top of the window in step 8a, and they leave
``T(q)``. A popped entry is not replaced within the decision cycle, so later
arrivals of the same cycle see the window shrunk by the pops. In ``S(X)``,
after the starts, decisions and entering events of cycle ``X``, the window is
again the top entries of ``T(q)``. Entries from below it therefore move in
(the refill), and the decisions of cycle ``X + 1`` see them. A claim that names a
packet which entered the window by the refill is a *refilled claim*, and the
testbench counts the packets so named.

When step 8b takes beyond-window cells from a queue, every entry left in
``T(q)`` leaves it in the same decision, because these packets lie in or
under the cells just claimed. Packets that leave the window afterwards lie
above them and are tracked as above.

A start of a packet that is in ``T(q)`` removes its entry, which is then the
bottom entry of the list.

Decision
~~~~~~~~

For an arrival of ``n`` cells to queue ``a`` on port ``pa`` with class
``ca``:

1. A malformed descriptor gets ``DROP_MALFORMED`` and changes nothing else.
2. The visible free count is ``vis = F - (U - own)``, clamped to the range
   ``[0, F]``, where ``own = max(0, resv(ca) - len(a))``. ``U`` and ``own``
   carry the lag given above.
3. If ``vis >= n`` the verdict is ``ADMIT``. ``F`` falls by ``n`` and
   ``len(a)`` rises by ``n``.
4. Otherwise the deficit is ``d = n - vis``. The victim port ``v`` is the port
   with the largest ``plen(p) + (p == pa ? n : 0)``, ties going to the lower
   index.
5. The allowed classes are all eight classes when ``v != pa``, and the
   classes below ``ca`` when ``v == pa``.
6. Each allowed class ``c`` offers ``offer(c)`` cells of queue
   ``q = v * 8 + c``. With ``resv(c) = 0`` the offer is ``elig(q)``. With a
   reservation the offer is ``max(0, min(elig(q), len(q) - resv(c) - 71))``.
7. If the offers of the allowed classes add up to less than ``d`` the verdict
   is ``DROP_POLICY`` and nothing changes.
8. Otherwise the verdict is ``ADMIT_PUSHOUT``. The allowed classes are taken
   from the lowest upward while part of ``d`` is still uncovered. Class ``c``
   claims from ``q = v * 8 + c`` as follows.

   a. While ``d`` is not covered, the class has taken less than ``offer(c)``
      and the window of ``q`` holds an entry, the top entry is popped. Its
      packet is named by this claim, and the class takes all its cells.
   b. If ``d`` is still not covered and the class has taken less than
      ``offer(c)``, the window is empty. The class then takes
      ``x = min(rest, offer(c) - taken)`` beyond-window cells, where ``rest``
      is the uncovered part of ``d``. ``X(q)`` rises by ``x`` and the claim
      enters the region entries of ``q`` (see Claimed region).

   ``len(q)``, ``elig(q)`` and ``plen(v)`` fall by the class's take. The
   surplus is the total take less ``d``, 0 to 71 cells, because only the last
   named packet can overshoot. ``F`` becomes ``F - vis + surplus``, and
   ``len(a)`` and ``plen(pa)`` rise by ``n``. The verdict names ``v`` and the
   lowest class with a non-zero take.

The surplus of named packets is free budget at once, so the next arrival of
the same cycle can use it. A claim may span any number of classes, so a
72-cell arrival can take from two or more.

Claimed region
~~~~~~~~~~~~~~

The cells that step 8b takes from a queue form its claimed region, which
exists while ``X(q) > 0``. Any number of claims on ``q`` may be outstanding at
once. Each takes the top ``x`` cells outside the window at its decision, so
its cells may lie above those of earlier claims or reach below them. After
step 8b the window of ``q`` stays empty for the rest of the decision cycle,
so ``elig(q)`` then holds only cells outside the window.

The region is kept as a list of at most ``REGION_ENTRIES`` = 4 entries in
decision order, oldest first. Each entry stands for one or more claims and
holds two numbers: the beyond cells that its claims still owe and a count of
eligible cells under them. The counts never fall from the oldest entry to the
newest, and ``cells_below(q)`` is the count of the oldest entry (0 without
entries). The start rule (see Dequeue) compares against it. The entries
change as follows, in this order within a decision cycle.

* A start lowers every count by the cells of the started packet.
* A claim that takes ``x`` beyond-window cells from ``q`` has the count
  ``b``, which is ``elig(q)`` after the claim. Every entry whose count is at
  least ``b`` is merged with the claim into one newest entry, which owes the
  sum of their cells and ``x`` and has the count ``b``. When the list holds
  four entries whose counts are all below ``b``, the claim joins the newest
  entry instead. That entry then owes ``x`` more and keeps its count.
* The covers and credits that enter the state (see Evictions) are paid from
  the oldest entry on, each entry taking at most what it owes.
* A straddler's surplus lowers every count by the surplus, to no less than 0.
* Entries that owe nothing leave the list.

Two claims on ``q`` in one decision cycle always end in one entry, because
``elig(q)`` only falls between them. The sum of what the entries owe is
``X(q)``, so the list is empty exactly when the region ends.

The counts hold the following invariant. For every packet ``P`` that an
outstanding claim on ``q`` evicts for its target, ``cells_below(q) <
cells(P) + e``, where ``e`` is the number of eligible cells lying under
``P``. The claims of one queue are served in decision order, so the claims
that a merge puts under a smaller count are paid no later than the claim that
brought it, and the merged entry leaves only when all of them are paid.
Packets that leave the window while the region exists land above the claimed
cells, so they add to ``O(q)`` and not to any count. The join of a full list
only delays starts, because the joined entry leaves once its claims are paid
and later claims then find room.

Evictions
~~~~~~~~~

Claims of one queue are served one at a time in decision order, so every
event of a packet of ``q`` evicted for a claim comes in an earlier cycle than
every event of a packet of ``q`` evicted for a later claim. A claim ``C`` on queue ``q`` made
in decision cycle ``X`` records ``S_C``, the number of packets committed to
``q`` that are part of ``S(X-1)`` (commits seen at the ports up to cycle
``X-2``), modulo 2^16.

The target of ``C`` on ``q`` is its ``x`` less the credit that it receives
from the straddlers of earlier claims on ``q`` (below). The credit is
complete before the first event of ``C`` on ``q``. When ``C`` is served it
evicts, from the live list of ``q``, the newest packets committed before
``S_C`` that are neither evicted nor started. These are first its named
packets, whole, and then the whole packets below them until the target is
covered. The last of these may overshoot by ``s`` cells, and it is the
straddler of ``C``. A claim whose target is 0 evicts only its named packets. A packet is committed before ``S_C`` when its commit is
part of ``S(X-1)``, at any age of the queue, so the modulus never changes
which packets qualify.

Every evicted packet produces exactly one event on one of the four
``m_evict`` lanes, carrying the queue, the packet's first cell (its first
address on ``m_wr``) and its cell count. The event comes in a cycle after the
verdict of its claim. Events have no backpressure and a lane carries at most
one event per cycle. Apart from the order of claims on one queue, the order
of events is free. The cells of an evicted packet are free from the cycle
after its event.

Every eviction that a claim implies must appear within ``EVICT_WINDOW``
cycles of its verdict. For a push-out verdict in cycle ``v``, the events of
all the packets that its claim evicts, in every class it takes from, come in
cycles ``v + 1`` to ``v + EVICT_WINDOW``, where ``EVICT_WINDOW = 608856 +
15080 * (NUM_CELLS - 1)``. That is 16,035,696 cycles at 1,024 cells,
124,129,136 at 8,192 and 988,876,656 at 65,536. The bound is a worst case
over all traffic, derived in the design description. Most of it is the walks
of claims that take only beyond-window cells from a queue, each of which
reads the record of every packet committed to the queue after its claim.
Every simulation run is checked against it.

Named packets were fully accounted for at the decision, so their events
change nothing in the state. Each packet evicted for a target covers its own
cells of the target and the straddler covers the rest, whatever the order of
the events of the claim, and ``X(q)`` falls by a packet's cover in
``S(e+1)``.

The ``s`` uncovered cells of a straddler go first to the later claims on
``q``. A claim's outstanding beyond cells are its ``x`` less its covers and
less the credit it has received, and ``Xl`` is the sum of them over the
claims on ``q`` decided after the straddler's claim, including the claims of
decision cycle ``e + 1``. The straddler's credit is ``k = min(s, Xl)``. It is
handed to those claims in decision order, each taking at most its own
outstanding beyond cells, and ``X(q)`` falls by ``k`` in ``S(e+1)``. The rest,
``u = s - k``, is surplus. In ``S(e+1)`` ``len(q)``, ``elig(q)`` and ``plen``
fall by ``u``, every count of the region entries falls by ``u`` to no less
than 0, and ``F`` rises by ``u``. The covers and the credit are paid from the
region entries of ``q`` as given under Claimed region. The region ends when
``X(q)`` reaches 0. A started packet is
never evicted, and an evicted packet never starts.

Same-cycle meetings
~~~~~~~~~~~~~~~~~~~

* A dequeue start and an arrival's claim on the same queue in the same
  decision cycle: the start is applied first. On a one-packet queue the start
  wins, and the claim moves to the next class or the arrival is dropped.
* A claim in decision cycle ``X`` and a start in cycle ``X + 1`` on a
  one-packet queue: the claim named the packet, so the start finds no
  eligible packet and the response is empty.
* Two arrivals in one cycle: pipe order, as above, with the surplus of the
  first free for the second. Both may take beyond-window cells from one
  queue.
* A straddler's report in cycle ``e`` and a beyond-window claim on its queue
  in decision cycle ``e + 1``: the claim saw the straddler's uncovered cells
  in ``elig(q)``, it counts in ``Xl`` and it can receive credit.
* A commit and an eviction walk on the same queue: the commit is never held
  by the walk. Named packets lie below any packet committed after their
  claim, so the walk unlinks them from the middle of the list.
* Frees and allocations of one cell never meet: a cell is either free or
  owned.

Inversions and beyond-window decisions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every arrival with ``vis < n`` the testbench also decides the arrival by
exact priority-aware LQD on the same state. Exact LQD sees every eligible
packet of a queue. Its victim port is chosen as in step 4 and its allowed
classes as in step 5, and each allowed class offers as in step 6. It takes
whole packets from the tail of the lowest allowed class with an offer, newest
first, and moves to the next class only when that offer is used up. The
surplus of its claim is free at once. Its state differs from ``S`` only by the
uncovered cells of straddlers whose reports have not yet entered the state and
that no later claim has taken as credit. These cells are free in it and are no
longer part of ``len``, ``elig`` or ``plen``. When an exact decision uses more free cells than
the verdict did, the difference is taken from these cells, so later exact
decisions no longer see it.

A *priority inversion* is a packet that a push-out verdict names or covers
beyond a window, the straddler included, and that exact LQD would not evict
in that decision. The packets that a verdict covers beyond a window are those
of the eviction events of its claim on each queue, after the credit that the
claim received. A claim whose target the credit covers entirely covers no
packet. When exact LQD admits the arrival into free cells or drops
it, every packet of the push-out is an inversion. The inversion figure is the
number of inversions divided by the number of ``ADMIT_PUSHOUT`` verdicts, and
the priority-inversion target applies to it. A *beyond-window decision* is a
push-out that takes step 8b. It is counted and reported as a ratio to the
push-out verdicts.

Admission policy (SBM-DT)
-------------------------

The DT build never pushes out and never emits eviction events. An arrival of
``n`` cells to queue ``a`` of class ``ca`` is admitted when ``vis >= n`` and
either ``len(a) + n <= resv(ca)`` or ``len(a) + n <= alpha(ca) * F``, where
``alpha(c) = 2^k(c)`` with ``k(c)`` from the ``ALPHA`` register, -4 to 4.
``alpha * F`` is ``F`` shifted left or right (the right shift rounds down).
Otherwise the verdict is ``DROP_THRESHOLD``. ``F`` and ``len`` are those of
the state above.

Dequeue
-------

Each egress port takes requests on its ``s_deq`` stream and answers them in
request order, one response per request. A request names a class, and the
port is the stream's index. A port holds up to ``DEQ_REQUESTS`` requests. A
request is held from the cycle of its handshake to the cycle in which the
last beat of its response is handshaked, both included. ``s_deq_ready`` is
high in cycle ``t`` exactly when the initialization sweep has ended (see
Reset and initialization) and fewer than ``DEQ_REQUESTS`` requests of the
port are held at the end of cycle ``t - 1``. A request handshaked in ``t - 1``
counts there, and a request whose last beat is handshaked in ``t - 1`` does
not. The next request can therefore be handshaked while earlier ones wait to
start or are being answered.

Request ``k`` of a port, handshaked in cycle ``s(k)``, is started in a cycle
``g(k)`` of the block's choice, so a start may wait for the link memory. The
start window is counted from the request's turn, the later of ``s(k) + 2``
and ``g(k-1) + 1``, where ``g(k-1)`` is the start of the request before it on
the same port:

* ``s(k) + 2 <= g(k)``,
* ``g(k-1) + 1 <= g(k)``, and
* ``g(k) <= max(s(k) + 2, g(k-1) + 1) + START_WINDOW`` (``START_WINDOW`` =
  2048).

A port thus starts at most one request a cycle, in request order, and a
start does not wait for the beats of earlier responses. The start is decided
exactly on ``S(g-1)`` and is applied in cycle ``g`` before the arrivals of that
cycle. ``m_deq_start`` is high in cycle ``g + 1`` for every start in ``g``,
whether it carries a packet or is answered empty, and low in every other
cycle.

The first beat of the response to request ``k``, packet or empty, is valid in
exactly cycle ``max(g(k) + 2, l(k-1) + 1)``, where ``l(k-1)`` is the cycle in
which the last beat of the response before it on the same port is
handshaked. When that response has ended by ``g(k) + 1``, or there is none
since reset, the first beat is in ``g(k) + 2``. Otherwise it follows the last
beat of the previous response in the next cycle. Later beats of a packet come
in order and may be separated by cycles without ``m_deq_valid`` while run
entries are read. A beat stays valid until its handshake, and
``m_deq_ready`` may be held low for any time.

If the queue's oldest eligible packet may start, the response carries that
packet: ``n`` beats, one cell address each, in the order the addresses were
given out on ``m_wr``. Every beat carries the packet's byte length in
``m_deq_length``. The first beat has ``m_deq_first`` and the last
``m_deq_last``. Otherwise the response is empty: one beat with
``m_deq_empty``, ``m_deq_first`` and ``m_deq_last`` high and the cell and
length zero.

The oldest eligible packet of queue ``q``, of ``c`` cells, may start when
``elig(q) > 0`` and, while ``X(q) > 0``, ``c <= cells_below(q)``. While
``X(q) > 0``, a packet that an outstanding claim evicts for its target, the
straddler included, never meets the second condition. Once such a packet is
the oldest eligible one its queue starts nothing until it is evicted. A
packet that no outstanding claim evicts can start once the entries whose
counts are too small for it have left the list, and each entry leaves when
the claims it stands for are paid, whatever claims follow.

A start removes the packet. ``len(q)``, ``elig(q)`` and ``plen`` fall by
``c``, every count of the region entries falls by ``c``, and the
packet's tracked entry, if it has one, leaves ``T(q)``. Nothing else
changes.

The testbench reads a cell's data in the ``READ_LATENCY`` cycles after the
cell's handshake. The cell is freed no earlier than ``READ_LATENCY`` cycles
after its handshake, and counts in ``F`` from ``S(h + READ_LATENCY + 1)`` for
a handshake in cycle ``h``.

Each port must carry at least 0.372 one-cell packets a cycle (100GbE at 64
bytes and 400 MHz) and at least 0.21 two-cell packets a cycle (129 bytes).
This holds in both builds with ``m_deq_ready`` high and every port
backlogged, each port requested in every cycle in which ``s_deq_ready`` is
high for a class that holds packets, both when a port's requests spread over
its classes and when one class holds all its packets. The rate counts
non-empty responses over the cycles of the measurement.

``START_WINDOW`` is a limit of the testbench, not a derived bound. A start
waits for the starts of the requests before it on its port, which the window
leaves out by counting from the request's turn. The link memory's part of the
wait from the turn is at most ``2 + max(264, 1,875) = 1,877`` cycles: a head
advance after an earlier start of the queue takes at most 264 cycles, the
splice of a packet just committed at most 1,875, and the two do not add up.
Counted from the handshake instead, the fourth of four requests of a port on
one queue can wait ``2 + 1,875 + 3 x 264 = 2,669`` cycles in the link
memory, more than ``START_WINDOW``. A start also waits while the queue's oldest
linked packet is named by a claim whose eviction has not yet been reported,
and the push-out engine serves the claims in decision order on four lanes,
each claim waiting for a free lane, so that part of the wait has no small
bound. In the ``random`` test a first beat came at most 401 cycles after its
request.

``m_queue_nonempty[q]`` is high when the head packet of ``q`` may start. It is
advisory: it may lag the state by up to ``START_WINDOW`` cycles, and a request
may still be answered empty.

A reset drops every request that a port holds, started or not, together with
the response in progress. No beat of these requests appears after the reset,
and their packets and cells are forgotten with the rest of the state.

Control port
------------

The APB4 port runs on ``clk``. Accesses are 32 bits wide. Writes honour
``s_apb_pstrb`` per byte. ``s_apb_pslverr`` is raised, and a write has no
effect, for an unmapped address, a write to a read-only register, a
reservation write that would reserve more cells than the buffer holds
(``8 * sum of resv(c) > NUM_CELLS``), or an alpha exponent outside -4 to 4.

The block samples a transfer in a cycle in which ``s_apb_psel`` and ``rst_n``
are high and ``s_apb_pready`` is low, and completes it in the next cycle.
Exactly, ``s_apb_pready`` is high in cycle ``t`` when ``rst_n`` is high in
cycles ``t - 1`` and ``t``, ``s_apb_psel`` is high in cycle ``t - 1`` and
``s_apb_pready`` is low in cycle ``t - 1``, and low otherwise. A transfer whose
setup phase and first access cycle have ``rst_n`` high therefore completes in
its first access cycle, with no wait state, also when it is set up in the
first cycle after reset.
Read data,
``s_apb_pslverr`` and the effect of a write belong to the cycle in which
``s_apb_pready`` is high, and a cycle given below for an access phase is that
cycle. Transfers that meet a reset are described under Reset and
initialization.

Registers
~~~~~~~~~

=========== ================ ====== ===================================================
Offset      Name             Access Contents
=========== ================ ====== ===================================================
0x000       ``ID``           RO     0x5342_4D31.
0x004       ``BUILD``        RO     [0] PUSHOUT, [12:8] CELL_W, [19:16] READ_LATENCY.
0x008       ``STATUS``       RO     [0] initialization done.
0x00C       ``FREE_CELLS``   RO     The free count ``F``.
0x010       ``ERR_STATUS``   W1C    [0] malformed descriptor, [1] reservation write
                                    refused, [2] APB error. Sticky.
0x014       ``IRQ_ENABLE``   RW     [2:0] enables of ``ERR_STATUS`` bits. Reset 0.
0x018       ``MALFORMED``    RO     Malformed descriptors, 32-bit, wraps.
0x020+4c    ``RESV[c]``      RW     [16:0] reservation of class ``c`` in cells. Reset 0.
0x040+4c    ``ALPHA[c]``     RW     [3:0] signed exponent ``k(c)``, -4 to 4. Reset 0.
0x080+4p    ``PORT_LEN[p]``  RO     ``plen(p)``.
0x100+4q    ``QUEUE_LEN[q]`` RO     ``len(q)``.
0x200+4q    ``ADMITS[q]``    RO     Packets admitted to ``q``, 32-bit, wraps.
0x300+4q    ``DROPS[q]``     RO     Packets to ``q`` dropped by policy or threshold.
0x400+4q    ``PUSHOUTS[q]``  RO     Packets of ``q`` counted at their eviction events,
                                    not at their claims.
=========== ================ ====== ===================================================

``irq`` is high while any ``ERR_STATUS`` bit and its enable are both set.
A refused reservation write sets ``ERR_STATUS[1]`` only. Every other
``s_apb_pslverr`` sets ``ERR_STATUS[2]``. A new error and a clear of the same
bit in one cycle leave the bit set. The range and capacity checks of a write
apply to the value after the byte strobes are merged. Bits outside a
register's fields read as zero and are ignored on writes. An address that is
not a multiple of four is unmapped. Occupancy and counter registers may lag
the state by up to 8 cycles.

The counters ``ADMITS``, ``DROPS``, ``PUSHOUTS`` and ``MALFORMED`` count only
events since the last reset, that is verdicts and eviction events in cycle
``r`` of that reset or later (see Reset and initialization). A read of
``PUSHOUTS[q]`` whose access phase ends in cycle ``w`` counts every such
eviction event of ``q`` up to cycle ``w - 8`` and none from cycle ``w`` on. A
malformed descriptor sets ``ERR_STATUS[0]`` and adds one to ``MALFORMED`` in
one cycle from its verdict ``v`` to ``v + 8``. A read of ``MALFORMED`` whose
access phase ends in cycle ``v + 8`` or later counts it, and a read of
``ERR_STATUS`` from then on shows bit 0 unless a clear of the bit or a reset
came after cycle ``v``.

Reset and initialization
------------------------

Reset may be asserted at any time, including with the buffer full and
evictions in progress. One rising edge at which ``rst_n`` is sampled low is a
full reset, so a reset of one cycle has the same effect as a longer one. Reset
returns the block to its initial state: all queues empty, ``F = NUM_CELLS``,
all counters and registers at their reset values, no packet in flight. Below,
``e`` is the first cycle with ``rst_n`` low and ``r`` the first cycle after it
with ``rst_n`` high.

Every ready output (``s_desc_ready``, ``s_deq_ready`` and ``s_apb_pready``),
every valid output (``m_verdict_valid``, ``m_wr_valid``, ``m_deq_valid`` and
``m_evict_valid``) and ``m_deq_start`` are low in every cycle in which
``rst_n`` is low, and the victim fields are zero. No handshake completes, and no verdict or
eviction event is given, at an edge that samples ``rst_n`` low. Handshakes,
verdicts and events before cycle ``e`` count as usual. The valid outputs stay
low from cycle ``e`` until the readies rise after the sweep (below), and so
is ``m_deq_start``.

The reset drops every transfer that the block has taken and not finished.
The sources need not be reset with the block.

* A descriptor accepted in cycle ``t`` with ``t + 4 >= e`` gets no verdict.
* Packets in flight or queued are lost without eviction events, and the
  testbench forgets them. ``m_wr`` carries no more of their addresses.
* Every dequeue request that a port holds gets no start, or no more beats
  of its response.
* A descriptor or dequeue request that its source still presents is not
  taken during the reset and the sweep, and can be taken from the cycle in
  which the readies rise.
* An APB transfer that its master holds through the reset, or whose setup
  phase is in cycle ``r - 1``, completes in cycle ``r + 1``.
  ``s_apb_pready`` is low in cycle ``r`` (one wait state), and the transfer
  acts like any other, so a write takes effect.

After reset the block runs an initialization sweep that returns every cell to
the free list. ``s_desc_ready`` and ``s_deq_ready`` stay low until cycle
``r + NUM_CELLS / 64 + 1`` and rise together in that cycle (``r + 17`` at
1,024 cells, ``r + 1,025`` at 65,536). ``STATUS[0]`` is 0 in every read that
completes after cycle ``e`` and before that cycle, and 1 in every read that
completes in that cycle or later. The APB port works during the sweep, and
``FREE_CELLS`` reads ``NUM_CELLS`` from reset on.

Invariants
----------

The testbench holds the block to these at all times.

* Every cell address is in exactly one place: free, in flight (given out on
  ``m_wr`` for a packet not yet committed), queued, or being read.
* Surviving packets of a queue leave it in commit order.
* Only whole committed packets are evicted, and never one whose dequeue has
  started.
* Every byte read from the packet buffer is the byte written for that packet.
* In every state ``S(X)``, ``F`` plus the lengths of all queues plus the
  cells of started packets whose frees do not yet count in ``F`` equals
  ``NUM_CELLS``.
