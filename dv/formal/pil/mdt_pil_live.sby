# ============================================================================
# mdt_pil_live.sby : saturation, armed-shot and z range proof
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -I. --top mdt_pil_fv mdt_rst_stage.v mdt_mul2.v mdt_pil_tab.v mdt_pil_bg.v mdt_pil.v mdt_pil_fv.sv
prep -top mdt_pil_fv
memory_map
opt -fast

[files]
../../../rtl/include/mdt_defs.vh
../../../rtl/common/mdt_rst_stage.v
../../../rtl/common/mdt_mul2.v
../../../rtl/mdt_pil_tab.v
../../../rtl/mdt_pil_bg.v
../../../rtl/mdt_pil.v
mdt_pil_fv.sv
