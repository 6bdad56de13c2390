# ============================================================================
# unit.mk : mdt_tdc unit bench
# ============================================================================

BENCHES += tdc
tdc_TOP  := tb_mdt_tdc
tdc_SRCS := $(COMMON_RTL) rtl/mdt_tdc_chan.v rtl/mdt_tdc.v dv/common/mdt_dv_pkg.sv \
            dv/checkers/mdt_tdc_chk.sv dv/unit/tdc/tb_mdt_tdc.sv

TESTS += tdc.gating tdc.first_photon tdc.multi_event tdc.fifo_full tdc.burst \
         tdc.gate_close tdc.rate_latch tdc.reset tdc.random tdc.accepted \
         tdc.late_last
