+incdir+rtl
dv/unit/enqueue/tb.sv
