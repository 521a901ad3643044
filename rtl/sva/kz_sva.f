rtl/sva/kz_axis_slice_chk.sv
rtl/sva/kz_cam_chk.sv
rtl/sva/kz_cold_fetch_chk.sv
rtl/sva/kz_decomp_chk.sv
rtl/sva/kz_decomp_fetch_chk.sv
rtl/sva/kz_decomp_lzss_chk.sv
rtl/sva/kz_decomp_ts_chk.sv
rtl/sva/kz_fifo_chk.sv
rtl/sva/kz_frame_build_chk.sv
rtl/sva/kz_hot_chk.sv
rtl/sva/kz_ingest_chk.sv
rtl/sva/kz_migrate_chk.sv
rtl/sva/kz_power_chk.sv
rtl/sva/kz_power_ports_chk.sv
rtl/sva/kz_read_port_chk.sv
rtl/sva/kz_regs_chk.sv
rtl/sva/kz_tier_chk.sv
rtl/sva/kz_tier_own_chk.sv
rtl/sva/kz_ts_enc_chk.sv
