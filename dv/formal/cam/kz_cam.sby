[options]
mode bmc
# Reset, OPEN, 16 window bytes, a 34-byte match and the byte after it, then
# the 5-cycle pipeline to the output, with room for a few output stalls.
depth 64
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
