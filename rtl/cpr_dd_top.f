rtl/cpr_apb_pkg.sv
rtl/cpr_dd_pkg.sv
rtl/cpr_dd_lookup_if.sv
rtl/cpr_dd_packet_if.sv
rtl/cpr_dd_commit_if.sv
rtl/cpr_dd_gain_if.sv
rtl/cpr_dd_slope_if.sv
rtl/cpr_dd_store_if.sv
rtl/cpr_dd_window_if.sv
rtl/cpr_dd_result_if.sv
rtl/cpr_dd_record_if.sv
rtl/cpr_dd_table_if.sv
rtl/cpr_dd_mean_if.sv
rtl/cpr_ram_sp.sv
rtl/cpr_fifo.sv
rtl/cpr_table_copy.sv
rtl/cpr_dd_header_check.sv
rtl/cpr_dd_ingress.sv
rtl/cpr_dd_tables_store.sv
rtl/cpr_dd_tables_slopes.sv
rtl/cpr_dd_tables_commit.sv
rtl/cpr_dd_tables.sv
rtl/cpr_dd_bins_norm.sv
rtl/cpr_dd_bins_clear.sv
rtl/cpr_dd_bins.sv
rtl/cpr_dd_store.sv
rtl/cpr_dd_sweep_delay.sv
rtl/cpr_dd_sweep_tree.sv
rtl/cpr_dd_sweep_results.sv
rtl/cpr_dd_sweep.sv
rtl/cpr_dd_search_boxcar.sv
rtl/cpr_dd_search_run.sv
rtl/cpr_dd_search.sv
rtl/cpr_dd_report.sv
rtl/cpr_dd_ctrl_counters.sv
rtl/cpr_dd_ctrl.sv
rtl/cpr_dd_top.sv
