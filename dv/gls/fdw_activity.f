dv/gls/cpr_activity_window.sv
dv/gls/cpr_fdw_activity_bind.sv
