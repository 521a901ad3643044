[options]
mode bmc
depth 72
multiclock off

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top kz_cam_formal -f rtl/kz_top.f kz_cam_choice_chk.sv kz_cam_formal.sv
prep -top kz_cam_formal

[files]
rtl ../../../rtl
kz_cam_choice_chk.sv
kz_cam_formal.sv
