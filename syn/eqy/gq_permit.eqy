[gold]
read_slang -I build/eqy/gq_permit/gold/include -f build/eqy/gq_permit/default.f build/eqy/gq_permit/gold/gq_permit.v --top gq_permit
prep -top gq_permit

[gate]
read_slang -I rtl/include -f build/eqy/gq_permit/default.f rtl/ctrl/gq_permit.v --top gq_permit
prep -top gq_permit

# old names to new names
[match gq_permit]
gold-match phase_d pmt_phase_d
gold-match high_d pmt_high_d
gold-match cav_ok pmt_cav_ok
gold-match phase_r pmt_phase_q

# one partition per net rather than per bit
[collect *]
join *

[strategy sby]
use sby
depth 5
engine smtbmc yices
