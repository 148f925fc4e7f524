# =============================================================================
# freelist.sby : slot conservation of the buffer free list
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20
multiclock off
timeout 480

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top cpr_buffer_freelist_formal cpr_pkg.sv cpr_buffer_pick.sv cpr_buffer_freelist.sv cpr_buffer_freelist_formal.sv
prep -top cpr_buffer_freelist_formal
memory_map
opt -fast

[files]
../../rtl/cpr_pkg.sv
../../rtl/cpr_buffer_pick.sv
../../rtl/cpr_buffer_freelist.sv
cpr_buffer_freelist_formal.sv
