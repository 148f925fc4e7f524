# =============================================================================
# cpr_top_config.mk : router layout settings over the shared ones
# =============================================================================

include $(dir $(DESIGN_CONFIG))config.mk

# Limit repair after global routing
export POST_GLOBAL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))cpr_top_route_repair.tcl
