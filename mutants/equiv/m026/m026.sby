# The compile takes at least 11 cycles after a restart and the base time 4, and the time base is
# valid 12 cycles after reset, so ChLimit always sees both ready and the two conditions agree.
# Task lemma proves that by PDR on the original, task equiv proves the outputs equal under it.

[tasks]
lemma
equiv

[options]
mode prove
equiv: depth 1
multiclock off

[engines]
lemma: abc pdr
equiv: smtbmc bitwuzla

[script]
lemma: read_slang -DFORMAL -DLEMMA -I . --top fv_change_equiv tul_pkg.sv tul_gate_pkg.sv tul_gate_modreduce.sv tul_gate_timebase.sv tul_gate_compiler.sv tul_gate_change.sv mutant.sv fv_change_equiv.sv
equiv: read_slang -DFORMAL -DLEMMA_ASSUMED -I . --top fv_change_equiv tul_pkg.sv tul_gate_pkg.sv tul_gate_modreduce.sv tul_gate_timebase.sv tul_gate_compiler.sv tul_gate_change.sv mutant.sv fv_change_equiv.sv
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
../../../build/equiv/m026/mutant.sv
../fv_change_equiv.sv
