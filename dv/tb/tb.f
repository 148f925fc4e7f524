-f rtl/cpr_top.f
-f rtl/check/cpr_check.f
dv/tb/cpr_tb_pkg.sv
dv/tb/cpr_tb_stim_pkg.sv
dv/tb/cpr_axis_check.sv
dv/tb/cpr_apb_check.sv
dv/tb/cpr_tb_bind.sv
dv/tb/cpr_axis_source.sv
dv/tb/cpr_axis_sink.sv
dv/tb/cpr_apb_master.sv
dv/tb/tb_top.sv
