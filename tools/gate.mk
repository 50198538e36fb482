# netlist checks of a release: equivalence of the routed units, a netlist test and reset from x
EQUIV ?= tools/equiv.sh
GATESIM ?= tools/gatesim.sh

# the layout's units, each with synth/ (netlist, stages, sources.txt, params.txt) and final.v
PNR_UNITS_DIR ?= $(BUILD)/pnr
EQUIV_OUT = $(BUILD)/equiv
EQUIV_CLOCKS ?= clk
EQUIV_WALL_S ?= 3600
EQUIV_THREADS ?= 2

EQUIV_ENV = SYNTH_LIST='$(SYNTH_LIST)' SYNTH_CELL_LIBS='$(SYNTH_CELL_LIBS)' \
	SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' EQUIV_CLOCKS='$(EQUIV_CLOCKS)' \
	EQUIV_WALL_S='$(EQUIV_WALL_S)' EQUIV_THREADS='$(EQUIV_THREADS)'

# the netlist test and the reset check run on units synthesized at the size of the tests
GATE_NUM_CELLS ?= 1024
GATE_OUT = $(BUILD)/gate
GATE_SYNTH_OUT = $(GATE_OUT)/synth
GATE_CELL_MODELS = $(sort $(wildcard $(SYNTH_PLATFORM)/verilog/stdcell/*RVT*.v)) \
	$(SYNTH_PLATFORM)/verilog/stdcell/empty.v
GATE_TEST_ARGS ?= +TEST=dr1
GATE_SEED ?= 1
GATE_TIMEOUT ?= 1800
GATE_RESET_ARGS ?=
# 1 runs the same testbenches on the unit RTL, as a reference
GATE_RTL_UNITS ?= 0
GATE_RUN = $(if $(filter 1,$(GATE_RTL_UNITS)),rtl,netlist)
GATE_ENV = GATE_UNITS='$(SYNTH_UNITS)' GATE_UNIT_PREFIX='$(SYNTH_UNIT_PREFIX)' \
	GATE_SYNTH_OUT='$(GATE_SYNTH_OUT)' GATE_CELL_MODELS='$(GATE_CELL_MODELS)' \
	GATE_MODEL_DIR='$(SYNTH_MODEL_DIR)' GATE_NUM_CELLS='$(GATE_NUM_CELLS)' \
	GATE_TIMEOUT='$(GATE_TIMEOUT)' GATE_RTL_UNITS='$(GATE_RTL_UNITS)' SIM_THREADS='$(SIM_THREADS)'

gate_parameters = $(patsubst NUM_CELLS=%,NUM_CELLS=$(GATE_NUM_CELLS),$(SYNTH_PARAMETERS_$(1)))

.PHONY: pnr-netlist-checks pnr-equiv gate-synth gate-test gate-reset

# all three, each run to its end; any failure fails the target
pnr-netlist-checks:
	@failed=""; \
	$(MAKE) --no-print-directory pnr-equiv || failed="$$failed pnr-equiv"; \
	$(MAKE) --no-print-directory gate-test || failed="$$failed gate-test"; \
	$(MAKE) --no-print-directory gate-reset || failed="$$failed gate-reset"; \
	if [ -n "$$failed" ]; then echo "netlist checks: failed:$$failed"; exit 1; fi; \
	echo "netlist checks: all passed"

# equivalence of each routed unit with its RTL, one unit at a time
pnr-equiv:
	@failed=""; \
	for unit in $(SYNTH_UNITS); do \
		$(MAKE) --no-print-directory pnr-equiv-$$unit || failed="$$failed $$unit"; \
	done; \
	printf '%-16s %6s %8s %8s\n' top exit wall_s peak_mb; \
	for unit in $(SYNTH_UNITS); do \
		if [ -s $(EQUIV_OUT)/$$unit/result/summary.tsv ]; then \
			awk -F '\t' '{ printf "%-16s %6s %8s %8s\n", $$1, $$2, $$3, $$4 }' $(EQUIV_OUT)/$$unit/result/summary.tsv; \
		else printf '%-16s %6s\n' $(SYNTH_UNIT_PREFIX)$$unit none; fi; \
	done; \
	if [ -n "$$failed" ]; then echo "equivalence: failed:$$failed"; exit 1; fi; \
	echo "equivalence: all $(words $(SYNTH_UNITS)) units proved"

pnr-equiv-%:
	@case ' $(SYNTH_UNITS) ' in *' $* '*) ;; *) echo "equivalence: $* is not a unit of $(SYNTH_TOP)"; exit 2;; esac
	@$(EQUIV_ENV) $(EQUIV) $(SYNTH_UNIT_PREFIX)$* $(PNR_UNITS_DIR)/$*/synth \
		$(PNR_UNITS_DIR)/$*/final.v $(EQUIV_OUT)/$*

# the synthesized netlist of make synth-unit-UNIT against its RTL
synth-equiv-%:
	@case ' $(SYNTH_UNITS) ' in *' $* '*) ;; *) echo "equivalence: $* is not a unit of $(SYNTH_TOP)"; exit 2;; esac
	@test -d $(SYNTH_OUT)/$* || { echo "equivalence: no synthesis in $(SYNTH_OUT)/$*"; exit 1; }
	@echo '$(SYNTH_PARAMETERS_$*)' >$(SYNTH_OUT)/$*/params.txt
	@$(EQUIV_ENV) $(EQUIV) $(SYNTH_UNIT_PREFIX)$* $(SYNTH_OUT)/$* \
		$(SYNTH_OUT)/$*/$(SYNTH_UNIT_PREFIX)$*.v $(BUILD)/synth_equiv/$*

# every unit at the size of the tests, one run at a time
gate-synth:
	@failed=""; \
	for unit in $(SYNTH_UNITS); do \
		$(MAKE) --no-print-directory gate-synth-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "gate synthesis: failed:$$failed"; exit 1; fi

gate-synth-%:
	@case ' $(SYNTH_UNITS) ' in *' $* '*) ;; *) echo "synth: $* is not a unit of $(SYNTH_TOP)"; exit 2;; esac
	@SYNTH_TOP='$(SYNTH_UNIT_PREFIX)$*' SYNTH_PARAMETERS='$(call gate_parameters,$*)' $(SYNTH_ENV) \
		$(SYNTH) $(GATE_SYNTH_OUT)/$*
	@echo '$(call gate_parameters,$*)' >$(GATE_SYNTH_OUT)/$*/params.txt

# rebuilt when the RTL or the synthesis settings change
GATE_SYNTH_STAMP = $(GATE_SYNTH_OUT)/netlists.done
$(GATE_SYNTH_STAMP): $(wildcard rtl/*.v rtl/*.vh) syn/synth.mk $(SYNTH_SDC) tools/synth.sh tools/synth.tcl
	@rm -f $@
	@$(MAKE) --no-print-directory gate-synth
	@touch $@

gate-test: $(if $(filter 1,$(GATE_RTL_UNITS)),,$(GATE_SYNTH_STAMP))
	@$(GATE_ENV) $(GATESIM) test $(GATE_OUT)/test_$(GATE_RUN) $(GATE_SEED) $(GATE_TEST_ARGS) -GNUM_CELLS=$(GATE_NUM_CELLS)

gate-reset: $(if $(filter 1,$(GATE_RTL_UNITS)),,$(GATE_SYNTH_STAMP))
	@$(GATE_ENV) $(GATESIM) reset $(GATE_OUT)/reset_$(GATE_RUN) $(GATE_SEED) -GNUM_CELLS=$(GATE_NUM_CELLS) $(GATE_RESET_ARGS)
