-f rtl/cpr_fdw_top.f
-f rtl/check/cpr_fdw_check.f
dv/unit/fdw_weight/tb_fdw_weight.sv
