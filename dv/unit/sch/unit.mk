# ============================================================================
# unit.mk : scheduler unit bench and cases
# ============================================================================

BENCHES += sch
sch_TOP := tb_sch
sch_SRCS := $(COMMON_RTL) rtl/mdt_sch_feed.v rtl/mdt_sch.v \
            dv/checkers/mdt_sch_chk.sv dv/unit/sch/tb_sch.sv

TESTS += sch.pingpong sch.lock sch.tpl_rules sch.tpl_scan sch.short_coded sch.backlog \
         sch.stop_mid sch.run_sweep sch.flush_order sch.odd_channels sch.tpl_one_channel \
         sch.reset_mid sch.random sch.slow_ends
