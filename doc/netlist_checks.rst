Saone-SBM netlist checks
========================

A release is checked on its netlists as well as on its RTL. The equivalence
check proves each routed unit equal to its RTL, the netlist test runs one
top-level test on the synthesized units, and the reset check starts the
synthesized units from unknown values and requires every control output to
be known once reset ends. ``make pnr-netlist-checks`` runs the three in turn
and fails if any of them fails, reports no answer, misses a file or runs out
of time. The commands are described in ``tools/README.rst``.

Netlist checks
--------------

Equivalence
~~~~~~~~~~~

The block is laid out unit by unit, and each unit is checked on its own.
``make pnr-equiv-UNIT`` reads ``build/pnr/UNIT/final.v`` (the routed netlist
with the cells that layout added) and ``build/pnr/UNIT/synth/`` (the sources,
the parameters and the inner stages of its synthesis). A reference is
written from the RTL at the parameters of that synthesis, with the RAM
macros as boxes compared at their pins, and the routed netlist is proved
equal to it with the core clock ``clk`` listed. Registers may be merged or
moved by synthesis, so they are not paired one to one. An unknown value of
the RTL is left free, which means the netlist must agree with every value it
can take. Only a proof passes. A difference, no answer within the budget of
3,600 s per unit, or a refused input fails the check. ``make pnr-equiv``
runs all nine units and prints the exit, wall time and peak memory of each.

Netlist test
~~~~~~~~~~~~

``make gate-test`` synthesizes every unit at 1,024 cells with the libraries,
cells not to use and constraints of ``make synth``, and simulates the RTL of
``sbm_top``, which only wires the units together, with the unit netlists in
place of the unit RTL. The cell models of the platform and the macro models
of ``rtl/models/`` are used, without timing. The test is ``dr1`` of
``dv/tests/list.tsv`` (seed 1). It fills the buffer, admits arrivals by
pushing out stored packets, dequeues and drains the queues, and reads
``FREE_CELLS`` over APB after each of its eight rounds. The testbench is built with
``SBM_GATE_LEVEL`` defined, which leaves out its check on the link memory's
record writes, and without the unit checkers, which look inside the units.
The port checkers of ``sbm_top`` and the cover points stay.

The netlist flops change their outputs in the time step of the clock edge.
``dv/gate/sbm_top_gate.sv`` therefore wraps the top and delays its outputs by
0.1 ns, so that the testbench samples the values of the ending cycle as it
does with the RTL. ``GATE_RTL_UNITS=1`` runs the same set-up on the unit RTL.

Reset from unknown values
~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-reset`` runs ``dv/gate/tb_gate_reset.sv`` on the same netlists,
in four states with every register and macro word unknown at the start. The
inputs are idle and ``rst_n`` is low for eight cycles. From the first cycle
after reset to the end of the run, every cycle is checked on the falling
edge, and an unknown or high-impedance bit of a control output is an error.
The control outputs are:

==================== ================================================
Output               Also checked while it is high
==================== ================================================
``s_desc_ready``
``m_verdict_valid``  ``m_verdict_code``, victim port and class
``m_wr_valid``       ``m_wr_count``, ``m_wr_last``, ``m_wr_cell0``
``s_deq_ready``
``m_deq_valid``      ``m_deq_first``, ``m_deq_last``, ``m_deq_empty``,
                     ``m_deq_length``, and ``m_deq_cell`` unless empty
``m_deq_start``
``m_queue_nonempty``
``m_evict_valid``    ``m_evict_queue``, ``m_evict_cell``,
                     ``m_evict_cells``
``s_apb_pready``     ``s_apb_prdata`` in the access phase
``s_apb_pslverr``
``irq``
==================== ================================================

After the initialization the inputs stay idle for 64 cycles, then ``ID``,
``STATUS`` and ``FREE_CELLS`` are read. One 64-byte descriptor to queue 0 is
then admitted, written and dequeued, and ``FREE_CELLS`` must read 1,024
again 300 cycles later. With ``-GRESET_CYCLES=0`` (no reset) the check
reports the unknown outputs from the first cycle and fails, which shows that
it sees them.

Results
-------

The routed netlists are those of the layout flow at the time of the run, at
the parameters of its ``params.txt``. Times are wall times on a shared,
heavily loaded machine. Every run below was made on the RTL before the timing
changes of ``admit``, ``occupancy``, ``link_mem``, ``pushout``,
``free_cells`` and ``csr``. On the present RTL the routed netlists of ``csr``
(3 s, 164 MB) and ``pushout`` (113 s, 2,544 MB) were proved equal to their
RTL again by ``make pnr-equiv-UNIT``, and the netlist test and the reset
check were not repeated.
``free_cells``, ``link_mem``, ``admit`` and ``occupancy`` have no routed
netlist, so ``make pnr-equiv`` fails for them.

The equivalence rows are at 65,536 cells and the simulation rows at 1,024.

==================== ======================================= ==========================================
Check                Result                                  Measured by
==================== ======================================= ==========================================
Routed ``csr``       equivalent, 8 s, 149 MB                 ``make pnr-equiv-csr``
Routed ``stats``     equivalent, 43 s, 546 MB                ``make pnr-equiv-stats``
Routed ``addr_tree`` equivalent, 18 s, 373 MB                ``make pnr-equiv-addr_tree``
Routed ``dequeue``   equivalent, 28 s, 564 MB                ``make pnr-equiv-dequeue``
Routed ``pushout``   equivalent, 295 s, 2.5 GB               ``make pnr-equiv-pushout`` (budget 480 s)
Synthesized ``csr``  equivalent, 7 s                         ``make synth-equiv-csr``
Netlist test         ``dr1`` passed, 103,252 checks, 163     ``make gate-test``
                     verdicts of which 4 push-outs, 89 s,
                     4.8 GB
Netlist test         ``smoke`` passed, 15,954 checks, 18 s,  ``make gate-test GATE_TEST_ARGS=+TEST=smoke``
                     2.9 GB
Reset check          480 cycles checked, no unknown control  ``make gate-reset``
                     output, 15 s, 2.6 GB
==================== ======================================= ==========================================

The units synthesized at 1,024 cells hold 2,198,371 cells together
(``occupancy`` 784,364, ``admit`` 638,657, ``link_mem`` 568,347, the other
six 207,003). Their synthesis took 46 minutes with two threads, ``admit``
25 minutes of it at a peak of 5,125 MB (``make gate-synth``).

The equivalence of ``occupancy``, ``admit``, ``link_mem`` and
``free_cells`` was not run, because their routed netlists did not exist
at the time. A deliberately changed gate in the ``csr`` netlist was reported
not equivalent (exit 1).
