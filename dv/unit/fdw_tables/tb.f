rtl/cpr_fdw_pkg.sv
rtl/cpr_fdw_lookup_if.sv
rtl/cpr_fdw_model_if.sv
rtl/cpr_fdw_table_if.sv
rtl/cpr_ram_sp.sv
rtl/cpr_fdw_tables_store.sv
rtl/cpr_fdw_tables_copy.sv
rtl/cpr_fdw_tables_commit.sv
rtl/cpr_fdw_tables.sv
rtl/check/cpr_fdw_tables_check.sv
rtl/check/cpr_fdw_tables_bind.sv
+incdir+dv/unit/fdw_tables
dv/unit/fdw_tables/tb_fdw_tables_model_pkg.sv
dv/unit/fdw_tables/tb_fdw_tables.sv
