rtl/kz_pkg.sv
rtl/kz_ts_enc_pkg.sv
rtl/kz_ram_1p.sv
rtl/kz_fifo.sv
rtl/kz_ts_enc_ctx.sv
rtl/kz_ts_enc_out.sv
rtl/kz_ts_enc.sv
rtl/sva/kz_fifo_chk.sv
rtl/sva/kz_ts_enc_chk.sv
-f dv/model/model.f
dv/unit/ts_enc/tb.sv
