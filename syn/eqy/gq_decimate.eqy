[gold]
read_slang -I build/eqy/gq_decimate/gold/include -f build/eqy/gq_decimate/default.f build/eqy/gq_decimate/gold/gq_decimate.v --top gq_decimate
prep -top gq_decimate
flatten

[gate]
read_slang -I rtl/include -f build/eqy/gq_decimate/default.f rtl/feature/gq_decimate.v --top gq_decimate
prep -top gq_decimate
flatten

# one partition per net rather than per bit
[collect *]
join *

[strategy sby]
use sby
depth 5
engine smtbmc yices
