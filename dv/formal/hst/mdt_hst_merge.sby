# ============================================================================
# mdt_hst_merge.sby : increment merge proof, 2 channels, 4 bins
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -I. --top mdt_hst_merge_fv mdt_hst_eng.v mdt_hst_merge_fv.sv
prep -top mdt_hst_merge_fv
memory_map
opt -fast

[files]
../../../rtl/include/mdt_defs.vh
../../../rtl/mdt_hst_eng.v
mdt_hst_merge_fv.sv
