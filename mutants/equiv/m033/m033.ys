# The adjustment flag is registered only once started_q is set, which is one cycle after reset, and
# advance_high_q is loaded from the port in that cycle, so its reset value is never read. The time
# base is compared alone, at the lead that tul_gate_engine gives it, because the change is local to
# it and the whole engine does not finish in the time limit.

# GOLD
read_slang -I rtl -G LeadCycles=27 rtl/tul_pkg.sv rtl/tul_gate_pkg.sv rtl/tul_gate_timebase.sv --top tul_gate_timebase
hierarchy -top tul_gate_timebase
proc; flatten; opt_clean
async2sync
rename tul_gate_timebase gold
design -stash gold

# GATE
read_slang -I build/equiv/m033/rtl -G LeadCycles=27 build/equiv/m033/rtl/tul_pkg.sv build/equiv/m033/rtl/tul_gate_pkg.sv build/equiv/m033/rtl/tul_gate_timebase.sv --top tul_gate_timebase
hierarchy -top tul_gate_timebase
proc; flatten; opt_clean
async2sync
rename tul_gate_timebase gate
design -copy-from gold -as gold gold

# PROOF
equiv_make -blacklist mutants/equiv/m033/unpaired.txt gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 3
equiv_induct -seq 3
equiv_status -assert
