Saone-SBM design
================

The block is built from the units below. Each owns its state, and the
interfaces between them are valid-ready streams, per-cycle event vectors, or
registered state vectors read by a neighbour. Widths: ``CW = log2(NUM_CELLS)``
for a cell, ``NW = CW + 1`` for a cell count up to ``NUM_CELLS``, ``RW`` =
``SBM_RUN_W(CW)`` for a run entry, ``FW`` = ``SBM_FREE_W(CW)`` for a free run
``{count - 1, first cell}``. Vectors indexed by pipe, port, lane, queue or
class are packed with index 0 in the low bits, as in the interface
specification. All shared names, widths and codes come from
``rtl/sbm_defs.vh``. The admission rules, the decision timing and the
eviction rules are those of ``doc/interface.rst`` and are not repeated here.

Units
-----

========================= ==============================================================
Module                    Job
========================= ==============================================================
``sbm_top``               Wiring and build selection (``PUSHOUT``).
``sbm_admit``             Descriptor and precompute registers, the free budget ``F``,
                          dequeue credits and straddler surplus less its credit,
                          verdicts, admissions, claim records and statistics.
``sbm_admit_loop``        The decisions of one cycle: applies the starts, then decides
                          the four arrivals in pipe order.
``sbm_admit_step``        One exact decision: offers, victim port and class, named
                          packets and beyond-window cells, surplus.
``sbm_occupancy``         The state ``S(X)``: queue and port lengths, eligible counts,
                          windows, claimed regions, straddler credits, commit counts,
                          named packets not yet reported, held-back reservation total,
                          start grants, ``m_queue_nonempty``.
``sbm_free_cells``        Free sources, 16 banks of chunk masks and chunk lists, ready
                          buffer, initialization sweep.
``sbm_free_cells_bank``   One bank: mask entries, its chunk list, one operation a cycle.
``sbm_free_cells_alloc``  Open chunks of the 64 queues and the grants to the pipes.
``sbm_addr_tree``         Four ``sbm_tree_pipe`` instances and ``tree_afull``.
``sbm_tree_pipe``         One pipe: admitted packets, allocation requests, address
                          slots and ``m_wr`` beats.
``sbm_link_mem``          Append FIFOs, commit tickets, commit picks and the units below.
``sbm_link_builder``      Forms the runs of one pipe's packets, a beat a cycle, and writes
                          their entries.
``sbm_link_commit``       One of four commit slots: a finished packet until its splice.
``sbm_link_banks``        The link RAM in 16 banks, one rotating arbiter per bank.
``sbm_link_queues``       Per-queue head and tail records, head advance after a start,
                          unlink of an evicted span.
``sbm_link_records``      The record RAM in 16 banks, each with its write queue and its
                          read arbiter.
``sbm_link_walk``         The eviction walk of one class of one claim, one per lane.
``sbm_link_arbiter``      Rotating-priority arbiter.
``sbm_pushout``           Claim record FIFO, straddler credit of each queue, dispatch
                          of walks to four lanes, eviction events and reports, frees
                          of evicted runs.
``sbm_dequeue``           Eight ``sbm_dequeue_port`` instances.
``sbm_dequeue_port``      One egress port: held requests, starts, beats, frees after
                          ``READ_LATENCY``.
``sbm_csr``               APB4 registers, reservations, alphas, error status, interrupt.
``sbm_stats``             Per-queue admission, drop and push-out counters.
``sbm_fifo``              Flop FIFO.
``sbm_ram_sp``            Single-port RAM wrapper (one access per cycle, read latency 1).
``sbm_ram_1r1w``          One-read one-write RAM wrapper (read latency 1).
========================= ==============================================================

Cells, chunks and runs
----------------------

A chunk is four aligned cells. A run is one to four contiguous cells of one
packet inside one chunk, named by its first cell. A run never holds cells of
two packets.

A run entry is ``{prev2, prev, next, eop_mask, count - 1}`` (54 bits at full
size) and is stored in the link RAM under the run's first cell. Run entries
link only the runs of one packet. The entry of a packet's last run is never
written, because its first cell and count travel in the packet record. Only
``next`` and ``count`` are read, and ``eop_mask`` is always zero.

A packet record is stored in the record RAM under the packet's first cell:

====================== ======== ==================================================
Field                  Width    Meaning
====================== ======== ==================================================
``seq``                16       Commit number of the packet in its queue.
``prev``               CW       First cell of the next older packet of the queue.
``next``               CW       First cell of the next newer packet of the queue.
``second``             CW       First cell of the packet's second run.
``last``               CW       First cell of the packet's last run.
``first_count``        2        Count - 1 of the first run.
``last_count``         2        Count - 1 of the last run.
``length``             14       Length in bytes.
====================== ======== ==================================================

The record is 98 bits at 65,536 cells.

Queues of packets
-----------------

Each queue is a doubly linked list of packets, linked through the ``prev``
and ``next`` fields of their records. The records of the head and tail
packets are held in per-queue registers, and every other record is in the
RAM. The link memory presents the head packet's first cell, length, cells
and first, second and last runs to occupancy and to the dequeue ports.

A start granted in cycle ``g`` removes the head packet from the list. The
dequeue port captures the head registers in ``g`` and from then on owns the
packet's runs. It reads the interior runs' entries through ``dq_read_*`` and
takes the first and last runs from the captured registers. The head is
advanced from the record of the next packet, which comes from the tail
registers when that packet is the tail and from the record RAM otherwise.

The record RAM read is made ahead of the start. As soon as a queue's head
settles with a packet behind it that is not the tail, the queue requests
that packet's record and keeps it in a read-ahead register. A start that
finds the record there, or arriving in its pending cycle, advances the head
at once, so ``lm_head_valid`` is low from ``g + 1`` for one cycle and the
next start on the queue can come in ``g + 2``. The read for the new head is
granted at the earliest in that cycle and returns in ``g + 3``, which is the
pending cycle of a start in ``g + 2``, so starts on one queue can follow
every two cycles while the bank grants at once. Without a read-ahead record
the head stays hidden until the read is granted and returns. A walk may
rewrite the record, so a read-ahead record is dropped when the queue turns
busy with no start pending or when an unlink hits the queue, and it is read
again afterwards. A walk waits for a pending start, so the read of that
start goes ahead under the busy flag.

The head advance tells a one-packet queue from a longer one by comparing
both the commit numbers (``seq``) and the first cells of the head and tail
records. The started head's cells are freed by the dequeue port while the
advance may still wait for its read, and a freed first cell can come back as
the first cell of a new tail of the same queue, so equal cells alone do not
make one packet. A head that is never started can stay while 65,536 newer
packets commit behind it, and the tail then carries the head's commit
number, so equal numbers alone do not either. The splice that finds a
one-packet queue uses the same comparison.

An eviction walk removes a span of adjacent packets from the middle or the
top of the list and links the packet below the span to the one above it in
a single unlink.

Ordering on a queue
-------------------

There is no per-queue lock. The rules below keep commits, starts and walks
on one queue consistent.

* The commits of a queue are spliced in ticket order. Packet ends take a
  ticket in the cycle of their last ``m_wr`` handshake, in pipe order within
  a cycle. Up to four packets are spliced in a cycle, several of them on one
  queue if need be, and a splice waits for no walk.
* A walk starts only when every packet of the queue committed before its
  claim is spliced and no start is pending on the queue. While the walk
  runs, ``po_queue_busy`` holds the queue's ``lm_head_valid`` low, so no
  start is granted on it.
* When the head is a named packet that is not yet unlinked, occupancy
  neither grants nor answers empty (see Occupancy).
* A splice in the cycle of an unlink is applied after it, and takes the new
  tail from the registers that the unlink leaves. A walk keeps a flag when
  its newest evicted packet is the tail, because the cells of that packet
  may be freed and reused by a new tail before the unlink. While the flag
  is set, a splice after that packet does not write the packet's record,
  because its first cell may already start a packet of another queue.

Decision pipeline
-----------------

================ ==================================================================
Cycle            Work
================ ==================================================================
``t``            Descriptor handshake.
``t + 1``        Cells, malformed check and held-back reservations of each
                 descriptor, registered.
``t + 2``        Decision cycle ``X``. The loop reads ``S(X - 1)`` from occupancy
                 and ``F`` from admission, applies the starts of ``X``, decides
                 the four arrivals and presents the new state on ``dec_*``.
                 Occupancy adds commits and reports and registers ``S(X)``.
``t + 3``        ``adm_*`` admissions to the address tree, ``adm_stat_*``.
``t + 4``        Verdict and claim records.
================ ==================================================================

``s_desc_ready`` is registered from ``init_done``, ``tree_afull`` and
``po_claim_afull`` of the cycle before.

Admission
~~~~~~~~~

======================== ======= ================= ==================================
Signal                   Dir     Width             Meaning
======================== ======= ================= ==================================
``occ_queue_len``        >admit  64xNW             ``len(q)`` of ``S(X - 1)``.
``occ_queue_elig``       >admit  64xNW             ``elig(q)`` of ``S(X - 1)``.
``occ_port_len``         >admit  8xNW              ``plen(p)`` of ``S(X - 1)``.
``occ_window_cells``     >admit  64x16x7           Window entry sizes, entry 0 newest.
``occ_window_first``     >admit  64x16xCW          Window entry first cells.
``occ_window_count``     >admit  64x5              Window entries, 0 to 16.
``occ_commit_seq``       >admit  64x16             ``commit_seq(q)``.
``occ_start_valid``      >admit  8                 Start granted in ``X``.
``occ_start_queue``      >admit  8x6
``occ_start_cells``      >admit  8x7
``occ_start_window``     >admit  8                 The started packet is the bottom
                                                   window entry.
``occ_resv_total``       >admit  NW                ``U`` for the decisions of the next
                                                   cycle.
``occ_resv_own``         >admit  64xNW             Each queue's unused reservation.
``po_report_valid``      >admit  4                 Eviction report.
``po_report_beyond``     >admit  4                 Evicted for beyond-window cells.
``po_report_surplus``    >admit  4x7               Straddler's uncovered cells.
``occ_report_credit``    >admit  9                 The part of them credited to later
                                                   claims, combinational.
``po_claim_afull``       >admit  1                 Claim records near full.
``tree_afull``           >admit  1                 Tree request queues near full.
``dec_free``             admit>  NW                ``F`` after the starts and decisions
                                                   of ``X``, combinational.
``dec_queue_len``        admit>  64xNW             ``len`` after ``X``, combinational.
``dec_queue_elig``       admit>  64xNW             ``elig`` after ``X``.
``dec_port_len``         admit>  8xNW              ``plen`` after ``X``.
``dec_window_pops``      admit>  64x5              Entries popped from each window.
``dec_region_open``      admit>  64                A claim of ``X`` took beyond cells.
``dec_region_cells``     admit>  64x9              Beyond cells taken in ``X``, summed
                                                   over the cycle's claims.
``dec_claim_valid``      admit>  4                 Push-out decisions of ``X``.
``dec_claim_port``       admit>  4x3
``dec_claim_taken``      admit>  4x8x8             Cells taken per class.
``adm_valid``            admit>  4                 Admitted packet, ``t + 3``.
``adm_queue``            admit>  4x6
``adm_cells``            admit>  4x7
``adm_length``           admit>  4x14
``adm_claim_valid``      admit>  4                 Claim record, ``t + 4``.
``adm_claim_port``       admit>  4x3               Victim port.
``adm_claim_named``      admit>  4x8x5             Named packets per class, 0 to 16.
``adm_claim_beyond``     admit>  4x8x7             Beyond-window cells per class.
``adm_claim_first``      admit>  4x8xCW            First cell of the newest named
                                                   packet of the class.
``adm_claim_seq``        admit>  4x8x16            ``S`` of the class's queue.
``adm_free_count``       admit>  NW                ``F`` of ``S(X - 1)``, registered.
``adm_stat_valid``       admit>  4                 Decided descriptor, ``t + 3``.
``adm_stat_queue``       admit>  4x6
``adm_stat_code``        admit>  4x3
======================== ======= ================= ==================================

``dec_free`` and ``dec_claim_*`` have no reader in the block. The
decision-path testbenches observe them.

Admission holds ``F``. Non-empty ``m_deq`` beat handshakes are counted per
cycle and pass through a delay line so that each adds one cell to the budget
of decision cycle ``h + READ_LATENCY + 2``. The uncovered cells of a beyond
report in cycle ``e``, less the credit that occupancy computes for them in
``e + 1`` (``occ_report_credit``), count from decision cycle ``e + 2``. The
credit depends on the claims of decision cycle ``e + 1``, so it reaches the
free budget from the loop's outputs through occupancy. The surplus of named
packets is never reported, because the loop adds it to ``F`` in the decision
that names them.
The reservation and alpha registers are registered once inside admission, so
a write is used from decision cycle ``w + 2``.

The loop first applies the starts of the cycle to the lengths, the eligible
counts and the windows, then runs four ``sbm_admit_step`` instances in
series, each on the state left by the one before. Before the first step it
forms the window sums from the top with a four-level adder tree, the same
sums raised by one packet (72 cells), saturated copies of the counts for the
narrow compares, and each arrival's free budget and port lengths relative to
the cycle's first state.

Besides the lengths and counts, each queue carries three values from step to
step, so that no window sum is formed per entry inside the chain.

=========== ======================================================================
Value       Meaning
=========== ======================================================================
live        Window entries not yet named in the cycle, one bit an entry.
top         The queue's base (the window cells named so far) plus 72, taken
            from the raised sums at the stop entry.
limit       The base plus the offer base ``least``, which a claim of whole
            packets leaves unchanged. Admissions and beyond-window cells move it.
=========== ======================================================================

A step stops each queue's offer at the first live entry whose window sum
reaches the top or the limit (every live entry when the limit is at or below
the base), which gives the queue's whole-packet end without an adder. It
then forms, for every port and in parallel with the victim search, the gains
of the allowed classes, each class's rest (the deficit less the gains below)
and mark (the rest plus the class's base), and the port's offer total. The
victim port is picked from pairwise port leads and the changes made earlier
in the cycle (ties to the lower index), and its marks, rests and offer total
are selected one-hot. Each class stops at the first live entry that covers
its offer or whose window sum reaches its mark, and the sum at that entry
less the mark is the surplus of the class that finishes the claim. A step
hands its surplus and victim port to the next step apart from its spent
cells and port changes, and the next step adds the surplus as the last term
of its free budget and port leads. The loop adds the last step's surplus to
the state after the cycle. An offer does not depend on the claims
outstanding on the queue. The beyond cells that the four arrivals take from
each queue are summed after the steps, from the claims' own outputs, so no
step waits for them. In the
threshold build the step compares full-width counts against the Dynamic
Threshold and the windows, regions and claims are constant zero.

Occupancy
~~~~~~~~~

======================== ======= ================= ==================================
Signal                   Dir     Width             Meaning
======================== ======= ================= ==================================
``dec_*``                >occ    as above          The state after the decisions of
                                                   ``X``.
``tr_append_valid``      >occ    4                 ``m_wr`` handshake.
``tr_append_last``       >occ    4                 Last beat of a packet: a commit.
``tr_append_queue``      >occ    4x6
``tr_append_length``     >occ    4x14
``tr_append_cell0``      >occ    4xCW              Cell 0 of the beat. On a packet's
                                                   first beat, its first cell.
``po_report_valid``      >occ    4                 Eviction report.
``po_report_queue``      >occ    4x6
``po_report_beyond``     >occ    4
``po_report_covered``    >occ    4x7               Beyond cells the packet covers.
``po_report_surplus``    >occ    4x7
``occ_report_credit``    occ>    9                 Uncovered cells credited to later
                                                   claims in the cycle, combinational.
``occ_credit_valid``     occ>    4                 Credit of a lane's straddler,
                                                   registered.
``occ_credit_queue``     occ>    4x6
``occ_credit_cells``     occ>    4x7
``lm_head_valid``        >occ    64                Head registers hold a packet that
                                                   may be shown.
``lm_head_cells``        >occ    64x7              Cells of the head packet.
``dq_start_req``         >occ    8                 Port asks to start, held until
                                                   answered.
``dq_start_class``       >occ    8x3
``occ_start_grant``      occ>    8                 Head packet starts, combinational.
``occ_start_empty``      occ>    8                 Answer empty, combinational.
``occ_start_*``          occ>    see admission     The grants, to admission.
``csr_resv``             >occ    8x17              Reservation registers.
``occ_*``                occ>    see admission     ``S(X - 1)``, registered.
``m_queue_nonempty``     occ>    64                ``elig(q) > 0``, registered.
======================== ======= ================= ==================================

Occupancy registers ``S(X)`` from the loop's ``dec_*`` outputs plus the commits
seen on ``tr_append_*`` in ``X - 1`` and the beyond reports of ``X - 1``. The
loop's outputs already hold the claims and starts of ``X``. Per queue it keeps
a tracked list of up to 32 packets ``{first cell, cells}``, newest first,
whose top 16 entries are the window, the beyond cells not yet covered
``X(q)``, four region entries and ``commit_seq``. The pops of
the cycle and the commits are applied as one shift of the list, with the
commits then placed on top in pipe order, and a thirty-third entry leaves
the bottom. Because the window is read from the top of the list every cycle,
entries below it move up as the window is popped, which is the refill. A
beyond-window claim clears the list below the popped entries, and a start of
the tracked bottom packet removes it. Each entry also holds the running cell
total of the list, so a pop or a fall-off adjusts the registered tracked
cell sum with one subtract, and the head is tracked exactly when ``elig(q)``
equals that sum.

``X(q)`` is held at full count width, because any number of claims on a
queue may be outstanding. The loop's beyond cells of the cycle add to it.
Each region entry holds the cells its claims still owe and the eligible
cells under them, and the oldest entry's count is registered for the start
grants. The cycle's claims on a queue form one group with the count
``elig`` after the cycle's decisions. After the start has lowered every
count, the group merges every entry whose count is not below its own into a
new newest entry, found by a four-way compare and one sum, or joins the
newest entry when all four hold smaller counts. Covers and credits are then
paid from the oldest entry, the surplus lowers every count, and paid entries
shift out. A single count that only fell while the region lasted would hold
a queue empty for as long as new claims kept the region open, even with no
claim under its head. A beyond report lowers
``X(q)`` by its covered cells. Its uncovered cells ``s`` then go first to the
later claims on the queue, whose outstanding cells are ``X(q)`` less that
cover plus the cycle's new beyond cells, since the straddler is the last
packet of its walk and the walks of a queue run one at a time. The credit
``min(s, later)`` also lowers ``X(q)``, and only the rest lowers ``len``,
``elig``, ``plen`` and the counts. Each lane's credit is registered to
the push-out engine, and their sum goes to admission for ``F``.

The tracked list with its running totals costs about 48,000 registers and
doubles the area of the occupancy tracker (114,423 um2 against 57,122 um2,
synthesized alone at full size with about 1,900 registers of loop outputs
that were removed afterwards).
Refill from the list, rather than from the link memory, keeps the window a
function of the exact state: a link-memory read would land at a cycle set by
bank arbitration, which the specification could not state exactly. A queue
whose 32 tracked packets are all claimed, and which receives no commits,
falls back to beyond-window claims.

A start request of port ``j`` for class ``c`` names queue ``q = 8j + c`` and is
decided on the registered state. It is answered empty when ``elig(q)`` is
zero, or when a region is open and the shown head packet has more cells than
the oldest region entry's count. Otherwise it is granted when ``lm_head_valid[q]`` is set and
the head is not a named packet, and in every other case the request waits.
A request also waits in the cycle in which a straddler's report on its queue
is registered (see Start bound).

Occupancy tells a named head from counts alone. Each queue has four batches,
one per decision cycle with named packets, and each batch holds the number of
its packets not yet reported and the eligible cells below the oldest of
them. The head is named when the oldest batch is not empty and no eligible
cell lies below it. A named report retires packets from the oldest batch,
and a start or a straddler surplus lowers the cells below. When all four
batches are in use, new named packets join the newest batch, which can only
delay a start.

The held-back reservation total ``U`` and each queue's unused reservation are
pipelined: in cycle ``k`` they hold the values for the decisions of ``k + 1``,
formed from ``len`` of ``S(k - 3)`` and the reservations in use then.

Free-cell manager
~~~~~~~~~~~~~~~~~

======================== ======= ================= ==================================
Signal                   Dir     Width             Meaning
======================== ======= ================= ==================================
``init_done``            fc>     1                 Sweep finished.
``tr_alloc_count``       >fc     4x2               Cells pipe ``p`` asks for, 0 to 2,
                                                   all for its head packet.
``tr_alloc_queue``       >fc     4x6               Queue of that packet.
``fc_alloc_grant``       fc>     4x2               Cells granted to the pipe in the
                                                   same cycle, 0 to the request.
``fc_alloc_valid``       fc>     8                 Bit ``2p + s``: slot ``s`` of pipe
                                                   ``p`` carries a cell, two cycles
                                                   after the grant.
``fc_alloc_cell``        fc>     8xCW              Cell of slot ``2p + s``.
``dq_free_valid``        >fc     8                 Free run from a dequeue port.
``dq_free_run``          >fc     8xFW
``fc_dq_free_ready``     fc>     8                 Registered, may be high without
                                                   valid.
``po_free_valid``        >fc     1                 Free run from the push-out engine.
``po_free_run``          >fc     FW
``fc_po_free_ready``     fc>     1                 Registered.
``fc_free_cells``        fc>     NW                Free cells in the masks, the ready
                                                   buffer and the open chunks.
======================== ======= ================= ==================================

The chunks are spread over 16 banks by the low four bits of the chunk
number. Each bank holds an entry ``{listed, mask}`` per chunk in a one-read
one-write RAM and a list of its listed chunks in a second RAM, kept as a ring
with head, tail and count registers. A bank performs one operation per cycle:
a pop, a pop with frees of the same chunk merged into it, or the merged frees
of one chunk. The operation reads the entry in its first stage and writes the
merged entry in its second. The RAM returns the old contents when a location
is read and written in the same cycle, so the entry written in the cycle
before is forwarded to the second stage. A free that makes the mask of an
unlisted chunk non-empty lists the chunk, and a pop clears the entry, so a
chunk is listed at most once.

Each of the nine free sources has a two-entry buffer, so its ready comes from
a register. The buffer heads are taken in rotating order. The first head of a
bank wins it, and later heads join only when they name the same chunk. A head
for a bank whose pop is in its operation stage joins only when it names the
popped chunk, and its cells then leave with the pop. A pop is not issued to a
bank that a run in the buffer of the source ranking first two cycles later
names, because the pop would reach its operation stage in that cycle. A run
that ranks first and has been buffered for two cycles is therefore always
taken.

Pops feed a ready buffer of 32 chunks with their masks. Its head and count
are registered as they stand before the entries that the pipes take in the
cycle, and the entries taken are kept as a one-hot register and taken off at
the start of the next cycle, because they are known only at the end of the
allocation. The banks form four groups of four, and each group pops at most
one bank per cycle in rotating order. Pops are issued only while the buffer has room for four more beyond
its entries and the pops in flight. A pop reads its list in cycle ``A``, is
the bank operation of cycle ``A + 2`` and enters the buffer at the end of
cycle ``A + 4``.

The four pipes are served in rotating order, two cells each. A pipe takes
cells first from the open chunk of its queue, then from the next ready chunk,
whose remaining free cells become the queue's open chunk. When no chunk is
listed or in flight, a pipe may take the open-chunk cells of another queue,
the lowest-numbered queue with open-chunk cells, found one cycle early and
checked again at use. That donor is left alone when it requests cells in the
same cycle, and one donor is used per cycle. A grant may be partial, and a
pipe that gets nothing asks again in the next cycle. Open-chunk updates are
written one cycle late from pending registers, which the lookups of the next
cycle read in place of the open-chunk registers.

The sweep writes every entry with a full mask and lists every chunk, one
entry per bank per cycle in all banks at once, so it takes ``NUM_CELLS / 64``
cycles. Nothing is granted or accepted before ``init_done``. From then on
``fc_free_cells(t + 1) = fc_free_cells(t) + merged(t - 2) - granted(t - 1)``,
where ``merged`` counts the cells of the frees merged into the banks in a
cycle and ``granted`` the cells granted. Nothing in the block reads
``fc_free_cells``, and the free-cell unit testbench checks it.

``unit_free_cells`` measures the rates at 4,096 cells:

=============================================== ============================
Case                                            Cells per cycle
=============================================== ============================
Allocation, a queue per pipe                    8.00
Allocation, one queue on every pipe             8.00
Frees of whole chunks from nine sources         27.2
Allocation with one free cell in every chunk    4.00
Sustained, whole-chunk frees                    8.00 allocated, 8.00 freed
Sustained, random runs freed                    8.00 allocated, 8.00 freed
=============================================== ============================

Frees fall short of 36 cells per cycle when runs of different chunks meet in
one bank. When every free chunk holds a single cell, allocation is limited by
the four ready entries that can be taken in a cycle. A pipe that waits for
cells has no priority over the others.

Address tree
~~~~~~~~~~~~

======================== ======= ================= ==================================
Signal                   Dir     Width             Meaning
======================== ======= ================= ==================================
``adm_valid``            >tree   4                 Admitted packet on the pipe.
``adm_queue``            >tree   4x6
``adm_cells``            >tree   4x7
``adm_length``           >tree   4x14
``tree_afull``           tree>   1                 A request queue holds more than 11
                                                   packets, registered.
``lm_append_ready``      >tree   4                 Link memory can take one beat.
``tr_append_valid``      tree>   4                 ``m_wr`` handshake this cycle.
``tr_append_count``      tree>   4x2
``tr_append_cell0``      tree>   4xCW
``tr_append_cell1``      tree>   4xCW
``tr_append_last``       tree>   4
``tr_append_queue``      tree>   4x6
``tr_append_length``     tree>   4x14
======================== ======= ================= ==================================

Each pipe queues its admitted packets, up to 16, and asks the free-cell
manager for the cells of the packet at the head, two per cycle while the
packet needs two and its 16-entry address queue has room. A request never
falls and its queue never changes without a grant. A grant reserves address
slots in grant order and marks the packet's last cell, and the cells fill
the slots when they arrive two cycles later. The first grant of a packet
also queues its queue number and length, up to eight packets, for the
appends. ``tree_afull`` leaves room for the ``VERDICT_LATENCY + 1`` cycles of
admissions that still arrive after it rises.

Beats are formed at the head of the address queue. A beat carries two cells
when two are present and the first is not the last cell of its packet, and
one cell otherwise. ``m_wr_valid`` is driven only while ``lm_append_ready``
of the pipe is high, and only the tree's own appends lower it. The append
signals repeat the beat in its handshake cycle. ``unit_addr_tree`` measures
1.94 cells per pipe per cycle on ``m_wr`` at full rate, with 95.5 % of the
beats carrying two cells.

Link memory
~~~~~~~~~~~

============================ ======= ============= ==================================
Signal                       Dir     Width         Meaning
============================ ======= ============= ==================================
``occ_start_valid``          >lm     8             Start grants of ``g``.
``occ_start_queue``          >lm     8x6
``po_queue_busy``            >lm     64            A walk is on the queue.
``lm_head_valid``            lm>     64            The queue holds a packet, no start
                                                   is being applied and no walk is
                                                   on it.
``lm_head_cells``            lm>     64x7          Head packet, registered.
``lm_head_first_cell``       lm>     64xCW
``lm_head_length``           lm>     64x14
``lm_head_first_count``      lm>     64x2          Count - 1 of its first run.
``lm_head_second_cell``      lm>     64xCW         First cell of its second run.
``lm_head_last_cell``        lm>     64xCW         First cell of its last run.
``lm_head_last_count``       lm>     64x2          Count - 1 of its last run.
``dq_read_valid``            >lm     8             Port reads a run entry.
``dq_read_addr``             >lm     8xCW
``lm_read_ready``            lm>     8
``lm_read_valid``            lm>     8             Entry returned.
``lm_read_data``             lm>     8xRW
``po_walk_valid``            >lm     4             Walk command per lane, held until
                                                   ready.
``lm_walk_ready``            lm>     4             The lane's walker is idle.
``po_walk_queue``            >lm     4x6
``po_walk_named``            >lm     4x5           Named packets, 0 to 16.
``po_walk_beyond``           >lm     4x7           Beyond-window cells.
``po_walk_first``            >lm     4xCW          First cell of the newest named
                                                   packet.
``po_walk_seq``              >lm     4x16          ``S`` of the claim.
``occ_commit_seq``           >lm     64x16         ``commit_seq(q)`` from occupancy.
``lm_walk_done``             lm>     4             The lane's unlink is applied.
``lm_evict_run_valid``       lm>     4             One run of the lane's packet
                                                   under eviction.
``lm_evict_run``             lm>     4xFW          ``{count - 1, first cell}``.
``po_evict_run_ready``       >lm     4
``lm_evict_packet_valid``    lm>     4             Last run of the packet accepted.
``lm_evict_packet_cell``     lm>     4xCW          First cell of the packet.
``lm_evict_packet_cells``    lm>     4x7           Cells of the packet.
============================ ======= ============= ==================================

The append side (``tr_append_*``, ``lm_append_ready``) is as in the address
tree. Each pipe has an eight-beat append FIFO, and ``lm_append_ready`` is its
not-full flag. A builder per pipe takes one beat a cycle, of one or two
cells, and writes the entry of each run once the next run of the packet
opens. Each cell of a beat can close a run, so the builder has two write
ports to the link RAM, the first for the run closed by the beat's first
cell and the second for the run closed by its second cell. A beat waits
only while a port that it needs still holds an ungranted write, or while it
ends a packet and the builder's finished packet has not been taken. The
last run is never written.

When a packet's last beat is handshaked, the packet takes a commit ticket.
The commit path looks at the next four tickets in each cycle (the picks)
and takes them in ticket order into four ``sbm_link_commit`` slots. A pick
is taken once its builder holds it and has no write left, and the picks
stop at the first one that is missing or for which no slot is free. A slot
is free when empty or when its packet is spliced in the cycle. The slots can
hold several packets of one queue, so an incast of every pipe to one queue
commits up to four packets a cycle.

The slots of one queue are spliced in one cycle as a chain in ticket order.
The oldest of them, the lead, is spliced after the tail that this cycle's
head advance and unlink on the queue leave, and each later one after the
slot before it, whose record takes its first cell as ``next``. Every case
below is decided on that state, after the head advance and unlink. The
chain is applied to the registers in rank order, so the tail registers take
its newest spliced packet, and the queue's splice count rises by the number
spliced. Each slot queues at most one record for the record RAM, the one of
the packet that it follows. The lead queues the old tail's record, unless
the old tail is the head, whose record is updated in the registers, or a
walk is evicting it. A later slot queues the record of the slot before it,
unless that slot is the lead on an empty queue. The lead is then the head,
and the later slot sets its ``next`` in the head registers. A chained record
is in its write queue from the next cycle on, and reads of a queued row
return the queued record. Only a walker learns a chained address in the
splice cycle (below), and it reads the record no earlier than the next
cycle.

One cycle's splice writes never go to the same record bank. Of two slots
whose writes share a bank, the one with the older ticket goes first, and a
slot also waits while any older slot of its queue waits, so the commits of a
queue are spliced in ticket order. A slot refilled in a cycle holds a newer
ticket than every slot already waiting, so each cycle with record room
splices the oldest waiting slot, and a slot is held back in at most three
cycles with record room. The link memory checker's ``a_slot_wait`` checks
this bound and ``a_splice_ticket_order`` the order.
When a walker unlinks on the spliced queue in the same cycle, the lead
follows the tail that the unlink leaves, and the bank test uses that tail as
well. If the unlink removes the tail, its old tail is the packet below the
span, which can share a bank with the write of another slot. The
assertion ``a_splice_banks_apart`` checks the banks of the records
actually written. A walker sees only the lead's splice on its queue, the
one that follows the tail it knows. When its newest evicted packet is that
tail, the lead becomes its successor, and the walker compares the successor
with the tail registers in every cycle, so a lead that is not the newest of
its chain is read from the record RAM before the unlink.

Four walkers, one per lane, run at once on four different queues. The
push-out engine never gives two lanes the same queue, so the walkers share
no packet. A walk executes one class of one claim. When the claim names packets it
loads the newest named packet from ``po_walk_first``. A claim with beyond
cells only starts from the tail and reads one record per packet, passing
over the packets committed after the claim. The walk presents each packet's
runs, first from the record, interior ones from the link RAM, last from the
record, and reads the record of the packet below during the runs. Named
packets are evicted first, then whole packets below them until the beyond
cells are covered. The span ends above the packet below it, and a single
unlink joins that packet to the one above the span.

No commit number is compared with the claim's ``S``, because a packet can
stay in its queue while any number of newer packets commit above it and are
evicted. The walker takes the queue's commit count ``C`` from occupancy
(``occ_commit_seq``) and its splice count ``P`` from the link memory, both
modulo 2^16 like ``S``. Every packet committed to the queue since the claim
is live when the walk starts. Claims of a queue are served in decision order
and evict only packets committed before their own ``S``, which never falls,
and a packet above a claimed one cannot start. These packets hold distinct
cells and the claim holds at least one more, so ``C - S`` is below
``NUM_CELLS``. Occupancy counts a commit two cycles after its last beat,
before its splice, so ``C - P`` counts committed packets not yet spliced.
Each of them holds a commit ticket, and at most 40 packets do (eight in
each append FIFO, one finished packet in each builder and four in the commit
slots), so ``C - P <= 40``.
When every packet older than the claim is spliced, ``P - S <= C - S`` and
both are below 2^16. Otherwise ``C - S`` is below 40, while ``P - S`` taken
modulo 2^16 is above 65,496. The queue is therefore settled exactly when
``P - S <= C - S`` modulo 2^16, and ``P - S`` is then the number of packets
spliced above the claim. A search passes exactly that many records from the tail, and the
newest named packet is exactly that many below the tail.
The walker reads ``P`` and the tail registers of its queue in the same cycle,
both before any splice of that cycle, so a packet spliced in the check cycle
lands above the sampled tail and is neither counted nor passed. The walk
checker's ``a_search_from_tail`` and ``a_settle_splice_above`` check this
pairing, and the SVA twin's ``a_evict_newest`` checks the packet it leads to.

A walk takes its command in one cycle and checks its queue in the next. When
the record it starts from is in the head or tail registers, the first run
goes out in the cycle after that check. A record in the RAM adds a request
cycle and a data cycle, and a search passes over a record in one cycle from
the registers or two from the RAM. A packet takes one cycle for each run from
its record and one for its end, in which the packet below starts if its
record has come in. An interior run goes out in the cycle its link entry
arrives, and the entry of the next interior run is requested in the
following cycle, so the first interior run adds one cycle and every later one
two. With every grant at once, a one-run packet takes two cycles and a packet
of four runs six, and a walk of one one-run packet takes its next command
five cycles after the last.

Up to four unlinks are applied in a cycle, one for each walker. An unlink
pushes up to two records, and each record bank has write queue room for one
unlink a cycle. A walker whose successor record is read from the RAM unlinks
alone in the cycle after that read, and only one such read is granted in a
cycle, never in a cycle with an unlink. Walkers whose successor lies in the
head or tail registers unlink in the other cycles. Such a successor is the
tail or no packet, so only the record of the packet below the span can go to
a bank, and these walkers unlink together when their queues differ and those
records fall on different banks. A walker yields only to a requesting walker
ahead of it in rotating order that shares its queue or bank, and the walker
after the first requester leads in the next cycle, so a waiting walker is
granted within four cycles in which the unlinks are offered. When both kinds
wait, a turn flag lets one successor read and one cycle of these unlinks go
alternately. A successor read that has the turn holds the unlinks back until
the record banks grant it, and the reads rotate among the walkers with the
chosen read kept until its grant.

Banks
^^^^^

Both RAMs are split into 16 banks. The link RAM is banked by bits 5 to 2
of the cell address, the low bits of the chunk index, so the four cells of a
chunk share a bank and consecutive chunks fall on different banks. A run
entry is stored in the bank of the run's first cell. The record RAM is
banked by bits 3 to 0 of the cell address (``SBM_RECORD_BANK_LSB``), and a
packet record is stored in the bank of the packet's first cell. The one-cell
packets that a queue receives from one chunk then fall on different record
banks, and a chain of them is spliced in one cycle. Each bank is one
``sbm_ram_sp``. At reduced sizes the bank field is narrower
(``SBM_LINK_BANK_W``), two banks at 16 cells.

The link RAM has 20 clients: the two write ports of each of the four
builders, the four walkers and the eight dequeue readers. Every client holds
one request until it is granted. Each bank grants one of the requests that
fall on it, in rotating order, so up to 16 clients proceed in one cycle when
they fall on different banks, and a request waits at most 19 cycles, one
grant to each other client of its bank.
A reader's entry returns in the cycle after its grant, from the bank it was
granted on.

The record RAM banks each have a write queue of eight records. An unlink
pushes the records of the packets below and above the span, and a splice
pushes the record of the packet it follows. At most one splice writes a bank in a cycle,
so a cycle pushes at most three writes to a bank. A
bank serves reads first: the head advances of queues whose next record lies
in the bank, in rotating order among the 64 queues, alternating with the
walkers when both wait. The walkers count as one side of that alternation,
and a rotating choice among those that address the bank takes the turn. A read of a row that has a write queued returns the
newest queued record, so a read never waits for writes. The queue drains in
cycles without a read. When a bank holds more than four writes it drains
before reading, and splices and unlinks wait until every bank holds four or
fewer. This keeps room for one splice, one unlink and the splice that can
come between a walk's last read and its unlink.

====================== ================== ===========================================
Bank resource          Depth              Clients
====================== ================== ===========================================
Link RAM bank          ``NUM_CELLS / 16`` Eight builder ports, four walkers, eight
                                          readers.
Record RAM bank        ``NUM_CELLS / 16`` Head advances, four walkers, its write queue.
Record write queue     8                  Unlink (two records) and one splice (one).
====================== ================== ===========================================

Start bound
^^^^^^^^^^^

A request handshaked in cycle ``s`` raises ``dq_start_req`` from ``s + 2``,
or from the cycle after the answer to the request before it on the port.
Occupancy answers empty at once when the queue has no eligible packet, and
otherwise grants when ``lm_head_valid`` is high and the head is not named.
It waits in the cycle in which a straddler's report is registered. The link
memory shows the head past the straddler from the cycle after its unlink,
which can be one cycle before the report reaches the counts, and in that
cycle the straddler may still be the oldest eligible packet. The cells below
do not tell whether it is, since a later claim may have lowered them, so the
request is answered a cycle later from counts that no longer hold the
straddler. The head is hidden for the reasons below.

* Head advance ``A``. A previous start of the same queue leaves it pending.
  When the next packet is the tail or its record was read ahead, the head is
  back two cycles after that start. Otherwise the queue's read request is
  made, at the latest in the pending cycle, and served behind at most 63
  other queues of its bank, each of which has at most one read outstanding.
  Reads of a bank alternate with the walkers', and a draining bank still reads
  in at least every other cycle, because each drain cycle follows a push
  above the room limit and pushes stop while room is short. A head advance
  read is therefore granted within 4 x 64 = 256 cycles, after at most six
  cycles of an initial drain (four writes above the limit and the two of an
  unlink already under way), and the head is back two cycles later:
  ``A <= 264``.
* Splice ``L``. A packet whose last address is handshaked in cycle ``c``
  counts as eligible from decision cycle ``c + 2``, and its queue shows it
  only once it is spliced. At most 40 packets hold earlier tickets (eight
  beats in each append FIFO, one finished packet in each builder and four in
  the commit slots), with at most 32 beats not yet through the builders. The
  packet with the oldest ticket is never held by a finished packet of its own
  pipe, so each of its beats passes its builder within 20 cycles (a run write
  waits at most 19), its last write is granted within 19 more, and a slot
  takes and splices it within two further cycles, three cycles of waiting
  for its record bank and six cycles of short room. Taking the tickets one
  after the other gives ``L <= 20 x 32 + 40 x 30 = 1,840``. The bounds below
  and ``SBM_START_SPLICE_BOUND`` use 1,875, which covers it. This bound counts
  the builders in series. They run side by side, and the longest splice
  measured in the runs of ``make test`` came 86 cycles after the last beat,
  in ``lanes_random_seed2``.
* Walks ``W``. While a walk is on the queue, ``po_queue_busy`` hides the
  head until the walk's unlink. A start of the queue waits for the walk in
  progress, and a queued walk waits for the start. A head that is named by a
  claim stays hidden in occupancy until the walk that evicts it is reported.

The start bound of a request that finds its port's start stage free is
``g - s <= 2 + max(A, L) + W``. ``A`` and ``L`` are
bounds of the link memory (``SBM_START_HEAD_BOUND`` and
``SBM_START_SPLICE_BOUND``, with ``SBM_START_LINK_BOUND`` = 2 + max(A, L)). They do not
add up, because a head advance that needs a read finds its next packet
spliced already. ``W`` is the time until the walk under way on the
queue ends and, when the head is named, until the walk of that claim ends.
The push-out engine serves the claim records in decision order with four
lanes, so a named head also waits for the walks queued before its claim to
find free lanes, up to eight walks for each of the 32 claim records, and a
walk in turn waits for ``po_evict_run_ready`` while its lane's run buffer is
full. No small bound holds for ``W`` in this build. The longest waits of the top-level
tests, several hundred cycles, are all of this kind, while the head advances
in the same runs took at most two cycles.

A request handshaked while earlier requests of its port wait for their
starts is raised only after the last of them is answered. The splices run
meanwhile, but each earlier start on the same queue adds a head advance, so
the link memory's part of the wait of the fourth request is at most
``2 + max(A, L) + 3 x A = 2,669`` cycles, plus the walks of all four.

Push-out engine
~~~~~~~~~~~~~~~

============================ ======= ============= ==================================
Signal                       Dir     Width         Meaning
============================ ======= ============= ==================================
``adm_claim_*``              >po     see admission Claim records, pushed without
                                                   backpressure, in decision order.
``po_claim_afull``           po>     1             Fewer than 24 of the 32 record
                                                   entries free, from registers.
``po_queue_busy``            po>     64            The queue is under a walk of some
                                                   lane, from the command handshake
                                                   to its unlink.
``occ_credit_*``             >po     see occupancy Straddler credits, registered.
``po_walk_*``, ``lm_walk_*``                       See the link memory.
``lm_evict_*``                                     See the link memory.
``m_evict_valid``            po>     4             Eviction event, per lane.
``m_evict_queue``            po>     4x6
``m_evict_cell``             po>     4xCW
``m_evict_cells``            po>     4x7
``po_report_valid``          po>     4             Report, same cycle and lane as
                                                   the event.
``po_report_queue``          po>     4x6
``po_report_beyond``         po>     4             Evicted for beyond cells.
``po_report_covered``        po>     4x7           ``min(cells, beyond cells left)``
                                                   of the walk's target.
``po_report_surplus``        po>     4x7           ``cells - covered`` on a beyond
                                                   packet, 0 on a named one.
``po_free_valid``            po>     1             Free run of an evicted packet.
``po_free_run``              po>     FW
``fc_po_free_ready``         >po     1
============================ ======= ============= ==================================

Claim records enter a 32-entry FIFO (``SBM_CLAIM_DEPTH``), up to four per
cycle in pipe order. A record is pushed four cycles after its descriptor's
handshake and ``s_desc_ready`` is registered from ``po_claim_afull``, so the
flag leaves room for six cycles of four records.

The dispatcher reads the four oldest records (``SBM_CLAIM_WINDOW``), as many
as one decision cycle can push, and gives walks to as many free lanes as it
can in one cycle. Each class with named packets or beyond cells is one walk
on one lane. Older records go first, and within a record the lower class. A
class waits while its queue is under a walk on a lane, and while an older
record of the window has the same queue still to issue, also when that one
issues in the same cycle. The claims of one queue are therefore served in
decision order while up to four queues are walked at once. A deeper window
would help only while an older record waits for its queue, for a wider read
of the FIFO and more port compares.

A record takes only the free lanes that the classes still waiting in the
records ahead of it leave over, so a later record never holds the lane that
an older class needs once its queue is released (see Eviction deadline). A
free lane can stay idle for that while an older class waits for its queue.
The picks of a record are ranked from the number of classes waiting ahead of
it and the free lanes in lane order, so each free lane takes the pick of its
own rank and no record waits for the choice of another. The picks are first
sorted by rank, each matched within its record against the rank less the
classes waiting ahead, and a free lane then selects the rank it holds, so the
lane ranks, which come from registers, select last. Class counts are kept
only up to one above the lanes, which is as far as a budget of four lanes
can tell them apart. Each window record keeps a bit per class issued. The
leading records whose wanted classes have all issued leave the FIFO together,
up to four in a cycle, and a record behind the head can have classes under
way before the head leaves. A record is issued whole when none of its
classes is held and the classes waiting up to it fit the free lanes, so the
number of records that leave is known without the picks.

The four window records are registers of their own, with their wanted
classes and their ports in one-hot form. They are loaded at the end of each
cycle from the records that follow the new head. Those already in the window
shift down by the records that leave, the next four are read from the FIFO
through a one-hot copy of the head, and a record pushed in the same cycle is
taken from the push. The push-out checker asserts the window registers
against the FIFO entries.

The link memory takes the commands of several lanes in one cycle, because
every lane has its own walker and ready, so walks issued together start
together. Their unlinks are applied in the same cycle where their queues
and record banks differ, so walks that end together free their lanes
together.

The engine keeps each queue's straddler credit (``carry``, 7 bits, at most 71
cells). A credit is added in the cycle it arrives, and a class issued on the
queue takes ``min(carry, beyond)`` off its beyond cells, so the credit goes
to the queue's claims in decision order, which is the order they issue.
Every window class reads the credit of its queue and forms its remaining
beyond cells before the pick, and a lane only selects the result. At most
one class of a queue issues in a cycle, so a queue's credit drops by the
cells that the one picked class uses. A
class left with no named packet and no beyond cells counts as issued but
takes no command and no lane time. Carry stays below 72 because a class that
takes less than all of it has no beyond cells left to walk, so no straddler
adds to it until it is used up.

The credit of a straddler reported in cycle ``e`` is registered by occupancy
in ``e + 1`` and added to the carry in ``e + 2``. The unlink of the walk can
come as early as ``e``, so the dispatcher holds the walk's queue for two
cycles after ``lm_walk_done`` (``SBM_WALK_HOLD``) when the walk's last packet
left uncovered cells. Other walks give no credit and hold nothing. The lane
itself is free at once. The push-out checker holds every credit to arrive
while its queue is walked or held.

Each lane keeps its own named and beyond counts, registers its event and
report one cycle after its ``lm_evict_packet_valid`` and drives them on its
own ``m_evict`` lane, so up to four events come in one cycle. The runs of a
lane's packet under eviction are kept in the lane's 128-run buffer and
released at its event. The single free port to the free-cell manager takes
released runs from the lanes in rotating order.

Eviction deadline
^^^^^^^^^^^^^^^^^

A claim record is pushed in the cycle ``v`` of its verdict. The event of a
packet follows its ``lm_evict_packet_valid`` by one cycle, and the walk's
unlink comes no earlier than the event of its last packet, so a claim has
all its events once the walks of all its classes have raised
``lm_walk_done``. ``EVICT_WINDOW`` bounds the time from the push to the last
of these, and the push-out checker holds every record to it, counting the
age of each FIFO entry and handing it to the lane that takes each class.

The bound treats the walks as if they ran one after another. Until a record
leaves the FIFO the lanes can also hold walks of the records behind it in the
window. Such a record takes a lane only while more lanes are free than the
classes still waiting in the records ahead of it, and from the first time it
does, the free lanes never fall below the classes still waiting in the record
and the records ahead of it. If no walk of the record or of records ahead of
it is on a lane or in the hold of its queue, no class of the head record is
blocked and a lane is free, so the dispatcher issues a class of the head
record in that cycle. Every cycle up to the record's last unlink therefore
issues such a walk, has one on a lane or holds its queue, and the wait is at
most the sum, over these walks, of an issue cycle, the walk's time on its
lane and the two cycles of the hold. The walks of later records do not
enter the sum. Claims that all fall on one queue do run their walks one
after another.

The walks counted are those of the record and the records ahead of it, and
the four walks that may be on the lanes for records already gone. The
almost-full rule keeps the FIFO from holding more than its 32 records
(``a_claim_room``), each of up to eight classes, so
``N_w = 32 x 8 + 4 = 260``. Each packet of a claim covers at least one cell
of a deficit of at most 72, and only the last overshoots, by at most 71
cells. A record therefore evicts at most 72 packets and 143 cells, and so at
most 143 runs. For the 36 records counted (the four lane walks taken as
whole records) that gives ``N_p = 2,592`` packets and ``N_r = 5,148`` runs.

A walker's record read needs a cycle in which every record bank holds four
or fewer writes. Such a cycle comes within seven, because a bank above the
limit drains and pushes stop, after at most six cycles as in the start
bound. In those cycles the walkers and the head advances of a bank alternate
and the walkers of a bank rotate, so the read is granted within
``R = 2 x 4 x 7 = 56`` cycles, and with the grant and data cycles it takes
``Rd = R + 2 = 58``.

====================== =============================== ==================================
Term                   Cycles                          Reason
====================== =============================== ==================================
Splice, once           ``L - 3 = 1,872``               A walk waits until the packets
                                                       committed before its claim are
                                                       spliced. Their last addresses
                                                       were handshaked by ``v - 4``,
                                                       so with the splice bound
                                                       ``L = 1,875`` the wait ends by
                                                       ``v + L - 3`` for every walk.
Each walk              ``4 + (A + 2) + Rd + U = 588``  Issue and the command, and the
                                                       two cycles of the queue hold.
                                                       One start granted before the
                                                       queue turned busy, whose head
                                                       advance takes ``A = 264``. The
                                                       record of the newest named
                                                       packet. The successor read or
                                                       the unlink (``U``, below).
Each packet            ``Rd + 2 = 60``                 The record of the packet below,
                                                       its end and the next start.
Each run               ``16 + 2 = 18``                 The cycle that presents it. The
                                                       link entry of an interior run
                                                       waits behind the 15 other
                                                       clients of its bank, then the
                                                       grant and data cycles.
Each run, full buffer  ``4 x M = 40``                  A lane whose 128-run buffer is
                                                       full holds at least 57 released
                                                       runs. The free port serves it
                                                       within four frees and takes one
                                                       each ``M`` cycles (below).
Search                 ``N_w x Rd x (NUM_CELLS - 1)``  A class with beyond cells and no
                                                       named packet starts from the tail
                                                       and reads the record of every
                                                       packet committed after its claim,
                                                       at most ``NUM_CELLS - 1``. Any
                                                       number of beyond claims on a
                                                       queue may be outstanding, so
                                                       every counted walk may be such
                                                       a search.
====================== =============================== ==================================

The sum is::

  EVICT_WINDOW = (L - 3) + 588 N_w + 60 N_p + (18 + 40) N_r + N_w x 58 x (NUM_CELLS - 1)
               = 1,872 + 152,880 + 155,520 + 298,584 + 15,080 x (NUM_CELLS - 1)
               = 608,856 + 15,080 x (NUM_CELLS - 1)

which is 16,035,696 cycles at 1,024 cells, 124,129,136 at 8,192 and
988,876,656 at 65,536 (``SBM_EVICT_WINDOW``). The search is most of it at
every size. Several searches on one queue run one after another, each from
the tail. The term would go if the tracker kept, for each queue, the first
cell of the newest packet that leaves the bottom of its list, and the claim
carried it, so that a walk with beyond cells only started there. The bound
also covers a claim whose beyond cells are all credited: it walks only its
named packets, or issues no walk.

Two of the terms come from turn rules in the link memory and the free-cell
manager.

* The successor read ``U``. Successor reads take turns with the unlinks of
  walkers whose successor is in the registers, and the reads rotate among
  the walkers. A waiting walker's unlink then comes after at most four
  successor reads and four such unlinks, its own included, and each pair of
  a read and an unlink takes at most ``R + 6 + 3`` cycles, so
  ``U = 4 x 65 = 260``. The link memory checker
  holds every waiting walker to ``U`` and every successor read to the eighth
  read or unlink after it starts to wait.
* The free port ``M``. Every source of the free-cell manager ranks first
  once in nine cycles, and a run that has been in its buffer for two cycles
  is taken when its source ranks first. A buffer that holds a run therefore
  has one taken within ``M = 10`` cycles, and a run waiting behind another is
  taken within ten cycles of it. The free-cell checker holds every buffer to
  ``M``.

Dequeue unit
~~~~~~~~~~~~

======================== ======= ================= ==================================
Signal                   Dir     Width             Meaning
======================== ======= ================= ==================================
``dq_start_req``         dq>     8                 Registered, from ``s + 2`` at the
                                                   earliest, until answered.
``dq_start_class``       dq>     8x3
``occ_start_grant``      >dq     8                 Start granted in ``g``.
``occ_start_empty``      >dq     8                 Answer empty in ``g``.
``lm_head_*``            >dq     see link memory   Captured in ``g``.
``dq_read_*``            dq>     see link memory   Interior run entries.
``dq_free_valid``        dq>     8                 Free run.
``dq_free_run``          dq>     8xFW
``fc_dq_free_ready``     >dq     8
======================== ======= ================= ==================================

Each port holds up to ``SBM_DEQ_REQUESTS`` = 4 requests, from the request
handshake to the handshake of the response's last beat, and registers
``s_deq_ready`` from that count. A held request passes through three
stages in order.

=================== ======= =======================================================
Stage               Depth   Contents
=================== ======= =======================================================
Request queue       4       Class of each request not yet asked for.
Start stage         1       ``dq_start_req`` and ``dq_start_class``, registered.
Response queue      4       Answered requests: empty flag, or the length, first,
                            second and last cells and run counts of the head.
=================== ======= =======================================================

A request handshaked in ``s`` is in the request queue from ``s + 1`` and
moves to the start stage when the stage is empty or answered, so
``dq_start_req`` rises in ``s + 2`` at the earliest. The stage loads only
from registers and the answer of the cycle, so no path runs from
``m_deq_ready`` into occupancy. An answer in ``g`` pushes the captured head
fields, or the empty flag, into the response queue and sets ``m_deq_start``
for ``g + 1``.

The head of the response queue is loaded into the beat register when no
packet is open and the register is free or handshaked. That is ``g + 1``
after an ended response, or the cycle of the previous last beat's
handshake, so the first beat is valid in ``max(g + 2, l + 1)``. Later beats
follow one per cycle under ``m_deq_ready``. The entry of the run after the
one being presented is read ahead, from the second run on, and the last run
comes from the captured head registers.

A run piece is freed once its last cell's handshake is ``READ_LATENCY``
cycles old. Beats and starts wait while ``READ_LATENCY + 2`` runs are owed
to the free-cell manager. A first beat never waits, because its cycle is
fixed, and each of the four held responses can load one, so the free queue
holds ``READ_LATENCY + 6`` runs. Starts waiting for room lengthen ``g - s``
only while ``fc_dq_free_ready`` is held low.

The unit testbench checks at least 0.372 one-cell and 0.21 two-cell packets
a cycle per port with every answer in its first cycle.

Not built
---------

The following parts of the architecture are not in this build.

* Packet-spanning runs and the reading of two runs a cycle by one lane. A
  lane evicts at most one packet at a time, so a hot queue of one-cell
  packets is evicted far below the rate of one arrival a pipe and a cycle.
* Window refill reads from the link memory. The window is refilled from the
  occupancy tracker's list of 32 packets, and a packet that falls off that
  list is never read back.
* The reclaimed-cell path of the tree. Evicted cells go back to the
  free-cell manager, and the tree takes every cell from it.
* The carry-select decision loop. The loop is four chained exact decisions
  restructured to narrow changes, and it misses the clock. Partial
  carry-select structures (window covers precomputed per queue, offer tests
  selected by window position, window sums from running totals) gained 0.1
  to 0.7 ns for 35 to 50 % more loop area and were not kept (doc/synthesis.rst).

Reset
-----

Every register that holds control state is reset synchronously. RAM
contents are not reset. The free-cell manager's sweep rewrites the masks and
the chunk lists, and every run entry and packet record is written before it
is read.

``rst_n`` reaches the registers of every unit without a register stage, so
one edge that samples it low resets the whole block, and synthesis times its
paths like those of any other input. The descriptor and dequeue readies, the
valids of the verdicts, write beats, dequeue beats and eviction events, and
the victim fields are registers in the units and would still show the state
before the reset in the first cycle with ``rst_n`` low, so ``sbm_top`` gates
them with ``rst_n``. It gates ``m_wr_ready`` and ``m_deq_ready`` on their way
to the units as well, so a unit sees a handshake exactly when the ports show
one.
``sbm_csr`` samples an APB transfer in the cycle before it completes it. For
an ordinary transfer that is the setup phase. A transfer that its master held
through a reset is sampled in the first cycle with ``rst_n`` high instead, and
takes one wait state.
The capacity check of a reservation write is made in the sampling cycle. The
unit keeps, for each class, the room left under ``NUM_CELLS / 8`` with the
class's own reservation counted as free, and the merged new value is compared
with the room of its class. The refusal is registered for the completing
cycle. An accepted write moves the room of every other class by the change
of the written reservation. No reservation changes between the sampling and
the completing cycle, so the check sees the registers as they are when the
write lands.
