Saone-SBM layout
================

The block is laid out unit by unit, as it is synthesized. ``make pnr`` takes
each of the nine units of ``sbm_top`` as a top of its own through synthesis
and the stock OpenROAD flow (``$FLOW_HOME``, platform ASAP7) to a routed and
timed layout, with one configuration and the constraints of
``syn/sbm_top.sdc`` for every unit. The tool commands behind it are
described in ``tools/README.rst``.

For each unit the target runs three steps:

1. Synthesis at the layout size, with the libraries, cells not to use and
   constraints of ``make synth``, into ``build/pnr/UNIT/synth/``.
2. The flow from that netlist through floorplan, placement, clock tree,
   global and detailed routing to its final report (stage ``6_report``). The
   GDS merge is not run.
3. The checks of the routed design (below), written to
   ``build/pnr/UNIT/results.rpt``.

``make pnr`` runs every unit, then writes the figures of all units to
``build/pnr/summary.rpt`` and fails, naming the units, if any unit misses a
check or has no results. ``make pnr-unit-UNIT`` runs one unit and
``PNR_UNITS="UNIT..."`` restricts the list. ``PNR_JOBS`` units run at once
(default 1) and the flow of each uses ``JOBS`` threads, as synthesis does.
A unit whose flow runs longer than ``PNR_TIMEOUT`` seconds (default 14,400)
fails. The large units need several gigabytes each and should be run alone.

Sizes
-----

A unit is laid out at full size (``NUM_CELLS`` = 65536) when its full-size
netlist holds about 200,000 cells or fewer, and at 4,096 cells otherwise.
The other parameters are those of ``syn/synth.mk``. The sizes are set in
``syn/layout.mk``.

============== ================== ============= =====================================
Unit           Module             ``NUM_CELLS`` Other parameters
============== ================== ============= =====================================
``occupancy``  ``sbm_occupancy``  4096          ``PUSHOUT`` 1
``admit``      ``sbm_admit``      4096          ``PUSHOUT`` 1, ``READ_LATENCY`` 4
``link_mem``   ``sbm_link_mem``   4096
``free_cells`` ``sbm_free_cells`` 65536
``addr_tree``  ``sbm_addr_tree``  65536
``dequeue``    ``sbm_dequeue``    65536         ``READ_LATENCY`` 4
``pushout``    ``sbm_pushout``    65536
``csr``        ``sbm_csr``        65536         ``PUSHOUT`` 1, ``READ_LATENCY`` 4
``stats``      ``sbm_stats``      65536
============== ================== ============= =====================================

Note that the reduced size shrinks the buffer, the cell addresses and the
RAM macros, but not the per-queue logic. The three units keep most of their
gates at 4,096 cells, because their size comes from the 64 queues, the four
walks and the four decisions a cycle, so a smaller size would not bring them
near 200,000 cells either.

============== ============================ ============================
Unit           Cells in synthesis, 4,096    Cells in synthesis, full size
============== ============================ ============================
``occupancy``  913,324                      875,000
``admit``      700,101                      710,000
``link_mem``   487,126, with 80 macros of   415,000
               ``fakeram7_256x32``
============== ============================ ============================

At 4,096 cells the run and record banks of the link memory are still RAM
macros, of ``fakeram7_256x32`` instead of ``fakeram7_2048x39``. The 4,096-cell
counts of ``occupancy`` and ``admit`` come from ``make synth`` runs with the
reduced parameters, and that of ``link_mem`` from ``make pnr-unit-link_mem``.
The full-size counts are those of the last ``make synth`` run, rounded.

Settings
--------

The configuration is ``syn/layout/config.mk``. Its top, netlist and
constraints are given by make for each unit, and everything else is the
same for all units.

========================== ============================================================
Variable                   Value
========================== ============================================================
``PLATFORM``               ``asap7``, RVT cells, the platform's cells not to use
``SYNTH_NETLIST_FILES``    the netlist of step 1
``SDC_FILE``               ``syn/sbm_top.sdc``, with nothing added
``ADDITIONAL_LEFS``,       ``fakeram7_2048x39``, ``fakeram7_256x32``,
``ADDITIONAL_LIBS``        ``fakeregfile_128x64``
``CORNER``                 ``WC``, for placement and repair
``CORNERS``                ``WC BC``, with ``WC_LIB_FILES`` and ``BC_LIB_FILES`` the
                           platform's SS and FF libraries and the macro libraries
``CORE_UTILIZATION``       40, or lower where the ports need a longer edge
``PLACE_DENSITY_LB_ADDON`` 0.20
``MACRO_PLACE_HALO``       2 2 (um)
``GDS_ALLOW_EMPTY``        ``fake.*``
``PRE_FLOORPLAN_TCL``      ``syn/layout/floorplan.tcl``
========================== ============================================================

The units have from a few hundred to over 28,000 port bits, and at 40 %
utilization the die edge of the smaller units cannot hold their pins at the
pin placer's spacing of two tracks. ``syn/layout/floorplan.tcl`` counts the
ports before the floorplan is made and lowers the utilization until the edge
holds them all, with a tenth of each edge left for the corners. ``csr`` and
``dequeue`` were laid out at 17 % and 20 % for this reason.

The macro libraries have one view only, at 0.7 V and 25 C. The same view
times the macros at both corners, while the standard cells take the SS
(0.63 V, 100 C) and FF (0.77 V, 25 C) libraries of the platform.

No flow variable bounds a repair step. The constraints have no load or
driving cell on the ports, and the flow places a buffer on each port.

Checks
------

The checks run on the final design of the flow (``6_final.odb``) with the
parasitics extracted from its routing (``6_final.spef``) and propagated
clocks. A unit passes only if every check below passes. A missing report, a
figure that cannot be read, a failed flow step or a time-out fails the unit.

=================== =================================================== ============
Check               Source                                              Limit
=================== =================================================== ============
Setup slack, WC     every timed endpoint at the slow corner             0 ps or more
Setup slack, BC     every timed endpoint at the fast corner             0 ps or more
Hold slack, WC      every timed endpoint at the slow corner             0 ps or more
Hold slack, BC      every timed endpoint at the fast corner             0 ps or more
Unrouted nets       signal nets with two or more pins and no wire       0
Wiring faults       opens and dead ends of the wiring, by metal alone   0
Router violations   last count of the detailed route, and its report    0
=================== =================================================== ============

``build/pnr/UNIT/results.rpt`` holds one figure a line, including the total
negative slack and the number of timed endpoints of each corner. The
endpoints of each corner and the five worst paths are in the flow's report
folder, ``build/pnr/UNIT/flow/reports/asap7/UNIT/base/7_*``.

Outputs
-------

============================== ==================================================
Path                           Contents
============================== ==================================================
``build/pnr/UNIT/synth/``      netlist ``sbm_UNIT.v``, the synthesis stages
                               (``stages/``), ``sources.txt``, ``params.txt``
                               and the synthesis reports
``build/pnr/UNIT/final.v``     routed netlist (``6_final.v`` of the flow)
``build/pnr/UNIT/final.odb``   routed design
``build/pnr/UNIT/final.def``   routed design as DEF
``build/pnr/UNIT/results.rpt`` figures and checks of the unit
``build/pnr/summary.rpt``      figures of all units
============================== ==================================================

Results
-------

The figures come from ``make pnr-unit-UNIT`` runs, two units at a time with
``JOBS=2`` (``csr`` alone). ``addr_tree``, ``dequeue`` and ``stats`` were run
on their present RTL. ``pushout`` and ``csr`` were run on both, the first row
before and the second after their last timing changes (the registered claim
window, the reservation room registers), the second rows with
``PNR_CORES`` 2 and 1 beside other work. Slack is in picoseconds after routing, cells
exclude fill, tap and decap cells, and peak memory is the largest process of
the unit.

============= ===== ======= ===== ===== ==== ==== ======== ====== ====== ====== ===== ===== ======
Unit          Size  Cells   Setup Setup Hold Hold Unrouted Wiring Router Die    Time  Peak  Result
                            WC    BC    WC   BC   nets     faults faults (um2)  (s)   (MB)
============= ===== ======= ===== ===== ==== ==== ======== ====== ====== ====== ===== ===== ======
``csr``       65536 3,682   736   1,267 38.8 35.9 0        0      0      1,777  54    266   pass
``csr``       65536 4,515   742   1,313 33.7 30.5 0        0      0      1,778  102   268   pass
``addr_tree`` 65536 16,874  945   1,444 23.3 21.1 0        0      0      5,838  125   409   pass
``dequeue``   65536 38,500  1,121 1,591 50.7 22.3 0        0      0      20,331 214   752   pass
``stats``     65536 34,574  977   1,571 87.9 40.0 0        0      0      10,843 198   596   pass
``pushout``   65536 185,764 52.1  1,004 74.3 33.1 0        0      0      47,286 1,506 2,608 pass
``pushout``   65536 188,446 190   1,067 73.6 31.0 0        0      0      51,301 748   2,770 pass
============= ===== ======= ===== ===== ==== ==== ======== ====== ====== ====== ===== ===== ======

None of these units has a macro, and their total negative slack is zero at
both corners. The worst setup path of the present ``pushout`` runs from
``count_reg[3]`` to port ``po_walk_seq[60]`` at the slow corner.

Not yet passing or not run
--------------------------

``free_cells`` (48 macros of ``fakeregfile_128x64``) was placed and routed
but did not finish: the detailed route left 3,004 violations after its
sixth pass, nearly all spacing faults on M4 between the wires to the macro
pins and the macro's M4 obstruction, which starts 0.1 um inside its pin
edge. The run was stopped, so ``make pnr`` fails this unit. Moving the macros
unmirrored onto the track grid of their pins left more violations (8,810
after the third pass) and was not kept.

``link_mem`` at 4,096 cells was synthesized, placed and given its clock tree
by ``make pnr-unit-link_mem`` (``JOBS=4``), and stopped at the start of global
routing, with the machine's memory short beside other work and too little
time left for the route. Placement
took 421 s and 5,223 MB, the clock tree with its repair 493 s and 6,858 MB.
After the repair of the clock tree stage the worst setup slack at the slow
corner was -651 ps, from ``u_queues.head_record_reg[819]`` to
``u_queues.u_records.g_bank[6].forward_record_reg[20]``, with 27,741
endpoints failing, so the unit would fail the setup check as it fails in
synthesis (-597 ps in the run above).

``occupancy`` and ``admit`` were laid out at 4,096 cells on the RTL before
their last timing changes, one at a time with ``PNR_CORES`` 3 and 4.
``occupancy`` (913,324 cells in synthesis, 1,332,858 after the flow's
repairs) routed with no unrouted net, no wiring fault and no router
violation, but missed setup by 494 ps at the slow corner (-2,624,911 ps
total) and hold by 35 ps at the slow corner and 74 ps at the fast corner. The
run took 7,301 s and 14,398 MB. ``admit`` (700,101 cells) reached -14,060 ps
of setup slack at the slow corner after the repair of its clock tree stage,
and its detailed route ended with exit 2 and 4,287 violations after 3,420 s
and 13,513 MB, so no check of the routed design ran. Neither unit was laid
out again after its RTL changed (doc/synthesis.rst gives the synthesis of the
present RTL). Every unit without a passing result fails ``make pnr``.
