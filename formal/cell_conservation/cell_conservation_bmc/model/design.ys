# running in cell_conservation_bmc/src/
read_slang -DFORMAL -I . --top fv_cell_conservation tul_pkg.sv tul_buf_pkg.sv tul_ram_sp.sv fakeram7_256x32.sv fakeram7_2048x39.sv fakeram7_64x21.sv fv_fakeram7_256x256.sv tul_buf_free_list.sv tul_buf_class_queues.sv tul_buf_read_chan.sv tul_buf_ram_arb.sv tul_buffer_mgr.sv fv_buf_env.sv fv_cell_conservation.sv
prep -top fv_cell_conservation
setundef -undriven -anyseq

hierarchy -smtcheck
rename -witness
write_jny -no-connections ../model/design.json
write_rtlil ../model/design.il
