rtl/kz_pkg.sv
rtl/kz_ram_1p.sv
rtl/kz_hot.sv
rtl/sva/kz_hot_chk.sv
dv/unit/hot/tb.sv
