# Command lines of the simulator, synthesis, layout and equivalence tools

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

POPPY ?= poppy
GATESYN ?= gatesyn
LAYPNR ?= laypnr
EQCHECK ?= eqcheck

# Simulation
# $(call SIM_RUN,file list,top,seed,plusargs,module started from random state or -)
SIM_RUN = $(POPPY) sim -F $(1) --top $(2) --seed $(3) \
  $(if $(filter-out -,$(5)),--two-state=random:$(3) --two-state-module $(5)) $(4)

# $(call SIM_BUILD,file list,top): compile only
SIM_BUILD = $(POPPY) sim --lint-only -F $(1) --top $(2)

# $(call SIM_WATCHDOG,simulated time limit)
SIM_WATCHDOG = -timeout $(1)

# Elaboration check
# $(call ELAB_RUN,file list,top,macro models,macro modules)
ELAB_RUN = $(GATESYN) lint --top $(2) --rules chip --no-latches --portable \
  $(addprefix --ours ,$(3)) $(addprefix --blackbox ,$(4)) -F $(1)

# Synthesis
# $(call SYN_RUN,file list,top,constraints,output folder)
SYN_RUN = SYN_FLIST=$(1) SYN_TOP=$(2) SYN_SDC=$(3) SYN_OUT=$(4) \
  SYN_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" \
  SYN_LEFS="$(TECH_LEF) $(SC_LEF) $(MACRO_LEFS)" \
  SYN_DONT_USE="$(DONT_USE_CELLS)" SYN_RESET=$(RESET_PORT) \
  SYN_EFFORT=$(SYN_EFFORT) SYN_THREADS=$(JOBS) \
  $(GATESYN) $(TOOLS_DIR)/synth.tcl

# $(call SYN_RUN_STAGED,file list,top,constraints,output folder,stages folder)
# For equivalence: registers keep their polarity and the inner stages are
# written as hints for the checker.
SYN_RUN_STAGED = SYN_STAGES=$(abspath $(5)) SYN_SAME_POLARITY=1 $(call SYN_RUN,$(1),$(2),$(3),$(4))

# $(call STA_RUN,netlist,top,constraints,output folder)
# SYN_PLACE=1 times after a quick placement and repair (syn/sta.tcl)
SYN_PLACE ?=
STA_RUN = STA_NETLIST=$(1) STA_TOP=$(2) STA_SDC=$(3) STA_OUT=$(4) \
  STA_SLOW_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" \
  STA_FAST_LIBS="$(FAST_LIBS) $(MACRO_LIBS)" \
  $(if $(filter 1,$(SYN_PLACE)),STA_PLACE=1 STA_PLATFORM_DIR=$(PLATFORM_DIR) \
    STA_LEFS="$(TECH_LEF) $(SC_LEF) $(MACRO_LEFS)" STA_DONT_USE="$(DONT_USE_CELLS)") \
  $(LAYPNR) -exit syn/sta.tcl

# Versions, for the build log
KLAYOUT ?= klayout
TOOL_VERSIONS = $(POPPY) --version; $(GATESYN) --version; \
  $(LAYPNR) -version; $(EQCHECK) --version; $(KLAYOUT) -v

# Gate-level simulation
# $(call GATE_SIM_RUN,file list,top,seed,plusargs,netlist,cell model files)
# Timing paths and checks are off, so every cell switches in zero time.
# Nothing sets an initial value, so flops and macro outputs start at X.
GATE_SIM_THREADS ?= 2
GATE_SIM_RUN = $(POPPY) sim -nospecify --threads $(GATE_SIM_THREADS) \
  --build-threads $(GATE_SIM_THREADS) -F $(1) $(5) $(addprefix -v ,$(6)) \
  --top $(2) --seed $(3) $(4)

# Layout and equivalence
# The stock layout flow runs on the router from the netlist of synthesis.
# The flow would run synthesis again on every call, so the netlist and
# constraints are put in its results folder beforehand and make is told
# (-o) that they are up to date.
LAYOUT_PLATFORM := asap7
LAYOUT_FLOW = $(FLOW_HOME)/Makefile
layout_results = $(abspath $(2))/results/$(LAYOUT_PLATFORM)/$(1)/base

# $(call LAYOUT_RUN,config,unit,netlist,constraints,work folder,cores,prefix)
# The prefix (a time limit, say) goes before the flow's make.
LAYOUT_RUN = mkdir -p $(call layout_results,$(2),$(5)) && \
  cp $(3) $(call layout_results,$(2),$(5))/1_2_yosys.v && \
  cp $(4) $(call layout_results,$(2),$(5))/1_2_yosys.sdc && \
  MAKEFLAGS= $(7) $(MAKE) -f $(LAYOUT_FLOW) DESIGN_CONFIG=$(abspath $(1)) \
    PNR_UNIT=$(2) PNR_NETLIST=$(abspath $(3)) WORK_HOME=$(abspath $(5)) \
    NUM_CORES=$(6) OPENROAD_EXE=$$(command -v $(LAYPNR)) \
    -o $(call layout_results,$(2),$(5))/1_2_yosys.v \
    -o $(call layout_results,$(2),$(5))/1_2_yosys.sdc

# Routed netlist and reports of a unit in its work folder
layout_netlist = $(call layout_results,$(1),$(2))/6_final.v
layout_reports = $(abspath $(2))/reports/$(LAYOUT_PLATFORM)/$(1)/base

# $(call EQ_REF,file list,top,output file): the RTL as the equivalence
# reference, with the register-file macro kept as a box
EQ_REF = $(GATESYN) ref --top $(2) -F $(1) $(addprefix --lib ,$(MACRO_LIBS)) \
  --ignore-assertions -o $(3) --findings $(3).findings

# $(call EQ_JOB,top,wall budget in s): the job file, on standard output.
# The checker refuses inputs in the folder it runs in, so reference, routed
# netlist and synthesis stages lie in in/ below it. Synthesis may merge or
# drop registers, so they are compared as free registers (mode replace), with
# the stages as hints. Cells are read at the slow corner, macros at their pins.
eq_quote = [$(subst $(eq_space),$(eq_comma) ,$(foreach word,$(1),'$(word)'))]
eq_space := $(subst ,, )
eq_comma := ,

# $(call eq_job,top,wall budget in s,further lines): the lines every job has
eq_job = printf '%s\n' \
  "input_paths:" \
  "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/net.v', 'in/ref.v.boxes']" \
  "verilog_design1_top: '$(1)'" \
  "verilog_design2_top: '$(1)'" \
  "liberty_files: $(call eq_quote,$(SLOW_LIBS) $(MACRO_LIBS))" \
  "golden_x: free" \
  "coarse_cells: true" \
  "hints: ['in/stages']" \
  "budget_wall_s: $(2)" \
  "log_file: eqcheck.log" \
  $(3)

EQ_JOB = $(call eq_job,$(1),$(2),"mode: replace" "clock: ['clk']")

# $(call EQ_RUN,folder,prefix): exits 0 only when the netlist is proved equal
EQ_RUN = cd $(1) && $(2) $(EQCHECK) --config job.yaml

# $(call EQ_JOB_RESET,top,wall budget in s,clocks,active-low resets,threads):
# the job file of a check from reset, on standard output. Both sides start
# with every reset held low for one clock and every register free, so a
# register that differs only in its reset value, or that synthesis merged,
# is judged by what the outputs show from then on.
eq_resets = {$(subst @, ,$(subst $(eq_space),$(eq_comma) ,$(foreach port,$(1),$(port):@0)))}
EQ_JOB_RESET = $(call eq_job,$(1),$(2),"mode: reset" "reset: $(call eq_resets,$(4))" "reset_cycles: 1" \
  "clock: $(call eq_quote,$(3))" $(if $(word 2,$(3)),"control_rule: off") "threads: $(5)")
