# ============================================================================
# unit.mk : mdt_seq unit bench
# ============================================================================

BENCHES += seq
seq_TOP  := tb_mdt_seq
seq_SRCS := $(COMMON_RTL) rtl/mdt_seq.v dv/common/mdt_dv_pkg.sv \
            dv/checkers/mdt_seq_chk.sv dv/unit/seq/tb_mdt_seq.sv

TESTS += seq.period seq.shots seq.lfsr seq.nodither seq.wait_last \
         seq.timeout seq.admit seq.reset seq.random \
         seq.run_period seq.late_last
