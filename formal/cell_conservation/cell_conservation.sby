[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I . --top fv_cell_conservation tul_pkg.sv tul_buf_pkg.sv tul_ram_sp.sv tul_ram_2p.sv fakeram7_model.sv fakeram7_256x32.sv fakeram7_2048x39.sv fakeram7_64x21.sv fakeregfile_128x64.sv fv_fakeram7_256x256.sv fv_buf_pkg.sv tul_rr_arbiter.sv tul_buf_free_list.sv tul_buf_class_queues.sv tul_buf_read_chan.sv tul_buf_ram_arb.sv tul_buffer_mgr.sv fv_buf_env.sv fv_cell_conservation.sv
prep -top fv_cell_conservation
setundef -undriven -anyseq

[files]
../../rtl/tul_assert.svh
fv_buf_harness.svh
../../rtl/tul_pkg.sv
../../rtl/tul_buf_pkg.sv
../../rtl/tul_ram_sp.sv
../../rtl/tul_ram_2p.sv
../../rtl/macros/fakeram7_model.sv
../../rtl/macros/fakeram7_256x32.sv
../../rtl/macros/fakeram7_2048x39.sv
../../rtl/macros/fakeram7_64x21.sv
../../rtl/macros/fakeregfile_128x64.sv
../../rtl/tul_rr_arbiter.sv
../../rtl/tul_buf_free_list.sv
../../rtl/tul_buf_class_queues.sv
../../rtl/tul_buf_read_chan.sv
../../rtl/tul_buf_ram_arb.sv
../../rtl/tul_buffer_mgr.sv
fv_fakeram7_256x256.sv
fv_buf_pkg.sv
fv_buf_env.sv
fv_cell_conservation.sv
