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
read_slang -I include gq_vote3.v gq_tmr_copy.v gq_tmr_reg.v gq_arm.v gq_arm_fv.sv --top gq_arm_fv
prep -top gq_arm_fv

[files]
include ../../rtl/include
../../rtl/prim/gq_vote3.v
../../rtl/prim/gq_tmr_copy.v
../../rtl/prim/gq_tmr_reg.v
../../rtl/ctrl/gq_arm.v
../../dv/formal/gq_arm_fv.sv
