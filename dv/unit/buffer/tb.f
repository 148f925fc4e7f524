rtl/cpr_pkg.sv
rtl/cpr_slot_if.sv
rtl/cpr_write_if.sv
rtl/cpr_read_if.sv
rtl/cpr_ram_sp.sv
rtl/cpr_buffer_fifo.sv
rtl/cpr_buffer_pick.sv
rtl/cpr_buffer_write_stage.sv
rtl/cpr_buffer_read_stage.sv
rtl/cpr_buffer_freelist.sv
rtl/cpr_buffer.sv
rtl/check/cpr_buffer_check.sv
rtl/check/cpr_buffer_fifo_check.sv
rtl/check/cpr_buffer_bind.sv
dv/unit/buffer/tb_buffer.sv
