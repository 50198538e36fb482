# synthesis of the full-size block: make synth
include syn/synth.mk

SYNTH ?= tools/synth.sh
SYNTH_THREADS ?= $(JOBS)
SYNTH_MEMORY_MB ?= 14000

SYNTH_ENV = SYNTH_LIST='$(SYNTH_LIST)' SYNTH_SDC='$(SYNTH_SDC)' \
	SYNTH_CELL_LIBS='$(SYNTH_CELL_LIBS)' SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' \
	SYNTH_MODEL_DIR='$(SYNTH_MODEL_DIR)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
	SYNTH_THREADS='$(SYNTH_THREADS)' SYNTH_MEMORY_MB='$(SYNTH_MEMORY_MB)'

# every unit in turn, one run at a time; a failed unit fails the target after the rest have run
synth:
	@failed=""; \
	for unit in $(SYNTH_UNITS); do \
		$(MAKE) --no-print-directory synth-unit-$$unit || failed="$$failed $$unit"; \
	done; \
	$(SYNTH) --summary $(SYNTH_OUT) $(SYNTH_UNITS) || failed="$$failed summary"; \
	if [ -n "$$failed" ]; then echo "synth: failed:$$failed"; exit 1; fi
.PHONY: synth

synth-unit-%:
	@case ' $(SYNTH_UNITS) ' in *' $* '*) ;; *) echo "synth: $* is not a unit of $(SYNTH_TOP)"; exit 2;; esac
	@SYNTH_TOP='$(SYNTH_UNIT_PREFIX)$*' SYNTH_PARAMETERS='$(SYNTH_PARAMETERS_$*)' $(SYNTH_ENV) \
		$(SYNTH) $(SYNTH_OUT)/$*

# the whole block in one run, which needs more memory than the units
synth-flat:
	@SYNTH_TOP='$(SYNTH_TOP)' SYNTH_PARAMETERS='$(SYNTH_PARAMETERS)' $(SYNTH_ENV) \
		$(SYNTH) $(SYNTH_FLAT_OUT)
.PHONY: synth-flat

synth-loop:
	@SYNTH_TOP='$(SYNTH_LOOP_TOP)' SYNTH_LIST='$(SYNTH_LOOP_LIST)' \
		SYNTH_PARAMETERS='$(SYNTH_LOOP_PARAMETERS)' \
		SYNTH_SDC='$(SYNTH_LOOP_SDC)' SYNTH_CELL_LIBS='$(SYNTH_CELL_LIBS)' \
		SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' SYNTH_MODEL_DIR='$(SYNTH_MODEL_DIR)' \
		SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_THREADS='$(SYNTH_THREADS)' \
		SYNTH_MEMORY_MB='$(SYNTH_MEMORY_MB)' \
		$(SYNTH) $(SYNTH_LOOP_OUT)
.PHONY: synth-loop
