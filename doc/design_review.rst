Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it. They worked concrete cases through the plan and reported only
faults they could show. A second reading of the plan added cases R-1 to R-6.
Each row gives the failing case, its severity, the fix (or the reason there is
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
     - A started packet is detached from its queue at the start, so queue
       registers and eviction walks never name a freed cell. Runs do not span
       packets in the present RTL.
     - ``dr1``
   * - DR-2
     - A commit splices after a tail that an eviction is unlinking.
     - high
     - One owner of head and tail state (link memory) with a per-queue lock.
       A commit waits while one packet of its queue is walked.
     - ``dr2``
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
     - The whole packet is debited at its report, the surplus is computed
       against the ledger at once and credited when its cells are free.
     - ``dr4``
   * - DR-5
     - Two frees to one chunk, or a free and a pop, read the same old mask.
     - high
     - Read-modify-write pipeline with forwarding of in-flight mask writes.
     - ``dr5``, unit ``tb_free_cells``, formal ``free_cells``
   * - DR-6
     - One walk at a time cannot sustain 1.68 claims per cycle on different
       queues.
     - high
     - Four walks on four queues. Not built yet: the present engine has one
       walk.
     - Listed in the known issues.
   * - DR-7
     - Two event lanes cannot report four evicted packets per cycle.
     - high
     - Four event lanes at the ports. The present engine uses lane 0.
     - Listed in the known issues.
   * - DR-8
     - Four dependent decisions with an 8-way maximum take about 40 ns.
     - high
     - Only the free budget and claim ledger close in one cycle. Not built
       yet: the present admission decides in one long cycle.
     - ``make synth`` shows the loop at -25.4 ns. Listed in the known
       issues.
   * - DR-9
     - Victim candidates corrected only for same-cycle arrivals pick a wrong
       port when ports are near equal.
     - medium
     - The present admission uses exact port lengths, and the priority
       inversion count includes wrong victim ports.
     - ``equal_ports``, model statistics in ``random``
   * - DR-10
     - The chunk mask in single-port macros gives 8 accesses per cycle
       against 32.
     - medium
     - 1R1W storage with frees by run. Banking to 16 is not built yet.
     - Listed in the known issues.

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
     - Started packets are detached, so the head run is never partly
       dequeued and every address in a queue is live. The walk compares live
       run addresses only.
     - ``r1_same_queue_reuse``, ``dr1``
   * - R-2
     - Commits held for a whole stream of claims on one queue fill a pipe's
       commit store, and the pipe, the walk and the commit wait on each other.
     - high
     - The lock is released at each packet boundary, and evicted cells go to
       the free list, so a walk never waits for a pipe.
     - ``r2_claim_stream``, ``dr2``
   * - R-3
     - One hot queue served by one walk reading two runs per cycle cannot
       level 51,800 one-cell runs at 3.36 cells per cycle.
     - high
     - Not built yet. The rule is in the design notes and the case is in the
       test plan for the full-rate engine.
     - Listed in the known issues.
   * - R-4
     - Claims in cells ignore the rest of the evicted packet, so seven
       arrivals each claim a cell of a different 72-cell packet where one
       eviction suffices.
     - high
     - Still open. The surplus returns only after the walk.
     - ``r4_surplus_reuse`` fails (eight evictions where one suffices).
       Listed in the known issues.
   * - R-5
     - Target 3 counts only wrong classes, hiding wrong victim ports.
     - medium
     - The specification counts any eviction the exact state would not
       choose, and the present admission uses exact port lengths.
     - Model statistics in ``random``.
   * - R-6
     - A whole-packet eviction takes a reserved class far below its
       reservation.
     - medium
     - A reserved class offers only ``len - resv - 71`` cells at most.
     - ``r6_resv_overshoot``, unit ``tb_admit``, model self-test.
