[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 22
cover: mode cover
cover: depth 24
multiclock off

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -I . --top fv_gate_exclusion tul_pkg.sv tul_gate_pkg.sv tul_gate_modreduce.sv tul_gate_resync.sv tul_gate_timeleft.sv tul_gate_executor.sv fv_gate_exclusion.sv
prep -top fv_gate_exclusion

[files]
../../rtl/tul_assert.svh
../../rtl/tul_pkg.sv
../../rtl/tul_gate_pkg.sv
../../rtl/tul_gate_modreduce.sv
../../rtl/tul_gate_resync.sv
../../rtl/tul_gate_timeleft.sv
../../rtl/tul_gate_executor.sv
fv_gate_exclusion.sv
