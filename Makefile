# Accordion-FEC lint, regression, elaboration and synthesis

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci
.SUFFIXES:
.DELETE_ON_ERROR:
MAKEFLAGS += --no-builtin-rules

BUILD := build
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang

# Design and shipped builds (one file list each in rtl/)
TOP := acf_top
BUILDS := acf acf_min
MACRO_MODELS := dv/models/fakeregfile_128x64.v
MACRO_MODULES := fakeregfile_128x64
RESET_PORT := rst_n

include syn/asap7.mk
include tools/tools.mk

.PHONY: ci lint test elab synth mutants tools-versions clean help

# CI
# Set to mutants once the first unit's share of the mutant table runs clean,
# with MUTANT_UNITS naming the units whose shares have joined.
CI_MUTANTS :=
CI_TARGETS := lint elab $(CI_MUTANTS) test

ci:
	@failed=""; \
	for target in $(CI_TARGETS); do \
	  $(MAKE) --no-print-directory $$target || failed="$$failed $$target"; \
	done; \
	if [ -n "$$failed" ]; then echo "ci: failed:$$failed"; exit 1; fi

help:
	@echo "make ci | lint | elab | test | test-NAME [SEED=n] | synth [SYN_TOP=module] | mutants"

tools-versions:
	@$(VERILATOR) --version; $(SLANG) --version; $(TOOL_VERSIONS)

# Lint
LINT_DIR := $(BUILD)/lint
LINT_RUNS := $(foreach build,$(BUILDS),verilator-$(build) slang-$(build))

lint: $(addprefix lint-,$(LINT_RUNS))
	@echo "lint: $(words $(LINT_RUNS)) runs clean"

lint-verilator-%:
	@mkdir -p $(LINT_DIR)
	@echo "lint: verilator $*"
	@$(VERILATOR) --lint-only -Wall --top-module $(TOP) lint/verilator.vlt \
	  -F rtl/$*.f $(MACRO_MODELS) > $(LINT_DIR)/verilator-$*.log 2>&1 \
	  || { cat $(LINT_DIR)/verilator-$*.log; exit 1; }

lint-slang-%:
	@mkdir -p $(LINT_DIR)
	@echo "lint: slang $*"
	@$(SLANG) -q --top $(TOP) -F rtl/$*.f $(MACRO_MODELS) -F lint/slang.f \
	  > $(LINT_DIR)/slang-$*.log 2>&1 \
	  || { cat $(LINT_DIR)/slang-$*.log; exit 1; }

# Elaboration: latches, loops, undriven and multiply driven nets
ELAB_DIR := $(BUILD)/elab

elab: $(addprefix elab-,$(BUILDS))
	@echo "elab: $(words $(BUILDS)) builds clean"

elab-%:
	@mkdir -p $(ELAB_DIR)
	@echo "elab: $*"
	@$(call ELAB_RUN,rtl/$*.f,$(TOP),$(MACRO_MODELS),$(MACRO_MODULES)) \
	  > $(ELAB_DIR)/$*.log 2>&1 || { cat $(ELAB_DIR)/$*.log; exit 1; }

# Regression
# Each line of the list: name, file list, top, seed, options, then words for
# the test. Options are a dash or a comma list of known_fail, init=MODULE
# (start MODULE from a random state) and gen=SCRIPT (vector generator). Words
# that begin with + go to the simulator, and words that begin with -- go to
# the generator, which is called with --seed and --out. The testbench gets
# the seed as +seed= and, with a generator, the path given to --out as
# +vectors=.
REGRESS_LIST ?= dv/tests/regress.list
TEST_DIR ?= $(BUILD)/test
TEST_TIMEOUT ?= 1800
WATCHDOG ?=
SIM_EXTRA = $(if $(WATCHDOG),$(call SIM_WATCHDOG,$(WATCHDOG)))
REGRESS_MK = $(TEST_DIR)/$(subst /,_,$(REGRESS_LIST)).mk

$(REGRESS_MK): $(REGRESS_LIST)
	@mkdir -p $(@D)
	@sed -e 's/#.*//' $< | awk 'NF { \
	  if (NF < 5) { print "$$(error " FILENAME ": " $$1 " has fewer than 5 fields)"; next } \
	  name = $$1; flag = "-"; init = "-"; gen = ""; plus = ""; genargs = ""; \
	  count = split($$5, option, ","); \
	  for (i = 1; i <= count; i++) { \
	    if (option[i] == "known_fail") flag = option[i]; \
	    else if (option[i] ~ /^init=/) init = substr(option[i], 6); \
	    else if (option[i] ~ /^gen=/) gen = substr(option[i], 5); \
	    else if (option[i] != "-") print "$$(error " name ": unknown option " option[i] ")"; } \
	  for (i = 6; i <= NF; i++) { \
	    if ($$i ~ /^--/) genargs = genargs " " $$i; else plus = plus " " $$i; } \
	  print "TESTS += " name; \
	  print "test_list." name " := " $$2; print "test_top." name " := " $$3; \
	  print "test_seed." name " := " $$4; print "test_init." name " := " init; \
	  print "test_flag." name " := " flag; print "test_gen." name " := " gen; \
	  print "test_genargs." name " :=" genargs; print "test_plusargs." name " :=" plus }' > $@

ifneq ($(wildcard $(REGRESS_LIST)),)
include $(REGRESS_MK)
endif

TEST_JOBS = $(if $(filter -j%,$(MAKEFLAGS)),,-j$(JOBS))
TEST_RESULTS = $(addprefix $(TEST_DIR)/,$(addsuffix .result,$(TESTS)))

# Result of one test: PASS, FAIL or SKIP (could not run). A test passes when
# the simulator exits 0 and the log ends with its own closing line showing
# at least one check passed and none failed.
define run_test
	@mkdir -p $(TEST_DIR)
	@name=$(1); list=$(test_list.$(1)); log=$(TEST_DIR)/$(1).log; \
	seed=$(or $(SEED),$(test_seed.$(1))); \
	vectors=$(TEST_DIR)/$(1).vectors; plusargs="+seed=$$seed $(test_plusargs.$(1))"; \
	status=0; verdict=""; \
	if [ ! -f "$$list" ]; then verdict="SKIP"; reason="no file list $$list"; \
	elif [ -n "$(test_gen.$(1))" ]; then \
	  rm -rf $$vectors; \
	  if $(PYTHON) $(test_gen.$(1)) --seed $$seed --out $$vectors $(test_genargs.$(1)) \
	    > $(TEST_DIR)/$(1).gen.log 2>&1; then plusargs="$$plusargs +vectors=$$vectors"; \
	  else verdict="FAIL"; reason="vector generator failed, see $(TEST_DIR)/$(1).gen.log"; fi; \
	fi; \
	if [ -z "$$verdict" ]; then \
	  timeout -k 30 $(TEST_TIMEOUT) $(call SIM_RUN,$$list,$(test_top.$(1)),$$seed,$$plusargs $(SIM_EXTRA),$(test_init.$(1))) \
	    > $$log 2>&1 || status=$$?; \
	  closing=$$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1 || true); \
	  passed=$$(sed -E 's/^([A-Za-z_]+: )?([0-9]+) passed.*/\2/' <<< "$${closing:-0 passed}"); \
	  fails=$$(sed -E 's/.* ([0-9]+) failed.*/\1/' <<< "$${closing:-x 0 failed}"); \
	  if [ $$status -eq 127 ]; then verdict="SKIP"; reason="simulator not found"; \
	  elif [ $$status -eq 124 ]; then verdict="FAIL"; reason="timed out after $(TEST_TIMEOUT) s"; \
	  elif [ $$status -ne 0 ]; then verdict="FAIL"; reason="exit $$status"; \
	  elif [ -z "$$closing" ]; then verdict="FAIL"; reason="no closing line"; \
	  elif [ $$fails -ne 0 ] || [ $$passed -eq 0 ]; then verdict="FAIL"; reason="$$closing"; \
	  else verdict="PASS"; reason="$$closing"; fi; \
	fi; \
	flag=$(filter known_fail,$(test_flag.$(1))); \
	echo "$$verdict $$name seed=$$seed $${flag:+$$flag }($$reason)" | tee $(TEST_DIR)/$$name.result
endef

$(TEST_RESULTS): $(TEST_DIR)/%.result: FORCE
	$(call run_test,$*)

# One test, for debugging: make test-NAME [SEED=n] [WATCHDOG=time]
$(addprefix test-,$(TESTS)): test-%: $(TEST_DIR)/%.result
	@grep -q '^PASS' $< || { tail -n 20 $(TEST_DIR)/$*.log 2> /dev/null; exit 1; }

# Compile only, for the mutant runner
$(addprefix build-,$(TESTS)): build-%:
	@$(call SIM_BUILD,$(test_list.$*),$(test_top.$*))

test:
	@rm -f $(TEST_RESULTS)
	$(if $(TEST_RESULTS),@$(MAKE) --no-print-directory $(TEST_JOBS) --output-sync=target $(TEST_RESULTS))
	@for result in $(TEST_RESULTS); do \
	  if [ -f $$result ]; then cat $$result; \
	  else echo "SKIP $$(basename $$result .result) seed=- (no result)"; fi; \
	done | awk ' \
	  $$1 == "FAIL" && $$4 == "known_fail" { known++; names = names " " $$2; next } \
	  $$1 == "PASS" && $$4 == "known_fail" { fixed = fixed " " $$2 } \
	  $$1 == "PASS" { pass++ } $$1 == "FAIL" { fail++ } $$1 == "SKIP" { skip++ } \
	  END { total = pass + fail + skip + known; \
	    if (total == 0) print "test: no test in $(REGRESS_LIST)"; \
	    if (known) print "known failures, not counted:" names; \
	    if (fixed) print "known failures that now pass, clear their flag:" fixed; \
	    line = sprintf("%d passed, %d failed", pass, fail); \
	    if (skip) line = line sprintf(", %d skipped", skip); \
	    print line; exit (fail || skip || total == 0) ? 1 : 0 }'

# Synthesis of the full-size default build, then timing at both corners
SYN_TOP ?= $(TOP)
SYN_FLIST ?= rtl/acf.f
SYN_SDC ?= syn/acf_top.sdc
SYN_EFFORT ?= medium
SYN_DIR = $(BUILD)/synth/$(SYN_TOP)

synth: check-pdk
	@mkdir -p $(SYN_DIR)
	@start=$$SECONDS; \
	$(call SYN_RUN,$(SYN_FLIST),$(SYN_TOP),$(SYN_SDC),$(SYN_DIR)) > $(SYN_DIR)/synth.log 2>&1 \
	  || { tail -n 30 $(SYN_DIR)/synth.log; exit 1; }; \
	$(call STA_RUN,$(SYN_DIR)/$(SYN_TOP).v,$(SYN_TOP),$(SYN_SDC),$(SYN_DIR)/timing) \
	  > $(SYN_DIR)/timing.log 2>&1 || { tail -n 30 $(SYN_DIR)/timing.log; exit 1; }; \
	grep -v '^#' $(SYN_DIR)/results.txt; cat $(SYN_DIR)/timing/summary.txt; \
	echo "synth: $(SYN_TOP) in $$((SECONDS - start)) s, reports in $(SYN_DIR)"

check-pdk:
	@missing=0; for file in $(PDK_FILES); do \
	  [ -f "$$file" ] || { echo "synth: missing $$file (set FLOW_HOME or PLATFORM_DIR)"; missing=1; }; \
	done; exit $$missing

# Mutants
MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_UNITS ?=
MUTANT_WALL ?= 1800
# Simulated time limit of one mutant run, in the simulator's time steps
MUTANT_WATCHDOG ?= 100000000000

mutants:
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --out $(BUILD)/mutants \
	  --jobs $(JOBS) --wall $(MUTANT_WALL) --watchdog $(MUTANT_WATCHDOG) \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

clean:
	rm -rf $(LINT_DIR) $(ELAB_DIR) $(TEST_DIR) $(BUILD)/synth $(BUILD)/mutants

FORCE:
