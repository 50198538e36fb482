# simulation: LIST TOP SEED [ARG...]
SIM ?= tools/sim.sh
SIM_THREADS ?= 1
export SIM_THREADS
# a line of the log in which the simulator reports an error ($error, $fatal or an assertion)
SIM_ERROR_LINE ?= ^(ERROR|FATAL):
export SIM_ERROR_LINE

# synthesis lint: TOP LOG [ARG...]
ELAB ?= tools/elab.sh

# names checked on PATH before a run
TOOL_COMMANDS := poppy gatesyn laypnr eqcheck

tool-versions:
	@for tool in $(TOOL_COMMANDS); do $$tool --version 2>&1 | head -n 1; done
.PHONY: tool-versions

include tools/synth.mk
include tools/pnr.mk
include tools/gate.mk
