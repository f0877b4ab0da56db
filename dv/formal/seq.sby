[tasks]
prove
cover
cover_loss
loss0

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 250
cover_loss: mode cover
cover_loss: depth 130
loss0: mode cover
loss0: depth 200
cover: cover_assert on
loss0: cover_assert on

[engines]
smtbmc yices

[script]
prove: read_slang -DGQ_FV_PROVE -DGQ_FV_TIMER_UPSETS -I include gq_vote3.v gq_tmr_copy.v gq_tmr_reg.v gq_seq.v gq_deadline.v gq_mac_row.v gq_mac_array.v gq_requant_lane.v gq_requant.v gq_head.v gq_seq_fv.sv --top gq_seq_fv
cover: read_slang -DGQ_FV_COVER -I include gq_vote3.v gq_tmr_copy.v gq_tmr_reg.v gq_seq.v gq_deadline.v gq_mac_row.v gq_mac_array.v gq_requant_lane.v gq_requant.v gq_head.v gq_seq_fv.sv --top gq_seq_fv
cover_loss: read_slang -DGQ_FV_COVER -DGQ_FV_LOSS -DGQ_FV_TIMER_UPSETS -I include gq_vote3.v gq_tmr_copy.v gq_tmr_reg.v gq_seq.v gq_deadline.v gq_mac_row.v gq_mac_array.v gq_requant_lane.v gq_requant.v gq_head.v gq_seq_fv.sv --top gq_seq_fv
loss0: read_slang -DGQ_FV_COVER -DGQ_FV_LOSS0 -I include gq_vote3.v gq_tmr_copy.v gq_tmr_reg.v gq_seq.v gq_deadline.v gq_mac_row.v gq_mac_array.v gq_requant_lane.v gq_requant.v gq_head.v gq_seq_fv.sv --top gq_seq_fv
prep -top gq_seq_fv
# two-copy upsets of the decision strobe and the queue entries
select -assert-count 6 c:$driver$u_seq.u_dec.u_copy_[ab].state_q c:$driver$u_seq.u_queue[01].u_copy_[ab].state_q
cutpoint -noscopeinfo c:$driver$u_seq.u_dec.u_copy_[ab].state_q c:$driver$u_seq.u_queue[01].u_copy_[ab].state_q
# single-copy upsets of the deadline timers
prove: select -assert-count 3 c:$driver$u_seq.u_deadline.u_timers.u_copy_[abc].state_q
prove: cutpoint -noscopeinfo c:$driver$u_seq.u_deadline.u_timers.u_copy_[abc].state_q
cover_loss: select -assert-count 3 c:$driver$u_seq.u_deadline.u_timers.u_copy_[abc].state_q
cover_loss: cutpoint -noscopeinfo c:$driver$u_seq.u_deadline.u_timers.u_copy_[abc].state_q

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
