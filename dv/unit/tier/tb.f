rtl/kz_pkg.sv
rtl/kz_fifo.sv
rtl/kz_ram_1p.sv
rtl/kz_tier.sv
rtl/sva/kz_fifo_chk.sv
rtl/sva/kz_tier_chk.sv
dv/unit/tier/tb.sv
