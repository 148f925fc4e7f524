-f rtl/cpr_dd_top.f
-f rtl/check/cpr_dd_check.f
dv/tb/cpr_tb_pkg.sv
dv/tb/cpr_tb_stim_pkg.sv
dv/tb/cpr_dd_tb_pkg.sv
dv/tb/cpr_apb_master.sv
dv/tb/cpr_axis_source.sv
dv/tb/cpr_dd_record_sink.sv
dv/tb/cpr_dd_port_check.sv
dv/tb/tb_dd_top.sv
