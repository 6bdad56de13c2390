# ============================================================================
# mdt_sch_own.sby : buffer ownership proof of mdt_sch
# ============================================================================

[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 40
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
bmc: smtbmc yices
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I. --top mdt_sch_fv mdt_rst_stage.v mdt_mul2.v mdt_sch_feed.v mdt_sch.v mdt_sch_fv.sv
prep -top mdt_sch_fv

[files]
../../../rtl/include/mdt_defs.vh
../../../rtl/common/mdt_rst_stage.v
../../../rtl/common/mdt_mul2.v
../../../rtl/mdt_sch_feed.v
../../../rtl/mdt_sch.v
mdt_sch_fv.sv
