[gold]
read_slang -I build/eqy/gq_backstop/gold/include -f build/eqy/gq_backstop/default.f build/eqy/gq_backstop/gold/gq_backstop.v --top gq_backstop
prep -top gq_backstop

[gate]
read_slang -I rtl/include -f build/eqy/gq_backstop/default.f rtl/feature/gq_backstop.v --top gq_backstop
prep -top gq_backstop

# old names to new names
[match gq_backstop]
gold-match bs_vld_b1 bs_vld_s1
gold-match bs_over_b1 bs_over_s1
gold-match bs_cav_b1 bs_cav_s1
gold-match pd_view* bs_pd_view\1
gold-match d_view* bs_d_view\1
gold-match pr_view* bs_pr_view\1
gold-match d_ext bs_d_extended
gold-match pd_over bs_pd_over
gold-match d_over bs_d_over
gold-match pr_over bs_pr_over
gold-match g_cav*.mine g_cav\1.bs_cav_match

# one partition per net rather than per bit
[collect *]
join *

[strategy sby]
use sby
depth 5
engine smtbmc yices
