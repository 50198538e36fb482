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
the other work of the build machine. It grew to 9.9 GB resident in the mapping
step and was ended by the machine's memory limit after 17 minutes, as two
earlier attempts were. The largest unit (``admit``) takes 6.0 GB.
``make synth-flat`` still builds the whole block in one run, into
``build/synth_flat/``, on a machine with the memory to spare.

No large array is built from flops (see the RAM mapping below), so the size of
the run comes from logic. By the synthesis tool's own count in the whole-block run, 32 % of the
gates are in ``occupancy``, most of them in the 64 shifters of the tracked
lists (``sbm_occupancy.v`` lines 365 and 366), and 11 % in the 32 reads of the
window first cells in ``admit`` (``sbm_admit.v`` line 281).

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
Reset                ``rst_n`` is a false path before placement, because its net
                     is not buffered yet
Corner               Slow (SS) Liberty of the ASAP7 RVT standard cells, NLDM
Macros               Liberty views of the three macros above (``fakeram7_256x32``
                     is not used at full size)
Cells not used       ``*x1p*_ASAP7*``, ``*xp*_ASAP7*``, ``SDF*``, ``ICG*``
==================== ============================================================

Results
-------

All figures below were produced by one run of ``make synth`` (``JOBS=4``),
with the address space of each run capped at 14,000 MB. Slack is timed with
ideal clocks and wire loads by fan-out, before any repair. The synthesis
tool's own estimate of the layout (wires, clock tree, port buffers) is given
after the table. Three rows were measured again after their units changed, one
unit at a time with the same cap: ``link_mem`` (faster walks) by
``make synth-unit-link_mem``, ``pushout`` (several walks issued a cycle) by
``make synth-unit-pushout`` and ``csr`` (reservation compare moved to the
access cycle) by ``make synth-unit-csr``. The totals and the layout estimates
below are those of the ``make synth`` run.

=============== ============ ================ ========== ========== ========= ============= ========= ======== =========
Unit            Worst slack  Total negative   Failing    Cells      Registers Area (um2)    Macros    Peak     Run time
                (ps)         slack (ps)       endpoints                                               memory   (s)
                                                                                                      (MB)
=============== ============ ================ ========== ========== ========= ============= ========= ======== =========
``occupancy``   -745         -2,359,141       13,357     875,402    88,325    109,112       0         3,276    325
``admit``       -10,587      -41,360,510      4,895      716,620    3,467     81,120        0         6,048    531
``link_mem``    -604         -8,772,938       28,051     360,644    41,378    586,207       160       3,039    229
``free_cells``  -130         -534             10         31,603     4,427     17,408        48        250      17
``addr_tree``   446          0                0          15,222     3,885     2,216         0         139      4
``dequeue``     861          0                0          14,702     3,584     2,144         0         166      4
``pushout``     92           0                0          118,298    21,452    17,163        0         481      49
``csr``         296          0                0          2,027      300       276           0         82       1
``stats``       317          0                0          34,047     6,236     4,198         0         195      5
=============== ============ ================ ========== ========== ========= ============= ========= ======== =========

The nine units hold 2,126,668 cells, 172,750 of them registers, and
814,723 um2, of which 549,826 um2 are the 208 macros and 264,897 um2
standard cells. Without the 32 unread run macros of ``link_mem`` (3,354 um2
each) the block holds 176 macros in 442,503 um2. The run took 1,055 s of
wall time over the nine units.

The tool's layout estimate misses the clock only in ``admit``, by 9,391 ps.
It puts the other units between 12 ps (``pushout``) and 1,051 ps
(``dequeue``) inside the clock, also those whose timed slack above is
negative. The timed slack is the one used here.

Worst paths by unit
-------------------

The table gives the worst path of each unit, and of each further group of
failing endpoints, with the number of logic levels (cells after the
launching register or port, buffers included). A start or end without a
hierarchical name is a register at the unit's own level or, where marked, a
port of the unit. Levels are counted on the ten worst paths of each unit
(``build/synth/UNIT/levels.rpt``), so a group outside them has none given.

============== ========================================= ============================================= ========== ====== ==========
Unit           Start                                     End                                           Slack (ps) Levels Failing
                                                                                                                         endpoints
============== ========================================= ============================================= ========== ====== ==========
``admit``      ``occ_window_cells[6398]`` (port)         ``dec_port_len[83]`` (port)                   -10,587    252    3,433
``admit``      ``occ_window_cells[6398]`` (port)         ``free_reg[16]``                              -10,564    265    1,462
``occupancy``  ``commit_queue_reg[4]``                   ``g_windows.g_queue[9].track_sum_reg[10]``    -745       36     4,175
``occupancy``  ``report_named_reg[2]``                   ``g_windows.g_queue[59].batch_count_reg[67]`` -598       47
``occupancy``  ``dec_window_pops[210]`` (port)           ``g_windows.g_queue[42].track_reg[7]``        -443              9,173
``occupancy``  ``resv_lag_reg[1]``                       ``port_unused_reg[75]``                       -59               9
``link_mem``   ``g_walk[2].u_walk.queue_reg[0]``         ``u_queues.u_records.g_bank[0]``              -604       64     34,016
                                                         ``.queue_record_reg[4][87]``
``link_mem``   ``g_walk[2].u_walk.queue_reg[0]``         ``g_walk[*].u_walk`` registers                -566              472
``free_cells`` ``tr_alloc_queue[5]`` (port)              ``ready_head_reg[4]``                         -130       44     10
``csr``        ``s_apb_paddr[4]`` (port)                 ``resv_total_next_reg[17]``                   296        36     0
``pushout``    ``head_select_reg[3]``                    ``po_walk_seq[35]`` (port)                    92         35     0
``stats``      ``stat_queue_reg[11]``                    ``gen_queue[17].admit_count_reg[31]``         317        43     0
``addr_tree``  ``g_pipe[2].u_pipe.u_request_fifo``       ``g_pipe[2].u_pipe.u_request_fifo``           446        24     0
               ``.rd_ptr_reg[2]``                        ``.store_reg[11][0]``
``dequeue``    ``fc_dq_free_ready[7]`` (port)            ``g_port[7].port_unit.free_queue``            861        11     0
                                                         ``.store_reg[1][0]``
============== ========================================= ============================================= ========== ====== ==========

The failing endpoints are counted by the parts in which their worst path
starts and ends. The two register-to-window rows of ``occupancy`` are one such
group. The first ``link_mem`` row counts the ends in the head and record
banks reached from walks 2 and 0 (33,215 and 801), and the second the ends in
the four walks reached from walk 2 (46, 319, 54 and 53). The ten worst paths of each unit in full are in
``build/synth/UNIT/paths.rpt``,
and the worst path between each pair of its parts in
``build/synth/UNIT/units.rpt``.

Timing is not met
-----------------

The clock of 2,500 ps is missed in four units, and by far only on the
decision loop. The changes below would pipeline the failing paths.

``admit``, the decision loop (-10,587 ps)
   The path enters at the window cell counts of ``occupancy`` and runs through
   the four decisions of a cycle, which are chained, to the queue and port
   lengths that ``admit`` returns to ``occupancy`` and to ``free_reg``, in 252
   to 265 levels. It needs the carry-select loop of the architecture, in which
   each arrival is decided for every outcome of the earlier arrivals of its
   cycle, including earlier admissions to its own queue, and one of the
   results is selected at the end. Its corrections from two cycles back need
   one more bit (``SBM_DELTA_W`` 13). This loop is not built. In the block the
   loop's outputs go on through the window update of ``occupancy`` (the
   ports-to-window group below), so the whole path is longer than either unit
   shows.

``occupancy``, tracked lists (-745 ps) and named batches (-598 ps)
   A commit's queue number is compared with every queue, and the matching
   queue adds the commit's cells to its tracked sum, less the popped and
   started cells, in the same cycle (``track_sum_reg``). Registering the
   per-queue match and the pushed cells one stage earlier, at the commit
   register, takes the compare and the adder chain apart. The named batches
   take the reported claims off the oldest batches in a chain over all
   batches and then compact them (``batch_count_reg``). A per-queue count of
   reports registered a cycle ahead would start that chain from a register.
   The ports-to-window group (-443 ps) starts at the pop counts of the
   decision. In the block these are the end of the decision loop in
   ``admit``, so that group is part of the loop's path and is mended with it.

``link_mem``, unlink of an evicted span (-604 ps)
   The path starts at a walk's queue number and ends at a head record or at
   the write queue of a record bank, which is the unlink of an evicted span. The queue number passes the arbiter of
   the four walks, reads that queue's head cell and record out of 64, the
   predecessor is compared with the head, and the new head record is written
   back to one of the 64 head records (58 levels). Registering the granted unlink request with the
   head and tail it reads, one cycle before the update, would cut the path
   between the read and the write. Since a walk starts from the head or tail
   registers in its queue check, the walks' own paths from the queue number
   through those registers miss too (-566 ps, against -68 ps before).

``csr`` met the clock once the compare of a reservation write with the buffer
size moved to the access cycle, from the sum registered in the setup cycle
(-24 ps before, +296 ps after). The tracked lists and named batches of
``occupancy`` were pipelined in a trial: its register paths then met the clock
or missed by 91 ps, but the unit's worst slack fell to -823 ps, with twice
the failing endpoints on the paths from the decision's pop counts, so the
change was not kept.

``free_cells``, ready list (-130 ps)
   The queue number of an allocation request enters at the port and reaches
   the head and count of the ready list (44 levels). It is timed against the
   500 ps port budget. In the block it comes from the read multiplexer of the
   request FIFO in ``addr_tree``, and the path meets the clock if that takes
   less than 370 ps. Registering the request at the input of ``free_cells``
   would remove the dependence.

The decision loop alone
-----------------------

``make synth-loop`` synthesizes the decision loop alone at full size, inside a
wrapper (``syn/sbm_admit_loop_timed.v``) that registers every input and
output, with the constraints of ``syn/loop.sdc``. The loop is then timed from
register to register, without the port budgets of the ``admit`` unit. It was
run once after ``make synth``, with the same settings.

=========================== ==================================================
Figure                      Value
=========================== ==================================================
Worst setup slack           -10,071 ps, ``in_reg[6547]`` to ``out_reg[2260]``,
                            242 levels
Total negative slack        -33,167,906 ps
Layout estimate             clock missed by 8,317 ps
Cells                       603,445, of which 13,950 are the wrapper's registers
Area                        69,095 um2
Peak memory, run time       3,054 MB, 346 s
=========================== ==================================================
