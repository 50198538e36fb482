# synthesis settings of sbm_top

SYNTH_TOP := sbm_top
SYNTH_LIST := rtl/sbm_po.f
SYNTH_PARAMETERS := NUM_CELLS=65536 PUSHOUT=1
SYNTH_SDC := syn/sbm_top.sdc
SYNTH_OUT = $(BUILD)/synth
SYNTH_FLAT_OUT = $(BUILD)/synth_flat

# units of sbm_top by instance name (module sbm_<unit>), each synthesized alone at full size
SYNTH_UNITS := occupancy admit link_mem free_cells addr_tree dequeue pushout csr stats
SYNTH_UNIT_PREFIX := sbm_
SYNTH_PARAMETERS_admit := NUM_CELLS=65536 PUSHOUT=1 READ_LATENCY=4
SYNTH_PARAMETERS_occupancy := NUM_CELLS=65536 PUSHOUT=1
SYNTH_PARAMETERS_free_cells := NUM_CELLS=65536
SYNTH_PARAMETERS_addr_tree := NUM_CELLS=65536
SYNTH_PARAMETERS_link_mem := NUM_CELLS=65536
SYNTH_PARAMETERS_dequeue := NUM_CELLS=65536 READ_LATENCY=4
SYNTH_PARAMETERS_pushout := NUM_CELLS=65536
SYNTH_PARAMETERS_csr := NUM_CELLS=65536 PUSHOUT=1 READ_LATENCY=4
SYNTH_PARAMETERS_stats := NUM_CELLS=65536

# slow corner of the platform, standard cells first since the first library sets the units
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR = $(SYNTH_PLATFORM)/lib/NLDM
SYNTH_CELL_LIBS = \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# macros that the RAM wrappers instantiate; their simulation models are not synthesized
SYNTH_MACROS := fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64
SYNTH_MACRO_LIBS = $(foreach macro,$(SYNTH_MACROS),$(SYNTH_LIB_DIR)/$(macro).lib)
SYNTH_MODEL_DIR := rtl/models

# the platform's own list of cells kept out of synthesis
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# the decision loop alone at full size, registered on every input and output
SYNTH_LOOP_TOP := sbm_admit_loop_timed
SYNTH_LOOP_LIST := syn/loop.f
SYNTH_LOOP_PARAMETERS := NUM_CELLS=65536
SYNTH_LOOP_SDC := syn/loop.sdc
SYNTH_LOOP_OUT = $(BUILD)/synth_loop
