[gold]
read_slang -I rtl/include rtl/net/gq_requant_lane.v --top gq_requant_lane
prep -flatten -top gq_requant_lane

[gate]
read_slang -I build/mut/m11/rtl/include build/mut/m11/rtl/net/gq_requant_lane.v --top gq_requant_lane
prep -flatten -top gq_requant_lane

[strategy sat]
use sat
depth 5
