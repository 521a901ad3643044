rtl/kz_pkg.sv
rtl/kz_crc_tables_pkg.sv
rtl/kz_ram_1p.sv
rtl/kz_ram_2p.sv
rtl/kz_fifo.sv
rtl/kz_axis_slice.sv
rtl/kz_rst_sync.sv
rtl/kz_sync.sv
rtl/kz_icg.sv
rtl/kz_crc32_d8.sv
rtl/kz_crc32_d64.sv
rtl/kz_crc16_hdr.sv
rtl/kz_regs.sv
rtl/kz_power.sv
rtl/kz_ingest_pkg.sv
rtl/kz_ingest.sv
rtl/kz_ingest_buf.sv
rtl/kz_ingest_eval.sv
rtl/kz_ingest_class.sv
rtl/kz_ingest_out.sv
rtl/kz_ingest_rx.sv
rtl/kz_ingest_streams.sv
rtl/kz_ts_enc_pkg.sv
rtl/kz_ts_enc.sv
rtl/kz_ts_enc_ctx.sv
rtl/kz_ts_enc_out.sv
rtl/kz_cam_pkg.sv
rtl/kz_cam.sv
rtl/kz_cam_bank.sv
rtl/kz_cam_hist.sv
rtl/kz_cam_match.sv
rtl/kz_cam_out.sv
rtl/kz_cam_prio.sv
rtl/kz_frame_build_pkg.sv
rtl/kz_frame_build.sv
rtl/kz_frame_build_close.sv
rtl/kz_frame_build_pack.sv
rtl/kz_hot.sv
rtl/kz_tier.sv
rtl/kz_migrate_pkg.sv
rtl/kz_migrate.sv
rtl/kz_migrate_axi.sv
rtl/kz_migrate_list.sv
rtl/kz_migrate_ring.sv
rtl/kz_read_port.sv
rtl/kz_decomp_pkg.sv
rtl/kz_decomp.sv
rtl/kz_decomp_fetch.sv
rtl/kz_decomp_lzss.sv
rtl/kz_decomp_stage.sv
rtl/kz_decomp_ts.sv
rtl/kz_cold_fetch_pkg.sv
rtl/kz_cold_fetch.sv
rtl/kz_cold_fetch_axi.sv
rtl/kz_top.sv
