[options]
mode bmc
depth 50
multiclock off

[engines]
abc bmc3

[script]
read_slang -DFORMAL -DCHECK_SIZE -DSELECT -DHELD_RATE -I . --top fv_preempt tul_pkg.sv tul_tx_select.sv tul_pc_chan.sv tul_pc_wire.sv tul_pc_output.sv tul_pc_cut.sv tul_pc_frag.sv tul_preempt_ctrl.sv tul_tb_preempt_sva.sv fv_preempt.sv
prep -top fv_preempt

[files]
../../rtl/tul_assert.svh
../../rtl/tul_pkg.sv
../../rtl/tul_tx_select.sv
../../rtl/tul_pc_chan.sv
../../rtl/tul_pc_wire.sv
../../rtl/tul_pc_output.sv
../../rtl/tul_pc_cut.sv
../../rtl/tul_pc_frag.sv
../../rtl/tul_preempt_ctrl.sv
../../dv/tb/tul_tb_preempt_sva.sv
fv_preempt.sv
