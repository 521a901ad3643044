rtl/kz_pkg.sv
rtl/kz_ram_1p.sv
rtl/kz_fifo.sv
rtl/kz_icg.sv
rtl/kz_cam_pkg.sv
rtl/kz_cam_bank.sv
rtl/kz_cam_hist.sv
rtl/kz_cam_match.sv
rtl/kz_cam_prio.sv
rtl/kz_cam_out.sv
rtl/kz_cam.sv
rtl/sva/kz_fifo_chk.sv
rtl/sva/kz_cam_chk.sv
dv/formal/cam/kz_cam_choice_chk.sv
dv/unit/cam/cam_env.sv
dv/unit/cam/tb.sv
