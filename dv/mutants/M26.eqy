[gold]
read_slang -U SYNTHESIS rtl/kz_pkg.sv rtl/kz_ts_enc_pkg.sv dv/mutants/ram_1p_blackbox.sv rtl/kz_ts_enc_ctx.sv --top kz_ts_enc_ctx
prep -top kz_ts_enc_ctx
flatten
opt_clean -purge
memory -nomap
opt_clean -purge
memory_map
opt
techmap
opt_clean -purge

[gate]
read_slang -U SYNTHESIS rtl/kz_pkg.sv rtl/kz_ts_enc_pkg.sv dv/mutants/ram_1p_blackbox.sv build/mutants/M26/rtl/kz_ts_enc_ctx.sv --top kz_ts_enc_ctx
prep -top kz_ts_enc_ctx
flatten
opt_clean -purge
memory -nomap
opt_clean -purge
memory_map
opt
techmap
opt_clean -purge

[strategy sat]
use sat
depth 5
