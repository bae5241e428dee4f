# Top-level tests: build the testbench for both configurations and run dv/tests/tests.txt.
BUILD ?= build
JOBS  ?= 4

.PHONY: all long
all:
	@rm -rf $(BUILD)/top/*_c*_s*
	@dv/run_top.sh $(BUILD) $(JOBS)

long:
	@rm -rf $(BUILD)/top/*_c*_s*
	@dv/run_top.sh $(BUILD) $(JOBS) --long
