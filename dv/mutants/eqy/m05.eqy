[gold]
read_slang -I rtl/include rtl/feature/gq_cordic.v rtl/feature/gq_sample_calc.v --top gq_sample_calc
prep -flatten -top gq_sample_calc

[gate]
read_slang -I build/mut/m05/rtl/include build/mut/m05/rtl/feature/gq_cordic.v build/mut/m05/rtl/feature/gq_sample_calc.v --top gq_sample_calc
prep -flatten -top gq_sample_calc

[strategy sat]
use sat
depth 5
