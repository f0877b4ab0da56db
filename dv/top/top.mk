ifndef MODEL_CFILES
include dv/model/model.mk
endif
ifndef ENVELOPE_BIN
include dv/model/envelope/envelope.mk
endif

TOP_TESTS += default:smoke default:e2e_quench default:reset_traffic default:swap_inflight \
  default:dma_backpressure default:dr_swap_no_digest default:dr_bank_change_no_arm \
  default:dr_window_edge default:dr_lost_sample default:dr_disabled_streams default:dr_spread \
  default:dr_refill_high_scores default:dr_dead_cavity default:dr_norm_write default:dr_phase180 \
  default:dr_gap_backstop default:dr_permit_rule default:stream_faults \
  default:pd_residual
TOP_TESTS += default:trip_retrip default:clear_auth default:policy_trip default:disarm_causes \
  default:deadline_miss default:skew_release default:stream_overrun default:trip_fifo \
  default:pm_errors default:regs_access default:stale_midtick
TOP_TESTS += default:seu_sram default:seu_voted default:seu_layer0 default:dbe_deep_history \
  default:dbe_bank default:dbe_postmortem
TOP_TESTS += default:seu_postmortem default:reset_mid_packet default:seu_bank
TOP_TESTS += small:smoke small:e2e_quench
TOP_TESTS += large:smoke large:e2e_quench large:dr_large_latency
TOP_TESTS += large:seu_sram large:seu_voted large:dbe_deep_history large:dbe_bank \
  large:dbe_postmortem

# BUILD MATRIX
# Together with the three builds above these cover both channel counts at every layer count
# from 4 to 8, and every cavity count from 1 to 8.
MATRIX_TESTS := smoke e2e_quench stream_faults swap_inflight seu_sram dbe_deep_history
TOP_TESTS += $(addprefix c3_16_8:,$(MATRIX_TESTS))
TOP_TESTS += $(addprefix c5_32_5:,$(MATRIX_TESTS))
TOP_TESTS += $(addprefix c2_16_7:,$(MATRIX_TESTS))
TOP_TESTS += $(addprefix c8_16_6:,$(MATRIX_TESTS))
TOP_TESTS += $(addprefix c4_32_4:,$(MATRIX_TESTS))
TOP_TESTS += $(addprefix c6_16_5:,$(MATRIX_TESTS))
TOP_TESTS += $(addprefix c7_32_7:,$(MATRIX_TESTS))
TOP_TESTS += default:trip_fifo_full
TOP_TESTS += default:stale_stall default:burst_catchup
TOP_TESTS += default:fault_refill default:swap_edge_event default:parity_stall
TOP_TESTS += default:order_lag default:cav_en_release default:stall_skew default:stall_edges \
  default:stall_misframe
TOP_TESTS += default:deadline_lost_decision default:seu_tags
TOP_TESTS += default:edges default:edges_ecc default:edges_schedule default:edges_swap
TOP_TESTS += small:edges small:edges_ecc small:edges_schedule small:edges_swap
TOP_TESTS += default:seu_single small:seu_single
TOP_TESTS += default:norm_queued default:bank_swap_order default:init_done
TOP_TESTS += default:stall_stuck default:stall_partial
TOP_TESTS += default:cav_reenable
TOP_TESTS += default:dma_status_edge
TOP_TESTS += default:trip_burst
TOP_TESTS += small:norm_queued small:bank_swap_order small:init_done small:stall_stuck
TOP_TESTS += default:dbe_bank_loading small:dbe_bank_loading
TOP_TESTS += default:outage_same_window small:outage_same_window default:burst_one_cavity \
  small:burst_one_cavity
TOP_TESTS += default:dbe_skew_walk
TOP_TESTS += default:seu_port default:seu_mem_ctl

TOP_FILES += dv/top/gq_tb_if.sv dv/top/gq_upset_if.sv dv/top/gq_upset_agent.sv dv/top/gq_tb_pkg.sv \
  dv/top/tb_top.sv $(wildcard dv/checkers/*.sv)
TOP_CFILES += $(MODEL_CFILES) dv/top/gq_regs_dpi.c
# The raw reset reaches both the synchronizer's asynchronous clear and the flops of the
# checker bound to it, which lint reports as a net used both ways.
TOP_VFLAGS += -Idv/top -Idv/model -Wno-SYNCASYNCNET

# STIMULUS RECORDS
# Each scenario file holds the envelope model's arguments. The records are generated, never
# committed, and every top-level binary waits for them.
TOP_SCENARIOS := $(wildcard dv/tests/cases/*.scenario)
TOP_RECORDS := $(patsubst dv/tests/cases/%.scenario,build/top/records/%.txt,$(TOP_SCENARIOS))

build/top/records/%.txt: dv/tests/cases/%.scenario $(ENVELOPE_BIN)
	@mkdir -p $(@D)
	$(ENVELOPE_BIN) $$(grep -v '^#' $<) --out $@.part --events $(@D)/$*.events --calib $(@D)/$*.calib
	mv $@.part $@

top-records: $(TOP_RECORDS)

.PHONY: top-records
