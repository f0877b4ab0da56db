[gold]
read_slang -I build/eqy/gq_decide/gold/include -f build/eqy/gq_decide/default.f build/eqy/gq_decide/gold/gq_decide.v --top gq_decide
prep -top gq_decide

[gate]
read_slang -I rtl/include -f build/eqy/gq_decide/default.f rtl/ctrl/gq_decide.v --top gq_decide
prep -top gq_decide

# old names to new names
[match gq_decide]
gold-match score_high dc_score_high
gold-match score_low dc_score_low
gold-match policy_drop dc_policy_drop
gold-match persist_min dc_persist_min
gold-match g_cav*.cnt_q g_cav\1.dc_voted_count
gold-match g_cav*.trip_q g_cav\1.dc_voted_trip
gold-match g_cav*.decision g_cav\1.dc_decision
gold-match g_cav*.alarm g_cav\1.dc_alarm
gold-match g_cav*.net_set g_cav\1.dc_net_set
gold-match g_cav*.set_cause g_cav\1.dc_set_cause
gold-match g_cav*.trip_set g_cav\1.dc_trip_set
gold-match g_cav*.clear_ok g_cav\1.dc_clear_ok
gold-match g_cav*.cnt_d g_cav\1.dc_count_d
gold-match g_cav*.trip_d g_cav\1.dc_trip_d
gold-match g_cav*.cause_d g_cav\1.dc_cause_d
gold-match g_cav*.cnt_r g_cav\1.dc_count_q
gold-match g_cav*.trip_r g_cav\1.dc_trip_q
gold-match g_cav*.cause_r g_cav\1.dc_cause_q

# one partition per net rather than per bit
[collect *]
join *

[strategy sby]
use sby
depth 5
engine smtbmc yices
