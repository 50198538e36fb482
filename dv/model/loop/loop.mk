# decision-loop model, every scenario, then the exactness check shown to fail
# on a corrupted pattern constant

LOOP_CYCLES ?= 100000
LOOP_SEED ?= 1
LOOP_SOURCE := dv/model/loop
LOOP_BUILD = $(BUILD)/loop
LOOP_CFLAGS := -O2 -Wall -std=c99

.PHONY: loop-model

$(LOOP_BUILD)/loop_run: $(LOOP_SOURCE)/sbm_loop.c $(LOOP_SOURCE)/loop_run.c $(LOOP_SOURCE)/sbm_loop.h
	@mkdir -p $(LOOP_BUILD)
	$(CC) $(LOOP_CFLAGS) -o $@ $(LOOP_SOURCE)/sbm_loop.c $(LOOP_SOURCE)/loop_run.c

loop-model: $(LOOP_BUILD)/loop_run
	@status=0; $(LOOP_BUILD)/loop_run --cycles $(LOOP_CYCLES) --seed $(LOOP_SEED) \
		>$(LOOP_BUILD)/scenarios.log 2>&1 || status=$$?; \
	cat $(LOOP_BUILD)/scenarios.log; \
	if [ $$status -ne 0 ]; then echo "loop-model: scenarios failed (exit $$status)"; exit 1; fi
	@status=0; $(LOOP_BUILD)/loop_run --scenario tied64 --cycles 2000 --corrupt-pattern \
		>$(LOOP_BUILD)/self_check.log 2>&1 || status=$$?; \
	if [ $$status -eq 3 ] && grep -q '^tied64: mismatch in cycle' $(LOOP_BUILD)/self_check.log; then \
		echo "loop-model: a corrupted pattern constant is caught ($$(grep -m1 mismatch $(LOOP_BUILD)/self_check.log))"; \
	else cat $(LOOP_BUILD)/self_check.log; \
		echo "loop-model: the exactness check missed a corrupted pattern constant (exit $$status)"; exit 1; fi
