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

# Design and shipped builds (one file list each in rtl/), and the top of each
TOP := acf_top
BUILDS := acf acf_min acf_link acf_lane
build_top.acf := acf_top
build_top.acf_min := acf_top
build_top.acf_link := acf_link
build_top.acf_lane := acf_lane
MACRO_MODELS := dv/models/fakeregfile_128x64.v
MACRO_MODULES := fakeregfile_128x64
RESET_PORT := rst_n

include syn/asap7.mk
include tools/tools.mk
include syn/pnr.mk

.PHONY: ci lint test test-rest elab synth mutants formal coverage tools-versions clean help

# CI
# Every unit's share of the mutant table has joined (MUTANT_UNITS empty).
# CI_TIMING takes timing-analysis targets that CI should run.
CI_MUTANTS := mutants
CI_TIMING ?= timing
CI_TARGETS := lint elab $(CI_MUTANTS) formal coverage test-rest $(CI_TIMING)

ci:
	@failed=""; \
	for target in $(CI_TARGETS); do \
	  TIMEFORMAT="ci: $$target took %0R s, %0U s user and %0S s system CPU"; \
	  { time $(MAKE) --no-print-directory -j$(JOBS) $$target || failed="$$failed $$target"; } 2>&1; \
	done; \
	$(call summarize,$(COV_RESULTS) $(filter-out $(COV_TESTS:%=$(TEST_DIR)/%.result),$(TEST_RESULTS))) \
	  | sed 's/^/ci: /' || true; \
	if [ -n "$$failed" ]; then echo "ci: failed:$$failed"; exit 1; fi

help:
	@echo "make ci | lint | elab | test | test-rest | test-NAME [SEED=n] | synth [SYN_TOP=module] [SYN_PLACE=1] | pnr | pnr-codec | pnr-link | pnr-UNIT [PNR_CORES=n] | mutants | formal | coverage | model"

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
	@$(VERILATOR) --lint-only -Wall --top-module $(build_top.$*) lint/verilator.vlt \
	  -F rtl/$*.f $(MACRO_MODELS) > $(LINT_DIR)/verilator-$*.log 2>&1 \
	  || { cat $(LINT_DIR)/verilator-$*.log; exit 1; }

lint-slang-%:
	@mkdir -p $(LINT_DIR)
	@echo "lint: slang $*"
	@$(SLANG) -q --top $(build_top.$*) -F rtl/$*.f $(MACRO_MODELS) -F lint/slang.f \
	  > $(LINT_DIR)/slang-$*.log 2>&1 \
	  || { cat $(LINT_DIR)/slang-$*.log; exit 1; }

# Elaboration: latches, loops, undriven and multiply driven nets
ELAB_DIR := $(BUILD)/elab

elab: $(addprefix elab-,$(BUILDS))
	@echo "elab: $(words $(BUILDS)) builds clean"

elab-%:
	@mkdir -p $(ELAB_DIR)
	@echo "elab: $*"
	@$(call ELAB_RUN,rtl/$*.f,$(build_top.$*),$(MACRO_MODELS),$(MACRO_MODULES)) \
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
# A folder of vectors made before for the same seeds, used instead of the
# generators (the mutant runner passes the unchanged tree's)
VECTOR_DIR ?=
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
TEST_RESULTS = $(TESTS:%=$(TEST_DIR)/%.result)

# One run of a test: $(call run_test,name,folder,command). The command sees
# $$seed and $$plusargs. The run passes when the command exits 0 and the
# last closing line of its log shows at least one check passed and none
# failed, and then the line's check script passes. It is SKIP when it could
# not run.
define run_test
	@mkdir -p $(2)
	@name=$(1); list=$(test_list.$(1)); log=$(2)/$(1).log; \
	seed=$(or $(SEED),$(test_seed.$(1))); \
	vectors=$(2)/$(1).vectors; plusargs="+seed=$$seed $(test_plusargs.$(1))"; \
	results=$(2)/$(1).csv; \
	$(if $(test_check.$(1)),rm -f $$results; plusargs="$$plusargs +RESULT_FILE=$$results";) \
	status=0; verdict=""; cpu="-"; \
	if [ ! -f "$$list" ]; then verdict="SKIP"; reason="no file list $$list"; \
	elif [ -n "$(test_gen.$(1))" ] && [ -n "$(VECTOR_DIR)" ] && [ -e $(VECTOR_DIR)/$(1).vectors ]; then \
	  plusargs="$$plusargs +vectors=$(abspath $(VECTOR_DIR))/$(1).vectors"; \
	elif [ -n "$(test_gen.$(1))" ]; then \
	  rm -rf $$vectors; \
	  if $(PYTHON) $(test_gen.$(1)) --seed $$seed --out $$vectors $(test_genargs.$(1)) \
	    > $(2)/$(1).gen.log 2>&1; then plusargs="$$plusargs +vectors=$$vectors"; \
	  else verdict="FAIL"; reason="vector generator failed, see $(2)/$(1).gen.log"; fi; \
	fi; \
	if [ -z "$$verdict" ]; then \
	  TIMEFORMAT="%1U %1S"; \
	  { time timeout -k 30 $(TEST_TIMEOUT) $(3) > $$log 2>&1; } 2> $(2)/$(1).time || status=$$?; \
	  cpu=$$(awk '{ print $$1 + $$2 }' $(2)/$(1).time); \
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
	echo "$$verdict $$name seed=$$seed $${flag:+$$flag }($$reason) $$cpu s CPU" | tee $(2)/$$name.result
endef

# $(call summarize,result files): one line of totals, and fails on a failed
# or missing result. A known failure is not counted.
define summarize
	for result in $(1); do \
	  if [ -f $$result ]; then cat $$result; \
	  else echo "SKIP $$(basename $$result .result) seed=- (no result)"; fi; \
	done | awk ' \
	  $$1 == "FAIL" && $$4 == "known_fail" { known++; names = names " " $$2; next } \
	  $$1 == "PASS" && $$4 == "known_fail" { fixed = fixed " " $$2 } \
	  $$1 == "PASS" { pass++ } $$1 == "FAIL" { fail++; failed = failed " " $$2 } $$1 == "SKIP" { skip++; failed = failed " " $$2 } \
	  { cpu += $$(NF - 2) } \
	  END { total = pass + fail + skip + known; \
	    if (total == 0) print "no test in $(REGRESS_LIST)"; \
	    if (known) print "known failures, not counted:" names; \
	    if (fixed) print "known failures that now pass, clear their flag:" fixed; \
	    if (failed) print "failed or not run:" failed; \
	    line = sprintf("%d passed, %d failed", pass, fail); \
	    if (skip) line = line sprintf(", %d skipped", skip); \
	    printf "%d s CPU\n", cpu; print line; exit (fail || skip || total == 0) ? 1 : 0 }'
endef

$(TEST_RESULTS): $(TEST_DIR)/%.result: FORCE
	$(call run_test,$*,$(TEST_DIR),$(call SIM_RUN,$(test_list.$*),$(test_top.$*),$$seed,$$plusargs $(SIM_EXTRA),$(test_init.$*)))

# One test, for debugging: make test-NAME [SEED=n] [WATCHDOG=time]
$(addprefix test-,$(TESTS)): test-%: $(TEST_DIR)/%.result
	@grep -q '^PASS' $< || { tail -n 20 $(TEST_DIR)/$*.log 2> /dev/null; exit 1; }

# Compile only, for the mutant runner
$(addprefix build-,$(TESTS)): build-%:
	@$(call SIM_BUILD,$(test_list.$*),$(test_top.$*))

# $(call run_all,result files,label): runs them and summarizes
define run_all
	@rm -f $(1)
	$(if $(1),-@$(MAKE) --no-print-directory -k $(TEST_JOBS) --output-sync=target $(1))
	@$(call summarize,$(1)) | sed 's/^/$(2): /'
endef

test:
	$(call run_all,$(TEST_RESULTS),test)

# In CI, the tests that coverage does not run
test-rest:
	$(call run_all,$(filter-out $(COV_TESTS:%=$(TEST_DIR)/%.result),$(TEST_RESULTS)),test-rest)

# Synthesis of the full-size default build, then timing at both corners
SYN_TOP ?= $(TOP)
SYN_FLIST ?= $(if $(filter acf_link%,$(SYN_TOP)),rtl/acf_link.f,$(if $(filter \
  acf_lane%,$(SYN_TOP)),rtl/acf_lane.f,rtl/acf.f))
# The lane block has two clocks, so it has constraints of its own
SYN_SDC ?= $(if $(filter acf_lane%,$(SYN_TOP)),syn/acf_lane.sdc,syn/acf_top.sdc)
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

# Protocol models of the link layer, outside CI
include dv/link/protocol/model.mk

# Mutants
MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_UNITS ?=
# Rows that survive and are neither proved nor waived yet, kept out of CI
# and listed in the README's known issues (none at present)
MUTANT_SKIP ?=
MUTANT_WALL ?= 1800
# Simulated time limit of one mutant run, in the simulator's time steps
MUTANT_WATCHDOG ?= 100000000000

mutants:
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --out $(BUILD)/mutants \
	  --jobs $(JOBS) --wall $(MUTANT_WALL) --watchdog $(MUTANT_WATCHDOG) \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) \
	  $(if $(MUTANT_SKIP),--skip-ids $(subst $(eq_space),$(eq_comma),$(strip $(MUTANT_SKIP))))

# Equivalence from reset of one mutated copy with the original, for the rows
# of the mutant table that name a check file (dv/mutants/equiv/mNN.mk). The
# runner calls it in the mutated copy, which holds the original sources in
# gold/. The original is the reference and the mutant is synthesized, so the
# check reads both as they are written. The check file sets CHECK_TOP (the
# unit, or a wrapper around it in CHECK_WRAPPER), CHECK_FLIST (its block's
# file list), CHECK_CLOCKS and CHECK_RESETS (active low, held for one clock).
CHECK_ROW ?=
CHECK_DIR := $(BUILD)/check
CHECK_WALL ?= 1500
CHECK_THREADS ?= 2
ifneq ($(CHECK_ROW),)
include $(CHECK_ROW)
endif

# $(call check_flist,folder): the file list of one side, under folder
check_flist = printf '%s\n' -F $(abspath $(1)/$(CHECK_FLIST)) $(if $(CHECK_WRAPPER),$(abspath $(1)/$(CHECK_WRAPPER)))

.PHONY: mutant-check
mutant-check: check-pdk
	@test -n "$(CHECK_TOP)" || { echo "mutant-check: no CHECK_TOP in '$(CHECK_ROW)'"; exit 1; }
	@rm -rf $(CHECK_DIR); mkdir -p $(CHECK_DIR)/synth $(CHECK_DIR)/eq/in
	@$(call check_flist,gold) > $(CHECK_DIR)/gold.f
	@$(call check_flist,.) > $(CHECK_DIR)/mutant.f
	@echo "mutant-check: reference of the original"
	@$(call EQ_REF,$(CHECK_DIR)/gold.f,$(CHECK_TOP),$(CHECK_DIR)/eq/in/ref.v) > $(CHECK_DIR)/ref.log 2>&1
	@echo "mutant-check: synthesis of the mutant"
	@$(call SYN_RUN_STAGED,$(CHECK_DIR)/mutant.f,$(CHECK_TOP),$(PNR_SDC),$(CHECK_DIR)/synth,$(CHECK_DIR)/eq/in/stages) \
	  > $(CHECK_DIR)/synth.log 2>&1
	@cp $(CHECK_DIR)/synth/$(CHECK_TOP).v $(CHECK_DIR)/eq/in/net.v
	@$(call EQ_JOB_RESET,$(CHECK_TOP),$(CHECK_WALL),$(CHECK_CLOCKS),$(CHECK_RESETS),$(CHECK_THREADS)) \
	  > $(CHECK_DIR)/eq/job.yaml
	@echo "mutant-check: equivalence from reset"
	@( $(call EQ_RUN,$(CHECK_DIR)/eq,timeout -k 60 $$(($(CHECK_WALL) + 300))) ) > $(CHECK_DIR)/eq/run.log 2>&1

# Formal proofs at GF(16), four lanes and t up to 2 (dv/formal). A run
# passes only when the prover says so, so a bound not reached fails.
# rx-data_algebra (the codeword check) runs alone, by name.
FORMAL_DIR := $(BUILD)/formal
# Longest first, so that the short runs fill the other job slots at the end
FORMAL_RUNS := rx-data_window solver-prove rx-order_window rx-order_free solver-cover
# The link layer's runs at its formal size (dv/link/formal), named
# link_HARNESS-TASK
LINK_FORMAL_RUNS := link_pair-progress link_rx_order-prove link_pair-order link_pair-wait \
  link_pair-reach link_rx_order-cover link_tx_buf-prove link_tx_buf-cover link_crc-prove
FORMAL_RUNS += $(LINK_FORMAL_RUNS)
SBY ?= sby

formal: $(addprefix formal-,$(FORMAL_RUNS))
	@echo "formal: $(words $(FORMAL_RUNS)) runs passed"

# $(call formal_run,folder,run name,harness-task): one SymbiYosys task,
# which passes only when the prover says so
formal_run = mkdir -p $(FORMAL_DIR) && echo "formal: $(2)" && cd $(1) && TMPDIR=/tmp $(SBY) -f \
  -d $(CURDIR)/$(FORMAL_DIR)/$(2) $(word 1,$(subst -, ,$(3))).sby $(word 2,$(subst -, ,$(3))) \
  > $(CURDIR)/$(FORMAL_DIR)/$(2).log 2>&1 || { tail -n 20 $(CURDIR)/$(FORMAL_DIR)/$(2).log; exit 1; }

formal-%:
	@$(call formal_run,dv/formal,$*,$*)

formal-link_%:
	@$(call formal_run,dv/link/formal,link_$*,$*)

# Coverage
# Line and branch coverage of the RTL, measured in Verilator because the
# simulator counts none. The tests of the regression list run here with
# their own seeds and words, in one model per file list, top and set of
# defines, and pass or fail as in the regression. In CI these runs are the
# test results (doc/verification.rst says why).
COV_DIR := $(BUILD)/coverage
COV_THRESHOLD := 90
COV_EXCLUDE := lint/coverage_exclude.txt
COV_VERILATOR_FLAGS := --cc --exe --main --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD --x-assign unique --x-initial unique \
  --output-split 20000 --output-split-cfuncs 2000
COV_SOURCES := $(wildcard rtl/*.v rtl/*/*.v rtl/include/*.vh rtl/*.f dv/*/*.sv dv/*/*/*.sv \
  dv/*/*/*/*.sv dv/*/*.svh dv/*/*/*.svh dv/*/*.f dv/*/*/*.f dv/*/*/*/*.f dv/models/*.v)

# Tests of these file lists run in the simulator only: the reduced and
# FCR = 1 builds of the top level, each of which would add a model of about
# 150 MB of C++, the reference model, which holds no RTL, and the reset tests,
# which look for X that a two-state model never shows. The unit tests of
# the reduced and FCR = 1 builds run here. The link layer's loopback
# through two codecs stays in the simulator too. Its model holds both codecs
# and takes about as long to build as the rest of the link's models together,
# each run takes three to four times as long as in the simulator, and the
# link's own tests already reach every line and arm of the link that it does.
# The lane block's tests run in the simulator as well, until its coverage is
# measured and checked as a block of its own.
COV_SKIP_LISTS := dv/tb/files_min.f dv/tb/files_fcr1.f dv/model/files.f dv/gate/reset_x.f \
  dv/gate/link_reset_x.f dv/link/loopback/files.f $(wildcard dv/lane/unit/*/files.f) \
  dv/lane/tb/files.f dv/lane/tb/model.f dv/lane/system/files.f \
  dv/lane/system/files_breaks.f
# The three longest top-level tests run in the simulator too, where they take
# a quarter to a third of the time, and the other tests reach what they cover.
COV_SKIP_TESTS := top_uc1_random top_uc2_rate top_uc5_encoder
COV_TESTS = $(filter-out $(COV_SKIP_TESTS),$(foreach test,$(TESTS),$(if $(filter \
  $(COV_SKIP_LISTS),$(test_list.$(test))),,$(test))))

# A model is named after its file list, top and +define+ words, which go to
# the compiler here.
cov_defines = $(filter +define+%,$(test_plusargs.$(1)))
cov_model = $(subst /,_,$(basename $(test_list.$(1))))-$(test_top.$(1))$(subst =,_,$(subst \
  +define+,-,$(call cov_defines,$(1))))
$(foreach test,$(COV_TESTS),$(eval cov_model.$(test) := $(call cov_model,$(test))) \
  $(eval cov_test.$(cov_model.$(test)) ?= $(test)))
COV_MODELS := $(sort $(foreach test,$(COV_TESTS),$(cov_model.$(test))))
COV_RESULTS := $(COV_TESTS:%=$(COV_DIR)/run/%.result)

# Verilator writes the C++ and a make file, which our make then runs so that
# the compile joins our job server. The fast code is compiled at -O1 and the
# slow code, which only runs at start, without optimization. Every model
# links the same runtime objects, so the first model compiles them and the
# others copy them in, unless their Verilator settings differ.
COV_RUNTIME := $(COV_DIR)/runtime
COV_MAKE_FLAGS := OPT_FAST=-O1 OPT_SLOW=-O0
cov_settings = grep -E '^VM_[A-Z0-9_]+ = ' $(1)/Vsim_classes.mk

.SECONDARY: $(COV_MODELS:%=$(COV_DIR)/%/Vsim.mk)

$(COV_DIR)/%/Vsim.mk: $(COV_SOURCES)
	@mkdir -p $(@D)
	@echo "coverage: build $*"
	@$(VERILATOR) $(COV_VERILATOR_FLAGS) --top-module $(test_top.$(cov_test.$*)) \
	  $(call cov_defines,$(cov_test.$*)) -F $(test_list.$(cov_test.$*)) -Mdir $(@D) --prefix Vsim \
	  > $(@D).build.log 2>&1 || { tail -n 30 $(@D).build.log; exit 1; }

$(COV_RUNTIME)/settings: $(COV_DIR)/$(firstword $(COV_MODELS))/Vsim.mk
	@rm -rf $(@D)
	+@objects=$$(sed -n '/^VM_GLOBAL_/,/^$$/s/^ *\(verilated[a-z_]*\).*/\1.o/p' $(<D)/Vsim_classes.mk); \
	$(MAKE) --no-print-directory -C $(<D) -f Vsim.mk $(COV_MAKE_FLAGS) $$objects > $(<D).runtime.log 2>&1 \
	  || { tail -n 30 $(<D).runtime.log; exit 1; }; \
	mkdir -p $(@D); cd $(<D) && cp $$objects $${objects//.o/.d} $(CURDIR)/$(@D)/
	@$(call cov_settings,$(<D)) > $@

$(COV_DIR)/%/Vsim: $(COV_DIR)/%/Vsim.mk $(COV_RUNTIME)/settings
	@if $(call cov_settings,$(@D)) | cmp -s - $(COV_RUNTIME)/settings; then \
	  cp $(COV_RUNTIME)/*.o $(COV_RUNTIME)/*.d $(@D)/; fi
	+@$(MAKE) --no-print-directory -C $(@D) -f Vsim.mk $(COV_MAKE_FLAGS) >> $(@D).build.log 2>&1 \
	  || { tail -n 30 $(@D).build.log; exit 1; }
	@echo "coverage: built $*"

# A test whose regression line starts a module from a random state starts
# the whole model from random values here.
$(foreach test,$(COV_TESTS),$(eval $(COV_DIR)/run/$(test).result: $(COV_DIR)/$(cov_model.$(test))/Vsim))
$(COV_RESULTS): $(COV_DIR)/run/%.result: FORCE
	$(call run_test,$*,$(@D),$(COV_DIR)/$(cov_model.$*)/Vsim +verilator+seed+$$seed \
	  $(if $(filter-out -,$(test_init.$*)),+verilator+rand+reset+2) \
	  +verilator+coverage+file+$(@D)/$*.dat $$plusargs)

.PHONY: coverage-runs coverage-report

coverage-runs:
	@rm -f $(COV_RESULTS) $(COV_RESULTS:.result=.dat)
	-@$(MAKE) --no-print-directory -k $(TEST_JOBS) --output-sync=target \
	  $(COV_MODELS:%=$(COV_DIR)/%/Vsim) $(COV_RESULTS)

# The link layer is reported and checked as a block of its own, and the
# data of its tests count for it alone, so the codec's figures do not depend
# on them. A test that fails writes no data, and a known failure adds its
# data only when it ran to the end.
COV_LINK := link=rtl/link/+rtl/include/acf_link_,dv/link
cov_data = $(if $(filter dv/link/%,$(test_list.$(1))),link=)$(COV_DIR)/run/$(1).dat
COV_DATA = $(foreach test,$(COV_TESTS),$(if $(filter known_fail,$(test_flag.$(test))),$(if \
  $(wildcard $(COV_DIR)/run/$(test).dat),$(call cov_data,$(test))),$(call cov_data,$(test))))

coverage-report:
	@$(PYTHON) dv/scripts/coverage_report.py --out $(COV_DIR)/report \
	  --exclude $(COV_EXCLUDE) --threshold $(COV_THRESHOLD) --block $(COV_LINK) $(COV_DATA)

coverage: coverage-runs
	@status=0; \
	$(call summarize,$(COV_RESULTS)) | sed 's/^/coverage: /' || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

clean:
	rm -rf $(LINT_DIR) $(ELAB_DIR) $(TEST_DIR) $(COV_DIR) $(BUILD)/synth $(BUILD)/mutants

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
