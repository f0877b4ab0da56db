[gold]
read_slang -I build/eqy/gq_sample_calc/gold/include -f build/eqy/gq_sample_calc/default.f build/eqy/gq_sample_calc/gold/gq_cordic.v build/eqy/gq_sample_calc/gold/gq_sample_calc.v --top gq_sample_calc
prep -top gq_sample_calc
flatten

[gate]
read_slang -I rtl/include -f build/eqy/gq_sample_calc/default.f rtl/feature/gq_cordic.v rtl/feature/gq_sample_calc.v --top gq_sample_calc
prep -top gq_sample_calc
flatten

# one partition per net rather than per bit
[collect *]
join *

[strategy sby]
use sby
depth 5
engine smtbmc yices
