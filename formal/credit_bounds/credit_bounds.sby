[tasks]
level1 induction
level2 induction
level3 induction
level4 induction
level5_class0 induction
level5_class1 induction
level5_class2 induction
level5_class3 induction
level6 induction
upper_whole_words upper upper_bmc
upper_any_length upper upper_bmc
upper_cover upper
cover

[options]
induction: mode prove
induction: depth 1
upper: depth 45
upper_bmc: mode bmc
upper_cover: mode cover
cover: mode cover
cover: depth 40
multiclock off

[engines]
upper: smtbmc yices
~upper: smtbmc bitwuzla

[script]
level1: read_slang -DFORMAL -G Level=1 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_debit.sv tul_shaper_bank.sv fv_credit_bounds.sv
level2: read_slang -DFORMAL -G Level=2 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_debit.sv tul_shaper_bank.sv fv_credit_bounds.sv
level3: read_slang -DFORMAL -G Level=3 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_debit.sv tul_shaper_bank.sv fv_credit_bounds.sv
level4: read_slang -DFORMAL -G Level=4 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_debit.sv tul_shaper_bank.sv fv_credit_bounds.sv
level5_class0: read_slang -DFORMAL -G Level=5 -G OnlyClass=0 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_debit.sv tul_shaper_bank.sv fv_credit_bounds.sv
level5_class1: read_slang -DFORMAL -G Level=5 -G OnlyClass=1 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_debit.sv tul_shaper_bank.sv fv_credit_bounds.sv
level5_class2: read_slang -DFORMAL -G Level=5 -G OnlyClass=2 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_debit.sv tul_shaper_bank.sv fv_credit_bounds.sv
level5_class3: read_slang -DFORMAL -G Level=5 -G OnlyClass=3 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_debit.sv tul_shaper_bank.sv fv_credit_bounds.sv
level6: read_slang -DFORMAL -G Level=6 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_debit.sv tul_shaper_bank.sv fv_credit_bounds.sv
upper_whole_words: read_slang -DFORMAL -DFV_WHOLE_WORDS -I . --top fv_credit_upper tul_pkg.sv tul_shaper_credit.sv tul_shaper_debit.sv tul_shaper_bank.sv fv_credit_upper.sv
upper_any_length: read_slang -DFORMAL -I . --top fv_credit_upper tul_pkg.sv tul_shaper_credit.sv tul_shaper_debit.sv tul_shaper_bank.sv fv_credit_upper.sv
upper_cover: read_slang -DFORMAL -DFV_WHOLE_WORDS -I . --top fv_credit_upper tul_pkg.sv tul_shaper_credit.sv tul_shaper_debit.sv tul_shaper_bank.sv fv_credit_upper.sv
cover: read_slang -DFORMAL -G Level=0 -I . --top fv_credit_bounds tul_pkg.sv tul_shaper_credit.sv tul_shaper_debit.sv tul_shaper_bank.sv fv_credit_bounds.sv
~upper: prep -top fv_credit_bounds
upper: prep -top fv_credit_upper
flatten
opt -full
wreduce
opt -full

[files]
../../rtl/tul_assert.svh
../../rtl/tul_pkg.sv
../../rtl/tul_shaper_credit.sv
../../rtl/tul_shaper_debit.sv
../../rtl/tul_shaper_bank.sv
fv_credit_bounds.sv
fv_credit_upper.sv
