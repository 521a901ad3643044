[tasks]
front
queue

[options]
mode prove
depth 5
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top kz_cam_formal -f rtl/kz_top.f sg13g2_lgcp_1.sv kz_cam_choice_chk.sv kz_cam_brute.sv kz_cam_formal.sv
prep -top kz_cam_formal
# The front task proves the CAM state and the choice at the queue entry on
# their own. The queue task assumes them, which is sound because they hold in
# every reachable state, and proves the queue and the choice at the output.
front: chformal -remove c:*queue_* c:out_held_a c:u_choice_chk.*
queue: chformal -assert2assume c:inv_* c:g_*.inv_* c:entry_choice_a

[files]
rtl rtl
dv/formal/cam/sg13g2_lgcp_1.sv
dv/formal/cam/kz_cam_choice_chk.sv
dv/formal/cam/kz_cam_brute.sv
dv/formal/cam/kz_cam_formal.sv
dv/formal/cam/kz_cam_entry_inv.svh
dv/formal/cam/kz_cam_queue_inv.svh
