[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 250

[engines]
smtbmc yices

[script]
prove: read_slang -I include gq_vote3.v gq_tmr_copy.v gq_tmr_reg.v gq_seq.v gq_deadline.v gq_mac_row.v gq_mac_array.v gq_requant_lane.v gq_requant.v gq_head.v gq_seq_fv.sv --top gq_seq_fv
cover: read_slang -DGQ_FV_COVER -I include gq_vote3.v gq_tmr_copy.v gq_tmr_reg.v gq_seq.v gq_deadline.v gq_mac_row.v gq_mac_array.v gq_requant_lane.v gq_requant.v gq_head.v gq_seq_fv.sv --top gq_seq_fv
prep -top gq_seq_fv

[files]
include ../../rtl/include
../../rtl/prim/gq_vote3.v
../../rtl/prim/gq_tmr_copy.v
../../rtl/prim/gq_tmr_reg.v
../../rtl/net/gq_seq.v
../../rtl/net/gq_deadline.v
../../rtl/net/gq_mac_row.v
../../rtl/net/gq_mac_array.v
../../rtl/net/gq_requant_lane.v
../../rtl/net/gq_requant.v
../../rtl/net/gq_head.v
../../dv/formal/gq_seq_fv.sv
