# =============================================================================
# config.mk : layout settings of the router block on IHP SG13G2
# =============================================================================

export PLATFORM            = ihp-sg13g2
export DESIGN_NAME        ?= cpr_top
export DESIGN_NICKNAME    ?= $(DESIGN_NAME)

# Netlist and constraints
export SYNTH_NETLIST_FILES ?= $(WORK_HOME)/cpr_top.v
export SDC_FILE            = $(dir $(DESIGN_CONFIG))cpr_layout.sdc

# SRAM macros
SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_1024x64_c2_bm_bist \
              RM_IHPSG13_1P_1024x32_c2_bm_bist \
              RM_IHPSG13_2P_1024x16_c2_bm_bist

export ADDITIONAL_LEFS      = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)

# Corners
export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT   = 100

# Floorplan
# The core sits 20 um inside the die to leave room for the supply ring.
export DIE_AREA         ?= 0 0 4740 4740
export CORE_AREA        ?= 20 20 4720 4720
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 40 40
export TAPCELL_TCL       = $(dir $(DESIGN_CONFIG))cpr_tapcell.tcl

# Repairs
# The design repairs keep 20 % of the slew and capacitance limits in hand,
# because nets rerouted around congestion after them ended up to a fifth over.
export SLEW_MARGIN       = 20
export CAP_MARGIN        = 20

# Global routing goes on where a few areas stay over capacity, so that
# detailed routing clears them, and its DRC count decides.
export PRE_RESIZE_TCL    = $(dir $(DESIGN_CONFIG))cpr_macro_buffers.tcl
export GLOBAL_ROUTE_ARGS = -congestion_iterations 30 -congestion_report_iter_step 5 \
                           -allow_congestion -verbose

# Power grid
export PDN_TCL = $(dir $(DESIGN_CONFIG))cpr_pdn.tcl

# Limit repair after global routing
export POST_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))cpr_route_repair.tcl

# Final checks
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))cpr_final_checks.tcl
