rtl/kz_crc_tables_pkg.sv
rtl/kz_crc32_d8.sv
rtl/kz_crc32_d64.sv
dv/unit/crc/tb.sv
