# more_q is loaded by the first-word pop that sets first_q, and it is read only while first_q or
# active_q is set, so its reset value never reaches an output. One-step induction over the transmit
# port stage, from reset.

[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I . --top fv_output_equiv tul_pkg.sv tul_pc_output.sv mutant.sv fv_output_equiv.sv
prep -top fv_output_equiv
async2sync

[files]
../../../rtl/tul_assert.svh
../../../rtl/tul_pkg.sv
../../../rtl/tul_pc_output.sv
../../../build/equiv/m016/mutant.sv
../fv_output_equiv.sv
