# proofs at small sizes, and the same properties as concurrent SVA in simulation

FORMAL_BUILD := $(BUILD)/formal
FORMAL_SBY := $(sort $(wildcard formal/*.sby))
FORMAL_TIMEOUT ?= 1200

# list, testbench top
FORMAL_SIMS := formal/sim/fifo.f:tb_fifo_sva formal/sim/free_cells.f:tb_free_cells \
	formal/sim/admit.f:tb_admit_sva formal/sim/link_mem.f:tb_link_mem

.PHONY: formal formal-sim

# a task passes only when it ends in PASS; a timeout, an error or an unknown fails
formal:
	@mkdir -p $(FORMAL_BUILD); runs=""; \
	for file in $(FORMAL_SBY); do \
		name=$$(basename $$file .sby); \
		tasks=$$(sby --dumptasks $$file 2>/dev/null); \
		for task in $${tasks:-.}; do \
			if [ "$$task" = . ]; then dir=$(FORMAL_BUILD)/$$name; task=; \
			else dir=$(FORMAL_BUILD)/$${name}_$$task; fi; \
			runs="$$runs $$name$${task:+:$$task}=$$dir"; \
			rm -rf $$dir; \
			(TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $$dir $$file $$task >$$dir.log 2>&1) & \
		done; \
	done; \
	wait; passed=0; failed=0; \
	for run in $$runs; do \
		label=$${run%%=*}; dir=$${run#*=}; \
		result=$$(awk 'NR == 1 { print $$1 }' $$dir/status 2>/dev/null || true); \
		if [ "$$result" = PASS ]; then passed=$$((passed + 1)); echo "$$label: PASS"; \
		else failed=$$((failed + 1)); echo "$$label: $${result:-NO RESULT}, see $$dir.log"; fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

formal-sim:
	@mkdir -p $(FORMAL_BUILD); passed=0; failed=0; \
	for entry in $(FORMAL_SIMS); do \
		list=$${entry%%:*}; top=$${entry##*:}; log=$(FORMAL_BUILD)/sim_$$top.log; \
		if $(SIM) $$list $$top 1 >$$log 2>&1; then passed=$$((passed + 1)); echo "$$top: pass"; \
		else failed=$$((failed + 1)); echo "$$top: FAIL, see $$log"; fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
