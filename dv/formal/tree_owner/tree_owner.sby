[tasks]
turn prove
wb prove
claim prove
turn_cover cover
wb_cover cover
claim_cover cover

[options]
prove: mode prove
cover: mode cover
turn_cover: depth 16
wb_cover: depth 16
claim_cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
turn: read_slang -D ANG_SYNTHESIS -I . fv_tree_owner.sv ang_tree_owner.sv ang_rr_arb.sv --top fv_tree_owner -G Num=4 -G TrackNeed=0 -G GrantUpdated=0
turn_cover: read_slang -D ANG_SYNTHESIS -I . fv_tree_owner.sv ang_tree_owner.sv ang_rr_arb.sv --top fv_tree_owner -G Num=4 -G TrackNeed=0 -G GrantUpdated=0
wb: read_slang -D ANG_SYNTHESIS -I . fv_tree_owner.sv ang_tree_owner.sv ang_rr_arb.sv --top fv_tree_owner -G Num=4
wb_cover: read_slang -D ANG_SYNTHESIS -I . fv_tree_owner.sv ang_tree_owner.sv ang_rr_arb.sv --top fv_tree_owner -G Num=4
claim: read_slang -D ANG_SYNTHESIS -I . fv_tree_owner.sv ang_tree_owner.sv ang_rr_arb.sv --top fv_tree_owner -G Num=3 -G Wait=3
claim_cover: read_slang -D ANG_SYNTHESIS -I . fv_tree_owner.sv ang_tree_owner.sv ang_rr_arb.sv --top fv_tree_owner -G Num=3 -G Wait=3
prep -top fv_tree_owner

[files]
rtl/common/ang_assert.svh
rtl/common/ang_rr_arb.sv
rtl/tree/ang_tree_owner.sv
dv/formal/tree_owner/fv_tree_owner.sv
