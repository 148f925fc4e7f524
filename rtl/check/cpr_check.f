rtl/check/cpr_buffer_check.sv
rtl/check/cpr_buffer_fifo_check.sv
rtl/check/cpr_core_check.sv
rtl/check/cpr_core_epoch_check.sv
rtl/check/cpr_ctrl_check.sv
rtl/check/cpr_egress_check.sv
rtl/check/cpr_ingress_check.sv
rtl/check/cpr_remap_check.sv
rtl/check/cpr_stream_check.sv
rtl/check/cpr_buffer_bind.sv
rtl/check/cpr_core_bind.sv
rtl/check/cpr_core_epoch_bind.sv
rtl/check/cpr_ctrl_bind.sv
rtl/check/cpr_egress_bind.sv
rtl/check/cpr_ingress_bind.sv
rtl/check/cpr_remap_bind.sv
rtl/check/cpr_stream_bind.sv
