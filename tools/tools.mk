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
TOOL_VERSIONS = $(POPPY) --version; $(GATESYN) --version; \
  $(LAYPNR) -version; $(EQCHECK) --version

# Gate-level simulation
# $(call GATE_SIM_RUN,file list,top,seed,plusargs,netlist,cell model files)
# Timing paths and checks are off, so every cell switches in zero time.
# Nothing sets an initial value, so flops and macro outputs start at X.
GATE_SIM_THREADS ?= 2
GATE_SIM_RUN = $(POPPY) sim -nospecify --threads $(GATE_SIM_THREADS) \
  --build-threads $(GATE_SIM_THREADS) -F $(1) $(5) $(addprefix -v ,$(6)) \
  --top $(2) --seed $(3) $(4)
