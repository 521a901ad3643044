-f rtl/kz_top.f
-f rtl/sva/kz_sva.f
dv/formal/cam/kz_cam_choice_chk.sv
dv/unit/cam/cam_env.sv
dv/unit/cam/tb.sv
