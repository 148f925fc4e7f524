rtl/check/cpr_fifo_check.sv
rtl/check/cpr_dd_ingress_check.sv
rtl/check/cpr_dd_bins_check.sv
rtl/check/cpr_dd_tables_check.sv
rtl/check/cpr_dd_store_check.sv
rtl/check/cpr_dd_sweep_check.sv
rtl/check/cpr_dd_search_check.sv
rtl/check/cpr_dd_report_check.sv
rtl/check/cpr_dd_ctrl_check.sv
rtl/check/cpr_dd_top_check.sv
rtl/check/cpr_fifo_bind.sv
rtl/check/cpr_dd_ingress_bind.sv
rtl/check/cpr_dd_bins_bind.sv
rtl/check/cpr_dd_tables_bind.sv
rtl/check/cpr_dd_store_bind.sv
rtl/check/cpr_dd_sweep_bind.sv
rtl/check/cpr_dd_search_bind.sv
rtl/check/cpr_dd_report_bind.sv
rtl/check/cpr_dd_ctrl_bind.sv
rtl/check/cpr_dd_top_bind.sv
