rtl/kz_pkg.sv
rtl/kz_fifo.sv
rtl/kz_ram_1p.sv
rtl/kz_hot.sv
rtl/kz_tier.sv
rtl/kz_read_port.sv
rtl/kz_decomp_pkg.sv
rtl/kz_decomp_stage.sv
rtl/kz_decomp_fetch.sv
rtl/kz_decomp_lzss.sv
rtl/kz_decomp_ts.sv
rtl/kz_decomp.sv
rtl/sva/kz_fifo_chk.sv
rtl/sva/kz_hot_chk.sv
rtl/sva/kz_tier_chk.sv
rtl/sva/kz_read_port_chk.sv
rtl/sva/kz_decomp_chk.sv
rtl/sva/kz_decomp_fetch_chk.sv
rtl/sva/kz_decomp_lzss_chk.sv
rtl/sva/kz_decomp_ts_chk.sv
dv/unit/tier_cases/tb.sv
