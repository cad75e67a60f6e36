# The adjustment flag is registered only once started_q is set, which is one cycle after reset, and
# advance_high_q is loaded from the port in that cycle, so its reset value is never read.

# GOLD
script build/equiv/m033/macros.ys
read_slang -I rtl rtl/tul_pkg.sv rtl/tul_gate_pkg.sv rtl/tul_ram_sp.sv rtl/tul_gate_modreduce.sv rtl/tul_gate_timebase.sv rtl/tul_gate_ram_arb.sv rtl/tul_gate_compiler.sv rtl/tul_gate_change.sv rtl/tul_gate_resync.sv rtl/tul_gate_timeleft.sv rtl/tul_gate_executor.sv rtl/tul_gate_output.sv rtl/tul_gate_engine.sv --top tul_gate_engine
hierarchy -top tul_gate_engine
proc; flatten; opt_clean
async2sync
rename tul_gate_engine gold
design -stash gold

# GATE
script build/equiv/m033/macros.ys
read_slang -I build/equiv/m033/rtl build/equiv/m033/rtl/tul_pkg.sv build/equiv/m033/rtl/tul_gate_pkg.sv build/equiv/m033/rtl/tul_ram_sp.sv build/equiv/m033/rtl/tul_gate_modreduce.sv build/equiv/m033/rtl/tul_gate_timebase.sv build/equiv/m033/rtl/tul_gate_ram_arb.sv build/equiv/m033/rtl/tul_gate_compiler.sv build/equiv/m033/rtl/tul_gate_change.sv build/equiv/m033/rtl/tul_gate_resync.sv build/equiv/m033/rtl/tul_gate_timeleft.sv build/equiv/m033/rtl/tul_gate_executor.sv build/equiv/m033/rtl/tul_gate_output.sv build/equiv/m033/rtl/tul_gate_engine.sv --top tul_gate_engine
hierarchy -top tul_gate_engine
proc; flatten; opt_clean
async2sync
rename tul_gate_engine gate
design -copy-from gold -as gold gold

# PROOF
# The RAM macros have no SAT model. Once the two copies share one macro, its read data is left
# free every cycle, which only widens what the proof covers.
equiv_make -blacklist mutants/equiv/m033/unpaired.txt gold gate equiv
hierarchy -top equiv
equiv_struct
delete t:fakeram7_*
setundef -anyseq -undriven
equiv_simple -seq 3
equiv_induct -seq 3
equiv_status -assert
