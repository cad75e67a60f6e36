[tasks]
level1
level2
level3
level4
level5_class0
level5_class1
level5_class2
level5_class3
level6
cover

[options]
~cover: mode prove
~cover: depth 1
cover: mode cover
cover: depth 40
multiclock off

[engines]
smtbmc bitwuzla

[script]
level1: read_slang -DFORMAL -G Level=1 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_bank.sv fv_credit_bounds.sv
level2: read_slang -DFORMAL -G Level=2 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_bank.sv fv_credit_bounds.sv
level3: read_slang -DFORMAL -G Level=3 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_bank.sv fv_credit_bounds.sv
level4: read_slang -DFORMAL -G Level=4 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_bank.sv fv_credit_bounds.sv
level5_class0: read_slang -DFORMAL -G Level=5 -G OnlyClass=0 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_bank.sv fv_credit_bounds.sv
level5_class1: read_slang -DFORMAL -G Level=5 -G OnlyClass=1 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_bank.sv fv_credit_bounds.sv
level5_class2: read_slang -DFORMAL -G Level=5 -G OnlyClass=2 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_bank.sv fv_credit_bounds.sv
level5_class3: read_slang -DFORMAL -G Level=5 -G OnlyClass=3 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_bank.sv fv_credit_bounds.sv
level6: read_slang -DFORMAL -G Level=6 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_bank.sv fv_credit_bounds.sv
cover: read_slang -DFORMAL -G Level=0 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_bank.sv fv_credit_bounds.sv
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
