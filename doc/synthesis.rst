Saone-SBM synthesis
===================

The block is synthesized at full size (``NUM_CELLS`` = 65536,
``PUSHOUT`` = 1) for the ASAP7 platform at its slow corner, with one core
clock of 400 MHz (2,500 ps). ``make synth`` builds it unit by unit: each of
the nine units that ``sbm_top`` instantiates is synthesized as a top of its
own, at the block's parameters and with the constraints of
``syn/sbm_top.sdc``, one unit after the other. Arrays above 4,096 bits are
built from the platform's RAM macros inside the RAM wrappers, and every
smaller array stays in flops. The netlist and reports of each unit are
written under ``build/synth/UNIT/``, and ``build/synth/summary.rpt`` lists the
figures of all units. The target fails if a unit fails or leaves a report
missing. The tool commands behind it are described in ``tools/README.rst``.

Units
-----

``sbm_top`` holds only the instances of the units and the wires between them,
so the nine units together hold all of its logic, registers and macros.

============== ================== =========================================
Unit           Module             Parameters
============== ================== =========================================
``occupancy``  ``sbm_occupancy``  ``NUM_CELLS`` 65536, ``PUSHOUT`` 1
``admit``      ``sbm_admit``      ``NUM_CELLS`` 65536, ``PUSHOUT`` 1,
                                  ``READ_LATENCY`` 4
``link_mem``   ``sbm_link_mem``   ``NUM_CELLS`` 65536
``free_cells`` ``sbm_free_cells`` ``NUM_CELLS`` 65536
``addr_tree``  ``sbm_addr_tree``  ``NUM_CELLS`` 65536
``dequeue``    ``sbm_dequeue``    ``NUM_CELLS`` 65536, ``READ_LATENCY`` 4
``pushout``    ``sbm_pushout``    ``NUM_CELLS`` 65536
``csr``        ``sbm_csr``        ``NUM_CELLS`` 65536, ``PUSHOUT`` 1,
                                  ``READ_LATENCY`` 4
``stats``      ``sbm_stats``      ``NUM_CELLS`` 65536
============== ================== =========================================

The whole block is not built in one run because that run does not fit beside
the other work of the build machine. Built by ``make synth-flat``, it grew to
9.9 GB resident in the mapping step and was ended by the machine's memory
limit after 17 minutes, as two earlier attempts were. The largest unit
(``admit``) peaked at 3,769 MB in the ``make synth`` run below.
``make synth-flat`` still builds the whole block in one run, into
``build/synth_flat/``, on a machine with the memory to spare.

No large array is built from flops (see the RAM mapping below), so the size of
the run comes from logic. By the synthesis tool's own count in the
``make synth-flat`` run, 32 % of the gates are in ``occupancy``, most of them
in the 64 shifters of the tracked lists (``sbm_occupancy.v`` lines 365 and
366), and 11 % in the 32 reads of the window first cells in ``admit``
(``sbm_admit.v`` line 281).

Building the units apart changes three things against the whole block:

* A path between two units is timed in two halves, each against the 500 ps
  port budget of the constraints for the far side. A path whose far side takes
  longer is not seen, and one whose far side is shorter is shown too late.
* Logic is not optimized across unit borders. Outputs that no other unit reads
  stay, together with the logic behind them.
* The synthesis tool aims each unit at the clock on its own. A unit that misses
  the clock by far no longer relaxes the timing of the others, so the slack of
  every unit that is not on the decision loop is measured at 2,500 ps.

RAM mapping
-----------

``sbm_ram_sp`` and ``sbm_ram_1r1w`` choose their build from ``WIDTH`` and
``DEPTH`` at elaboration. At or below 4,096 bits the array is a behavioural
register array. Above it the array is tiled from macros in rows (depth) and
columns (width), and the address bits above the macro depth select the row.

The single-port macros have no write mask, so columns are written with whole
words and the unused top bits of the last column are written as zero. A
single-port wrapper uses ``fakeram7_2048x39`` when it is deeper than 256
words and ``fakeram7_256x32`` otherwise.

The one-read one-write wrapper uses ``fakeregfile_128x64``, which has a bit
write mask. Narrow entries are packed into the 64-bit macro word (the largest
power of two of entries that fits), the write data is copied to every lane and
the mask enables only the addressed lane. The chunk masks (16384 x 5 bits)
would take 81,920 flops and a 16384-way read multiplexer as registers, so they
are held in 16 macros with eight entries a word instead.

Read data leave the macros one cycle after the read and pass through a row
select (and a lane select in the one-read one-write wrapper), both AND-OR
trees steered by one-hot registers of the read. The macro outputs are not
defined after a write or an idle cycle, so each wrapper holds the last read
word in a register and shows it until the next read. The wrappers keep the
behaviour of the register arrays exactly: read latency 1, read data held
between reads, and the old contents on a read of the address being written.

============== ====================================== ============ ============== ====================== ======
Unit           Instances                              Wrapper      Words x bits   Macro                  Macros
============== ====================================== ============ ============== ====================== ======
``link_mem``   ``u_link_banks.g_bank[*].u_ram``       sbm_ram_sp   16 x 4096 x 54 ``fakeram7_2048x39``   64
``link_mem``   ``u_queues.u_records.g_bank[*].u_ram`` sbm_ram_sp   16 x 4096 x 98 ``fakeram7_2048x39``   96
``free_cells`` ``g_bank[*].u_bank.u_list_ram``        sbm_ram_1r1w 16 x 1024 x 14 ``fakeregfile_128x64`` 32
``free_cells`` ``g_bank[*].u_bank.u_mask_ram``        sbm_ram_1r1w 16 x 1024 x 5  ``fakeregfile_128x64`` 16
============== ====================================== ============ ============== ====================== ======

The first two rows are the run entries and the packet records of the link
memory. Each bank of 4,096 words takes two rows of ``fakeram7_2048x39``. The
second column of each run bank holds bits 39 to 53 of the run entry, the
``prev`` and ``prev2`` fields, which no unit reads. They leave ``link_mem``
through its read port to ``dequeue``, so the unit run keeps those 32 macros
and the netlist of ``link_mem`` holds 160. In the whole block they have no
reader, so 128 would remain.

No array of the link memory or the free-cell manager is built from flops. The
largest memories that stay in flops are the four run buffers of ``pushout``
(128 x 18 bits each) and the head, tail and splice tables of ``link_mem`` (64
x 16 bits each). Of the 88,325 registers of ``occupancy``, 47,104 are the
tracked lists of the 64 queues, which shift as a whole by a variable amount
every cycle, so they are registers by design rather than arrays.

Simulation models
-----------------

The models in ``rtl/models/`` are written from the pin lists of the macros'
LEF and Liberty views. Enables and the write mask are taken as active high.
A read of the word being written returns its old contents, and the read data
are driven unknown after any cycle that is not a read, so that a wrapper that
samples them at another time fails in simulation. The file lists of the design
carry the models, and synthesis leaves them out so that the macros stay
library cells.

Constraints
-----------

The constraints are in ``syn/sbm_top.sdc`` and the settings (top, units,
parameters, libraries, cells not to use) in ``syn/synth.mk``. Every unit is
built with the same file, which names only ``clk``, ``rst_n`` and the unit's
own inputs and outputs, so its port delays apply to the ports of each unit.

==================== ============================================================
Item                 Value
==================== ============================================================
Clock                ``core_clk`` on ``clk``, period 2500 ps
Input delay          500 ps maximum, 50 ps minimum, every input but ``clk``
Output delay         500 ps maximum, 50 ps minimum, every output
Corner               Slow (SS) Liberty of the ASAP7 RVT standard cells, NLDM
Macros               Liberty views of the three macros above (``fakeram7_256x32``
                     is not used at full size)
Cells not used       ``*x1p*_ASAP7*``, ``*xp*_ASAP7*``, ``SDF*``, ``ICG*``
==================== ============================================================

Reset input
-----------

``rst_n`` is timed like every other input, with the same input delays, and
reaches the registers of each unit without a register stage. The table gives
the worst slack of the paths that start at ``rst_n`` in each unit, beside the
unit's worst slack, from one run of ``make synth`` on the present RTL with
the constraints above (``make synth-unit-UNIT`` gives the same for one unit).
The run writes these paths to ``build/synth/UNIT/reset.rpt``, the worst in
full, and ``build/synth/UNIT/reset_endpoints.rpt``, and
``build/synth/summary.rpt`` lists the worst of each unit. Timing is with ideal clocks and wire loads by fan-out, as in the
results below, so the reset net is a buffer tree built by synthesis and not
yet by the router.

============== ============ ================ ============ ================================================
Unit           Worst slack  Worst slack from Endpoints    End of the worst path from ``rst_n``
               (ps)         ``rst_n`` (ps)   from
                                             ``rst_n``
============== ============ ================ ============ ================================================
``occupancy``  -386         444              27,457       ``g_windows.g_queue[63].batch_below_reg[21]``
``admit``      -9,477       1,707            247          ``verdict_class_reg[0]``
``link_mem``   -431         360              4,427        ``u_queues.view_splice_seq_reg[49]``
``free_cells`` 58           993              3,109        ``g_bank[13].u_bank.list_count_reg[0]``
``addr_tree``  431          1,225            493          ``g_pipe[3].u_pipe.beat_length_reg[1]``
``dequeue``    976          976              1,896        ``g_port[7].port_unit.following_count_reg[1]``
``pushout``    286          1,526            704          ``served_reg[0]``
``csr``        524          634              463          ``s_apb_prdata[1]`` (port)
``stats``      311          1,062            6,236        ``read_data_reg[20]``
============== ============ ================ ============ ================================================

No path from ``rst_n`` misses the clock, so the reset is not registered and
adds no latency. The worst of them, in ``link_mem``, ends in the walkers'
copies of the queue registers (``view_splice_seq_reg``) with 360 ps to
spare, and in ``dequeue`` a path from ``rst_n`` is the worst path of the
unit. In ``csr`` the worst runs from the port through the reset gate of the
read data to port ``s_apb_prdata`` and is timed against both port budgets. In ``sbm_top`` ``rst_n`` also gates
``s_desc_ready`` and ``s_deq_ready``, one AND gate from port to port, which
no unit run times.

Results
-------

All figures below were produced by one run of ``make synth`` with
``SYNTH_THREADS=2`` on the present RTL, the nine units one after the other,
and with the address space of each run capped at 14,000 MB. It is the run of
the table under Reset input. Slack is timed with ideal clocks and wire loads
by fan-out, before any repair. The synthesis tool's own estimate of the
layout (wires, clock tree, port buffers) is given after the table. Peak
memory and run time depend on the thread count and on the other work of the
machine.

=============== ============ ================ ========== ========== ========= ============= ========= ======== =========
Unit            Worst slack  Total negative   Failing    Cells      Registers Area (um2)    Macros    Peak     Run time
                (ps)         slack (ps)       endpoints                                               memory   (s)
                                                                                                      (MB)
=============== ============ ================ ========== ========== ========= ============= ========= ======== =========
``occupancy``   -386         -1,003,155       9,606      1,028,826  99,329    143,605       0         6,114    402
``admit``       -9,477       -37,720,368      5,026      630,144    3,467     71,460        0         5,066    346
``link_mem``    -431         -1,832,790       19,740     610,151    49,379    617,712       160       4,052    253
``free_cells``  58           0                0          32,336     4,489     17,494        48        314      12
``addr_tree``   431          0                0          15,204     3,885     2,215         0         157      3
``dequeue``     976          0                0          25,842     6,872     3,988         0         231      5
``pushout``     286          0                0          137,938    23,420    20,160        0         910      37
``csr``         524          0                0          2,853      429       394           0         88       1
``stats``       311          0                0          32,952     6,236     4,172         0         188      4
=============== ============ ================ ========== ========== ========= ============= ========= ======== =========

The nine units hold 2,516,246 cells, 197,506 of them registers, and
881,201 um2, of which 549,826 um2 are the 208 macros and 331,374 um2
standard cells. Without the 32 unread run macros of ``link_mem`` (3,354 um2
each) the block holds 176 macros in 442,503 um2. The run took 1,063 s of
wall time over the nine units.

The tool's layout estimate misses the clock only in ``admit``, by 7,873 ps.
It puts the other units between 41 ps (``free_cells``) and 884 ps
(``dequeue``) inside the clock, also those whose timed slack above is
negative. The timed slack is the one used here.

Earlier runs
~~~~~~~~~~~~

The figures in the rest of this section, and the figures "before" in the
sections that follow, come from runs of earlier RTL: before the timing
changes of ``admit``, ``occupancy``, ``link_mem``, ``pushout``,
``free_cells`` and ``csr``, and for the table below also before the link
builders took a beat a cycle, the dequeue ports held four requests, the
offers lost their window limit and the commits of one queue were spliced
several a cycle. One ``make synth`` run of that RTL, with the same settings
as above, gave:

=============== ============ ================ ========== ========== ========= ============= ========= ======== =========
Unit            Worst slack  Total negative   Failing    Cells      Registers Area (um2)    Macros    Peak     Run time
                (ps)         slack (ps)       endpoints                                               memory   (s)
                                                                                                      (MB)
=============== ============ ================ ========== ========== ========= ============= ========= ======== =========
``occupancy``   -673         -2,070,454       11,519     874,921    88,325    108,932       0         2,566    167
``admit``       -11,491      -44,994,358      4,897      710,304    3,467     80,160        0         4,198    342
``link_mem``    -406         -1,306,765       11,688     415,486    41,376    593,496       160       2,028    105
``free_cells``  -24          -56              6          32,631     4,484     17,507        48        250      11
``addr_tree``   431          0                0          15,204     3,885     2,215         0         122      2
``dequeue``     927          0                0          14,679     3,584     2,145         0         141      2
``pushout``     136          0                0          119,588    21,452    17,246        0         474      19
``csr``         158          0                0          2,003      301       275           0         82       1
``stats``       311          0                0          32,952     6,236     4,172         0         162      3
=============== ============ ================ ========== ========== ========= ============= ========= ======== =========

The nine units held 2,217,768 cells, 173,110 of them registers, and
826,148 um2, of which 549,826 um2 are the 208 macros and 276,322 um2
standard cells. Without the 32 unread run macros of ``link_mem`` (3,354 um2
each) the block held 176 macros in 442,503 um2. The run took 651 s of
wall time over the nine units.

Before that run the constraints declared ``rst_n`` a false path. A run of
``make synth`` on the same RTL with the false path put back
(``SYNTH_SDC`` pointing at a copy of the old constraints) shows what timing
``rst_n`` changed. The paths from ``rst_n`` are not among the worst in any
unit, but the synthesis tool maps the other paths differently once they are
timed. The ready list path of ``free_cells``, from port ``tr_alloc_queue``
through the allocator to ``ready_count_reg`` (34 levels), then missed the
clock by 24 ps, and ``admit`` missed it by 904 ps more.

============== ======================== ==================
Unit           Worst slack, ``rst_n``   Worst slack,
               a false path (ps)        ``rst_n`` timed
                                        (ps)
============== ======================== ==================
``occupancy``  -745                     -673
``admit``      -10,587                  -11,491
``link_mem``   -639                     -406
``free_cells`` 19                       -24
``addr_tree``  446                      431
``dequeue``    861                      927
``pushout``    92                       136
``csr``        163                      158
``stats``      317                      311
============== ======================== ==================

With the false path, every unit but ``csr`` gave the slack of its last run
before (for ``link_mem`` and ``free_cells`` their runs after their last
changes). ``csr`` gave 296 ps before its APB transfer was sampled by a
register of its own, and 163 ps after. Its worst path still runs from port
``s_apb_paddr`` to ``resv_total_next_reg`` (37 levels).

After that run the walkers were changed to count the packets spliced above a claim
from the queue's commit and splice counts instead of comparing commit
numbers. ``make synth-unit-link_mem``, run with the false path still in the constraints, gave -473 ps worst slack (total
-2,971,607 ps), 414,518 cells, 41,440 registers and 594,145 um2. The worst
path is of the same kind, from the queue number of walk 3 into the write
queue of record bank 14 (43 levels). The paths that stay inside a walker
have 15 ps or more to spare, against -53 ps in the run before the change.

The link builders were then changed to take a beat a cycle with two write
ports each, and four commit slots now splice up to four packets a cycle.
``make synth-unit-link_mem`` gave -504 ps worst slack (total -5,916,007 ps),
532,059 cells, 42,055 registers and 609,221 um2. Its worst path runs from
the queue number of walk 3 through the unlink into the head record of a
queue (43 levels). The paths from the walkers through the splices reach the
commit slots at -318 ps, and through the commit picks the builders and
their append FIFOs at -385 ps.

The dequeue read-ahead and the offer rule were merged next, and the commit
slots were then changed to splice several packets of one queue in a cycle as
a chain, with packet records banked by the low cell bits.
``make synth-unit-link_mem`` on the merged RTL before the chains gave
-587 ps worst slack (total -11,560,473 ps), 582,138 cells, 48,419 registers
and 614,583 um2. With the chains it gave -622 ps (total -10,089,333 ps),
595,786 cells, 48,419 registers and 615,717 um2. Both worst paths run from
the queue number of walk 0 through the unlink into the head record of a
queue (50 and 48 levels). The chains add the rank order in which one cycle's
splices reach the tail and head registers.

In the ``make synth`` run of the earlier RTL the tool's layout estimate
missed the clock only in ``admit``, by 10,038 ps, and put the other units
between 17 ps (``pushout``) and 981 ps (``dequeue``) inside the clock.

Push-out engine, free-cell manager and registers
------------------------------------------------

A layout adds wire and clock-tree delay to the slack that synthesis shows,
so these three units were changed to leave margin at full size. Each was
synthesized alone with ``make synth-unit-UNIT SYNTH_THREADS=2``, at the
parameters and with the constraints above, on the RTL before and after the
change. The figures before are those of the earlier RTL of the first table
under Earlier runs, run again as single units. Slack is timed with ideal clocks and wire loads by
fan-out, and the layout estimate is the synthesis tool's own.

============== ====== =========== ========== ========== ======== ========= ========= ========== ===========
Unit           RTL    Worst slack Total neg. Failing    Cells    Registers Area      Layout     Worst slack
                      (ps)        slack (ps) endpoints                     (um2)     estimate   from
                                                                                     (ps)       ``rst_n``
                                                                                                (ps)
============== ====== =========== ========== ========== ======== ========= ========= ========== ===========
``pushout``    before -121        -7,023     144        130,203  21,936    18,568    27         1,367
``pushout``    after  286         0          0          137,938  23,420    20,160    70         1,526
``free_cells`` before -24         -56        6          32,631   4,484     17,507    41         1,004
``free_cells`` after  58          0          0          32,336   4,489     17,494    41         993
``csr``        before 158         0          0          2,003    301       275       235        956
``csr``        after  524         0          0          2,853    429       394       480        634
============== ====== =========== ========== ========== ======== ========= ========= ========== ===========

The worst path between the parts of each unit after the change, from
``build/synth/UNIT/units.rpt``:

============== ====================== =========== ================================================
Unit           Parts                  Slack (ps)  Worst path
============== ====================== =========== ================================================
``pushout``    top to ports           286         ``count_reg`` through the waiting counts and the
                                                  rank picks to ``po_walk_first``
``pushout``    ports to top           323         ``adm_claim_valid`` into the window registers
``pushout``    top to top             362         The window registers through the pick and the
                                                  pop count to the next window
``free_cells`` ports to ports         58          ``tr_alloc_queue`` through the open-chunk lookup
                                                  and the slot chain to ``fc_alloc_grant``
``free_cells`` ports to ``u_alloc``   132         ``tr_alloc_queue`` to ``pending_chunk_reg``
``free_cells`` free buffers to top    232         A free buffer's read pointer through the pop
                                                  hold to ``in_flight_reg``
``free_cells`` ports to top           247         ``tr_alloc_queue`` to ``pops_taken_reg``
``csr``        ports to top           524         ``s_apb_psel`` to ``resv_room_reg``
``csr``        ports to ports         634         ``rst_n`` to ``s_apb_prdata``
============== ====================== =========== ================================================

In ``pushout`` the four oldest claim records moved from a one-hot read of
the FIFO at the start of the dispatch into registers. That read took about
460 ps of every dispatch path. The pop count no longer waits for the picks,
the lane ranks select last, and each window class reads its queue's credit
before the pick, so the credit update follows the pick by one AND-OR and a
subtraction. The paths to the walk command ports are now the worst, because
a walk leaves in the cycle it is issued. A count of each window record's
waiting classes registered a cycle ahead gave 158 ps worst slack, on the
paths from the claim ports into that count, and was not kept.

In ``free_cells`` the ready list's head and count are registered before the
cycle's pops, so the allocator's late pop count ends in ``pops_taken_reg``.
The allocator's own paths from port ``tr_alloc_queue`` still have 58 ps to
``fc_alloc_grant`` and 132 ps to the pending open-chunk writes. They run
from the port through the open-chunk lookup of each pipe and the chain of
the four slots, and the grant goes back to the address tree in the cycle of
the request, against both 500 ps port budgets. They are below the 250 ps
aimed at for the layout. Cutting them needs the request queue from a
register on the free-cell side, which the address tree would have to supply
a cycle early from the two heads its request FIFO can have next. The grant
count itself stays a path from port to port, because a pipe's next request
depends on its grant. Two changes to the lookup alone, an AND-OR of the pending
writes and pending writes in slot order, gave 4 ps and 52 ps worst slack and
were not kept.

In ``csr`` the compare of a reservation write with the capacity takes the
room of the addressed class from a register, so no adder follows the
address decode. Synthesis shares the eight adders of a per-class sum behind
the address multiplexer when the unit meets the clock (it trades spare time
for area), so precomputed sums alone gave the same netlist as before.

Worst paths by unit
-------------------

The table gives the worst path of each unit, and of each further group of
failing endpoints, from the ``make synth`` run of the earlier RTL before
``rst_n`` was timed (Earlier runs). The present slack of each unit is in the
table under Results, and the present worst paths of ``admit``,
``occupancy``, ``link_mem``, ``pushout``, ``free_cells`` and ``csr`` are
given in the sections on their changes. The number of logic
levels counts the cells after the launching register or port, buffers
included. A start or end without a hierarchical name is a register at the
unit's own level or, where marked, a port of the unit. Levels are counted on
the ten worst paths of each unit (``build/synth/UNIT/levels.rpt``), so a group
outside them has none given.

============== ========================================= ============================================= ========== ====== ==========
Unit           Start                                     End                                           Slack (ps) Levels Failing
                                                                                                                         endpoints
============== ========================================= ============================================= ========== ====== ==========
``admit``      ``occ_window_cells[6398]`` (port)         ``dec_port_len[83]`` (port)                   -10,587    252    3,433
``admit``      ``occ_window_cells[6398]`` (port)         ``free_reg[16]``                              -10,564    265    1,462
``occupancy``  ``commit_queue_reg[4]``                   ``g_windows.g_queue[9].track_sum_reg[10]``    -745       36     4,175
``occupancy``  ``report_named_reg[2]``                   ``g_windows.g_queue[59].batch_count_reg[67]`` -598       47
``occupancy``  ``dec_window_pops[210]`` (port)           ``g_windows.g_queue[42].track_reg[7]``        -443              5,885
``occupancy``  ``dq_start_class[0]`` (port)              ``g_windows.g_queue[3].batch_below_reg[9]``   -406              3,288
``occupancy``  ``resv_lag_reg[1]``                       ``port_unused_reg[75]``                       -59               9
``link_mem``   ``g_walk[2].u_walk.queue_reg[0]``         ``u_queues.u_records.g_bank[0]``              -604       64     27,983
                                                         ``.queue_record_reg[4][87]``
``link_mem``   ``g_walk[2].u_walk.queue_reg[0]``         ``g_walk[1].u_walk.newest_next_reg[2]``       -566              68
``free_cells`` ``g_buffer[1].u_buffer.rd_ptr_reg``       ``g_bank[9].u_bank.list_count_reg[10]``       -15        31     2
``free_cells`` ``tr_alloc_queue[21]`` (port)             ``ready_head_reg[4]``                         33         40     0
``csr``        ``s_apb_paddr[4]`` (port)                 ``resv_total_next_reg[17]``                   296        36     0
``pushout``    ``head_select_reg[3]``                    ``po_walk_seq[35]`` (port)                    92         35     0
``stats``      ``stat_queue_reg[11]``                    ``gen_queue[17].admit_count_reg[31]``         317        43     0
``addr_tree``  ``g_pipe[2].u_pipe.u_request_fifo``       ``g_pipe[2].u_pipe.u_request_fifo``           446        24     0
               ``.rd_ptr_reg[2]``                        ``.store_reg[11][0]``
``dequeue``    ``fc_dq_free_ready[7]`` (port)            ``g_port[7].port_unit.free_queue``            861        11     0
                                                         ``.store_reg[1][0]``
============== ========================================= ============================================= ========== ====== ==========

The failing endpoints are counted by the parts in which their worst path
starts and ends, and those of ``occupancy`` that start at a port by the port.
The two register-to-window rows of ``occupancy`` are one such group, with 391
ends in the tracked lists and 3,784 in the named batches. The first
``link_mem`` row counts the ends in the queue registers and record banks
reached from walks 2 and 0 (27,712 and 271), and the second the ends in the
four walks reached from walk 2 (17 in each). The second ``free_cells`` row is
the path that set the unit's worst slack in the previous full run. The ten
worst paths of each unit in full are in ``build/synth/UNIT/paths.rpt``, and
the worst path between each pair of its parts in
``build/synth/UNIT/units.rpt``.

The netlist keeps no source locations, so the logic on each path below is
read from its start, its end and the RTL between them. Lines are those of the
file named before them in the same row.

============================ =================================================================
Path                         Logic, from start to end
============================ =================================================================
``admit``, port lengths      Window sums of each queue (``sbm_admit_loop.v`` 85-108), their
                             raised copies (112-117) and the window ends after the starts
                             (124-160), then the four steps in a chain (``g_step``, 244-372).
                             Each step (``sbm_admit_step.v``) computes the queue stops and
                             ends (128-177), the victim port (181-213), the class selection
                             (227-273), the port gains, marks and offer totals (278-345), the
                             class covers (361-451) and the verdict with the changes for the
                             next step (474-577). The port lengths after the cycle are added
                             last (``sbm_admit_loop.v`` 380-431).
``admit``, free budget       The same chain to the spent cells and surplus of the last step
                             (``sbm_admit_loop.v`` 390-391), then ``free_next``
                             (``sbm_admit.v`` 441-448).
``occupancy``, tracked sum   ``commit_queue_reg`` (``sbm_occupancy.v`` 133) is compared with
                             the queue (350), the pushed cells are summed (353), the full-list
                             test selects the fallen total (378-383) and ``track_sum_next``
                             (385) is written to ``track_sum_reg`` (435).
``occupancy``, named batches ``report_named_reg`` (154) is counted for the queue (469-473),
                             the reports retire the oldest batches in a chain (489-496), the
                             empty batches are compacted (497-502) and the pops of the cycle
                             are placed (504-517) before ``batch_count_reg`` (525).
``occupancy``, pop counts    Port ``dec_window_pops`` sets the shift (363) by which the
                             tracked list moves (365), the pushes go on top (367-374) and the
                             result is written to ``track_reg`` (446).
``occupancy``, start classes Port ``dq_start_class`` enters the start grant (195-220) and
                             ``start_here`` (278), which reduce the cells below each batch
                             (474-487) before ``batch_below_reg`` (526).
``occupancy``, reservation   ``resv_lag_reg`` (650) gives the unused share of each queue and
                             its port sum (623-633), written to ``port_unused_reg`` (651).
``link_mem``, unlink         ``queue_reg`` of walk 2 (``sbm_link_walk.v`` 427) reads its
                             queue's tail cell (``sbm_link_queues.v`` 387), which is compared
                             with ``newest_next_reg`` for the unlink request
                             (``sbm_link_walk.v`` 253-254, 479). The unlink arbiter
                             (``sbm_link_mem.v`` 458-465) grants it and the granted walk's
                             fields are selected (476-495). The head cell of
                             ``unlink_queue`` is read out of 64 (``sbm_link_queues.v`` 185)
                             and compared with the predecessor (190), which sets the
                             predecessor's record and write (192-198). Each record bank
                             decodes the bank and slot of the write (``sbm_link_records.v``
                             110-113, 186-196) into ``queue_record_reg`` (217-219). The ends
                             in ``head_record_reg`` (-579 ps, 55 levels) take the new head
                             record instead (``sbm_link_queues.v`` 207-225, 333).
``link_mem``, walks          The same start reaches ``unlink_queue``, which is compared with
                             the splice queue (``sbm_link_queues.v`` 228) and selects the
                             state before the splice (237-257) and the snoop (394). Each walk
                             compares the snoop with its queue (``sbm_link_walk.v`` 173-174)
                             to update ``newest_next_reg`` (267, 441).
``free_cells``, pop hold     ``rd_ptr_reg`` of the free buffer of dequeue port 1
                             (``sbm_fifo.v`` 50) reads its head run (33), whose bank
                             (``sbm_free_cells.v`` 197) sets ``pop_hold`` for the source that
                             ranks first two cycles later (241-249). The hold takes the bank
                             out of the pop pick of its group (103-112), and the pop read
                             decrements ``list_count_reg`` (``sbm_free_cells_bank.v`` 145).
``free_cells``, ready list   Port ``tr_alloc_queue`` enters the allocator
                             (``sbm_free_cells_alloc.v`` 115), whose ``pops_taken`` (310)
                             selects the new head of the ready list (``sbm_free_cells.v``
                             355-365) for ``ready_head_reg`` (383).
``csr``                      Port ``s_apb_paddr`` gives the register index
                             (``sbm_csr.v`` 114), which reads the old reservation (139) for
                             the total after the write (150-151), registered in the setup
                             cycle in ``resv_total_next_reg`` (207).
``pushout``                  ``head_select_reg`` (``sbm_pushout.v`` 161) reads the window of
                             the four oldest records (185-199), which sets the pending and
                             blocked classes (231-250), their picks and ranks (263-278), the
                             lane issue (285-303) and the issued fields (308-316) that leave
                             on ``po_walk_seq`` (414).
``stats``                    ``stat_queue_reg`` (``sbm_stats.v`` 82) is compared with every
                             queue and the hits are counted (46-57, 91), then added to the
                             32-bit ``admit_count_reg`` (104).
``addr_tree``                ``rd_ptr_reg`` of the request FIFO (``sbm_fifo.v`` 50) reads its
                             head (33), whose cells less those granted (``sbm_tree_pipe.v``
                             96) decide the last grant and the pop (113-117). The pop allows
                             a push into a full FIFO (``sbm_fifo.v`` 27), which writes
                             ``store_reg`` (58).
``dequeue``                  Port ``fc_dq_free_ready`` forms the free handshake
                             (``sbm_dequeue_port.v`` 155), which pops the free queue (510)
                             and so allows a push into it when full (``sbm_fifo.v`` 27,
                             58).
============================ =================================================================

Timing is not met
-----------------

In the present run the clock of 2,500 ps is missed in three units
(``admit``, ``link_mem`` and ``occupancy``), and by far only on the decision
loop. The entries below were written on the runs of the earlier RTL, in which
four units missed it: their slacks are those of the first table under Earlier
runs and their levels those of the path table above. The present slack of
each unit is in the table under Results, and the changes made since are
described with their runs in the sections that follow.

``admit``, the decision loop (-11,491 ps)
   The path enters at the window cell counts of ``occupancy`` and runs through
   the four decisions of a cycle, which are chained, to the queue and port
   lengths that ``admit`` returns to ``occupancy`` and to ``free_reg``, in 252
   to 265 levels. The specification chains the four decisions in one cycle,
   each on the state left by the one before, so the chain cannot be
   pipelined without changing the verdicts at the ports. The restructured
   steps below shorten it (-9,477 ps in the unit), and it still misses the
   clock. In the block the loop's outputs go on through the window update of
   ``occupancy`` (the paths from the pop counts below), so the whole path is
   longer than either unit shows.

``occupancy``, tracked lists (-673 ps) and named batches (-524 ps)
   A commit's queue number is compared with every queue, and the matching
   queue adds the commit's cells to its tracked sum, less the popped and
   started cells, in the same cycle (``track_sum_reg``). Registering the
   per-queue match and the pushed cells one stage earlier, at the commit
   register, takes the compare and the adder chain apart. The named batches
   take the reported claims off the oldest batches in a chain over all
   batches and then compact them (``batch_count_reg``). A per-queue count of
   reports registered a cycle ahead would start that chain from a register.
   The paths from the pop counts (-395 ps) start at the end of the decision
   loop in ``admit``, so they are part of the loop's path in the block and
   are mended with it. The paths from the start classes (-453 ps) are timed
   against the 500 ps port budget and pass the start grant before the batch
   update.

``link_mem``, unlink of an evicted span (-406 ps)
   The path starts at a walk's queue number and ends at the write queue of a
   record bank or at a head record, which is the unlink of an evicted span.
   The queue number selects that queue's tail cell for the walk's unlink
   request, passes the arbiter of the four walks, reads that queue's head
   cell and record out of 64, the predecessor is compared with the head, and
   the predecessor's record is queued for its bank or the new head record is
   written back (64 levels). Registering the granted unlink request with the
   head and tail it reads, one cycle before the update, would cut the path
   between the read and the write. Since a walk starts from the head or tail
   registers in its queue check, the walks' own paths from the queue number
   through those registers miss too (-217 ps).

``free_cells``, ready list (-24 ps)
   Port ``tr_alloc_queue`` enters the allocator, whose ``pops_taken`` selected
   the new head and count of the ready list (``ready_head_reg``,
   ``ready_count_reg``, 34 levels, six endpoints). The path is timed against
   the 500 ps port budget. It met the clock by 33 ps while ``rst_n`` was a
   false path. The head and count are now registered before the pops, and
   the unit meets the clock by 58 ps (see the section on the push-out engine,
   free-cell manager and registers above). The pop hold path, which missed
   by 15 ps before the new chunk count was selected from precomputed values,
   meets the clock.

``csr`` met the clock once the compare of a reservation write with the buffer
size moved to the completing cycle, from the sum registered the cycle before
(-24 ps before, +296 ps after, 158 ps in the earlier ``make synth`` run). It now compares
the merged value with a room register of the class in the sampling cycle
(524 ps, see above). The tracked lists and named batches of
``occupancy`` were pipelined in a trial: its register paths then met the clock
or missed by 91 ps, but the unit's worst slack fell to -823 ps, with twice
the failing endpoints on the paths from the decision's pop counts, so the
change was not kept.

The decision loop alone
-----------------------

``make synth-loop`` synthesizes the decision loop alone at full size, inside a
wrapper (``syn/sbm_admit_loop_timed.v``) that registers every input and
output, with the constraints of ``syn/loop.sdc``. The loop is then timed from
register to register, without the port budgets of the ``admit`` unit. The
table gives one run of ``make synth-loop`` with ``SYNTH_THREADS=2`` on each
of three loops: the chained loop before the restructure, the loop with window
stops by compares alone, and the present loop with per-port marks and the
late surplus as well (see Restructured steps).

====================== ========================== ========================== ==========================
Figure                 Before                     Stops by compares          Present loop
====================== ========================== ========================== ==========================
Worst setup slack      -9,737 ps, 272 levels      -9,883 ps, 238 levels      -8,584 ps, 233 levels
Total negative slack   -32,929,240 ps             -34,165,052 ps             -29,688,144 ps
Layout estimate        clock missed by 8,184 ps   clock missed by 7,412 ps   clock missed by 7,088 ps
Cells                  705,340                    559,350                    575,024
Area                   82,804 um2                 65,635 um2                 66,743 um2
====================== ========================== ========================== ==========================

Each loop has 14,014 registers, those of the wrapper. The worst path of the
present loop runs from the window cell counts (``in_reg[7126]``) through the
window sums and the four steps to a queue length after the cycle
(``out_reg[220]``). The first change took 34 levels and a fifth of the area
out of the loop, but its worst slack was 146 ps below the loop before. The
synthesis tool reports the clock as out of reach (FLOW-042) and then aims at
what is in reach, so the slack of a loop that misses by far moves with small
changes of the netlist. The layout estimate and the levels fell with each
change.

Earlier, a version that summed the beyond cells of a queue from step to step,
inside the chain of the four steps, missed by 541 ps more than the loop before
offers stopped depending on outstanding claims (-10,612 ps against
-10,071 ps). Summing them after the steps, from the claims' own outputs, is
kept.

Restructured steps
------------------

Two changes to the steps shortened the chain, each exact on every decision
(the decision-path testbenches compare every verdict, claim and state change
with the reference model).

* Window stops by compares. A queue's offer stops at the first live window
  entry whose sum reaches the queue's top (base plus 72) or limit (base plus
  ``least``), both carried from step to step and unchanged by a claim of
  whole packets. The class covers stop at the first entry whose sum reaches
  the class's mark, one sum of the deficit, the class's base and the ends
  and bases of the allowed classes below. This removed the two sums of every
  window entry of every queue in every step (40 % of the gates of the loop
  by the synthesis tool's count).
* Per-port marks and a late surplus. The gains, rests, marks and offer
  totals are formed for every port while the victim port is searched, and
  the victim's are selected one-hot afterwards, so the victim search no
  longer precedes the class sums. A step passes its surplus and victim port
  to the next step apart from its spent cells and port changes, and the next
  step adds the surplus as the last term of its free budget and its port
  leads.

Everything in ``admit`` that is not on the chain meets the clock. The table
gives the worst slack by register or port group from one run of
``make synth-unit-admit`` with ``SYNTH_THREADS=2`` on the restructured RTL
(``build/synth/admit/endpoints.rpt``).

=============================================== =========== =================================
Endpoints                                       Worst slack Source of the worst path
                                                (ps)
=============================================== =========== =================================
``free_reg``, ``dec_*``, ``decided_*``          -9,477 to   the decision chain, from the
(5,026 endpoints, all failing)                  -7,382      ports of ``occupancy``
``pre_hold_reg`` (held-back reservations)       448         ``occ_resv_own``, 64-way pick
``report_reg``, ``credit_pipe_reg``             1,255       eviction reports, dequeue credits
``desc_*_reg``, ``s_desc_ready``                1,675       descriptor ports
Verdict and claim record registers, ``adm_*``   1,682       decision registers
=============================================== =========== =================================

The paths from register to register inside the unit have 448 ps to spare,
from a port to a port or register the chain sets the slack. The ``decided_*``
registers hold results of the chain (victim port, named packets, the first
cells read with the victim port and the named offset), so they end on it.

====================== ============================== ==============================
Figure                 ``admit`` before               ``admit`` restructured
====================== ============================== ==============================
Worst setup slack      -11,491 ps, 252 to 265 levels  -9,477 ps, 239 levels
                                                      (``occ_window_cells`` to
                                                      ``free_reg``)
Total negative slack   -44,994,358 ps                 -37,720,368 ps
Failing endpoints      4,897                          5,026
Layout estimate        clock missed by 10,038 ps      clock missed by 7,873 ps
Cells                  710,304, of which 3,467 are    630,144, of which 3,467 are
                       registers                      registers
Area                   80,160 um2                     71,460 um2
Peak memory            4,198 MB                       3,551 MB
====================== ============================== ==============================

The first column is the ``make synth`` run of the earlier RTL (Earlier
runs), the second one run of ``make synth-unit-admit`` with the same
settings, whose figures the present ``make synth`` run repeats.

Occupancy and link memory
-------------------------

``occupancy`` now keeps per-queue report registers, decides the answers to
starts per queue, holds its region entries as running totals and forms the
tracked sum from the list totals. In ``link_mem`` each walker reads its own
copy of its queue's registers, and the slot order of a cycle's splices is
kept from the fills. Each unit was synthesized alone with
``make synth-unit-UNIT SYNTH_THREADS=2`` on the present RTL, and the figures
before are those of a ``make synth`` run of the earlier RTL with the same settings.

============== ====== =========== ============= ========== ========= =========
Unit           RTL    Worst slack Total neg.    Cells      Registers Area
                      (ps)        slack (ps)                         (um2)
============== ====== =========== ============= ========== ========= =========
``occupancy``  before -1,518      -20,866,795   1,124,468  96,637    135,883
``occupancy``  after  -386        -1,003,155    1,028,826  99,329    143,605
``link_mem``   before -586        -10,860,884   591,999    48,419    615,818
``link_mem``   after  -431        -1,832,790    610,151    49,379    617,712
============== ====== =========== ============= ========== ========= =========

The worst paths of ``occupancy`` now start at input ``dec_region_cells`` and
end in the window entries (``g_windows.g_queue[*].below_reg``, 34 levels,
18,337 endpoints from the ports), with the register paths into the windows at
-242 ps. Those of ``link_mem`` start at a walker's state and end in the
forward record registers of the record banks (47 levels), and the paths
inside ``u_queues`` miss by up to 357 ps. Neither unit meets the clock.

