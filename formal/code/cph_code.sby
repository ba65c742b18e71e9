[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I . cph_pkg.sv cph_code_step.sv cph_code.sv cph_code_fv.sv --top cph_code_fv
prep -top cph_code_fv

[files]
../../rtl/pkg/cph_pkg.sv
../../rtl/common/cph_assert.svh
../../rtl/code/cph_code_step.sv
../../rtl/code/cph_code.sv
cph_code_fv.sv
