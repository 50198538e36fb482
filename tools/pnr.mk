# layout unit by unit under the OpenROAD flow: make pnr
include syn/layout.mk

PNR ?= tools/pnr.sh
PNR_JOBS ?= 1
PNR_CORES ?= $(JOBS)
PNR_TIMEOUT ?= 14400
FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME

# every unit, PNR_JOBS at a time, then the netlist checks; any failure fails the target after all have run
pnr:
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) -O $(addprefix pnr-unit-,$(PNR_UNITS)) || true
	@failed=""; \
	$(PNR) --summary $(PNR_OUT) $(PNR_UNITS) || failed="$$failed layout"; \
	$(MAKE) --no-print-directory pnr-netlist-checks || failed="$$failed netlist-checks"; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi
.PHONY: pnr

pnr-unit-%:
	@case ' $(SYNTH_UNITS) ' in *' $* '*) ;; *) echo "pnr: $* is not a unit of $(SYNTH_TOP)"; exit 2;; esac
	@PNR_UNIT='$*' PNR_TOP='$(SYNTH_UNIT_PREFIX)$*' PNR_PARAMETERS='$(call pnr_parameters,$*)' \
		PNR_CONFIG='$(PNR_CONFIG)' PNR_SDC='$(PNR_SDC)' PNR_CORES='$(PNR_CORES)' \
		PNR_TIMEOUT='$(PNR_TIMEOUT)' PNR_FLOW_SETTINGS='$(PNR_FLOW_SETTINGS_$*)' $(SYNTH_ENV) \
		$(PNR) $(PNR_OUT)/$*
