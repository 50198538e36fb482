# target measurements, a missed target is reported and a void one fails the run

TARGET_LIST := dv/tests/targets.tsv
TARGET_BUILD = $(BUILD)/targets
TARGET_TABLE = $(TARGET_BUILD)/test/runs_targets.tsv

# seconds a run, for the full-size rows of up to about 1,600,000 cycles
TARGET_TIMEOUT ?= 14400

.PHONY: targets

targets:
	@mkdir -p $(TARGET_BUILD)/test
	@awk -F '\t' '/^(#|$$)/ { next } \
		NF != 3 || $$2 !~ /^[0-9]+$$/ { print "targets: malformed line " NR " in $(TARGET_LIST)" > "/dev/stderr"; bad = 1; next } \
		{ print $$1 "\tlist\t" $$2 "\t" $$3 } END { exit bad }' $(TARGET_LIST) >$(TARGET_TABLE)
	@test -s $(TARGET_TABLE) || { echo "targets: nothing to run in $(TARGET_LIST)"; exit 1; }
	@echo "running $$(wc -l <$(TARGET_TABLE)) target runs on $(JOBS) jobs, logs in $(TARGET_BUILD)/test"
	@seq 1 $$(wc -l <$(TARGET_TABLE)) | $(RUNNER_ENV) BUILD=$(TARGET_BUILD) TEST_TIMEOUT=$(TARGET_TIMEOUT) \
		xargs -P $(JOBS) -n 1 scripts/tests.sh one $(TARGET_TABLE)
	@echo; echo "targets"; failed=0; \
	while IFS=$$'\t' read -r name kind seed args; do \
		result=$(TARGET_BUILD)/test/$$name.result; log=$(TARGET_BUILD)/test/$$name.log; \
		if [ -f $$result ]; then IFS=$$'\t' read -r status seconds detail <$$result; \
		else status=fail; seconds=0; detail="no result"; fi; \
		printf '  %-8s %-34s %5ss  %s\n' "$$status" "$$name" "$$seconds" "$$detail"; \
		[ "$$status" = pass ] || { failed=$$((failed + 1)); echo "           log $$log"; }; \
		grep -E '^(TARGET|WINDOW|RATIO) ' $$log 2>/dev/null | sed 's/^/           /' || true; \
	done <$(TARGET_TABLE); \
	echo "$$(($$(wc -l <$(TARGET_TABLE)) - failed)) runs passed, $$failed failed"; \
	[ $$failed -eq 0 ]
