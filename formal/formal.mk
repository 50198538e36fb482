# proofs at small sizes, and the same properties as concurrent SVA in simulation

FORMAL_BUILD := $(BUILD)/formal
FORMAL_SBY := $(sort $(wildcard formal/*.sby))
FORMAL_TIMEOUT ?= 1800

# list, testbench top
FORMAL_SIMS := formal/sim/fifo.f:tb_fifo_sva formal/sim/free_cells.f:tb_free_cells \
	formal/sim/admit.f:tb_admit_sva formal/sim/link_mem.f:tb_link_mem

.PHONY: formal formal-sim

# Tasks run FORMAL_JOBS at a time, the longest first, so that each one has a
# core of its own and its time limit is not spent waiting for the others.
FORMAL_JOBS ?= $(JOBS)
FORMAL_FIRST := free_cells:chunks link_mem:pipes link_mem:chain link_mem:walk link_mem:lists \
	free_cells:cells link_mem:cover

# a task passes only when it ends in PASS; a timeout, an error or an unknown fails
formal:
	@mkdir -p $(FORMAL_BUILD); tasks=$(FORMAL_BUILD)/tasks.txt; : >$$tasks.all; \
	for file in $(FORMAL_SBY); do \
		name=$$(basename $$file .sby); \
		names=$$(sby --dumptasks $$file 2>/dev/null || true); \
		for task in $${names:-.}; do \
			if [ "$$task" = . ]; then echo "$$name $$file"; \
			else echo "$$name:$$task $$file $$task"; fi; \
		done >>$$tasks.all; \
	done; \
	{ for label in $(FORMAL_FIRST); do awk -v label=$$label '$$1 == label' $$tasks.all; done; \
		awk -v first=" $(strip $(FORMAL_FIRST)) " 'index(first, " " $$1 " ") == 0' $$tasks.all; \
	} >$$tasks; \
	xargs -P $(FORMAL_JOBS) -L 1 sh -c 'dir=$(FORMAL_BUILD)/$$(echo $$0 | tr : _); rm -rf $$dir; \
		TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $$dir $$1 $$2 >$$dir.log 2>&1' <$$tasks || true; \
	passed=0; failed=0; \
	while read -r label file task; do \
		dir=$(FORMAL_BUILD)/$$(echo $$label | tr : _); \
		read -r result _ seconds 2>/dev/null <$$dir/status || result=; \
		if [ "$$result" = PASS ]; then passed=$$((passed + 1)); echo "$$label: PASS in $$seconds s"; \
		else failed=$$((failed + 1)); echo "$$label: $${result:-NO RESULT}, see $$dir.log"; fi; \
	done <$$tasks; \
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
