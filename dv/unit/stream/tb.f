rtl/cpr_pkg.sv
rtl/cpr_commit_if.sv
rtl/cpr_early_if.sv
rtl/cpr_flush_if.sv
rtl/cpr_release_if.sv
rtl/cpr_route_if.sv
rtl/cpr_ram_sp.sv
rtl/cpr_ram_1r1w.sv
rtl/cpr_stream_context.sv
rtl/cpr_stream_expiry.sv
rtl/cpr_stream_release.sv
rtl/cpr_stream.sv
rtl/check/cpr_stream_check.sv
rtl/check/cpr_stream_bind.sv
+incdir+dv/unit/stream
dv/unit/stream/tb_stream_model_pkg.sv
dv/unit/stream/tb_stream.sv
