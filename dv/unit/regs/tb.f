rtl/kz_pkg.sv
rtl/kz_fifo.sv
rtl/kz_regs.sv
rtl/sva/kz_fifo_chk.sv
rtl/sva/kz_regs_chk.sv
dv/unit/regs/tb.sv
