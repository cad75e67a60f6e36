# The counter block's default is only selected for CREDIT_HI, which reads other data, or for an
# unmapped offset, which returns PSLVERR, so it never reaches prdata_o.

# GOLD
read_slang -I rtl rtl/tul_pkg.sv rtl/tul_regfile_counters.sv rtl/tul_regfile_slope.sv rtl/tul_regfile.sv --top tul_regfile
hierarchy -top tul_regfile
proc; flatten; memory; opt_clean
async2sync
rename tul_regfile gold
design -stash gold

# GATE
read_slang -I build/equiv/m021/rtl build/equiv/m021/rtl/tul_pkg.sv build/equiv/m021/rtl/tul_regfile_counters.sv build/equiv/m021/rtl/tul_regfile_slope.sv build/equiv/m021/rtl/tul_regfile.sv --top tul_regfile
hierarchy -top tul_regfile
proc; flatten; memory; opt_clean
async2sync
rename tul_regfile gate
design -copy-from gold -as gold gold

# PROOF
equiv_make -blacklist mutants/equiv/m021/unpaired.txt gold gate equiv
hierarchy -top equiv
equiv_struct
setundef -anyseq -undriven
equiv_simple -seq 3
equiv_induct -seq 3
equiv_status -assert
