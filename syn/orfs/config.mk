# ============================================================================
# config.mk : OpenROAD flow settings for one block on ASAP7
# ============================================================================
# DESIGN_NAME, VERILOG_FILES and DESIGN_TAG come from the calling Makefile.

export PLATFORM              = asap7
export SDC_FILE              = $(IDS_SYN_DIR)/constraints.sdc

export SYNTH_HDL_FRONTEND    = slang
export SYNTH_ARGS            = -noabc
export SYNTH_HIERARCHICAL    = 0
export ADDER_MAP_FILE        =

export CORNER                = WC
export CORNERS               = WC BC
export WC_LIB_FILES          = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES          = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION      = 45
export PLACE_DENSITY         = 0.55
export MACRO_PLACE_HALO      = 2 2
export GDS_ALLOW_EMPTY       = fake.*
export SKIP_LAST_GASP        = 1
