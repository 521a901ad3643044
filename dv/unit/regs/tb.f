rtl/kz_pkg.sv
rtl/kz_regs.sv
rtl/kz_power.sv
rtl/sva/kz_regs_chk.sv
rtl/sva/kz_power_chk.sv
dv/unit/regs/tb.sv
