# Longest-nearest choice of every token entering the CAM's output queue, proved by 1-step
# induction over kz_cam_pdr_lemma.svh (smtbmc bitwuzla, 9 s; abc pdr gave no answer in 6 min).
# Left out: the output queue, a second stream, and the history memory, whose outputs are free.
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
