# =============================================================================
# fdw.sby : epoch, stream and progress proofs of the engine
# =============================================================================

[tasks]
epoch
stream
progress
reach_retire
reach_stall
reach_drop
reach_done
reach_span
reach_latency
reach_stop
reach_held

[options]
mode bmc
epoch: depth 21
stream: depth 24
progress: depth 24
reach_retire: depth 21
reach_retire: expect fail
reach_retire: aigsmt none
reach_stall: depth 21
reach_stall: expect fail
reach_stall: aigsmt none
reach_drop: depth 24
reach_drop: expect fail
reach_drop: aigsmt none
reach_done: depth 24
reach_done: expect fail
reach_done: aigsmt none
reach_span: depth 21
reach_span: expect fail
reach_span: aigsmt none
reach_latency: depth 24
reach_latency: expect fail
reach_latency: aigsmt none
reach_stop: depth 24
reach_stop: expect fail
reach_stop: aigsmt none
reach_held: depth 21
reach_held: expect fail
reach_held: aigsmt none
multiclock off

[engines]
abc bmc3

[script]
epoch: read_slang --top cpr_fdw_formal -f files.f -D STREAM_CHECKS=1'b0
stream: read_slang --top cpr_fdw_formal -f files.f -D EPOCH_CHECKS=1'b0
progress: read_slang --top cpr_fdw_formal -f files.f -D EPOCH_CHECKS=1'b0 -D STREAM_CHECKS=1'b0 -D PROGRESS_CHECKS=1'b1
reach_retire: read_slang --top cpr_fdw_formal -f files.f -D REACH=1
reach_stall: read_slang --top cpr_fdw_formal -f files.f -D REACH=2
reach_drop: read_slang --top cpr_fdw_formal -f files.f -D REACH=3
reach_done: read_slang --top cpr_fdw_formal -f files.f -D REACH=4
reach_span: read_slang --top cpr_fdw_formal -f files.f -D REACH=5
reach_latency: read_slang --top cpr_fdw_formal -f files.f -D REACH=6
reach_stop: read_slang --top cpr_fdw_formal -f files.f -D REACH=7
reach_held: read_slang --top cpr_fdw_formal -f files.f -D REACH=8
hierarchy -top cpr_fdw_formal
# The harness holds every cut net to its own signal by assumptions
cutpoint w:dut.cfg w:dut.table_bus.command_valid w:dut.table_bus.command_rebase w:dut.u_ctrl.commit_seq_q
cutpoint w:dut.table_bus.access_valid w:dut.u_tables.u_store.clear_index_q
cutpoint w:dut.u_tables.u_store.map_data w:dut.u_tables.u_store.model_data
cutpoint w:dut.u_ingress.u_header_check.header_ok w:dut.input_stop_limit
prep -top cpr_fdw_formal
# Memories become registers, so that a failing trace can be written
memory_map
opt

[files]
files.f
../../rtl/cpr_apb_pkg.sv
../../rtl/cpr_fdw_pkg.sv
../../rtl/cpr_fdw_lookup_if.sv
../../rtl/cpr_fdw_beat_if.sv
../../rtl/cpr_fdw_model_if.sv
../../rtl/cpr_fdw_phase_if.sv
../../rtl/cpr_fdw_weight_if.sv
../../rtl/cpr_fdw_stream_if.sv
../../rtl/cpr_fdw_table_if.sv
../../rtl/cpr_ram_sp.sv
../../rtl/cpr_fdw_fifo.sv
../../rtl/cpr_fdw_header_check.sv
../../rtl/cpr_fdw_ingress.sv
../../rtl/cpr_fdw_tables_store.sv
../../rtl/cpr_fdw_tables_copy.sv
../../rtl/cpr_fdw_tables_commit.sv
../../rtl/cpr_fdw_tables.sv
cpr_fdw_phase_formal.sv
cpr_fdw_rotor_formal.sv
cpr_fdw_lane_formal.sv
../../rtl/cpr_fdw_lanes.sv
../../rtl/cpr_fdw_egress.sv
../../rtl/cpr_fdw_ctrl_counters.sv
../../rtl/cpr_fdw_ctrl.sv
../../rtl/cpr_fdw_top.sv
cpr_fdw_formal.sv
