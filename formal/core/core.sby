# =============================================================================
# core.sby : slot, order and drop proofs of the small core
# =============================================================================

[tasks]
slots
order
drop
fill
cover
prove
reach
reach_tag
reach_second
reach_fill

[options]
slots: mode bmc
slots: depth 18
order: mode bmc
order: depth 27
drop: mode bmc
drop: depth 20
fill: mode bmc
fill: depth 27
cover: mode cover
cover: depth 30
prove: mode prove
reach: mode bmc
reach: depth 20
reach: expect fail
reach: aigsmt none
reach_tag: mode bmc
reach_tag: depth 20
reach_tag: expect fail
reach_tag: aigsmt none
reach_second: mode bmc
reach_second: depth 27
reach_second: expect fail
reach_second: aigsmt none
reach_fill: mode bmc
reach_fill: depth 27
reach_fill: expect fail
reach_fill: aigsmt none
multiclock off

[engines]
slots: abc bmc3
order: abc bmc3
drop: abc bmc3
fill: abc bmc3
cover: smtbmc bitwuzla
prove: abc pdr
reach: abc bmc3
reach_tag: abc bmc3
reach_second: abc bmc3
reach_fill: abc bmc3

[script]
slots: read_slang --top cpr_core_formal -f files.f -D ORDER_CHECKS=1'b0 -D DROP_CHECKS=1'b0 -D FILL_CHECKS=1'b0
prove: read_slang --top cpr_core_formal -f files.f -D ORDER_CHECKS=1'b0 -D DROP_CHECKS=1'b0 -D FILL_CHECKS=1'b0
order: read_slang --top cpr_core_formal -f files.f -D SLOT_CHECKS=1'b0 -D DROP_CHECKS=1'b0 -D FILL_CHECKS=1'b0
drop: read_slang --top cpr_core_formal -f files.f -D SLOT_CHECKS=1'b0 -D ORDER_CHECKS=1'b0 -D FILL_CHECKS=1'b0
fill: read_slang --top cpr_core_formal -f files.f -D SLOT_CHECKS=1'b0 -D ORDER_CHECKS=1'b0 -D DROP_CHECKS=1'b0
cover: read_slang --top cpr_core_formal -f files.f -D SLOT_CHECKS=1'b0 -D ORDER_CHECKS=1'b0 -D DROP_CHECKS=1'b0 -D FILL_CHECKS=1'b0
reach: read_slang --top cpr_core_formal -f files.f -D SLOT_CHECKS=1'b0 -D ORDER_CHECKS=1'b0 -D DROP_CHECKS=1'b0 -D FILL_CHECKS=1'b0 -D REACH_ALL
reach_tag: read_slang --top cpr_core_formal -f files.f -D SLOT_CHECKS=1'b0 -D ORDER_CHECKS=1'b0 -D DROP_CHECKS=1'b0 -D FILL_CHECKS=1'b0 -D REACH=12
reach_second: read_slang --top cpr_core_formal -f files.f -D SLOT_CHECKS=1'b0 -D ORDER_CHECKS=1'b0 -D DROP_CHECKS=1'b0 -D FILL_CHECKS=1'b0 -D REACH=1
reach_fill: read_slang --top cpr_core_formal -f files.f -D SLOT_CHECKS=1'b0 -D ORDER_CHECKS=1'b0 -D DROP_CHECKS=1'b0 -D FILL_CHECKS=1'b0 -D REACH=14
prep -top cpr_core_formal
flatten
cutpoint w:u_core.cfg w:u_core.u_remap.active_record_q w:u_core.u_remap.shadow_record_q w:u_core.u_remap.ram_read_data
delete t:$anyseq
connect -set u_core.cfg formal_cfg
connect -set u_core.u_remap.active_record_q formal_records
connect -set u_core.u_remap.shadow_record_q formal_records
connect -set u_core.u_remap.ram_read_data formal_table_data
cutpoint w:u_core.u_remap.clear_index_q w:u_core.g_port[*].u_ingress.check_sum
opt_clean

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
cpr_ram_formal.sv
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
cpr_remap_dirty_formal.sv
../../rtl/cpr_remap_station.sv
../../rtl/cpr_stream.sv
../../rtl/cpr_stream_context.sv
../../rtl/cpr_stream_expiry.sv
../../rtl/cpr_stream_release.sv
../../rtl/cpr_core.sv
cpr_core_formal.sv
