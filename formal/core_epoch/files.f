cpr_apb_pkg.sv
cpr_pkg.sv
cpr_commit_if.sv
cpr_early_if.sv
cpr_flush_if.sv
cpr_lookup_if.sv
cpr_read_if.sv
cpr_release_if.sv
cpr_route_if.sv
cpr_slot_if.sv
cpr_table_if.sv
cpr_write_if.sv
cpr_ram_sp.sv
cpr_ram_1r1w.sv
cpr_buffer.sv
cpr_buffer_fifo.sv
cpr_buffer_freelist.sv
cpr_buffer_pick.sv
cpr_buffer_read_stage.sv
cpr_buffer_write_stage.sv
cpr_ctrl.sv
cpr_ctrl_counters.sv
cpr_egress.sv
cpr_egress_arbiter.sv
cpr_egress_fifo.sv
cpr_egress_header.sv
cpr_ingress.sv
cpr_ingress_fifo.sv
cpr_remap.sv
cpr_remap_dirty.sv
cpr_remap_station.sv
cpr_stream.sv
cpr_stream_context.sv
cpr_stream_expiry.sv
cpr_stream_release.sv
cpr_core.sv
cpr_core_epoch_formal.sv
