+incdir+dv/unit/remap_ctrl
rtl/cpr_apb_pkg.sv
rtl/cpr_pkg.sv
rtl/cpr_lookup_if.sv
rtl/cpr_early_if.sv
rtl/cpr_route_if.sv
rtl/cpr_table_if.sv
rtl/cpr_flush_if.sv
rtl/cpr_ram_sp.sv
rtl/cpr_remap_dirty.sv
rtl/cpr_remap_station.sv
rtl/cpr_remap.sv
rtl/cpr_ctrl_counters.sv
rtl/cpr_ctrl.sv
dv/unit/remap_ctrl/tb_remap_ctrl.sv
rtl/check/cpr_remap_check.sv
rtl/check/cpr_remap_bind.sv
rtl/check/cpr_ctrl_check.sv
rtl/check/cpr_ctrl_bind.sv
