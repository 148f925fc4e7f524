rtl/cpr_apb_pkg.sv
rtl/cpr_fdw_pkg.sv
rtl/cpr_fdw_lookup_if.sv
rtl/cpr_fdw_beat_if.sv
rtl/cpr_fdw_model_if.sv
rtl/cpr_fdw_phase_if.sv
rtl/cpr_fdw_weight_if.sv
rtl/cpr_fdw_stream_if.sv
rtl/cpr_fdw_table_if.sv
rtl/cpr_ram_sp.sv
rtl/cpr_fdw_fifo.sv
rtl/cpr_fdw_header_check.sv
rtl/cpr_fdw_ingress.sv
rtl/cpr_fdw_tables_store.sv
rtl/cpr_fdw_tables_copy.sv
rtl/cpr_fdw_tables_commit.sv
rtl/cpr_fdw_tables.sv
rtl/cpr_fdw_phase.sv
rtl/cpr_fdw_quarter_table.sv
rtl/cpr_fdw_rotor.sv
rtl/cpr_fdw_lane.sv
rtl/cpr_fdw_lanes.sv
rtl/cpr_fdw_egress.sv
rtl/cpr_fdw_ctrl_counters.sv
rtl/cpr_fdw_ctrl.sv
rtl/cpr_fdw_top.sv
