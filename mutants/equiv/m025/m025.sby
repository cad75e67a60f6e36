# earliest_q is loaded in ChLimit before ChCompare first reads it, so its reset value never reaches
# an output. One-step induction over the change flow and the compiler, from reset.

[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DEARLIEST_DIFFERS -I . --top fv_change_equiv tul_pkg.sv tul_gate_pkg.sv tul_gate_modreduce.sv tul_gate_timebase.sv tul_gate_compiler.sv tul_gate_change.sv mutant.sv fv_change_equiv.sv
prep -top fv_change_equiv
async2sync

[files]
../../../rtl/tul_assert.svh
../../../rtl/tul_pkg.sv
../../../rtl/tul_gate_pkg.sv
../../../rtl/tul_gate_modreduce.sv
../../../rtl/tul_gate_timebase.sv
../../../rtl/tul_gate_compiler.sv
../../../rtl/tul_gate_change.sv
../../../build/equiv/m025/mutant.sv
../fv_change_equiv.sv
