[gold]
read_slang -I build/eqy/gq_trip_fifo/gold/include -f build/eqy/gq_trip_fifo/default.f build/eqy/gq_trip_fifo/gold/gq_trip_fifo.v --top gq_trip_fifo
prep -top gq_trip_fifo
memory_map -formal

[gate]
read_slang -I rtl/include -f build/eqy/gq_trip_fifo/default.f rtl/ctrl/gq_trip_fifo.v --top gq_trip_fifo
prep -top gq_trip_fifo
memory_map -formal

# Registers only. The record nets alias each other differently on the two
# sides, so a match there turns one net into two free inputs that can differ.
[match gq_trip_fifo]
gold-match trip_prev tf_trip_d1
gold-match armed_prev tf_armed_d1
gold-match digest_prev tf_digest_d1
gold-match stamp_prev tf_stamp_d1
gold-match offset_prev tf_offset_d1
gold-match last_score* tf_last_score_q\1
gold-match fifo_mem* tf_mem\1
gold-match wr_ptr tf_write_ptr_q
gold-match rd_ptr tf_read_ptr_q
gold-match count_q tf_count_q

# one partition per net rather than per bit
[collect *]
join *

[strategy sby]
use sby
depth 5
engine smtbmc yices
