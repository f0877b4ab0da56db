[tasks]
prove
burst

[options]
prove: mode bmc
prove: depth 130
burst: mode bmc
burst: depth 130

[engines]
abc bmc3

[script]
prove: read_slang -DGQ_FV_SPACED -I include gq_seq.v gq_mac_row.v gq_mac_array.v gq_requant_lane.v gq_requant.v gq_head.v gq_seq_fv.sv --top gq_seq_fv
burst: read_slang -I include gq_seq.v gq_mac_row.v gq_mac_array.v gq_requant_lane.v gq_requant.v gq_head.v gq_seq_fv.sv --top gq_seq_fv
prep -top gq_seq_fv

[files]
include ../../rtl/include
../../rtl/net/gq_seq.v
../../rtl/net/gq_mac_row.v
../../rtl/net/gq_mac_array.v
../../rtl/net/gq_requant_lane.v
../../rtl/net/gq_requant.v
../../rtl/net/gq_head.v
../../dv/formal/gq_seq_fv.sv
