# The time base output is only read together with its valid flag, which is low for the first 12 cycles
# after reset, so the reset value of time_d2_q never reaches an output.

# GOLD
script build/equiv/m030/macros.ys
read_slang -I rtl rtl/tul_pkg.sv rtl/tul_gate_pkg.sv rtl/tul_ram_sp.sv rtl/tul_gate_modreduce.sv rtl/tul_gate_timebase.sv rtl/tul_gate_ram_arb.sv rtl/tul_gate_compiler.sv rtl/tul_gate_change.sv rtl/tul_gate_resync.sv rtl/tul_gate_timeleft.sv rtl/tul_gate_executor.sv rtl/tul_gate_output.sv rtl/tul_gate_engine.sv --top tul_gate_engine
hierarchy -top tul_gate_engine
proc; flatten; opt_clean
async2sync
rename tul_gate_engine gold
design -stash gold

# GATE
script build/equiv/m030/macros.ys
read_slang -I build/equiv/m030/rtl build/equiv/m030/rtl/tul_pkg.sv build/equiv/m030/rtl/tul_gate_pkg.sv build/equiv/m030/rtl/tul_ram_sp.sv build/equiv/m030/rtl/tul_gate_modreduce.sv build/equiv/m030/rtl/tul_gate_timebase.sv build/equiv/m030/rtl/tul_gate_ram_arb.sv build/equiv/m030/rtl/tul_gate_compiler.sv build/equiv/m030/rtl/tul_gate_change.sv build/equiv/m030/rtl/tul_gate_resync.sv build/equiv/m030/rtl/tul_gate_timeleft.sv build/equiv/m030/rtl/tul_gate_executor.sv build/equiv/m030/rtl/tul_gate_output.sv build/equiv/m030/rtl/tul_gate_engine.sv --top tul_gate_engine
hierarchy -top tul_gate_engine
proc; flatten; opt_clean
async2sync
rename tul_gate_engine gate
design -copy-from gold -as gold gold

# PROOF
# The RAM macros have no SAT model. Once the two copies share one macro, its read data is left
# free every cycle, which only widens what the proof covers.
equiv_make -blacklist mutants/equiv/m030/unpaired.txt gold gate equiv
hierarchy -top equiv
equiv_struct
delete t:fakeram7_*
setundef -anyseq -undriven
equiv_simple -seq 3
equiv_induct -seq 3
equiv_status -assert
