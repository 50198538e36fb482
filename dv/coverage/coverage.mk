COVERAGE_MIN ?= 90

# Runs left out of the coverage stage, as the runs kept reach every line, branch
# and cover point that they reach. The list was drawn from one full set of runs
# (COVERAGE_SKIP= runs them all); a new run of the test list is kept until then.
COVERAGE_SKIP ?= \
	old_head_wrap start_claim_meeting line_rate_64 target_ingress_short reset_full_65536 \
	commit_during_eviction target_fragmentation_short target_inversions_short \
	target_fragmentation_uniform_short walk_meets_dequeue hot_queue_64 hot_queue_129 \
	head_reuse random_seed2 start_claim_consecutive target_throughput_short random_65536 \
	lanes_random random_latency1 lanes_random_seed2 csr_counters random_latency15 random \
	head_reuse_latency1 pushout_dequeue_meeting dr2 config_timing reset_lanes smoke \
	jumbo_two_classes four_arrivals equal_ports own_port_longest reset_full dr1 dr3 dr4 \
	dr5 random_init_smoke random_init_random dt_random dt_random_seed2 dt_alpha_min \
	dt_alpha_max dt_resv dt_config_midtraffic csr_registers_dt csr_counters_dt \
	r1_same_queue_reuse r2_claim_stream r4_surplus_reuse r6_resv_overshoot \
	surplus_same_cycle equal_ports_in_cycle dr14_beyond_window window_refill_region \
	reset_claims dr15 decision_cases config_timing_dt four_queue_claims \
	shared_chunk_eviction free_port_contention unit_admit unit_csr unit_dequeue \
	unit_free_cells unit_link_mem

.PHONY: coverage

coverage:
	@BUILD=$(BUILD) JOBS=$(JOBS) CC=$(CC) CFLAGS="$(CFLAGS)" COVERAGE_MIN=$(COVERAGE_MIN) \
		COVERAGE_SKIP="$(strip $(COVERAGE_SKIP))" dv/coverage/coverage.sh
