[options]
mode prove
depth 5
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top kz_cam_formal -f rtl/kz_top.f sg13g2_lgcp_1.sv kz_cam_choice_chk.sv kz_cam_brute.sv kz_cam_formal.sv
prep -top kz_cam_formal

[files]
rtl rtl
dv/formal/cam/sg13g2_lgcp_1.sv
dv/formal/cam/kz_cam_choice_chk.sv
dv/formal/cam/kz_cam_brute.sv
dv/formal/cam/kz_cam_formal.sv
dv/formal/cam/kz_cam_entry_inv.svh
dv/formal/cam/kz_cam_queue_inv.svh
