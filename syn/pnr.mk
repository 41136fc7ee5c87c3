# Layout unit by unit, and of the link layer whole at a reduced size, with
# equivalence of each routed netlist to its RTL

PNR_CODEC_UNITS := acf_ingress acf_syndrome acf_solver acf_chien acf_forney acf_corrector \
  acf_encoder acf_regs
PNR_LINK_UNITS := acf_link_tx_buf acf_link_tx_sched acf_link_rx_check acf_link_rx_order \
  acf_link_regs acf_link_reduced
PNR_UNITS := $(PNR_CODEC_UNITS) $(PNR_LINK_UNITS)
PNR_CONFIG := syn/pnr/config.mk
PNR_SDC := syn/pnr/constraints.sdc
PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 4
PNR_LAYOUT_WALL ?= 7200
PNR_EQ_WALL ?= 3600

# File list and top module of each layout
# A unit is its own top at default parameters. The reduced link layer is
# acf_link with the parameters of its file list, which synthesis and the
# equivalence reference both read.
pnr_flist = $(or $(pnr_flist.$(1)),$(if $(filter acf_link%,$(1)),rtl/acf_link.f,rtl/acf.f))
pnr_top = $(or $(pnr_top.$(1)),$(1))
pnr_flist.acf_link_reduced := syn/pnr/acf_link_reduced.f
pnr_top.acf_link_reduced := acf_link

# Layouts of a whole block, which also report the paths between its units
PNR_WHOLE := acf_link_reduced

.PHONY: pnr pnr-codec pnr-link $(addprefix pnr-,$(PNR_UNITS))

# Every layout of a set runs even when one fails, then the table of all of them
pnr_set.pnr := $(PNR_UNITS)
pnr_set.pnr-codec := $(PNR_CODEC_UNITS)
pnr_set.pnr-link := $(PNR_LINK_UNITS)

pnr pnr-codec pnr-link: check-pdk
	@status=0; \
	$(MAKE) --no-print-directory -k $(addprefix pnr-,$(pnr_set.$@)) || status=1; \
	echo; \
	$(PYTHON) syn/pnr_report.py --summary $(foreach unit,$(pnr_set.$@),$(PNR_DIR)/$(unit)/summary.json) \
	  || status=1; \
	exit $$status

# One layout: synthesis, layout, equivalence, then its table. A step that
# fails leaves the later ones unrun, which the table shows as missing.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%: check-pdk
	@unit=$*; top=$(call pnr_top,$*); dir=$(PNR_DIR)/$*; start=$$SECONDS; \
	export PNR_TOP=$$top PNR_BETWEEN_UNITS=$(if $(filter $*,$(PNR_WHOLE)),1,0); \
	rm -rf $$dir; mkdir -p $$dir/synth $$dir/eq/in; \
	echo "pnr: $$unit synthesis"; \
	if ! $(call SYN_RUN_STAGED,$(call pnr_flist,$*),$(call pnr_top,$*),$(PNR_SDC),$$dir/synth,$$dir/eq/in/stages) \
	  > $$dir/synth.log 2>&1; then echo "pnr: $$unit synthesis failed, see $$dir/synth.log"; \
	elif echo "pnr: $$unit layout" && ! ( $(call LAYOUT_RUN,$(PNR_CONFIG),$*,$$dir/synth/$$top.v,$(PNR_SDC),$$dir/layout,$(PNR_CORES),timeout -k 60 $(PNR_LAYOUT_WALL)) ) \
	  > $$dir/layout.log 2>&1; then echo "pnr: $$unit layout failed, see $$dir/layout.log"; \
	else \
	  echo "pnr: $$unit equivalence"; \
	  cp $(call layout_netlist,$*,$$dir/layout) $$dir/eq/in/net.v; \
	  if ! $(call EQ_REF,$(call pnr_flist,$*),$(call pnr_top,$*),$$dir/eq/in/ref.v) > $$dir/eq/ref.log 2>&1; then \
	    echo "pnr: $$unit reference failed, see $$dir/eq/ref.log"; \
	  else \
	    $(call EQ_JOB,$(call pnr_top,$*),$(PNR_EQ_WALL)) > $$dir/eq/job.yaml; \
	    status=0; ( $(call EQ_RUN,$$dir/eq,timeout -k 60 $$(($(PNR_EQ_WALL) + 300))) ) \
	      > $$dir/eq/run.log 2>&1 || status=$$?; \
	    echo $$status > $$dir/equivalence.status; \
	  fi; \
	fi; \
	echo $$((SECONDS - start)) > $$dir/seconds; \
	$(PYTHON) syn/pnr_report.py --unit $$unit --out $$dir/summary.json \
	  --signoff $(call layout_reports,$*,$$dir/layout)/signoff.rpt \
	  --drc $(call layout_reports,$*,$$dir/layout)/5_route_drc.rpt \
	  --paths $(call layout_reports,$*,$$dir/layout) \
	  $(if $(filter $*,$(PNR_WHOLE)),--between $(call layout_reports,$*,$$dir/layout)/signoff_WC_between.txt) \
	  --equivalence $$dir/equivalence.status --seconds $$dir/seconds
