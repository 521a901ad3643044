[tasks]
prove
cover
bmc

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16
bmc: mode bmc
bmc: depth 16
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top kz_cam_formal -f rtl/kz_top.f sg13g2_lgcp_1.sv kz_cam_formal.sv
prep -top kz_cam_formal
cutpoint w:u_dut.hist_load_wr w:u_dut.hist_load_word w:u_dut.hist_load_data w:u_dut.load_done

[files]
rtl rtl
dv/formal/cam/sg13g2_lgcp_1.sv
dv/formal/cam/kz_cam_formal.sv
