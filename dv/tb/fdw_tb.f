-f rtl/cpr_fdw_top.f
-f rtl/check/cpr_fdw_check.f
dv/tb/cpr_tb_pkg.sv
dv/tb/cpr_tb_stim_pkg.sv
dv/tb/cpr_fdw_tb_pkg.sv
dv/tb/cpr_apb_master.sv
dv/tb/cpr_axis_source.sv
dv/tb/cpr_axis_sink.sv
dv/tb/cpr_fdw_port_check.sv
dv/tb/tb_fdw_top.sv
