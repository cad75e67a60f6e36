[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 40
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_bank.sv fv_credit_bounds.sv
prep -top fv_credit_bounds
flatten
opt -full
wreduce
opt -full

[files]
../../rtl/tul_assert.svh
../../rtl/tul_pkg.sv
../../rtl/tul_shaper_credit.sv
../../rtl/tul_shaper_bank.sv
fv_credit_bounds.sv
