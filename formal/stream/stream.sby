# =============================================================================
# stream.sby : release order, drops and epochs of the stream unit
# =============================================================================

[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 15
multiclock off
prove: timeout 400
bmc: timeout 1000
cover: timeout 1900

[engines]
prove: smtbmc yices
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
prove: read_slang --blackboxed-module cpr_ram_sp --top cpr_stream_formal -f files.f
bmc: read_slang -D BOUNDED --blackboxed-module cpr_ram_sp --top cpr_stream_formal -f files.f
cover: read_slang -D REACH_ONLY --blackboxed-module cpr_ram_sp --top cpr_stream_formal -f files.f
hierarchy -top cpr_stream_formal
cutpoint -blackbox
prep -top cpr_stream_formal

[files]
files.f
../../rtl/cpr_pkg.sv
../../rtl/cpr_route_if.sv
../../rtl/cpr_early_if.sv
../../rtl/cpr_commit_if.sv
../../rtl/cpr_release_if.sv
../../rtl/cpr_flush_if.sv
../../rtl/cpr_ram_sp.sv
../../rtl/cpr_ram_1r1w.sv
../../rtl/cpr_stream_context.sv
../../rtl/cpr_stream_expiry.sv
../../rtl/cpr_stream_release.sv
../../rtl/cpr_stream.sv
cpr_stream_formal.sv
