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
include syn/pnr.mk

.PHONY: ci lint test elab synth mutants formal coverage tools-versions clean help

# CI
# Every unit's share of the mutant table has joined (MUTANT_UNITS empty)
CI_MUTANTS := mutants
CI_TARGETS := lint elab $(CI_MUTANTS) formal coverage test

ci:
	@failed=""; \
	for target in $(CI_TARGETS); do \
	  $(MAKE) --no-print-directory -j$(JOBS) $$target || failed="$$failed $$target"; \
	done; \
	if [ -n "$$failed" ]; then echo "ci: failed:$$failed"; exit 1; fi

help:
	@echo "make ci | lint | elab | test | test-NAME [SEED=n] | synth [SYN_TOP=module] [SYN_PLACE=1] | mutants | formal | coverage"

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
# (start MODULE from a random state), gen=SCRIPT (vector generator) and
# check=SCRIPT (run on the file the test got as +RESULT_FILE=, after the
# simulation passed). Words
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
	  name = $$1; flag = "-"; init = "-"; gen = ""; check = ""; plus = ""; genargs = ""; \
	  count = split($$5, option, ","); \
	  for (i = 1; i <= count; i++) { \
	    if (option[i] == "known_fail") flag = option[i]; \
	    else if (option[i] ~ /^init=/) init = substr(option[i], 6); \
	    else if (option[i] ~ /^gen=/) gen = substr(option[i], 5); \
	    else if (option[i] ~ /^check=/) check = substr(option[i], 7); \
	    else if (option[i] != "-") print "$$(error " name ": unknown option " option[i] ")"; } \
	  for (i = 6; i <= NF; i++) { \
	    if ($$i ~ /^--/) genargs = genargs " " $$i; else plus = plus " " $$i; } \
	  print "TESTS += " name; \
	  print "test_list." name " := " $$2; print "test_top." name " := " $$3; \
	  print "test_seed." name " := " $$4; print "test_init." name " := " init; \
	  print "test_flag." name " := " flag; print "test_gen." name " := " gen; \
	  print "test_check." name " := " check; \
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
	results=$(TEST_DIR)/$(1).csv; \
	$(if $(test_check.$(1)),rm -f $$results; plusargs="$$plusargs +RESULT_FILE=$$results";) \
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
	  $(if $(test_check.$(1)),if [ "$$verdict" = PASS ] && ! $(PYTHON) $(test_check.$(1)) $$results >> $$log 2>&1; \
	    then verdict="FAIL"; reason="$(test_check.$(1)) failed (see $$log)"; fi;) \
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

# Gate-level checks, outside CI
include dv/gate/gate.mk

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

# Formal proofs at GF(16), four lanes and t up to 2 (dv/formal). A run
# passes only when the prover says so, so a bound not reached fails.
# rx-data_algebra (the codeword check) runs alone, by name.
FORMAL_DIR := $(BUILD)/formal
FORMAL_RUNS := solver-prove solver-cover rx-order_free rx-order_window rx-data_window
SBY ?= sby

formal: $(addprefix formal-,$(FORMAL_RUNS))
	@echo "formal: $(words $(FORMAL_RUNS)) runs passed"

formal-%:
	@mkdir -p $(FORMAL_DIR)
	@echo "formal: $*"
	@cd dv/formal && TMPDIR=/tmp $(SBY) -f -d ../../$(FORMAL_DIR)/$* \
	  $(word 1,$(subst -, ,$*)).sby $(word 2,$(subst -, ,$*)) > ../../$(FORMAL_DIR)/$*.log 2>&1 \
	  || { tail -n 20 ../../$(FORMAL_DIR)/$*.log; exit 1; }

# Coverage
# Line and branch coverage of the RTL, measured in Verilator because the
# simulator counts none. Every unit test of the regression list that holds
# RTL runs once more here, together with the top-level tests in the default
# build and in the build with the four features removed. Each file list and
# top is built once.
COV_DIR := $(BUILD)/coverage
COV_THRESHOLD := 90
COV_EXCLUDE := lint/coverage_exclude.txt
COV_TIMEOUT ?= 1800
# The reset test looks for X, which Verilator's two states never show
COV_SKIP := model_xcheck model_random reset_x
COV_TOP_TESTS := uc1_random latency uc2_beyond uc2_rate review_erasures \
  review_positions review_t2 uc3_switch backlog gaps_random uc4_erasures \
  uc5_encoder uc6_reset
# The erasure tests stop at once in a build without erasure decoding
COV_MIN_SKIP := review_erasures uc4_erasures
COV_TOP_SEED := 1
# Fewer words for the two long top-level tests
COV_WORDS.uc1_random := 2000
COV_WORDS.uc2_rate := 500

# Builds at once, and C++ compiles within each
COV_BUILD_JOBS ?= 4
COV_CC_JOBS ?= 4
COV_VERILATOR_FLAGS := --binary --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD --x-assign unique --x-initial unique \
  --output-split 20000 --output-split-cfuncs 2000 -j $(COV_CC_JOBS) -CFLAGS -O1

COV_SOURCES := $(wildcard rtl/*.v rtl/*/*.v rtl/include/*.vh rtl/*.f dv/*/*.sv dv/*/*/*.sv \
  dv/*/*.svh dv/*/*.f dv/*/*/*.f dv/models/*.v)

# Tests: name, file list, top, seed, plusargs and vector generator of each
COV_UNIT_TESTS := $(filter-out $(COV_SKIP),$(TESTS))
COV_TOP_DEF := $(addprefix top_,$(COV_TOP_TESTS))
COV_TOP_MIN := $(addprefix top_min_,$(filter-out $(COV_MIN_SKIP),$(COV_TOP_TESTS)))
COV_TESTS := $(COV_UNIT_TESTS) $(COV_TOP_DEF) $(COV_TOP_MIN)

$(foreach test,$(COV_UNIT_TESTS),$(eval cov_list.$(test) := $(test_list.$(test))) \
  $(eval cov_top.$(test) := $(test_top.$(test))) \
  $(eval cov_seed.$(test) := $(test_seed.$(test))) \
  $(eval cov_defines.$(test) := $(filter +define+%,$(test_plusargs.$(test)))) \
  $(eval cov_plusargs.$(test) := $(filter-out +define+%,$(test_plusargs.$(test)))) \
  $(eval cov_gen.$(test) := $(test_gen.$(test))) \
  $(eval cov_genargs.$(test) := $(test_genargs.$(test))))
$(foreach test,$(COV_TOP_TESTS), \
  $(foreach build,top top_min,$(eval cov_top.$(build)_$(test) := tb) \
    $(eval cov_seed.$(build)_$(test) := $(COV_TOP_SEED)) \
    $(eval cov_plusargs.$(build)_$(test) := +TEST=$(test) \
      +RATE_FILE=$(COV_DIR)/run/$(build)_$(test).csv \
      $(if $(COV_WORDS.$(test)),+WORDS=$(COV_WORDS.$(test))))) \
  $(eval cov_list.top_$(test) := dv/tb/files.f) \
  $(eval cov_list.top_min_$(test) := dv/tb/files_min.f))

# One build for each file list, top and set of defines. A +define+ word of
# the regression list goes to the compiler here.
cov_build = $(subst /,_,$(basename $(cov_list.$(1))))-$(cov_top.$(1))$(subst =,_,$(subst \
  +define+,-,$(cov_defines.$(1))))
COV_BUILDS := $(sort $(foreach test,$(COV_TESTS),$(call cov_build,$(test))))
$(foreach test,$(COV_TESTS),$(eval cov_build_list.$(call cov_build,$(test)) := $(cov_list.$(test))) \
  $(eval cov_build_top.$(call cov_build,$(test)) := $(cov_top.$(test))) \
  $(eval cov_build_defines.$(call cov_build,$(test)) := $(cov_defines.$(test))))

# Verilator compiles its C++ through make. We clear MAKEFLAGS so that this
# make does not join our job server, where it would get one slot per build.
$(COV_DIR)/%/Vsim: $(COV_SOURCES)
	@mkdir -p $(@D)
	@echo "coverage: build $*"
	@start=$$SECONDS; \
	MAKEFLAGS= $(VERILATOR) $(COV_VERILATOR_FLAGS) --top-module $(cov_build_top.$*) \
	  $(cov_build_defines.$*) -F $(cov_build_list.$*) -Mdir $(@D) -o Vsim > $(@D).build.log 2>&1 \
	  || { tail -n 30 $(@D).build.log; exit 1; }; \
	echo "coverage: built $* in $$((SECONDS - start)) s"

# A run counts as in the regression: exit 0 and a closing line with at least
# one check passed and none failed. A failed run still leaves its data.
$(foreach test,$(COV_TESTS),$(eval $(COV_DIR)/run/$(test).result: \
  $(COV_DIR)/$(call cov_build,$(test))/Vsim))

$(COV_DIR)/run/%.result:
	@mkdir -p $(@D)
	@name=$*; log=$(@D)/$*.log; seed=$(cov_seed.$*); dat=$(@D)/$*.dat; \
	plusargs="+seed=$$seed $(cov_plusargs.$*)"; verdict=""; status=0; start=$$SECONDS; \
	rm -f $$dat; \
	if [ -n "$(cov_gen.$*)" ]; then \
	  if $(PYTHON) $(cov_gen.$*) --seed $$seed --out $(@D)/$*.vectors $(cov_genargs.$*) \
	    > $(@D)/$*.gen.log 2>&1; then plusargs="$$plusargs +vectors=$(@D)/$*.vectors"; \
	  else verdict="FAIL"; reason="vector generator failed"; fi; \
	fi; \
	if [ -z "$$verdict" ]; then \
	  timeout -k 30 $(COV_TIMEOUT) $(COV_DIR)/$(call cov_build,$*)/Vsim +verilator+seed+$$seed \
	    +verilator+coverage+file+$$dat $$plusargs > $$log 2>&1 || status=$$?; \
	  closing=$$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1 || true); \
	  passed=$$(sed -E 's/^([A-Za-z_]+: )?([0-9]+) passed.*/\2/' <<< "$${closing:-0 passed}"); \
	  fails=$$(sed -E 's/.* ([0-9]+) failed.*/\1/' <<< "$${closing:-x 0 failed}"); \
	  if [ $$status -ne 0 ]; then verdict="FAIL"; reason="exit $$status"; \
	  elif [ -z "$$closing" ]; then verdict="FAIL"; reason="no closing line"; \
	  elif [ $$fails -ne 0 ] || [ $$passed -eq 0 ]; then verdict="FAIL"; reason="$$closing"; \
	  elif [ ! -s $$dat ]; then verdict="FAIL"; reason="no coverage data"; \
	  else verdict="PASS"; reason="$$closing"; fi; \
	  $(if $(test_check.$(1)),if [ "$$verdict" = PASS ] && ! $(PYTHON) $(test_check.$(1)) $$results >> $$log 2>&1; \
	    then verdict="FAIL"; reason="$(test_check.$(1)) failed (see $$log)"; fi;) \
	fi; \
	echo "$$verdict $$name seed=$$seed $$((SECONDS - start)) s ($$reason)" | tee $@

COV_RESULTS := $(addprefix $(COV_DIR)/run/,$(addsuffix .result,$(COV_TESTS)))

.PHONY: coverage coverage-builds coverage-runs coverage-report coverage-clean

coverage-builds: $(addprefix $(COV_DIR)/,$(addsuffix /Vsim,$(COV_BUILDS)))

coverage-runs:
	@rm -f $(COV_RESULTS)
	@$(MAKE) --no-print-directory -k $(TEST_JOBS) --output-sync=target $(COV_RESULTS) || true

coverage-report:
	@$(PYTHON) dv/scripts/coverage_report.py --out $(COV_DIR)/report \
	  --exclude $(COV_EXCLUDE) --threshold $(COV_THRESHOLD) \
	  $(wildcard $(COV_RESULTS:.result=.dat))

coverage:
	@start=$$SECONDS; status=0; \
	$(MAKE) --no-print-directory -k -j$(COV_BUILD_JOBS) coverage-builds || status=1; \
	$(MAKE) --no-print-directory coverage-runs; \
	runs=$$(cat $(COV_RESULTS) 2> /dev/null | grep -c '^PASS' || true); \
	if [ $$runs -ne $(words $(COV_RESULTS)) ]; then status=1; \
	  echo "coverage: $$runs of $(words $(COV_RESULTS)) runs passed"; \
	  grep -hv '^PASS' $(COV_RESULTS) 2> /dev/null || true; fi; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	echo "coverage: $$((SECONDS - start)) s, reports in $(COV_DIR)/report"; \
	exit $$status

coverage-clean:
	rm -rf $(COV_DIR)

clean:
	rm -rf $(LINT_DIR) $(ELAB_DIR) $(TEST_DIR) $(BUILD)/synth $(BUILD)/mutants

FORCE:

# Timing analyses of the solver and of the Forney path over every legal
# sequence. Each writes its worst cases, which must match the replay files
# committed in dv/tests/cases.
ANALYSIS_DIR := $(BUILD)/analysis
CASES_DIR := dv/tests/cases
TIMING_RUNS := solver forney
TIMING_CASES.solver := solver_worst.words solver_worst.expect solver_worst_mixed.words \
  solver_worst_mixed.expect
TIMING_CASES.forney := forney_worst.words forney_worst.expect
TIMING_ARGS.solver = --defs rtl/include/acf_defs.vh --cases $(ANALYSIS_DIR)/solver
TIMING_ARGS.forney = --words $(ANALYSIS_DIR)/forney/forney_worst.words \
  --expect $(ANALYSIS_DIR)/forney/forney_worst.expect

.PHONY: timing $(addprefix timing-,$(TIMING_RUNS))

timing: $(addprefix timing-,$(TIMING_RUNS))

$(addprefix timing-,$(TIMING_RUNS)): timing-%:
	@mkdir -p $(ANALYSIS_DIR)/$*
	@$(CXX) -O2 -std=c++17 -Wall -o $(ANALYSIS_DIR)/$*_timing dv/analysis/$*_timing.cpp
	@start=$$SECONDS; $(ANALYSIS_DIR)/$*_timing $(TIMING_ARGS.$*); \
	echo "timing-$*: search in $$((SECONDS - start)) s"
	@for file in $(TIMING_CASES.$*); do \
	  cmp -s $(ANALYSIS_DIR)/$*/$$file $(CASES_DIR)/$$file || { \
	    echo "timing-$*: $(CASES_DIR)/$$file differs from $(ANALYSIS_DIR)/$*/$$file"; exit 1; }; \
	done
