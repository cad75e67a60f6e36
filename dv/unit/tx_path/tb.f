+incdir+dv/unit
rtl/tul_tx_select.sv
rtl/tul_pc_chan.sv
rtl/tul_pc_wire.sv
rtl/tul_pc_output.sv
rtl/tul_pc_cut.sv
rtl/tul_pc_frag.sv
rtl/tul_preempt_ctrl.sv
dv/unit/tx_path/tb.sv
