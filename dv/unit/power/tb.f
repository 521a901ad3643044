rtl/kz_pkg.sv
rtl/kz_sync.sv
rtl/kz_power.sv
rtl/sva/kz_power_chk.sv
dv/unit/power/tb.sv
