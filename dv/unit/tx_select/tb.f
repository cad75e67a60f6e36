rtl/tul_tx_select.sv
dv/unit/tx_select/tb.sv
