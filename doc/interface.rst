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

================ ========= =====================================================
Parameter        Default   Meaning
================ ========= =====================================================
``PUSHOUT``      1         1 builds SBM-PO (push-out LQD), 0 builds SBM-DT
                           (drop-tail Dynamic Threshold). The ports are the same.
``NUM_CELLS``    65536     Buffer cells, a power of two from 256 to 65,536.
``READ_LATENCY`` 4         Cycles the packet buffer needs to read a cell after
                           its dequeue handshake (1 to 15).
================ ========= =====================================================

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
``s_apb_pready``                 out   1        APB4 ready (always high).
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

Verdicts
~~~~~~~~

Every descriptor handshake produces exactly one verdict on the same pipe, in
descriptor order, one cycle or more and at most eight cycles after its
handshake. The verdict stream has no backpressure. In the present
implementation the verdict appears exactly two cycles after the handshake.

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
free: it belongs to no packet that is in flight or queued, and any earlier
read of it (see Dequeue) had its handshake at least ``READ_LATENCY`` cycles
before. A packet's addresses may be delivered before, during or after its
verdict cycle is long past. The first beat of a packet appears no earlier than
its verdict.

A packet is *in flight* from its verdict until its last address is accepted.
It then *commits*: it is appended to the tail of its queue and becomes
eligible for dequeue and eviction. A commit takes effect no later than
``COMMIT_WINDOW`` = 2048 cycles after the last address handshake. Packets of
one queue commit in the order of their last-address handshakes, and packets
whose last addresses are accepted in the same cycle on several pipes commit
in pipe order. Queue order is commit order. The order in which the block
delivers addresses to different pipes is free.

Admission policy (SBM-PO)
-------------------------

State
~~~~~

The policy is defined on the following state.

* ``F``, the free count: cells that are free and not promised to an admitted
  packet.
* For each queue ``q``, its length ``len(q)``: cells of the packets admitted
  to ``q`` (in flight or committed) whose dequeue has not started, less the
  cells claimed from ``q`` (below) and less the cells of packets evicted from
  ``q`` beyond those claims.
* For each queue, its eligible cells ``elig(q)``: cells of committed packets
  of ``q`` whose dequeue has not started, less the cells claimed from ``q``
  and less the cells of packets evicted from ``q`` beyond those claims. The
  claimed cells are the last cells of the queue. ``elig(q)`` never exceeds
  ``len(q)``.
* For each port ``p``, its length ``plen(p)``, the sum of ``len`` over its
  eight queues.
* For each queue, its outstanding claim ``claim(q)``: cells claimed from ``q``
  that evictions have not yet covered.
* For each class ``c``, the reservation ``resv(c)`` from the ``RESV``
  registers. Each of the eight queues of class ``c`` has a reserved minimum of
  ``resv(c)`` cells.
* The held-back reservation total ``U``, the sum over queues of
  ``max(0, resv(class(q)) - len(q))``.

Decision
~~~~~~~~

Arrivals are decided one at a time. The four arrivals decided in one cycle go
in pipe order, each seeing the state left by the one before it. For an
arrival of ``n`` cells to queue ``a`` on port ``pa`` with class ``ca``:

1. A malformed descriptor gets ``DROP_MALFORMED`` and changes nothing else.
2. The visible free count is ``vis = F - (U - own)``, clamped to the range
   ``[0, F]``, where ``own = max(0, resv(ca) - len(a))``. ``U`` and ``own``
   are taken from one snapshot, which may be up to ``RESV_WINDOW`` = 4 cycles
   old.
3. If ``vis >= n`` the verdict is ``ADMIT``. ``F`` falls by ``n`` and
   ``len(a)`` rises by ``n``.
4. Otherwise the deficit is ``d = n - vis``. The victim port ``v`` is the port
   with the largest ``plen(p) + (p == pa ? n : 0)``, ties going to the lower
   index.
5. The allowed classes are all eight classes when ``v != pa``, and the
   classes below ``ca`` when ``v == pa``.
6. Each allowed class ``c`` offers ``offer(c)`` cells of queue
   ``q = v * 8 + c``. With ``resv(c) = 0`` the offer is ``elig(q)``. With a
   reservation the offer is ``max(0, min(elig(q), len(q) - resv(c) - 71))``,
   so that whole-packet eviction, which overshoots a claim by at most 71
   cells, never takes the queue below its reservation.
7. If the offers of the allowed classes add up to less than ``d`` the verdict
   is ``DROP_POLICY`` and nothing changes.
8. Otherwise the verdict is ``ADMIT_PUSHOUT``. The allowed classes are taken
   from the lowest upward. Each takes ``take(c) = min(offer(c), rest)`` where
   ``rest`` is the part of ``d`` not yet taken, until ``d`` is covered.
   ``claim(q)`` rises by ``take(c)``, ``len(q)`` and ``elig(q)`` fall by
   ``take(c)``, ``F`` falls by ``vis``, and ``len(a)`` rises by ``n``. The
   verdict names ``v`` and the lowest class with a non-zero take. A claim may
   span any number of classes, so a 72-cell arrival can take from two or more.

Evictions
~~~~~~~~~

Claims are served by evicting whole committed packets from the tail of the
claimed queue. While ``claim(q) > 0`` the block evicts the packet at the tail
of ``q``. For an evicted packet of ``c`` cells, ``use = min(c, claim(q))``
cells cover the claim and ``claim(q)`` falls by ``use``. The surplus
``c - use`` leaves ``len(q)`` and ``elig(q)`` when the eviction is reported,
and is added to ``F`` once its cells are free again, no later than
``SURPLUS_WINDOW`` = 200 cycles after the eviction event. A packet that was
committed after a claim on its queue was decided may be evicted for it. An
evicted packet is never one whose dequeue has started.

An eviction event always comes after the verdict of the arrival whose claim
it serves. Every evicted packet produces one event on one of the four
``m_evict`` lanes,
carrying the queue, the packet's first cell (its first address on ``m_wr``)
and its cell count. Events have no backpressure. The evicted cells are free
from the cycle after the event. Events on several lanes in one cycle belong to
different packets and their order is free.

Same-cycle meetings
~~~~~~~~~~~~~~~~~~~

* A dequeue start and an arrival's claim on the same queue in the same cycle:
  the dequeue start is applied first. On a one-packet queue the dequeue wins,
  and the claim moves to the next class or the arrival is dropped.
* Two arrivals in one cycle: pipe order, as above.
* A commit and an eviction walk on the same queue: the commit waits until the
  packet under eviction is unlinked. A claim takes the packets at the queue's
  tail when its eviction starts.
* Frees and allocations of one cell never meet: a cell is either free or
  owned.

Staleness
~~~~~~~~~

Decisions are exact on the block's own state, but that state sees some events
later than the ports do. A verdict is legal when it is the decision above for
a state that the testbench can reach by applying each of the following events
at any cycle of its window.

=========================== ====================================== ============================
Event                       Seen at the port                       Window
=========================== ====================================== ============================
Dequeue free of a cell      ``m_deq`` handshake + ``READ_LATENCY`` ``FREE_WINDOW`` = 64
Surplus of an eviction      ``m_evict`` event                      ``SURPLUS_WINDOW`` = 200
Commit of a packet          last ``m_wr`` handshake                ``COMMIT_WINDOW`` = 2048
Dequeue start               first ``m_deq`` beat, at most          ``START_WINDOW`` = 256
                            ``START_WINDOW`` cycles after the
                            start
Reservation total ``U``     register write or length change        ``RESV_WINDOW`` = 4
Alpha of a class            register write                         ``RESV_WINDOW`` = 4
=========================== ====================================== ============================

The commit and start windows are those of the present implementation, whose
link memory has a single port shared by run writes, commits, detaches,
eviction walks and dequeue reads. A commit waits behind the packet of its
queue under eviction, and a start waits for the same lock. The largest
values seen in the ``make test`` runs are 688 cycles from the last address
handshake to the commit and 164 cycles from the start to the first beat. They
are not derived bounds.

The victim port is chosen from exact port lengths in the SBM-PO build as it
stands. A later implementation may choose it from a snapshot up to
``VICTIM_WINDOW`` = 16 cycles old, corrected by exact deltas of admissions and
claims. The testbench checks the victim port against every state in that
window and reports how often it differs from the exact choice at the verdict.

A *priority inversion* is an eviction from a queue that the exact state at
the verdict would not take for that arrival: a wrong class at the victim
port, a class not below the arrival's on its own port, or a wrong victim port.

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

Each egress port takes one request at a time on its ``s_deq`` stream. The
request names a class, and the port is the stream's index. ``s_deq_ready`` is
high when the port has no response in progress and the block is out of reset
and initialized.

A request receives exactly one response. If the queue has a packet that may
start, the response carries that queue's oldest committed packet: ``n`` beats,
one cell address each, in the order the addresses were given out on ``m_wr``.
Every beat carries the packet's byte length in ``m_deq_length``. The first
beat has ``m_deq_first`` and the last ``m_deq_last``. Otherwise the response
is one beat with ``m_deq_empty``, ``m_deq_first`` and ``m_deq_last`` high and
the cell and length zero.

A packet may start when it is committed, its queue's outstanding claims leave
it alone (its cells are all within ``elig(q)``, which counts from the head),
and the block's state has seen its commit. The start takes the whole packet
out of ``len(q)`` and ``elig(q)``. A started packet is never evicted.

The testbench reads a cell's data in the ``READ_LATENCY`` cycles after the
cell's handshake. The cell is freed no earlier than ``READ_LATENCY`` cycles
after its handshake, and counts in ``F`` again within ``FREE_WINDOW`` cycles
of that point. ``m_deq_ready`` may be held low for any time.

``m_queue_nonempty[q]`` is high when the head packet of ``q`` may start. It is
advisory: it may lag the state by up to ``START_WINDOW`` cycles, and a request
may still be answered empty.

Control port
------------

The APB4 port runs on ``clk`` with no wait states. Accesses are 32 bits wide.
Writes honour ``s_apb_pstrb`` per byte. ``s_apb_pslverr`` is raised, and a
write has no effect, for an unmapped address, a write to a read-only
register, a reservation write that would reserve more cells than the buffer
holds (``8 * sum of resv(c) > NUM_CELLS``), or an alpha exponent outside -4
to 4. The APB port accepts accesses from the first cycle after reset.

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
0x400+4q    ``PUSHOUTS[q]``  RO     Packets evicted from ``q``.
=========== ================ ====== ===================================================

``irq`` is high while any ``ERR_STATUS`` bit and its enable are both set.
A refused reservation write sets ``ERR_STATUS[1]`` only. Every other
``s_apb_pslverr`` sets ``ERR_STATUS[2]``. A new error and a clear of the same
bit in one cycle leave the bit set. The range and capacity checks of a write
apply to the value after the byte strobes are merged. Bits outside a
register's fields read as zero and are ignored on writes. An address that is
not a multiple of four is unmapped. Occupancy and counter registers may lag
the state by up to 8 cycles.

Reset and initialization
------------------------

Reset may be asserted at any time, including with the buffer full and
evictions in progress. From the first rising edge at which ``rst_n`` is
sampled low, and for as long as it stays low, every ready output and every
valid output is low. Reset returns the block to its initial state: all
queues empty, ``F = NUM_CELLS``, all counters and registers at their reset
values, no packet in flight. Packets in flight or queued at reset are lost
without events, and the testbench forgets them.

After reset the block runs an initialization sweep that returns every cell to
the free list. It takes about ``NUM_CELLS / 4`` cycles. ``s_desc_ready`` and
``s_deq_ready`` stay low until it ends and rise in the same cycle, and
``STATUS[0]`` reports its end. The APB port works during the sweep, and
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
* ``F`` plus the cells of all admitted packets not yet freed, less the
  outstanding claims, equals ``NUM_CELLS`` once the staleness windows have
  passed.
