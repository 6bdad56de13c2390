# ============================================================================
# unit.mk : mdt_pil unit bench
# ============================================================================

BENCHES  += pil
pil_TOP  := tb_mdt_pil
pil_SRCS := $(COMMON_RTL) rtl/mdt_pil_tab.v rtl/mdt_pil_bg.v rtl/mdt_pil.v \
            dv/checkers/mdt_pil_chk.sv dv/unit/pil/tb_mdt_pil.sv
pil_DEPS := dv/unit/pil/tb_mdt_pil_cases.svh
pil_FLAGS := -Idv/unit/pil

TESTS += pil.sweep pil.dr8 pil.clamp pil.dead pil.bg pil.nobg pil.hsat pil.multi \
         pil.pass pil.b2b pil.reset pil.reset_mid pil.scale pil.bound

formal-pil:
	cd dv/formal/pil && for t in prove cover; do \
	  sby -f -d $(abspath $(BUILD))/formal/pil_$$t mdt_pil_live.sby $$t || exit 1; done
