# Longest-nearest choice of every token as it enters the CAM's output queue and as it leaves
# the CAM, proved by 1-step induction over kz_cam_pdr_lemma.svh (smtbmc bitwuzla, 17 s, cover 64 s).
# Left out: the frame facts of OPEN and CLOSE, a second stream, and the history memory, cut free.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top kz_cam_pdr_formal -f rtl/kz_top.f sg13g2_lgcp_1.sv kz_cam_pdr_formal.sv
prep -top kz_cam_pdr_formal
cutpoint w:u_dut.hist_load_wr w:u_dut.hist_load_word w:u_dut.hist_load_data w:u_dut.load_done

[files]
rtl rtl
dv/formal/cam/sg13g2_lgcp_1.sv
dv/formal/cam/kz_cam_pdr_formal.sv
dv/formal/cam/kz_cam_pdr_lemma.svh
