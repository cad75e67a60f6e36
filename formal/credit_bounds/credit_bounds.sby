[tasks]
prove
prove_yices
cover

[options]
prove: mode prove
prove: depth 6
prove_yices: mode prove
prove_yices: depth 6
cover: mode cover
cover: depth 40
multiclock off

[engines]
prove: smtbmc bitwuzla
prove_yices: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_bank.sv fv_credit_bounds.sv
prep -top fv_credit_bounds

[files]
../../rtl/tul_assert.svh
../../rtl/tul_pkg.sv
../../rtl/tul_shaper_credit.sv
../../rtl/tul_shaper_bank.sv
fv_credit_bounds.sv
