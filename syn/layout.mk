# layout of sbm_top unit by unit, from the synthesis settings of syn/synth.mk

PNR_UNITS ?= $(SYNTH_UNITS)
PNR_CONFIG := syn/layout/config.mk
PNR_SDC := $(SYNTH_SDC)
PNR_OUT = $(BUILD)/pnr

# cells of the buffer per unit; units whose full-size netlist is far past
# 200,000 cells are laid out at a reduced size
PNR_FULL_SIZE := 65536
PNR_REDUCED_SIZE := 4096
PNR_NUM_CELLS_occupancy := $(PNR_REDUCED_SIZE)
PNR_NUM_CELLS_admit := $(PNR_REDUCED_SIZE)
PNR_NUM_CELLS_link_mem := $(PNR_REDUCED_SIZE)
PNR_NUM_CELLS_free_cells := $(PNR_FULL_SIZE)
PNR_NUM_CELLS_addr_tree := $(PNR_FULL_SIZE)
PNR_NUM_CELLS_dequeue := $(PNR_FULL_SIZE)
PNR_NUM_CELLS_pushout := $(PNR_FULL_SIZE)
PNR_NUM_CELLS_csr := $(PNR_FULL_SIZE)
PNR_NUM_CELLS_stats := $(PNR_FULL_SIZE)

# the unit's synthesis parameters at the layout size
pnr_parameters = $(patsubst NUM_CELLS=%,NUM_CELLS=$(PNR_NUM_CELLS_$(1)),$(SYNTH_PARAMETERS_$(1)))
