+incdir+dv/tests
dv/tb/tul_tb_pkg.sv
dv/tb/tul_tb_gate_model.sv
dv/tb/tul_tb_model.sv
dv/tb/tul_tb_scoreboard.sv
dv/tb/tul_tb_fabric.sv
dv/tb/tul_tb_apb.sv
dv/tb/tul_tb_ptp.sv
dv/tb/tul_tb_mac.sv
dv/tb/tul_tb_monitors.sv
dv/tb/tul_tb_cbs.sv
dv/tb/tul_tb_preempt_mon.sv
dv/tb/tul_tb_preempt_sva.sv
dv/tb/tul_tb_cover.sv
dv/tb/tul_tb_gate_sva.sv
dv/tb/tul_tb.sv
