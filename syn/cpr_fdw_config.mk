# =============================================================================
# cpr_fdw_config.mk : layout settings of the weighting engine
# =============================================================================

# The engine shares the router's constraints, rows, repairs, supply grid and
# final checks, and differs in its die and its SRAM macros.
export DESIGN_NAME     = cpr_fdw_top
export DESIGN_NICKNAME = cpr_fdw_top

# Floorplan
export DIE_AREA  ?= 0 0 2600 2600
export CORE_AREA ?= 20 20 2580 2580

include $(dir $(DESIGN_CONFIG))config.mk

# SRAM macros
SRAM_MACROS = RM_IHPSG13_1P_1024x64_c2_bm_bist \
              RM_IHPSG13_1P_256x64_c2_bm_bist

# Repairs
# Hold is repaired to 0.3 ns, because routing took up to 0.05 ns back from
# the 0.2 ns margin at the fast corner, between the input stages and the data
# FIFO of the ingress.
export HOLD_SLACK_MARGIN = 0.3
