[gold]
read_slang -U SYNTHESIS rtl/kz_pkg.sv rtl/kz_crc_tables_pkg.sv rtl/kz_crc32_d8.sv rtl/kz_crc32_d64.sv dv/mutants/ram_1p_flops.sv rtl/kz_frame_build_pack.sv rtl/kz_frame_build_close.sv rtl/kz_frame_build.sv --top kz_frame_build
prep -top kz_frame_build
flatten
opt_clean -purge
memory -nomap
opt_clean -purge
memory_map
opt
techmap
opt_clean -purge

[gate]
read_slang -U SYNTHESIS rtl/kz_pkg.sv rtl/kz_crc_tables_pkg.sv rtl/kz_crc32_d8.sv rtl/kz_crc32_d64.sv dv/mutants/ram_1p_flops.sv rtl/kz_frame_build_pack.sv rtl/kz_frame_build_close.sv build/mutants/M19/rtl/kz_frame_build.sv --top kz_frame_build
prep -top kz_frame_build
flatten
opt_clean -purge
memory -nomap
opt_clean -purge
memory_map
opt
techmap
opt_clean -purge

# The context RAM read ports are left to the partitions that use them, because
# a lane that is never read is only pruned on one side.
[match kz_frame_build]
gold-nomatch *u_ram.rdata_o
gate-nomatch *u_ram.rdata_o

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 10
engine smtbmc yices
