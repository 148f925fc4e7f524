# =============================================================================
# core_epoch.sby : epoch atomicity and fill bound of the core
# =============================================================================

[tasks]
epoch
move
fill
reach_epoch
reach_move
reach_move_header
cover_fill

[options]
mode bmc
epoch: depth 21
move: depth 22
reach_epoch: expect fail
reach_epoch: aigsmt none
reach_move: depth 20
reach_move: expect fail
reach_move: aigsmt none
reach_move_header: depth 22
reach_move_header: expect fail
reach_move_header: aigsmt none
fill: depth 20
reach_epoch: depth 21
cover_fill: mode cover
cover_fill: depth 20
multiclock off
timeout 2400

[engines]
epoch: abc bmc3
move: abc bmc3
reach_move: abc bmc3
reach_move_header: abc bmc3
fill: abc bmc3
reach_epoch: abc bmc3
cover_fill: smtbmc bitwuzla

[script]
epoch: read_slang -D EPOCH --blackboxed-module cpr_ram_sp --top cpr_core_epoch_formal -f files.f
fill: read_slang -D FILL --blackboxed-module cpr_ram_sp --top cpr_core_epoch_formal -f files.f
move: read_slang -D EPOCH -D MOVE --blackboxed-module cpr_ram_sp --top cpr_core_epoch_formal -f files.f
reach_epoch: read_slang -D EPOCH -D WITNESS --blackboxed-module cpr_ram_sp --top cpr_core_epoch_formal -f files.f
reach_move: read_slang -D EPOCH -D MOVE -D WITNESS --blackboxed-module cpr_ram_sp --top cpr_core_epoch_formal -f files.f
reach_move_header: read_slang -D EPOCH -D MOVE -D MOVE_HEADER -D WITNESS --blackboxed-module cpr_ram_sp --top cpr_core_epoch_formal -f files.f
cover_fill: read_slang -D FILL -D REACH --blackboxed-module cpr_ram_sp --top cpr_core_epoch_formal -f files.f
hierarchy -top cpr_core_epoch_formal
cutpoint -blackbox
cutpoint w:dut.cfg w:dut.u_remap.clearing_q
cutpoint w:dut.table_bus.access_valid w:dut.table_bus.access_write w:dut.table_bus.access_active
cutpoint w:dut.table_bus.access_index w:dut.table_bus.access_wdata
cutpoint w:dut.table_bus.commit_valid w:dut.table_bus.commit_boundary
cutpoint w:dut.flush_bus.cmd_valid w:dut.flush_bus.cmd_stream
cutpoint w:dut.lookup_bus*.req_valid w:dut.lookup_bus*.req_source w:dut.lookup_bus*.req_group
cutpoint w:dut.lookup_bus*.req_seq w:dut.commit_bus*.valid w:dut.commit_bus*.stream
cutpoint w:dut.commit_bus*.seq w:dut.commit_bus*.slot w:dut.commit_bus*.epoch
cutpoint w:dut.read_bus*.req_ready w:dut.read_bus*.rsp_valid w:dut.read_bus*.rsp_data
cutpoint w:dut.read_bus*.flags w:dut.read_bus*.free_ready
cutpoint w:dut.g_port*.u_egress.head_data w:dut.g_port*.u_egress.u_fifo.head_data
fill: cutpoint w:dut.release_bus*.req_valid w:dut.release_bus*.req_stream
cover_fill: cutpoint w:dut.release_bus*.req_valid w:dut.release_bus*.req_stream
move: cutpoint w:dut.u_remap.active_record_q w:dut.u_remap.shadow_record_q w:dut.u_remap.u_station.g_valid
reach_move: cutpoint w:dut.u_remap.active_record_q w:dut.u_remap.shadow_record_q w:dut.u_remap.u_station.g_valid
reach_move_header: cutpoint w:dut.u_remap.active_record_q w:dut.u_remap.shadow_record_q w:dut.u_remap.u_station.g_valid
cutpoint w:dut.u_remap.copy_pick_valid w:dut.u_remap.copy_pick_index w:dut.u_remap.any_dirty
prep -top cpr_core_epoch_formal

[files]
files.f
../../rtl/cpr_apb_pkg.sv
../../rtl/cpr_pkg.sv
../../rtl/cpr_commit_if.sv
../../rtl/cpr_early_if.sv
../../rtl/cpr_flush_if.sv
../../rtl/cpr_lookup_if.sv
../../rtl/cpr_read_if.sv
../../rtl/cpr_release_if.sv
../../rtl/cpr_route_if.sv
../../rtl/cpr_slot_if.sv
../../rtl/cpr_table_if.sv
../../rtl/cpr_write_if.sv
../../rtl/cpr_ram_sp.sv
../../rtl/cpr_ram_1r1w.sv
../../rtl/cpr_buffer.sv
../../rtl/cpr_buffer_fifo.sv
../../rtl/cpr_buffer_freelist.sv
../../rtl/cpr_buffer_pick.sv
../../rtl/cpr_buffer_read_stage.sv
../../rtl/cpr_buffer_write_stage.sv
../../rtl/cpr_ctrl.sv
../../rtl/cpr_ctrl_counters.sv
../../rtl/cpr_egress.sv
../../rtl/cpr_egress_arbiter.sv
../../rtl/cpr_egress_fifo.sv
../../rtl/cpr_egress_header.sv
../../rtl/cpr_ingress.sv
../../rtl/cpr_ingress_fifo.sv
../../rtl/cpr_remap.sv
../../rtl/cpr_remap_dirty.sv
../../rtl/cpr_remap_station.sv
../../rtl/cpr_stream.sv
../../rtl/cpr_stream_context.sv
../../rtl/cpr_stream_expiry.sv
../../rtl/cpr_stream_release.sv
../../rtl/cpr_core.sv
cpr_core_epoch_formal.sv
