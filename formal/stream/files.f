cpr_pkg.sv
cpr_route_if.sv
cpr_early_if.sv
cpr_commit_if.sv
cpr_release_if.sv
cpr_flush_if.sv
cpr_ram_sp.sv
cpr_ram_1r1w.sv
cpr_stream_context.sv
cpr_stream_expiry.sv
cpr_stream_release.sv
cpr_stream.sv
cpr_stream_formal.sv
