[options]
mode prove

[engines]
abc pdr

[script]
read_slang kz_pkg.sv kz_decomp_pkg.sv kz_decomp_stage.sv kz_decomp_fetch.sv kz_decomp_lzss.sv kz_decomp_ts.sv kz_decomp.sv decomp_unread.sv --top kz_decomp
prep -top kz_decomp

[files]
rtl/kz_pkg.sv
rtl/kz_decomp_pkg.sv
rtl/kz_decomp_stage.sv
rtl/kz_decomp_fetch.sv
rtl/kz_decomp_lzss.sv
rtl/kz_decomp_ts.sv
rtl/kz_decomp.sv
dv/mutants/decomp_unread.sv
