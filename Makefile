# Ebbtide-NIC build: lint, test and elab on both shipped configurations; formal and
# coverage sign-off. Every tool is called directly; a missing tool fails the target.

BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
VERIBLE   ?= verible-verilog-format
PYTHON    ?= python3
SBY       ?= sby
JOBS      ?= 4
TOP_JOBS  ?= $(shell nproc)

CONFIGS        := dual compact
CFGSEL_dual    := 0
CFGSEL_compact := 1

RTL_F   := rtl/ebt_nic.f
TOP     := ebt_nic
WAIVERS := lint/verilator.vlt

VERIBLE_FLAGS := --indentation_spaces=2 --column_limit=100 --wrap_spaces=2 \
                 --port_declarations_alignment=align --named_port_alignment=align \
                 --assignment_statement_alignment=align \
                 --formal_parameters_alignment=align --named_parameter_alignment=align
SV_SOURCES    := $(shell find rtl dv -name '*.sv' 2>/dev/null | sort)

UNIT_TESTS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))
# The unit tests the mutation table names come first, so that make -j can start the
# mutants while the other unit tests and the top-level runs go on.
MUT_UNITS := $(sort $(shell awk -F'\t' '!/^\#/ && NF == 9 && $$6 !~ /^eqy:/ && $$6 !~ / / \
               { print $$6 }' dv/mutants/mutants.tsv))
UNIT_RESULTS := $(foreach t,$(MUT_UNITS) $(filter-out $(MUT_UNITS),$(UNIT_TESTS)), \
                  $(BUILD)/unit/$(t)/result)
# Unit tests that are one build (the same top module, file list and build arguments; they
# differ only in their plusargs, e.g. a second seed) share the Verilator build of the first
# of them by name: "test:build" pairs.
UNIT_BUILDS := $(shell for t in $(UNIT_TESTS); do \
                 printf '%s %s\n' "$$t" "$$(cat dv/unit/$$t/top dv/unit/$$t/tb.f \
                 dv/unit/$$t/args 2> /dev/null | cksum | tr ' ' _)"; done \
                 | awk '!($$2 in b) { b[$$2] = $$1 } { printf "%s:%s ", $$1, b[$$2] }')
unit_build = $(or $(patsubst $(1):%,%,$(filter $(1):%,$(UNIT_BUILDS))),$(1))

# Every simulation build (unit tests, top-level testbench, mutant copies) uses these flags:
# assertions, and line, branch and covergroup coverage, so that each test run is also a
# coverage run (`make coverage` merges their databases). The generated C++ is compiled
# through ccache when it is installed (.ci/run installs it), the cache in the build folder,
# so unchanged sources (the Verilator runtime, a rebuild of an unchanged model) compile once.
SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
             --coverage-line --coverage-user
# The top-level testbenches compile their generated model code with TOP_OPT (Verilator's
# OPT_FAST, whose default is -Os): at -O1 the Compact testbench builds in about half the CPU
# time and its runs take about as long (verification page, "Continuous integration").
TOP_OPT   ?= -O1
export OBJCACHE       ?= $(shell command -v ccache > /dev/null 2>&1 && echo ccache)
export CCACHE_DIR     ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_MAXSIZE ?= 5G

.PHONY: all lint lint-verilator lint-slang lint-format lint-regmap lint-c test test-unit test-top \
        perf regress elab formal coverage mutants clean
all: lint test elab

# ------------------------------------------------------------------------------ lint
lint: lint-verilator lint-slang lint-format lint-regmap lint-c

lint-verilator:
	@for c in $(CONFIGS); do \
	  echo "lint: verilator $$c"; \
	  $(VERILATOR) --lint-only -Wall $(WAIVERS) -f rtl/ebt_nic_$$c.f --top-module $(TOP) \
	    || exit 1; \
	done

lint-slang:
	@for c in $(CONFIGS); do \
	  echo "lint: slang $$c"; \
	  $(SLANG) -q --error-limit=50 \
	    -f rtl/ebt_nic_$$c.f --top $(TOP) || exit 1; \
	done

lint-format:
	@echo "lint: verible format check"
	@fail=0; for f in $(SV_SOURCES); do \
	  $(VERIBLE) --verify $(VERIBLE_FLAGS) $$f > /dev/null 2>&1 || { echo "not formatted: $$f"; \
	  fail=1; }; \
	done; exit $$fail

lint-regmap:
	@echo "lint: register map generated files up to date"
	@$(PYTHON) sw/gen_regmap.py --check

# The C driver as plain C99, and its DPI-C layer of the testbench, with warnings as errors.
lint-c:
	@echo "lint: C driver (C99) and its DPI-C layer"
	@mkdir -p $(BUILD)/lint
	@$(CC) -std=c99 -pedantic -Wall -Wextra -Werror -c sw/ebt_drv.c -o $(BUILD)/lint/ebt_drv.o
	@$(CXX) -std=c++17 -Wall -Wextra -Werror -fsyntax-only dv/tb/ebt_drv_dpi.cpp

# ------------------------------------------------------------------------------ test
# Unit-test builds run at a lower priority (nice) than the Dual top-level build, which is
# the longest step of the test target; test-top comes first so that make -j starts the
# top-level builds before the unit builds take every job slot.
test: test-top test-unit
	@$(PYTHON) dv/summarize.py --known dv/known_failures.txt $(UNIT_RESULTS) \
	  $(BUILD)/top/*/result

test-unit: $(UNIT_RESULTS)

# The two precompiled headers of a unit-test build (about 90 MB each) are removed after the
# link: a rebuild takes them from the compiler cache, and the build folder stays small.
$(BUILD)/unit/%/sim: FORCE
	@mkdir -p $(BUILD)/unit/$*
	@nice -n 5 $(VERILATOR) $(SIM_FLAGS) -j $(JOBS) \
	  $(WAIVERS) --top-module $$(cat dv/unit/$*/top) -f dv/unit/$*/tb.f \
	  $$(cat dv/unit/$*/args 2>/dev/null) -Mdir $(BUILD)/unit/$*/obj -o ../sim \
	  > $(BUILD)/unit/$*/build.log 2>&1 || { echo "build failed: $*"; rm -f $@; }
	@rm -f $(BUILD)/unit/$*/obj/*.gch

# A unit test runs on its own build or on the one it shares (UNIT_BUILDS).
.SECONDEXPANSION:
$(BUILD)/unit/%/result: $$(BUILD)/unit/$$(call unit_build,$$*)/sim FORCE
	@rm -f $(BUILD)/unit/$*/coverage.dat
	@dv/run_one.sh $* $(BUILD)/unit/$(call unit_build,$*)/sim $(BUILD)/unit/$*/run.log $@ \
	  +verilator+coverage+file+$(BUILD)/unit/$*/coverage.dat \
	  $$(cat dv/unit/$*/plusargs 2>/dev/null)

# The top-level testbench of one configuration (cfg0 Dual, cfg1 Compact), built once and run
# by every top-level test (dv/run_top.sh); every flop and RAM starts from a random value.
$(BUILD)/top/cfg%/sim: FORCE
	@mkdir -p $(@D)
	@$(VERILATOR) $(SIM_FLAGS) -j $(JOBS) -MAKEFLAGS "OPT_FAST=$(TOP_OPT)" \
	  --x-assign unique --x-initial unique $(WAIVERS) -GCfgSel=$* --top-module tb_nic -f rtl/ebt_nic.f -f dv/tb/tb_nic.f -Mdir $(@D)/obj \
	  -o ../sim > $(@D)/build.log 2>&1 \
	  || { echo "build failed: top-level testbench, CfgSel=$* (see $(@D)/build.log)"; rm -f $@; }

test-top:
	@PYTHON=$(PYTHON) $(MAKE) --no-print-directory -f dv/tests/top.mk BUILD=$(BUILD) \
	  JOBS=$(TOP_JOBS) all

# The long performance runs (the requirements' 100,000-frame receive run and the transmit
# throughput run), outside the per-landing CI.
perf:
	@PYTHON=$(PYTHON) $(MAKE) --no-print-directory -f dv/tests/top.mk BUILD=$(BUILD) \
	  JOBS=$(TOP_JOBS) long

# Every top-level test of the list (not the long ones) on seeds 1 to 10, outside the CI
# (results in $(BUILD)/regress, summary in $(BUILD)/regress/summary.txt).
regress:
	@PYTHON=$(PYTHON) $(MAKE) --no-print-directory -f dv/tests/top.mk BUILD=$(BUILD) \
	  JOBS=$(TOP_JOBS) regress

FORCE:

.PHONY: FORCE
.PRECIOUS: $(BUILD)/unit/%/sim $(BUILD)/top/cfg%/sim

# ------------------------------------------------------------------------------ elab
elab:
	@mkdir -p $(BUILD)/elab
	@$(PYTHON) syn/flist.py $(RTL_F) --no-sva > $(BUILD)/elab/rtl.f
	@for c in $(CONFIGS); do \
	  sel=$$( [ $$c = dual ] && echo $(CFGSEL_dual) || echo $(CFGSEL_compact) ); \
	  echo "elab: undriven-net check (slang front end) $$c"; \
	  $(SLANG) -q -Wunassigned-variable -Werror=unassigned-variable \
	    -f $(BUILD)/elab/rtl.f --top $(TOP) -G CfgSel=$$sel || exit 1; \
	  echo "elab: yosys $$c"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$c.log -p "read_slang -G CfgSel=$$sel \
	    --top $(TOP) -f $(BUILD)/elab/rtl.f; script syn/elab.ys" || exit 1; \
	done

# ------------------------------------------------------------------------------ formal
# One SymbiYosys run per block and parameter set (block:task, see dv/formal/<block>/). A run
# passes only when sby exits 0 with PASS (a complete proof: PDR, mode prove) and the model
# holds at least one assertion; a failed, undecided or timed-out proof fails the target.
FORMAL_RUNS := prio_enc:n5 prio_enc:n8 rr_arb:n5 rr_arb:n8 reg_slice: \
               fifo:flop3 fifo:flop4 fifo:ram4 fifo:ram5 fifo:ob1_4 fifo:ob1_5 \
               bitmap_rr:w1 bitmap_rr:w2 bitmap_rr:w4 axi_outst: credit:rxdma credit:txsched \
               txsched_guard:
FORMAL_TIME_LIMIT ?= 1200

formal:
	@command -v $(firstword $(SBY)) > /dev/null || { echo "formal: $(firstword $(SBY)) not found"; \
	  exit 1; }
	@mkdir -p $(BUILD)/formal
	@fail=0; for r in $(FORMAL_RUNS); do \
	  blk=$${r%%:*}; task=$${r#*:}; name=$$blk$${task:+_$$task}; \
	  rm -rf $(BUILD)/formal/$$name; \
	  ( cd dv/formal/$$blk && timeout $(FORMAL_TIME_LIMIT) $(SBY) -f \
	    -d $(abspath $(BUILD))/formal/$$name $$blk.sby $$task ) \
	    > $(BUILD)/formal/$$name.log 2>&1; rc=$$?; \
	  nassert=$$(grep -cE 'cell [$$](check|assert) ' \
	    $(BUILD)/formal/$$name/model/design_prep.il 2>/dev/null); \
	  if [ $$rc -eq 0 ] && grep -q '^PASS' $(BUILD)/formal/$$name/status 2>/dev/null \
	      && [ "$${nassert:-0}" -gt 0 ]; then \
	    echo "PASS formal $$name ($$nassert assertions proved)"; \
	  else \
	    echo "FAIL formal $$name (sby exit $$rc, $${nassert:-0} assertions; see" \
	      "$(BUILD)/formal/$$name.log)"; fail=1; \
	  fi; \
	done; exit $$fail

# ------------------------------------------------------------------------------ coverage
# Line, branch and covergroup coverage of every unit test and every top-level run of make
# test (both configurations): the test builds carry the coverage flags, so the test runs are
# the coverage runs. Their databases are merged with verilator_coverage and reported per unit
# and in total against the requirements' 90% (dv/py/cov_report.py; exclusions, each with its
# reason, in dv/cov_exclusions.txt). A failed run fails the target; a known failure's run is
# left out of the merge by name and listed; a passing run without data, a missed target or
# a missing tool fails.
coverage: test
	@command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage not found"; \
	  exit 1; }
	@mkdir -p $(BUILD)/cov
	@$(PYTHON) dv/summarize.py --known dv/known_failures.txt --coverage $(BUILD)/cov/runs.txt \
	  $(UNIT_RESULTS) $(BUILD)/top/*_c*_s*/result > $(BUILD)/cov/runs.log; \
	  rc=$$?; grep -v '^KNOWN FAIL' $(BUILD)/cov/runs.log; exit $$rc
	@rm -f $(BUILD)/cov/merged.dat
	@verilator_coverage --write $(BUILD)/cov/merged.dat $$(cat $(BUILD)/cov/runs.txt)
	@$(PYTHON) dv/py/cov_report.py --exclude dv/cov_exclusions.txt \
	  --details $(BUILD)/cov/missed.txt $(BUILD)/cov/merged.dat > $(BUILD)/cov/report.txt; \
	  rc=$$?; cat $(BUILD)/cov/report.txt; exit $$rc

# ------------------------------------------------------------------------------ mutants
# Planted one-line faults (dv/mutants/mutants.tsv), each applied to its own copy of the tree
# under $(BUILD)/mutants and run against its named test, after a baseline of every named
# test on the unmutated tree: the unit tests the table names run first here (their results
# are the baseline), a top-level row's test runs unmutated in a copy. Fails on an error, an
# unwaived survivor or more than two waivers (dv/mutants/run_mutants.sh). PYTHON needs
# scapy for the top-level TX recheck.
MUT_JOBS ?= 2

mutants: $(foreach t,$(MUT_UNITS),$(BUILD)/unit/$(t)/result)
	@MUT_JOBS=$(MUT_JOBS) MUT_BASE=$(BUILD) PYTHON=$(PYTHON) dv/mutants/run_mutants.sh $(BUILD)

clean:
	rm -rf $(BUILD)
include syn/Makefile.inc
