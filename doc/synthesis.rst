Saone-SBM synthesis
===================

The block is synthesized flat at full size (``NUM_CELLS`` = 65536,
``PUSHOUT`` = 1) for the ASAP7 platform at its slow corner, with one core
clock of 400 MHz. Arrays above 4,096 bits are built from the platform's RAM
macros inside the RAM wrappers, and every smaller array stays in flops.
``make synth`` runs the step, writes the netlist and reports under
``build/synth/`` and prints a summary. The tool commands behind the target
are described in ``tools/README.rst``.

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

============================ ============= ================ ======================== ======
Instance                     Wrapper       Words x bits     Macro                    Macros
============================ ============= ================ ======================== ======
``link_mem.u_link_ram``      sbm_ram_sp    65536 x 54       ``fakeram7_2048x39``     32 x 2
``link_mem.u_record_ram``    sbm_ram_sp    65536 x 98       ``fakeram7_2048x39``     32 x 3
``free_cells`` list banks    sbm_ram_1r1w  16 x 1024 x 14   ``fakeregfile_128x64``   32
``free_cells`` mask banks    sbm_ram_1r1w  16 x 1024 x 5    ``fakeregfile_128x64``   16
============================ ============= ================ ======================== ======

The second column of the link RAM holds bits 39 to 53 of the run entry. Run
entries link only the runs of one packet, and no logic reads those bits, so
synthesis removes those 32 macros and the netlist holds 176 macros.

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

The constraints are in ``syn/sbm_top.sdc`` and the settings (top, parameters,
libraries, cells not to use) in ``syn/synth.mk``.

==================== ============================================================
Item                 Value
==================== ============================================================
Clock                ``core_clk`` on ``clk``, period 2500 ps
Input delay          500 ps maximum, 50 ps minimum, every input but ``clk``
Output delay         500 ps maximum, 50 ps minimum, every output
Reset                ``rst_n`` is a false path before placement, because its net
                     is not buffered yet
Standard cells       ASAP7 RVT, slow corner (SS), NLDM
Macros               Liberty views of the three macros above
Cells not used       ``*x1p*_ASAP7*``, ``*xp*_ASAP7*``, ``SDF*``, ``ICG*``
==================== ============================================================

Results
-------

These are the figures that ``make synth`` measured on the design before the
link memory was banked and the occupancy tracker gained its tracked lists.
The run has not been repeated since, so the link memory rows and the area
below are out of date (the tracked lists add about 57,000 um2, measured on
the occupancy tracker alone). Slack is timed with an ideal clock and wire loads by fan-out. The
estimate of the layout that synthesis also makes (wires, clock tree, port
buffers) puts the miss at 10,185 ps.

========================== ==================
Figure                     Value
========================== ==================
Worst setup slack          -12,181 ps
Total negative slack       -432,340,978 ps
Cells, macros included     1,465,336
Registers                  96,266
Area, total                618,905 um2
Area of macros             442,503 um2
Area of standard cells     176,402 um2
Macros                     176 (128 ``fakeram7_2048x39``, 48 ``fakeregfile_128x64``)
========================== ==================

The decision loop misses the clock by about four periods. Synthesis then
aims at the reachable period for the whole clock rather than 2500 ps, so
every other slack below is pessimistic and must be measured again once the
loop meets the clock.

The loop is also synthesized alone by ``make synth-loop``, inside a wrapper
(``syn/sbm_admit_loop_timed.v``) that registers every input and output, with
the constraints of ``syn/loop.sdc``. Its worst slack is -10,071 ps (the
layout estimate -8,317 ps), with 603,445 cells, 13,950 of them the
wrapper's registers, and 69,095 um2.

Three loop structures were synthesized this way before the present one was
kept. A plain chain of four exact decisions missed by 18,313 ps. Partial
carry-select structures were then tried on top of the present loop:

=============================================== ============ =========== =========
Structure                                       Slack (ps)   Area (um2)  Cells
=============================================== ============ =========== =========
Present loop (narrow changes between arrivals)  -10,071      69,095      603,445
Covers of all 64 queues in every step, the      -11,488      97,136      856,638
victim port only selecting
Window sums from running totals kept by         -10,358      76,753      668,215
occupancy, no adder tree in the loop
Offer test per window position precomputed      -9,946       93,615      787,288
per queue, each step selecting a row
The last two together                           -9,330       104,339     890,872
=============================================== ============ =========== =========

The best of them gains 0.7 ns for half again the loop's area, and two
versions of the same logic differed by 0.4 ns, so none was kept. The worst
path runs through all four arrivals at 2.5 to 2.9 ns each. A full
carry-select chain must also precompute offers for earlier admissions to the
same queue in the cycle, and its corrections from two cycles back need one
more bit (``SBM_DELTA_W`` 13). It is not built.

Worst paths by unit
-------------------

The table gives the worst path between each pair of units that has negative
slack, and the number of endpoints whose worst path runs between them.
``ports`` are the block's ports.

============= ============= ============ ========= ===============================================
From          To            Slack (ps)   Endpoints Worst path
============= ============= ============ ========= ===============================================
occupancy     occupancy     -12,181      35,357    a window entry, through the decision loop, to
                                                   a named-batch register of another queue
occupancy     admit         -11,904      1,206     a window entry, through the loop, to ``free_reg``
addr_tree     addr_tree     -3,551       2,577     request FIFO read pointer to a request FIFO entry
addr_tree     free_cells    -2,821       219       request FIFO read pointer to ``ready_head_reg``
link_mem      link_mem      -2,556       10,641    ``detach_read_reg`` to a head record register
============= ============= ============ ========= ===============================================

All other unit pairs meet the clock in this run. The full list is in
``build/synth/units.rpt``, and the ten worst paths in detail are in
``build/synth/paths.rpt``.
