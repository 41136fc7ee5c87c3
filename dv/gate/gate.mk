# Gate-level checks on the synthesized default build

GATE_DIR := $(BUILD)/gate
GATE_SYN_NETLIST := $(BUILD)/synth/$(TOP)/$(TOP).v
GATE_NETLIST ?= $(GATE_SYN_NETLIST)
GATE_SEED ?= 1
GATE_WORDS ?= 2000
GATE_TIMEOUT ?= 3600

# The platform's cell models, read in place
GATE_CELL_DIR = $(PLATFORM_DIR)/verilog/stdcell
GATE_CELL_MODELS = \
  $(GATE_CELL_DIR)/asap7sc7p5t_AO_$(ASAP7_VT)VT_TT_201020.v \
  $(GATE_CELL_DIR)/asap7sc7p5t_INVBUF_$(ASAP7_VT)VT_TT_201020.v \
  $(GATE_CELL_DIR)/asap7sc7p5t_OA_$(ASAP7_VT)VT_TT_201020.v \
  $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_$(ASAP7_VT)VT_TT_220101.v \
  $(GATE_CELL_DIR)/asap7sc7p5t_SIMPLE_$(ASAP7_VT)VT_TT_201020.v \
  $(GATE_CELL_DIR)/empty.v

GATE_SOURCES := $(wildcard rtl/*.v rtl/*/*.v rtl/include/*.vh) rtl/acf.f $(SYN_SDC)

.PHONY: gate gate-sim gate-reset-x gate-netlist
.PHONY: gate-link gate-link-sim gate-link-reset-x gate-link-netlist

# Both runs, one after the other, each with its own verdict
gate:
	@status=0; \
	$(MAKE) --no-print-directory gate-sim || status=1; \
	$(MAKE) --no-print-directory gate-reset-x || status=1; \
	exit $$status

# Synthesis runs when the default netlist is missing or older than the RTL.
# A netlist given as GATE_NETLIST is taken as it is.
$(GATE_SYN_NETLIST): $(GATE_SOURCES)
	@$(MAKE) --no-print-directory synth SYN_TOP=$(TOP) SYN_FLIST=rtl/acf.f

# The netlist's top becomes acf_top_netlist under the wrapper dv/gate/acf_top_gate.sv
gate-netlist: $(filter $(GATE_SYN_NETLIST),$(GATE_NETLIST))
	$(call gate_copy,$(TOP),$(GATE_NETLIST))

# $(call gate_copy,top,netlist): checks that the netlist and the cell models
# are there, then copies the netlist with its top renamed to top_netlist
# into the build folder
define gate_copy
	@mkdir -p $(GATE_DIR)
	@[ -f "$(2)" ] || { echo "gate: no netlist $(2)"; exit 1; }
	@missing=0; for file in $(GATE_CELL_MODELS); do \
	  [ -f "$$file" ] || { echo "gate: missing cell model $$file"; missing=1; }; \
	done; exit $$missing
	@sed 's/^module $(1)(/module $(1)_netlist(/' $(2) > $(GATE_DIR)/$(1)_netlist.v
	@grep -q '^module $(1)_netlist(' $(GATE_DIR)/$(1)_netlist.v \
	  || { echo "gate: no module $(1) in $(2)"; exit 1; }
endef

# $(call gate_run,name,file list,top,plusargs[,netlist copy,seed]): PASS
# when the simulator exits 0 and the closing line has at least one check
# passed and none failed
define gate_run
	@log=$(GATE_DIR)/$(1).log; status=0; start=$$SECONDS; \
	timeout -k 30 $(GATE_TIMEOUT) $(call GATE_SIM_RUN,$(2),$(3),$(or $(6),$(GATE_SEED)),+seed=$(or $(6),$(GATE_SEED)) $(4),$(or $(5),$(GATE_DIR)/$(TOP)_netlist.v),$(GATE_CELL_MODELS)) \
	  > $$log 2>&1 || status=$$?; \
	closing=$$(grep -E '^([A-Za-z_]+: )?[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1 || true); \
	passed=$$(sed -E 's/^([A-Za-z_]+: )?([0-9]+) passed.*/\2/' <<< "$${closing:-0 passed}"); \
	fails=$$(sed -E 's/.* ([0-9]+) failed.*/\1/' <<< "$${closing:-x 0 failed}"); \
	if [ $$status -eq 124 ]; then verdict="FAIL"; reason="timed out after $(GATE_TIMEOUT) s"; \
	elif [ $$status -ne 0 ]; then verdict="FAIL"; reason="exit $$status"; \
	elif [ -z "$$closing" ]; then verdict="FAIL"; reason="no closing line"; \
	elif [ $$fails -ne 0 ] || [ $$passed -eq 0 ]; then verdict="FAIL"; reason="$$closing"; \
	else verdict="PASS"; reason="$$closing"; fi; \
	echo "$$verdict gate $(1) seed=$(or $(6),$(GATE_SEED)) $$((SECONDS - start)) s ($$reason)" \
	  | tee $(GATE_DIR)/$(1).result; \
	[ $$verdict = PASS ] || { tail -n 20 $$log; exit 1; }
endef

# One top-level test on the netlist, expected values from the reference model
gate-sim: gate-netlist
	$(call gate_run,uc1_random,dv/gate/tb.f,tb,+TEST=uc1_random +WORDS=$(GATE_WORDS))

# Reset from X, control outputs known
gate-reset-x: gate-netlist
	$(call gate_run,reset_x,dv/gate/reset_x_gate.f,tb_reset_x,)

# Link layer
# Two netlist instances back to back in the link testbench. The test is
# link_random by default, whose seed 1 draws about 3% bad flits each way
# with replays, cut flits, stray beats and a full receive window.
GATE_LINK_SYN_NETLIST := $(BUILD)/synth/acf_link/acf_link.v
GATE_LINK_NETLIST ?= $(GATE_LINK_SYN_NETLIST)
GATE_LINK_TEST ?= random
GATE_LINK_SEED ?= 1
GATE_LINK_FLITS ?= 3000
GATE_LINK_COPY = $(GATE_DIR)/acf_link_netlist.v
GATE_LINK_VECTORS = $(GATE_DIR)/link_$(GATE_LINK_TEST).vectors

GATE_LINK_SOURCES := $(wildcard rtl/link/*.v rtl/mem/*.v) rtl/include/acf_link_defs.vh \
  rtl/acf_link.f $(SYN_SDC)

gate-link:
	@status=0; \
	$(MAKE) --no-print-directory gate-link-sim || status=1; \
	$(MAKE) --no-print-directory gate-link-reset-x || status=1; \
	exit $$status

$(GATE_LINK_SYN_NETLIST): $(GATE_LINK_SOURCES)
	@$(MAKE) --no-print-directory synth SYN_TOP=acf_link SYN_FLIST=rtl/acf_link.f

gate-link-netlist: $(filter $(GATE_LINK_SYN_NETLIST),$(GATE_LINK_NETLIST))
	$(call gate_copy,acf_link,$(GATE_LINK_NETLIST))

# The CRC vectors come from the test's own generator, as in the regression
gate-link-sim: gate-link-netlist
	@$(PYTHON) dv/link/scripts/gen_crc_vectors.py --seed $(GATE_LINK_SEED) \
	  --out $(GATE_LINK_VECTORS) > $(GATE_DIR)/link_$(GATE_LINK_TEST).gen.log 2>&1 \
	  || { echo "FAIL gate link_$(GATE_LINK_TEST): vector generator failed"; \
	       cat $(GATE_DIR)/link_$(GATE_LINK_TEST).gen.log; exit 1; }
	$(call gate_run,link_$(GATE_LINK_TEST),dv/gate/link_tb.f,tb_link,+TEST=$(GATE_LINK_TEST) \
	  +FLITS=$(GATE_LINK_FLITS) +vectors=$(abspath $(GATE_LINK_VECTORS)),$(GATE_LINK_COPY),$(GATE_LINK_SEED))

gate-link-reset-x: gate-link-netlist
	$(call gate_run,link_reset_x,dv/gate/link_reset_x_gate.f,tb_link_reset_x,,$(GATE_LINK_COPY),$(GATE_LINK_SEED))
