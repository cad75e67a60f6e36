+incdir+rtl
rtl/tul_pkg.sv
rtl/tul_buf_pkg.sv
rtl/tul_gate_pkg.sv
rtl/tul_regfile_pkg.sv
rtl/tul_reset_sync.sv
rtl/macros/fakeram7_model.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_64x21.sv
rtl/macros/fakeregfile_128x64.sv
rtl/tul_ram_sp.sv
rtl/tul_ram_2p.sv
rtl/tul_regfile_apb.sv
rtl/tul_regfile_counters.sv
rtl/tul_regfile_slope.sv
rtl/tul_regfile.sv
rtl/tul_gate_timebase.sv
rtl/tul_gate_ram_arb.sv
rtl/tul_gate_modreduce.sv
rtl/tul_gate_compiler.sv
rtl/tul_gate_change.sv
rtl/tul_gate_timeleft.sv
rtl/tul_gate_executor.sv
rtl/tul_gate_resync.sv
rtl/tul_gate_output.sv
rtl/tul_gate_engine.sv
rtl/tul_enqueue_rows.sv
rtl/tul_enqueue.sv
rtl/tul_rr_arbiter.sv
rtl/tul_buf_free_list.sv
rtl/tul_buf_class_queues.sv
rtl/tul_buf_ram_arb.sv
rtl/tul_buf_read_chan.sv
rtl/tul_buffer_mgr.sv
rtl/tul_shaper_credit.sv
rtl/tul_shaper_debit.sv
rtl/tul_shaper_bank.sv
rtl/tul_tx_select.sv
rtl/tul_pc_wire.sv
rtl/tul_pc_chan.sv
rtl/tul_pc_output.sv
rtl/tul_pc_cut.sv
rtl/tul_pc_frag.sv
rtl/tul_preempt_ctrl.sv
rtl/tul_sched_top.sv
