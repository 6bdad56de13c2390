# ============================================================================
# top.mk : top-level bench and testbench self-test bench
# ============================================================================

DV_COMMON := dv/common/mdt_dv_pkg.sv dv/common/mdt_tdc_bfm.sv dv/common/mdt_laser_bfm.sv \
             dv/common/mdt_tdc_contract_chk.sv dv/common/mdt_apb_bfm.sv \
             dv/common/mdt_axi_mem.sv dv/common/mdt_watchdog.sv \
             dv/common/mdt_latency_mon.sv dv/model/mdt_ref_model.sv
DV_COMMON_DEPS := dv/common/mdt_ring_reader.svh

# ----------------------------------------------------------------------------
# Self-test of the BFMs, checkers and reference model
# ----------------------------------------------------------------------------
BENCHES     += dvself
dvself_TOP  := tb_dv_selftest
dvself_SRCS := $(DV_COMMON) dv/top/tb_dv_selftest.sv
dvself_DEPS := $(DV_COMMON_DEPS)
dvself_FLAGS := --timescale 1ns/1ps -DMDT_DV_ROOT=\"$(CURDIR)\"

TESTS += dvself.tdc_random dvself.tdc_rate dvself.tdc_directed dvself.tdc_negative \
         dvself.apb dvself.axi_mem dvself.ring dvself.model_frame dvself.model_coded dvself.float_model \
         dvself.latency

# ----------------------------------------------------------------------------
# Top level, from the shipped file list
# ----------------------------------------------------------------------------
BENCHES   += top
top_TOP   := tb_mdt_top
top_SRCS   = $(TOP_SRCS) $(filter-out $(COMMON_CHK),$(wildcard dv/checkers/*.sv)) \
             $(DV_COMMON) dv/common/mdt_apb_chk.sv dv/top/tb_mdt_top.sv dv/cover/mdt_top_cov.sv
top_DEPS  := rtl/mdt_top.f $(DV_COMMON_DEPS) dv/top/tb_mdt_top_regress.svh \
             dv/top/tb_mdt_top_ports.svh dv/top/tb_mdt_top_ports_ext.svh \
             dv/top/tb_mdt_top_reset.svh
top_FLAGS := --timescale 1ns/1ps -DMDT_DV_ROOT=\"$(CURDIR)\" -Idv/top

TOP_CASES := pulse_multi_2048 pulse_multi_512 pulse_first_2048 pulse_first_512 \
             coded_2048 coded_512 rate_burst dark_last_2048 dark_last_512 \
             foreign_late_2048 foreign_late_512 mode_switch stop reset_mid \
             corners_multi corners_first ring_full coded_short no_template \
             axi_error shot_timeout pileup saturate_coded dark_tail_512 \
             coded_auto_2048_first coded_auto_1024_multi coded_auto_512_first \
             coded_auto_256_multi coded_auto_1024_graded coded_mask_2048_multi coded_mask_1024_first \
             coded_mask_512_multi coded_mask_256_first \
             coded_zs_256_multi coded_zs_256_first coded_zs_512_multi coded_zs_512_first \
             coded_zs_1024_multi coded_zs_1024_first coded_zs_2048_multi coded_zs_2048_first \
             coded_mixed_2048 coded_switch_512 \
             coded_first_used_512 tpl_busy_1024 coded_stop_2048 pulse_first_2048_floor_off regs_limits \
             long_random regs_map reset_alone reset_traffic reset_first_cycle tdc_overflow \
             tdc_distinct_rate regs_back_to_back ring_write_frame_end
TOP_CASES += regs_spec irq_causes axi_decerr axi_exokay ring_base_4k stop_run_period \
             chen_silent axi_stall_long tpl_signext ring_min tdc_lost_last
# Counter wraps and saturations
TOP_CASES += shot_id_wrap frame_wrap stat_saturate count_saturate
TOP_CASES += meet_response meet_prepare_first meet_prepare_next meet_template
# STOP window against the first fire of a prepared frame
TOP_CASES += ports_stop_empty ports_stop_full ports_stop_busy
# Statistics clear against the counted events
TOP_CASES += ports_clr_drop ports_clr_steady ports_clr_frames ports_clr_tmo ports_clr_stall \
             ports_clr_sat ports_clr_rdrop
# Template jobs, NO_TPL, CFG_LOCK, LFSR and STAT_STALL of cancelled frames
TOP_CASES += ports_tpl_withdrawn ports_tpl_started ports_no_tpl ports_lock_discard ports_lfsr \
             ports_stall_cancel
# Template job of a one-channel CODED frame
TOP_CASES += tpl_one_channel_a tpl_one_channel_b
# Port acceptance around the release of reset, and reset in mid-traffic
TOP_CASES += reset_port_apb reset_port_tdc reset_port_axi reset_port_laser
TESTS += $(addprefix top.,$(TOP_CASES))

# Latency on every frame of the cases with a memory that does not stall
LATENCY_CASES := dark_last_2048 dark_last_512 foreign_late_2048 foreign_late_512 stop \
                 dark_tail_512 coded_short coded_mask_2048_multi coded_mask_512_multi

.PHONY: top-latency
top-latency: bench-top
	@scripts/run_tests.sh $(BUILD) "$(KNOWN_FAILURES)" $(addprefix top.,$(LATENCY_CASES)); \
	  rc=$$?; \
	  for c in $(LATENCY_CASES); do \
	    grep -h '^LATENCY-MAX' $(BUILD)/logs/top.$$c.log 2>/dev/null | sed "s/^/$$c: /" | grep . \
	      || echo "$$c: no latency figure"; \
	  done; exit $$rc
