rtl/kz_pkg.sv
dv/model/kz_model_pkg.sv
rtl/kz_crc_tables_pkg.sv
rtl/kz_crc32_d8.sv
rtl/kz_crc32_d64.sv
rtl/kz_crc16_hdr.sv
rtl/kz_ram_1p.sv
rtl/kz_hot.sv
rtl/kz_frame_build_pkg.sv
rtl/kz_frame_build_pack.sv
rtl/kz_frame_build_close.sv
rtl/kz_frame_build.sv
rtl/sva/kz_hot_chk.sv
rtl/sva/kz_frame_build_chk.sv
dv/tb/kz_tb_build_probe.sv
dv/unit/frame_build/tb.sv
