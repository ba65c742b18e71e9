[tasks]
prove
prove4
progress
cover

[options]
prove: mode prove
prove: depth 4
prove4: mode prove
prove4: depth 4
progress: mode prove
progress: depth 31
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -D SYNTHESIS -I . cph_pkg.sv cph_host_arb.sv cph_host_ring.sv cph_ring_fv.sv --top cph_ring_fv
prove4: read_slang -D FORMAL -D SYNTHESIS -I . cph_pkg.sv cph_host_arb.sv cph_host_ring.sv cph_ring_fv.sv --top cph_ring_fv -G RingSize=4
progress: read_slang -D FORMAL -D SYNTHESIS -D PROGRESS -I . cph_pkg.sv cph_host_arb.sv cph_host_ring.sv cph_ring_fv.sv --top cph_ring_fv
cover: read_slang -D FORMAL -D SYNTHESIS -I . cph_pkg.sv cph_host_arb.sv cph_host_ring.sv cph_ring_fv.sv --top cph_ring_fv
prep -top cph_ring_fv
flatten
# the progress task assumes the safety properties and helper invariants that prove shows
progress: chformal -assert -assert2assume cph_ring_fv/* cph_ring_fv/DecideBound %d cph_ring_fv/IssueBound %d
# map the record buffer to flops and fold the bits that every record sets to a constant
memory_map
opt -full

[files]
../../rtl/common/cph_assert.svh
../../rtl/pkg/cph_pkg.sv
../../rtl/host/cph_host_arb.sv
../../rtl/host/cph_host_ring.sv
cph_ring_fv.sv
