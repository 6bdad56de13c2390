# ============================================================================
# unit.mk : mdt_pk unit bench and arithmetic bench
# ============================================================================

BENCHES   += pk
pk_TOP    := tb_pk
pk_SRCS   := $(COMMON_RTL) rtl/mdt_sqrt.v rtl/mdt_pk_thr.v rtl/mdt_pk_cand.v \
             rtl/mdt_pk_rec.v rtl/mdt_pk.v \
             dv/checkers/mdt_pk_chk.sv dv/unit/pk/tb_pk.sv
pk_DEPS   := dv/unit/pk/pk_model.svh dv/unit/pk/tb_pk_cases.svh
pk_FLAGS  := -Idv/unit/pk

BENCHES        += pk_arith
pk_arith_TOP   := tb_pk_arith
pk_arith_SRCS  := $(COMMON_RTL) rtl/mdt_sqrt.v dv/unit/pk/tb_pk_arith.sv

TESTS += pk_arith.div
TESTS += pk.single pk.double pk.tie pk.many pk.edges pk.coded_lag pk.long_len pk.coded_plateau \
         pk.dead pk.nobg pk.notpl pk.notpl_asat pk.flags pk.snr pk.formula \
         pk.random_256 pk.random_512 pk.random_1024 pk.random_2048 pk.random_gaps \
         pk.random_mixed pk.b2b_256 pk.b2b_fir_early pk.reset_mid pk.float \
         pk.random_coarse pk.late_info pk.chains pk.random_sep pk.floor \
         pk.exponents pk.largest pk.tie_small pk.sep_dense pk.chain3 pk.plateau_sep
