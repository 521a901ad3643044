# Checks tier-table ownership with the migration unit as the table's client, at 2 entries, 4 hot pages and
# 4 cold blocks, by bounded model checking to depth 26 (a take, a swap, a fault, a retire and a free).
# The burst engine is cut out and stands as the model of its contract in the harness.
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 26
cover: mode cover
cover: depth 26
multiclock off

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL --top kz_tier_formal -f rtl/kz_top.f sg13g2_lgcp_1.sv kz_tier_formal.sv
hierarchy -top kz_tier_formal
proc
cutpoint w:u_mig.u_axi.* w:u_mig.u_axi.*_i %d w:u_mig.u_axi.rst_ni %d w:u_mig.frame_ready w:u_mig.start_valid w:u_mig.start_slot w:u_mig.start_last w:u_mig.skip_valid w:u_mig.resp_valid w:u_mig.resp_slot w:u_mig.resp_ok w:u_mig.axi_idle
prep -top kz_tier_formal

[files]
rtl rtl
dv/formal/cam/sg13g2_lgcp_1.sv
dv/formal/tier/kz_tier_formal.sv
