SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := ci

BUILD := build
JOBS ?= $(shell nproc)
CC := gcc
CFLAGS := -O2 -Wall -std=c99
TEST ?=
SEED ?=

include tools/tools.mk
include formal/formal.mk
include dv/tests/targets.mk
include dv/coverage/coverage.mk
include dv/model/loop/loop.mk

TOP ?= sbm_top
BUILDS := po dt
LIST_po := rtl/sbm_po.f
LIST_dt := rtl/sbm_dt.f

VERILATOR_WAIVERS := $(sort $(wildcard rtl/lint/*.vlt))
SLANG_WAIVERS := $(addprefix -f ,$(sort $(wildcard rtl/lint/slang*.f)))
SLANG_FLAGS := -q --error-limit 50 -Wextra
SLANG_TB_FLAGS := -q --error-limit 50 --timescale 1ns/1ps

# full size, which the synthesis lint reads in seconds
ELAB_NUM_CELLS ?= 65536

RUNNER_ENV := BUILD=$(BUILD) JOBS=$(JOBS) CC=$(CC) CFLAGS="$(CFLAGS)" SIM="$(SIM)"

.PHONY: ci lint test elab mutants model-test unit sim names filelists format-check \
	check-lists check-waivers check-tools clean \
	$(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS)) \
	$(addprefix elab-,$(BUILDS)) lint-tb lint-verilator-small

# the two lint stages are short and run side by side, every later stage fills the cores itself
ci:
	@$(MAKE) --no-print-directory -j $(JOBS) -O lint elab
	@$(MAKE) --no-print-directory test
	@$(MAKE) --no-print-directory formal
	@$(MAKE) --no-print-directory formal-sim
	@$(MAKE) --no-print-directory mutants
	@$(MAKE) --no-print-directory coverage

# lint

lint: check-lists check-waivers $(addprefix lint-verilator-,$(BUILDS)) \
	$(addprefix lint-slang-,$(BUILDS)) lint-verilator-small lint-tb
	@echo "lint: clean"

check-lists:
	@scripts/filelist.sh check

filelists:
	@scripts/filelist.sh update

check-waivers:
	@scripts/lint_waivers.sh $(VERILATOR_WAIVERS) $(wildcard rtl/lint/slang*.f)

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%: check-lists
	@mkdir -p $(BUILD)/lint
	@verilator --lint-only -Wall --default-language 1364-2005 --top-module $(TOP) -f $(LIST_$*) \
		$(VERILATOR_WAIVERS) >$(BUILD)/lint/verilator_$*.log 2>&1 \
		|| { grep -E '^%(Warning|Error)' $(BUILD)/lint/verilator_$*.log | head -40; \
		echo "verilator $*: failed, see $(BUILD)/lint/verilator_$*.log"; exit 1; }
	@echo "verilator $*: clean"

# the reduced size of the tests, where widths shrink
lint-verilator-small: check-lists
	@mkdir -p $(BUILD)/lint
	@verilator --lint-only -Wall --default-language 1364-2005 --top-module $(TOP) -f $(LIST_po) \
		-GNUM_CELLS=1024 $(VERILATOR_WAIVERS) >$(BUILD)/lint/verilator_small.log 2>&1 \
		|| { grep -E '^%(Warning|Error)' $(BUILD)/lint/verilator_small.log | head -40; \
		echo "verilator at 1024 cells: failed, see $(BUILD)/lint/verilator_small.log"; exit 1; }
	@echo "verilator at 1024 cells: clean"

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%: check-lists
	@mkdir -p $(BUILD)/lint
	@rc=0; slang $(SLANG_FLAGS) --top $(TOP) -f $(LIST_$*) $(SLANG_WAIVERS) \
		>$(BUILD)/lint/slang_$*.log 2>&1 || rc=$$?; \
	if [ $$rc -ne 0 ] || grep -q -E '(warning|error):' $(BUILD)/lint/slang_$*.log; then \
		grep -E '(warning|error):' $(BUILD)/lint/slang_$*.log | head -40; \
		echo "slang $*: failed, see $(BUILD)/lint/slang_$*.log"; exit 1; fi
	@echo "slang $*: clean"

# testbench and unit testbenches, without their C sources; the RTL has no
# timescale of its own, so it takes the testbench's
lint-tb:
	@mkdir -p $(BUILD)/lint
	@status=0; \
	for list in dv/tb/tb.f $(patsubst %/,%/files.f,$(sort $(wildcard dv/unit/*/))); do \
		case $$list in dv/tb/*) top=tb ;; *) top=tb_$$(basename $$(dirname $$list)) ;; esac; \
		flat=$(BUILD)/lint/slang_$$top.f; log=$(BUILD)/lint/slang_$$top.log; \
		if ! scripts/filelist.sh flatten $$list | grep -v -E '\.(c|cc|cpp|so)$$' >$$flat; then \
			echo "slang $$top: cannot read $$list"; status=1; continue; fi; \
		slang $(SLANG_TB_FLAGS) --top $$top -f $$flat $(SLANG_WAIVERS) >$$log 2>&1 \
			&& ! grep -q -E '(warning|error):' $$log \
			&& echo "slang $$top: clean" \
			|| { grep -E '(warning|error):' $$log | head -20; echo "slang $$top: failed, see $$log"; status=1; }; \
	done; exit $$status

format-check:
	@status=0; for source in rtl/*.v; do \
		verible-verilog-format --verify $$source >/dev/null 2>&1 \
			|| { echo "$$source: not formatted"; status=1; }; done; \
	[ $$status -eq 0 ] && echo "format: clean"; exit $$status

# synthesis lint

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%: check-lists
	@mkdir -p $(BUILD)/elab
	@$(ELAB) $(TOP) $(BUILD)/elab/$*.log -f $(LIST_$*) -GNUM_CELLS=$(ELAB_NUM_CELLS)

# simulation

test:
	@$(RUNNER_ENV) scripts/tests.sh all

model-test:
	@$(RUNNER_ENV) scripts/tests.sh model

unit:
	@$(RUNNER_ENV) scripts/tests.sh unit

sim:
	@test -n "$(TEST)" || { echo "usage: make sim TEST=name [SEED=n]"; exit 2; }
	@$(RUNNER_ENV) scripts/tests.sh run $(TEST) $(SEED)

names:
	@scripts/tests.sh names

# mutants

mutants:
	@$(RUNNER_ENV) scripts/mutants.sh run --units

# tools

check-tools:
	@missing=""; \
	for tool in $(TOOL_COMMANDS) verilator slang gcc sby yosys eqy python3; do \
		command -v $$tool >/dev/null || missing="$$missing $$tool"; done; \
	if [ -n "$$missing" ]; then echo "not on PATH:$$missing"; exit 1; fi; \
	echo "tools: all on PATH"

clean:
	rm -rf $(BUILD)
