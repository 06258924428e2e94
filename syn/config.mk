# OpenROAD flow settings for clm_lmac on ASAP7

export PLATFORM          = asap7
UNIT                    ?= clm_lmac
export DESIGN_NAME       = $(UNIT)
export DESIGN_NICKNAME   = $(UNIT)_$(BUILD)
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS        = -noabc
export SYNTH_HIERARCHICAL = $(if $(filter clm_lmac,$(UNIT)),1,0)
export VERILOG_FILES     = $(shell $(REPO)/syn/flist.sh $(REPO)/rtl/clm_lmac.f)
export VERILOG_TOP_PARAMS = SMALL_BUILD $(SMALL)
export SDC_FILE          = $(REPO)/syn/constraint.sdc
export ADDER_MAP_FILE    =

# SRAM macros behind clm_ram_sp and clm_ram_1r1w
export ADDITIONAL_LEFS   = $(sort $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef) \
                                  $(wildcard $(PLATFORM_DIR)/lef/fakeregfile*.lef))
export ADDITIONAL_LIBS   = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram*.lib) \
                                  $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeregfile*.lib))
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export CORNER            = WC
export CORNERS           = WC BC
export GDS_ALLOW_EMPTY   = fake.*
export MACRO_PLACE_HALO  = 2 2

# The receive station-address match compares every entry in parallel, so its
# 128 x 48 table is built from flops and not from a macro. The receive staging
# entry queue (64 x 176, the largest flop array) is also kept in flops, outside
# the staging SRAM, so an uncorrectable staging word cannot lose the entries
# behind it.
export SYNTH_MEMORY_MAX_BITS = 12288

# Layout of one unit (make pnr)
export CORE_UTILIZATION  = 30
export PLACE_DENSITY     = 0.60
export MIN_ROUTING_LAYER = M2
export MAX_ROUTING_LAYER = M7

# Setup and hold slack per corner, read by pnr_report.py
export POST_FINAL_REPORT_TCL = $(REPO)/syn/corners.tcl
