[gold]
read_slang -I build/eqy/gq_outsched/gold/include -f build/eqy/gq_outsched/default.f build/eqy/gq_outsched/gold/gq_tmr_reg.v build/eqy/gq_outsched/gold/gq_tmr_copy.v build/eqy/gq_outsched/gold/gq_vote3.v build/eqy/gq_outsched/gold/gq_outsched.v --top gq_outsched
prep -top gq_outsched
flatten

[gate]
read_slang -I rtl/include -f build/eqy/gq_outsched/default.f rtl/prim/gq_tmr_reg.v rtl/prim/gq_tmr_copy.v rtl/prim/gq_vote3.v rtl/net/gq_outsched.v --top gq_outsched
prep -top gq_outsched
flatten

# one partition per net rather than per bit
[collect *]
join *

[strategy sby]
use sby
depth 5
engine smtbmc yices
