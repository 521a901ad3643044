+incdir+dv/tb
-f dv/model/model.f
dv/tb/kz_tb_if.sv
dv/tb/kz_tb_pkg.sv
-f rtl/kz_top.f
-f rtl/sva/kz_sva.f
dv/tb/kz_tb_frame_probe.sv
dv/tb/kz_tb_cam_probe.sv
dv/tb/kz_tb_build_probe.sv
dv/tb/kz_tb.sv
