rtl/check/cpr_fdw_ctrl_check.sv
rtl/check/cpr_fdw_egress_check.sv
rtl/check/cpr_fdw_fifo_check.sv
rtl/check/cpr_fdw_ingress_check.sv
rtl/check/cpr_fdw_lanes_check.sv
rtl/check/cpr_fdw_phase_check.sv
rtl/check/cpr_fdw_rotor_check.sv
rtl/check/cpr_fdw_tables_check.sv
rtl/check/cpr_fdw_top_check.sv
rtl/check/cpr_fdw_ctrl_bind.sv
rtl/check/cpr_fdw_egress_bind.sv
rtl/check/cpr_fdw_fifo_bind.sv
rtl/check/cpr_fdw_ingress_bind.sv
rtl/check/cpr_fdw_lanes_bind.sv
rtl/check/cpr_fdw_phase_bind.sv
rtl/check/cpr_fdw_rotor_bind.sv
rtl/check/cpr_fdw_tables_bind.sv
rtl/check/cpr_fdw_top_bind.sv
