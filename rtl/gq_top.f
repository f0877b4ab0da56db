+incdir+rtl/include
rtl/prim/gq_crc32.v
rtl/prim/gq_ram_sp.v
rtl/prim/gq_reset_sync.v
rtl/prim/gq_scrub.v
rtl/prim/gq_secded_dec.v
rtl/prim/gq_secded_enc.v
rtl/prim/gq_tmr_copy.v
rtl/prim/gq_tmr_reg.v
rtl/prim/gq_vote3.v
rtl/ingest/gq_ingest.v
rtl/feature/gq_backstop.v
rtl/feature/gq_cordic.v
rtl/feature/gq_decimate.v
rtl/feature/gq_featmap.v
rtl/feature/gq_feature.v
rtl/feature/gq_sample_calc.v
rtl/net/gq_crc_walk.v
rtl/net/gq_head.v
rtl/net/gq_hist.v
rtl/net/gq_hist_ring.v
rtl/net/gq_hist_ring0.v
rtl/net/gq_mac_array.v
rtl/net/gq_mac_row.v
rtl/net/gq_net.v
rtl/net/gq_outsched.v
rtl/net/gq_refill.v
rtl/net/gq_requant.v
rtl/net/gq_requant_lane.v
rtl/net/gq_seq.v
rtl/net/gq_deadline.v
rtl/net/gq_wregs_lane.v
rtl/net/gq_wregs_const.v
rtl/net/gq_wregs.v
rtl/net/gq_wstore.v
rtl/net/gq_wstore_bank.v
rtl/ctrl/gq_arm.v
rtl/ctrl/gq_decide.v
rtl/ctrl/gq_permit.v
rtl/ctrl/gq_timebase.v
rtl/ctrl/gq_trip_fifo.v
rtl/ctrl/gq_vote.v
rtl/regs/gq_regs.v
rtl/regs/gq_regs_bank.v
rtl/regs/gq_regs_cfg.v
rtl/regs/gq_regs_cnt.v
rtl/pm/gq_dma.v
rtl/pm/gq_pm.v
rtl/pm/gq_pm_mem.v
rtl/gq_top.v
