dv/gls/cpr_fdw_known_check.sv
dv/gls/cpr_fdw_gls_bind.sv
