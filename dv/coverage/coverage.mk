COVERAGE_MIN ?= 90

.PHONY: coverage

coverage:
	@BUILD=$(BUILD) JOBS=$(JOBS) CC=$(CC) CFLAGS="$(CFLAGS)" COVERAGE_MIN=$(COVERAGE_MIN) \
		dv/coverage/coverage.sh
