rtl/cpr_dd_pkg.sv
rtl/cpr_dd_commit_if.sv
rtl/cpr_dd_slope_if.sv
rtl/cpr_dd_store_if.sv
rtl/cpr_dd_result_if.sv
rtl/cpr_dd_window_if.sv
rtl/cpr_ram_sp.sv
rtl/cpr_dd_store.sv
rtl/cpr_dd_sweep_delay.sv
rtl/cpr_dd_sweep_tree.sv
rtl/cpr_dd_sweep_results.sv
rtl/cpr_dd_sweep.sv
rtl/check/cpr_dd_store_check.sv
rtl/check/cpr_dd_store_bind.sv
rtl/check/cpr_dd_sweep_check.sv
rtl/check/cpr_dd_sweep_bind.sv
dv/unit/dd_sweep/tb_dd_sweep_model_pkg.sv
dv/unit/dd_sweep/tb_dd_sweep.sv
