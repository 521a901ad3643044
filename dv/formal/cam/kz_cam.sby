[options]
mode bmc
depth 72
multiclock off

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top kz_cam_formal -f rtl/kz_top.f sg13g2_lgcp_1.sv kz_cam_choice_chk.sv kz_cam_formal.sv
prep -top kz_cam_formal

[files]
rtl rtl
dv/formal/cam/sg13g2_lgcp_1.sv
dv/formal/cam/kz_cam_choice_chk.sv
dv/formal/cam/kz_cam_formal.sv
