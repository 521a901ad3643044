rtl/kz_pkg.sv
rtl/kz_ingest_pkg.sv
rtl/kz_fifo.sv
rtl/kz_axis_slice.sv
rtl/kz_ram_1p.sv
rtl/kz_ram_2p.sv
rtl/kz_ingest_rx.sv
rtl/kz_ingest_buf.sv
rtl/kz_ingest_streams.sv
rtl/kz_ingest_eval.sv
rtl/kz_ingest_class.sv
rtl/kz_ingest_out.sv
rtl/kz_ingest.sv
rtl/sva/kz_axis_slice_chk.sv
rtl/sva/kz_fifo_chk.sv
rtl/sva/kz_ingest_chk.sv
dv/unit/ingest/tb.sv
