# Layout of the default build unit by unit, with equivalence of each routed
# netlist to its RTL

PNR_UNITS := acf_ingress acf_syndrome acf_solver acf_chien acf_forney acf_corrector \
  acf_encoder acf_regs
PNR_FLIST := rtl/acf.f
PNR_CONFIG := syn/pnr/config.mk
PNR_SDC := syn/pnr/constraints.sdc
PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 4
PNR_LAYOUT_WALL ?= 7200
PNR_EQ_WALL ?= 3600

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))

# Every unit runs even when one fails, then the table of all of them
pnr: check-pdk
	@status=0; \
	$(MAKE) --no-print-directory -k $(addprefix pnr-,$(PNR_UNITS)) || status=1; \
	echo; \
	$(PYTHON) syn/pnr_report.py --summary $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/summary.json) \
	  || status=1; \
	exit $$status

# One unit: synthesis, layout, equivalence, then its table. A step that fails
# leaves the later ones unrun, which the table shows as missing.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%: check-pdk
	@unit=$*; dir=$(PNR_DIR)/$*; start=$$SECONDS; \
	rm -rf $$dir; mkdir -p $$dir/synth $$dir/eq/in; \
	echo "pnr: $$unit synthesis"; \
	if ! $(call SYN_RUN_STAGED,$(PNR_FLIST),$*,$(PNR_SDC),$$dir/synth,$$dir/eq/in/stages) \
	  > $$dir/synth.log 2>&1; then echo "pnr: $$unit synthesis failed, see $$dir/synth.log"; \
	elif echo "pnr: $$unit layout" && ! ( $(call LAYOUT_RUN,$(PNR_CONFIG),$*,$$dir/synth/$*.v,$(PNR_SDC),$$dir/layout,$(PNR_CORES),timeout -k 60 $(PNR_LAYOUT_WALL)) ) \
	  > $$dir/layout.log 2>&1; then echo "pnr: $$unit layout failed, see $$dir/layout.log"; \
	else \
	  echo "pnr: $$unit equivalence"; \
	  cp $(call layout_netlist,$*,$$dir/layout) $$dir/eq/in/net.v; \
	  if ! $(call EQ_REF,$(PNR_FLIST),$*,$$dir/eq/in/ref.v) > $$dir/eq/ref.log 2>&1; then \
	    echo "pnr: $$unit reference failed, see $$dir/eq/ref.log"; \
	  else \
	    $(call EQ_JOB,$*,$(PNR_EQ_WALL)) > $$dir/eq/job.yaml; \
	    status=0; ( $(call EQ_RUN,$$dir/eq,timeout -k 60 $$(($(PNR_EQ_WALL) + 300))) ) \
	      > $$dir/eq/run.log 2>&1 || status=$$?; \
	    echo $$status > $$dir/equivalence.status; \
	  fi; \
	fi; \
	echo $$((SECONDS - start)) > $$dir/seconds; \
	$(PYTHON) syn/pnr_report.py --unit $$unit --out $$dir/summary.json \
	  --signoff $(call layout_reports,$*,$$dir/layout)/signoff.rpt \
	  --drc $(call layout_reports,$*,$$dir/layout)/5_route_drc.rpt \
	  --equivalence $$dir/equivalence.status --seconds $$dir/seconds
