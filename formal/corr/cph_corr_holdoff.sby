[tasks]
bmc
cover
prove

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 40
prove: mode prove
prove: depth 12

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla
prove: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I. cph_pkg.sv cph_corr_pkg.sv cph_ram_1r1w.sv cph_corr_cmd.sv cph_corr_mbox.sv cph_corr_nco.sv cph_corr_accum.sv cph_corr_status.sv cph_corr_engine.sv cph_corr_holdoff.sv --top cph_corr_holdoff
prep -top cph_corr_holdoff

[files]
../../rtl/common/cph_assert.svh
../../rtl/pkg/cph_pkg.sv
../../rtl/corr/cph_corr_pkg.sv
../../rtl/common/cph_ram_1r1w.sv
../../rtl/corr/cph_corr_cmd.sv
../../rtl/corr/cph_corr_mbox.sv
../../rtl/corr/cph_corr_nco.sv
../../rtl/corr/cph_corr_accum.sv
../../rtl/corr/cph_corr_status.sv
../../rtl/corr/cph_corr_engine.sv
cph_corr_holdoff.sv
