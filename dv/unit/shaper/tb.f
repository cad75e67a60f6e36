rtl/tul_shaper_credit.sv
rtl/tul_shaper_debit.sv
rtl/tul_shaper_bank.sv
dv/unit/shaper/tb.sv
