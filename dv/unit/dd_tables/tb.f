rtl/cpr_dd_pkg.sv
rtl/cpr_dd_lookup_if.sv
rtl/cpr_dd_gain_if.sv
rtl/cpr_dd_slope_if.sv
rtl/cpr_dd_commit_if.sv
rtl/cpr_dd_table_if.sv
rtl/cpr_ram_sp.sv
rtl/cpr_table_copy.sv
rtl/cpr_dd_tables_commit.sv
rtl/cpr_dd_tables_slopes.sv
rtl/cpr_dd_tables_store.sv
rtl/cpr_dd_tables.sv
rtl/check/cpr_dd_tables_check.sv
rtl/check/cpr_dd_tables_bind.sv
+incdir+dv/unit/dd_tables
dv/unit/dd_tables/tb_dd_tables_model_pkg.sv
dv/unit/dd_tables/tb_dd_tables.sv
