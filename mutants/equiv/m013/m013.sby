# wire_units_q is loaded by every reservation, and it is read only at the first-word pop and the
# start of that reservation, so its reset value never reaches an output. One-step induction over
# the read channel and the wire and cut stages that read it, from reset.

[options]
mode prove
depth 1
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I . --top fv_chan_equiv tul_pkg.sv tul_pc_chan.sv tul_pc_wire.sv tul_pc_cut.sv mutant.sv fv_chan_equiv.sv
prep -top fv_chan_equiv
async2sync

[files]
../../../rtl/tul_assert.svh
../../../rtl/tul_pkg.sv
../../../rtl/tul_pc_chan.sv
../../../rtl/tul_pc_wire.sv
../../../rtl/tul_pc_cut.sv
../../../build/equiv/m013/mutant.sv
../fv_chan_equiv.sv
