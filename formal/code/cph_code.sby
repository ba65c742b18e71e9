[tasks]
bmc
cover
prove

[options]
bmc: mode bmc
cover: mode cover
bmc: depth 20
cover: depth 20
prove: mode prove
prove: depth 4

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla
prove: smtbmc yices

[script]
# short codes only keep the reloads within the bmc depth, so the induction takes every length
~prove: read_slang -D FORMAL -D SYNTHESIS -I . cph_pkg.sv cph_code_step.sv cph_code.sv cph_code_fv.sv --top cph_code_fv
prove: read_slang -D FORMAL -D SYNTHESIS -I . cph_pkg.sv cph_code_step.sv cph_code.sv cph_code_fv.sv -G MaxLen=1048575 --top cph_code_fv
prep -top cph_code_fv

[files]
../../rtl/pkg/cph_pkg.sv
../../rtl/common/cph_assert.svh
../../rtl/code/cph_code_step.sv
../../rtl/code/cph_code.sv
cph_code_fv.sv
