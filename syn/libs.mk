# ============================================================================
# libs.mk : ASAP7 slow-corner libraries for synthesis and timing
# ============================================================================
# FLOW_HOME comes from the environment of the OpenROAD flow scripts.
ASAP7_LIB_DIR    = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS  = $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# SRAM and register-file macros behind the RAM wrappers. The platform gives
# each one a single Liberty model, at the typical corner, which therefore
# stands in at every corner.
ASAP7_MACRO_LIBS = $(ASAP7_LIB_DIR)/fakeram7_256x32.lib \
                   $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib
