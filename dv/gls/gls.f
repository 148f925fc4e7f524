dv/gls/cpr_known_check.sv
dv/gls/cpr_gls_bind.sv
