[tasks]
install
running
install_cover
running_cover
swap
swap_cover

[options]
install: mode bmc
running: mode bmc
install: depth 22
running: depth 12
install_cover: mode cover
running_cover: mode cover
install_cover: depth 22
running_cover: depth 16
swap: mode bmc
swap: depth 21
swap_cover: mode cover
swap_cover: depth 21
multiclock off

[engines]
install: abc bmc3
running: abc bmc3
install_cover: smtbmc yices
running_cover: smtbmc yices
swap: abc bmc3
swap_cover: btor btormc

[script]
install: read_slang -DFORMAL -I . --top fv_gate_exclusion tul_pkg.sv tul_gate_pkg.sv tul_gate_modreduce.sv tul_gate_resync.sv tul_gate_timeleft.sv tul_gate_executor.sv tul_tb_gate_sva.sv fv_gate_exclusion.sv
install_cover: read_slang -DFORMAL -I . --top fv_gate_exclusion tul_pkg.sv tul_gate_pkg.sv tul_gate_modreduce.sv tul_gate_resync.sv tul_gate_timeleft.sv tul_gate_executor.sv tul_tb_gate_sva.sv fv_gate_exclusion.sv
running: read_slang -DFORMAL -DRUNNING -I . --top fv_gate_exclusion tul_pkg.sv tul_gate_pkg.sv tul_gate_modreduce.sv tul_gate_resync.sv tul_gate_timeleft.sv tul_gate_executor.sv tul_tb_gate_sva.sv fv_gate_exclusion.sv
running_cover: read_slang -DFORMAL -DRUNNING -I . --top fv_gate_exclusion tul_pkg.sv tul_gate_pkg.sv tul_gate_modreduce.sv tul_gate_resync.sv tul_gate_timeleft.sv tul_gate_executor.sv tul_tb_gate_sva.sv fv_gate_exclusion.sv
swap: read_slang -DFORMAL -DRUNNING -DSWAP -I . --top fv_gate_exclusion tul_pkg.sv tul_gate_pkg.sv tul_gate_modreduce.sv tul_gate_resync.sv tul_gate_timeleft.sv tul_gate_executor.sv tul_tb_gate_sva.sv fv_gate_exclusion.sv
swap_cover: read_slang -DFORMAL -DRUNNING -DSWAP -I . --top fv_gate_exclusion tul_pkg.sv tul_gate_pkg.sv tul_gate_modreduce.sv tul_gate_resync.sv tul_gate_timeleft.sv tul_gate_executor.sv tul_tb_gate_sva.sv fv_gate_exclusion.sv
prep -top fv_gate_exclusion

[files]
../../rtl/tul_assert.svh
../../rtl/tul_pkg.sv
../../rtl/tul_gate_pkg.sv
../../rtl/tul_gate_modreduce.sv
../../rtl/tul_gate_resync.sv
../../rtl/tul_gate_timeleft.sv
../../rtl/tul_gate_executor.sv
../../dv/tb/tul_tb_gate_sva.sv
fv_gate_exclusion.sv
