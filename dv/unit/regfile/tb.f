rtl/tul_regfile_apb.sv
rtl/tul_regfile_counters.sv
rtl/tul_regfile_slope.sv
rtl/tul_regfile.sv
dv/unit/regfile/tb.sv
