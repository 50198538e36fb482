Saone-SBM design
================

The block is built from the units below. Each owns its state, and the
interfaces between them are valid-ready streams, per-cycle event vectors, or
registered state vectors read by a neighbour. Widths: ``CW = log2(NUM_CELLS)``
for a cell, ``NW = CW + 1`` for a cell count up to ``NUM_CELLS``, ``RW`` =
``SBM_RUN_W(CW)`` for a run entry, ``FW`` = ``SBM_FREE_W(CW)`` for a free run.
Vectors indexed by pipe, port, lane or queue are packed as in the interface
specification. All names and codes come from ``rtl/sbm_defs.vh``.

Units
-----

==================== ===================================================================
Module               Job
==================== ===================================================================
``sbm_top``          Wiring and build selection (``PUSHOUT``).
``sbm_admit``        Registers descriptors, decides four arrivals per cycle in pipe
                     order, owns the free count ``F`` and the claim ledger, drives
                     verdicts, admissions, claims and surplus debits.
``sbm_occupancy``    Per-queue length and eligible counts, port sums, held-back
                     reservation total, dequeue-start grants, ``m_queue_nonempty``.
``sbm_free_cells``   Chunk list, per-chunk free masks, per-queue open chunks,
                     allocation of cells, frees by run, initialization sweep.
``sbm_addr_tree``    Per-pipe allocation requests, address FIFOs and the write
                     sequencer that drives ``m_wr``.
``sbm_link_mem``     Run entries, packet records, per-queue head and tail runs,
                     commit splicing, detach of started packets, eviction walks.
``sbm_pushout``      Chooses queues with outstanding claims, retires evicted
                     packets, reports them, frees their cells.
``sbm_dequeue``      Eight egress ports: start, walk, beats, free after
                     ``READ_LATENCY``.
``sbm_csr``          APB4 registers, reservations, alphas, error status, interrupt.
``sbm_stats``        Per-queue admission, drop and push-out counters.
``sbm_fifo``         Flop FIFO.
``sbm_ram_sp``       Single-port RAM wrapper (one access per cycle, read latency 1).
``sbm_ram_1r1w``     One-read one-write RAM wrapper (read latency 1).
==================== ===================================================================

Cells, chunks and runs
----------------------

A chunk is four aligned cells. A run is one to four contiguous cells of one
packet inside one chunk, named by its first cell. Runs never hold cells of two
packets. The run entry format allows it (the end-of-packet mask has four
bits), but the present RTL closes a run at every packet end.

A run entry is ``{prev2, prev, next, eop_mask, count - 1}`` (54 bits at full
size) and is stored in the link RAM under the run's first cell. ``eop_mask``
marks the last cell of a packet within the run. A packet record
``{last_run, length}`` is stored in the packet RAM under the packet's first
cell.

Each queue is a doubly linked list of runs. Its head run and tail run are
held in per-queue registers. A run's entry is in the link RAM whenever the run
has a successor in its queue or in its in-flight packet. The tail run's entry
is written when the next run is linked after it.

Started packets leave the queue
-------------------------------

When a dequeue starts, the head packet is detached from its queue: the queue's
head moves to the first run after the packet's last run, found through the
packet record. The dequeue port then owns the packet's runs privately and
walks them through their ``next`` pointers, which it reads before any cell of
the run is freed. The head register therefore never describes a run whose
cells have been freed, and an address held by a queue register or walked by
an eviction is always a live cell. A pointer that names a freed cell is never
followed.

Per-queue lock
--------------

Detach, eviction of one packet and commit splicing all change a queue's head
and tail. The link memory runs at most one of them on a queue at a time. A
commit to a queue waits while a detach or one packet's eviction walk holds the
queue, and an eviction walk or a detach waits for a splice in progress. The
lock is released at every packet boundary, so a stream of claims on one queue
never holds its commits for longer than one packet's walk.

Interfaces
----------

Admission to occupancy, pushout and tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A descriptor accepted in cycle ``t`` is decided in cycle ``t + 1`` from the
registered state of occupancy and the admission's own registers, after the
dequeue starts and eviction reports of cycle ``t + 1`` are applied. The
decision outputs are combinational in ``t + 1`` and are registered by their
receivers at the end of ``t + 1``, so the next cycle's decisions see them.
The verdict is registered and appears in ``t + 2``.

======================== ======= ================= ==============================
Signal                   Dir     Width             Meaning
======================== ======= ================= ==============================
``adm_valid``            admit>  4                 Arrival admitted (either code).
``adm_queue``            admit>  4x6               Its queue.
``adm_cells``            admit>  4x7               Its cells ``n``.
``adm_length``           admit>  4x14              Its length in bytes.
``adm_claim_valid``      admit>  4                 Arrival made claims.
``adm_claim_port``       admit>  4x3               Victim port.
``adm_claim_take``       admit>  4x8x7             Cells taken per class.
``adm_surplus_valid``    admit>  4                 Surplus debit per report lane.
``adm_surplus_queue``    admit>  4x6
``adm_surplus_cells``    admit>  4x7
``adm_claim_pending``    admit>  64                ``claim(q) > 0``, registered.
``adm_free_count``       admit>  NW                ``F``, registered.
``adm_stat_valid``       admit>  4                 Any verdict this cycle.
``adm_stat_queue``       admit>  4x6
``adm_stat_code``        admit>  4x3
``tree_afull``           >admit  1                 Request FIFOs too full for 8 more.
======================== ======= ================= ==============================

Admission keeps ``F`` and ``claim(q)``. An eviction report of ``c`` cells on
``q`` computes ``use = min(c, claim(q))`` from the registered ledger,
lowers the ledger and emits the surplus ``c - use`` on the same lane in the
same cycle. The surplus is credited to ``F`` when its cells come back: admission
adds the report's ``use`` to a pending-claimed counter, and each cell that the
free-cell manager credits from eviction frees first pays that counter down and
otherwise goes to ``F``. Cells credited from dequeue frees go to ``F``
directly.

Occupancy
~~~~~~~~~

======================== ======= ================= ==============================
``occ_queue_len``        occ>    64xNW             ``len(q)``, registered.
``occ_queue_elig``       occ>    64xNW             ``elig(q)``, registered.
``occ_port_len``         occ>    8xNW              ``plen(p)``, registered.
``occ_resv_unused``      occ>    NW                ``U``, registered, may lag.
``occ_start_valid``      occ>    8                 Start granted this cycle.
``occ_start_queue``      occ>    8x6
``occ_start_cells``      occ>    8x7
``dq_start_req``         >occ    8                 Port asks to start.
``dq_start_class``       >occ    8x3
``occ_start_grant``      occ>    8                 Combinational answer.
``lm_head_valid``        >occ    64                Queue has a committed packet.
``lm_head_cells``        >occ    64x7              Cells of its head packet.
``lm_commit_valid``      >occ    4                 Packet spliced this cycle.
``lm_commit_queue``      >occ    4x6
``lm_commit_cells``      >occ    4x7
======================== ======= ================= ==============================

A start request of port ``j`` for class ``c`` names queue ``q = 8j + c`` and
is granted in the same cycle when ``lm_head_valid[q]`` is set and
``lm_head_cells[q] <= elig(q)``. A denied request is answered empty by the
dequeue unit. The grant does not subtract a surplus reported in the same
cycle. A surplus is non-zero only when the reported packet covers every
outstanding claim of its queue, so the stale count can only let a packet
start that no claim needs. Per cycle and queue, occupancy applies
``len += admitted - taken - started - surplus`` and
``elig += committed - taken - started - surplus``. ``m_queue_nonempty`` is the
grant condition, registered. The link memory updates ``lm_head_valid`` and
``lm_head_cells`` in the cycle it raises ``lm_commit_valid`` for a splice into
an empty queue, so the two never disagree.

Free-cell manager
~~~~~~~~~~~~~~~~~

======================== ======= ================= ==============================
``init_done``            fc>     1                 Sweep finished.
``tr_alloc_req``         >fc     4                 Pipe wants one cell.
``tr_alloc_queue``       >fc     4x6               For this queue.
``fc_alloc_grant``       fc>     4                 Request taken this cycle.
``fc_alloc_valid``       fc>     4                 Cell delivered, three cycles after
                                                   the grant.
``fc_alloc_cell``        fc>     4xCW
``dq_free_valid``        >fc     8                 Free run from a dequeue port.
``dq_free_run``          >fc     8xFW
``fc_dq_free_ready``     fc>     8
``po_free_valid``        >fc     1                 Free run from the push-out engine.
``po_free_run``          >fc     FW
``fc_po_free_ready``     fc>     1
``fc_credit_dequeue``    fc>     5                 Cells merged this cycle, dequeue.
``fc_credit_evict``      fc>     5                 Cells merged this cycle, eviction.
``fc_free_cells``        fc>     NW                Physically free cells.
======================== ======= ================= ==============================

An allocation is granted only when a cell is physically available: first the
queue's own open chunk, then a chunk popped from the list (all of its free
cells become the queue's open chunk), then the open chunk of another queue.
Frees merge into the chunk's mask, and a chunk whose merged mask turns
non-empty while unlisted is listed. Mask writes still in the read-modify-write
pipeline are forwarded to later reads.

Address tree
~~~~~~~~~~~~

The tree queues each admitted packet's ``{queue, cells, length}`` on its pipe,
asks the free-cell manager for one cell at a time for the packet at the head of
the pipe, and forms ``m_wr`` beats of one or two cells of that packet. It
drives ``m_wr_valid`` only while ``lm_append_ready`` of the pipe is high; only
the tree's own appends lower it.

======================== ======= ================= ==============================
``lm_append_ready``      >tree   4                 Link memory can take one beat.
``tr_append_valid``      tree>   4                 ``m_wr`` handshake this cycle.
``tr_append_count``      tree>   4x2
``tr_append_cell0``      tree>   4xCW
``tr_append_cell1``      tree>   4xCW
``tr_append_last``       tree>   4
``tr_append_queue``      tree>   4x6
``tr_append_length``     tree>   4x14
======================== ======= ================= ==============================

Link memory
~~~~~~~~~~~

======================== ======= ================= ==============================
``dq_detach_valid``      >lm     8                 Port detaches its queue's head packet.
``lm_detach_done``       lm>     8                 Detach finished (one cycle).
``lm_detach_length``     lm>     14                Shared by the eight ports.
``lm_detach_first``      lm>     RW                Entry of the first run.
``lm_detach_first_cell`` lm>     CW
``lm_detach_last_cell``  lm>     CW                First cell of the last run.
``lm_detach_last``       lm>     RW                Entry of the last run.
``dq_read_valid``        >lm     8                 Port reads a run entry.
``dq_read_addr``         >lm     8xCW
``lm_read_ready``        lm>     8
``lm_read_valid``        lm>     8                 Entry returned.
``lm_read_data``         lm>     8xRW
``po_evict_valid``       >lm     1                 Evict the tail packet of a queue.
``po_evict_queue``       >lm     6
``lm_evict_ready``       lm>     1
``lm_evict_run_valid``   lm>     1                 One run of the packet, tail first.
``lm_evict_run``         lm>     FW                ``{count - 1, first cell}``.
``lm_evict_run_first``   lm>     1                 This run starts the packet;
                                                   the packet is unlinked.
``lm_evict_cells``       lm>     7                 Packet cells, with the first run.
======================== ======= ================= ==============================

The link RAM and the packet RAM each have one port in the present design.
The commit, eviction-walk and detach engines take the link RAM in that order
of priority, and they alternate with the run writers and dequeue readers,
which share the other turns in round robin. A commit is therefore never
queued behind twelve other clients, and a dequeue read waits for at most two
rounds of them.

The dequeue port names its queue implicitly: port ``j`` detaches from queue
``8j + c`` where ``c`` is the class of its granted start, given as
``dq_detach_class`` (8x3). Only one detach is in progress at a time.

Push-out engine
~~~~~~~~~~~~~~~

The engine picks a queue with ``adm_claim_pending`` set, round robin, asks the
link memory to evict its tail packet, buffers the packet's runs, then in one
cycle drives an ``m_evict`` event and the matching report
``po_report_valid/queue/cells`` to admission, and afterwards frees the
buffered runs. It never picks a queue whose report has not yet reached the
ledger. The present engine has one walk at a time and uses lane 0.

The full-rate engine must sustain the claims of one hot queue as well as of
several. When one queue of one-cell runs is the victim of every arrival of
129 bytes on four pipes, its claims need 3.36 cells per cycle, and with
64-byte arrivals 2.98 evicted packets per cycle. One lane serving a queue must
therefore retire up to four packets per cycle and read enough back pointers
per run to reach them after bank conflicts.

Dequeue unit
~~~~~~~~~~~~

A port takes a request, asks occupancy to start, answers empty on a denial,
otherwise detaches the head packet and presents one beat per cycle. It reads
the next run's entry before the current run's cells are freed. Each run piece
is freed once its last cell's handshake is ``READ_LATENCY`` cycles old.

Reset
-----

Every register that holds control state is reset synchronously. RAM contents
are not reset. The free-cell manager's sweep rewrites the chunk list and the
masks, and every run entry and packet record is written before it is read.
