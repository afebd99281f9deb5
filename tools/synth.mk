# SYNTHESIS
# The slow-corner cells as the platform lists them, then the macros of the RAM wrapper.
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS = $(foreach macro,fakeram7_256x32 fakeram7_2048x39 fakeram_256x128 fakeram7_64x256 fakeram7_256x256,\
  $(ASAP7_LIB_DIR)/$(macro).lib)
SYNTH_THREADS ?= $(JOBS)

# A run: $(call SYNTH_RUN,file list,output folder)
# The run record turns a constraint that could not be applied into a failed run instead of a warning.
SYNTH_RUN = mkdir -p $(2) && gatesyn --run-record $(2)/run.json tools/synth.tcl $(1) syn/ulm.sdc $(2) \
  $(SYNTH_THREADS) $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
