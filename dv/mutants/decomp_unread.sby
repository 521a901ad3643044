[options]
mode prove

[engines]
abc pdr

[script]
read_slang kz_pkg.sv kz_decomp.sv decomp_unread.sv --top kz_decomp
prep -top kz_decomp

[files]
rtl/kz_pkg.sv
rtl/kz_decomp.sv
dv/mutants/decomp_unread.sv
