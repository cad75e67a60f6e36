+incdir+rtl
rtl/tul_pkg.sv
rtl/tul_gate_pkg.sv
rtl/macros/fakeram7_model.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_64x21.sv
rtl/tul_ram_sp.sv
rtl/tul_gate_modreduce.sv
rtl/tul_gate_timebase.sv
rtl/tul_gate_ram_arb.sv
rtl/tul_gate_compiler.sv
rtl/tul_gate_change.sv
rtl/tul_gate_resync.sv
rtl/tul_gate_timeleft.sv
rtl/tul_gate_executor.sv
rtl/tul_gate_output.sv
rtl/tul_gate_engine.sv
dv/tb/tul_tb_gate_sva.sv
dv/unit/gate_engine/tb.sv
