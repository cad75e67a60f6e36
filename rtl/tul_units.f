+incdir+rtl
rtl/tul_pkg.sv
rtl/tul_buf_pkg.sv
rtl/tul_gate_pkg.sv
rtl/tul_regfile_pkg.sv
-y rtl
-y rtl/macros
+libext+.sv
