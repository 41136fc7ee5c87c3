# ASAP7 libraries, read in place from the flow's platform folder

PLATFORM_DIR ?= $(if $(FLOW_HOME),$(FLOW_HOME)/platforms/asap7)
ASAP7_VT ?= R

ASAP7_LIB_DIR = $(PLATFORM_DIR)/lib/NLDM
ASAP7_LEF_DIR = $(PLATFORM_DIR)/lef

# $(call asap7_libs,corner): the standard cells of one corner (SS or FF)
asap7_libs = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_$(ASAP7_VT)VT_$(1)_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_$(ASAP7_VT)VT_$(1)_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_$(ASAP7_VT)VT_$(1)_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_$(ASAP7_VT)VT_$(1)_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_$(ASAP7_VT)VT_$(1)_nldm_220123.lib

SLOW_LIBS = $(call asap7_libs,SS)
FAST_LIBS = $(call asap7_libs,FF)

# The register-file macro has one Liberty view, which serves both corners.
# It is read after the cells, whose first file sets the time unit (ps).
MACRO_LIBS = $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib
MACRO_LEFS = $(ASAP7_LEF_DIR)/fakeregfile_128x64.lef

TECH_LEF = $(ASAP7_LEF_DIR)/asap7_tech_1x_201209.lef
SC_LEF = $(ASAP7_LEF_DIR)/asap7sc7p5t_28_$(ASAP7_VT)_1x_220121a.lef

DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

PDK_FILES = $(SLOW_LIBS) $(FAST_LIBS) $(MACRO_LIBS) $(MACRO_LEFS) $(TECH_LEF) $(SC_LEF)
