rtl/cpr_apb_pkg.sv
rtl/cpr_pkg.sv
rtl/cpr_commit_if.sv
rtl/cpr_early_if.sv
rtl/cpr_flush_if.sv
rtl/cpr_lookup_if.sv
rtl/cpr_read_if.sv
rtl/cpr_release_if.sv
rtl/cpr_route_if.sv
rtl/cpr_slot_if.sv
rtl/cpr_table_if.sv
rtl/cpr_write_if.sv
rtl/cpr_ram_sp.sv
rtl/cpr_ram_1r1w.sv
rtl/cpr_buffer.sv
rtl/cpr_buffer_fifo.sv
rtl/cpr_buffer_freelist.sv
rtl/cpr_buffer_pick.sv
rtl/cpr_buffer_read_stage.sv
rtl/cpr_buffer_write_stage.sv
rtl/cpr_ctrl.sv
rtl/cpr_ctrl_counters.sv
rtl/cpr_egress.sv
rtl/cpr_egress_arbiter.sv
rtl/cpr_egress_fifo.sv
rtl/cpr_egress_header.sv
rtl/cpr_ingress.sv
rtl/cpr_ingress_fifo.sv
rtl/cpr_remap.sv
rtl/cpr_remap_dirty.sv
rtl/cpr_remap_station.sv
rtl/cpr_stream.sv
rtl/cpr_stream_context.sv
rtl/cpr_stream_expiry.sv
rtl/cpr_stream_release.sv
rtl/cpr_core.sv
rtl/cpr_top.sv
