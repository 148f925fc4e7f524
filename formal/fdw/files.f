cpr_apb_pkg.sv
cpr_fdw_pkg.sv
cpr_fdw_lookup_if.sv
cpr_fdw_beat_if.sv
cpr_fdw_model_if.sv
cpr_fdw_phase_if.sv
cpr_fdw_weight_if.sv
cpr_fdw_stream_if.sv
cpr_fdw_table_if.sv
cpr_ram_sp.sv
cpr_fdw_fifo.sv
cpr_fdw_header_check.sv
cpr_fdw_ingress.sv
cpr_fdw_tables_store.sv
cpr_fdw_tables_copy.sv
cpr_fdw_tables_commit.sv
cpr_fdw_tables.sv
cpr_fdw_phase_formal.sv
cpr_fdw_rotor_formal.sv
cpr_fdw_lane_formal.sv
cpr_fdw_lanes.sv
cpr_fdw_egress.sv
cpr_fdw_ctrl_counters.sv
cpr_fdw_ctrl.sv
cpr_fdw_top.sv
cpr_fdw_formal.sv
