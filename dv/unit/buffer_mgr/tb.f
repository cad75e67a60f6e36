+incdir+rtl
rtl/tul_pkg.sv
rtl/tul_buf_pkg.sv
rtl/tul_ram_sp.sv
rtl/tul_ram_2p.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_64x21.sv
rtl/macros/fakeregfile_128x64.sv
rtl/tul_rr_arbiter.sv
rtl/tul_buf_free_list.sv
rtl/tul_buf_class_queues.sv
rtl/tul_buf_read_chan.sv
rtl/tul_buf_ram_arb.sv
rtl/tul_buffer_mgr.sv
dv/unit/buffer_mgr/fv_order_watch.sv
dv/unit/buffer_mgr/tb.sv
