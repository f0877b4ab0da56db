[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -I include gq_vote3.v gq_decide.v gq_vote.v gq_permit.v gq_vote_fv.sv --top gq_vote_fv
prep -top gq_vote_fv

[files]
include ../../rtl/include
../../rtl/prim/gq_vote3.v
../../rtl/ctrl/gq_decide.v
../../rtl/ctrl/gq_vote.v
../../rtl/ctrl/gq_permit.v
../../dv/formal/gq_vote_fv.sv
