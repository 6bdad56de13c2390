# ============================================================================
# mdt_top.f : shipped build of mdt_top, dependency order
# ============================================================================
rtl/common/mdt_rst_sync.v
rtl/common/mdt_rst_stage.v
rtl/common/mdt_ram_sp.v
rtl/common/mdt_ram_sp_macro.v
rtl/common/mdt_ram_2p.v
rtl/common/mdt_ram_2p_macro.v
rtl/common/mdt_fifo.v
rtl/common/mdt_mul2.v
rtl/common/mdt_div.v
rtl/mdt_reg_stat.v
rtl/mdt_reg.v
rtl/mdt_seq.v
rtl/mdt_tdc_chan.v
rtl/mdt_tdc.v
rtl/mdt_hst_eng.v
rtl/mdt_hst_rd.v
rtl/mdt_hst.v
rtl/mdt_sch_feed.v
rtl/mdt_sch.v
rtl/mdt_pil_tab.v
rtl/mdt_pil_bg.v
rtl/mdt_pil.v
rtl/mdt_fir.v
rtl/mdt_twiddle_rom.v
rtl/mdt_sdf_dly.v
rtl/mdt_sdf_bf.v
rtl/mdt_sdf_tw.v
rtl/mdt_sdf_core.v
rtl/mdt_sdf_plan.v
rtl/mdt_ffw_ctl.v
rtl/mdt_ffw.v
rtl/mdt_xsp.v
rtl/mdt_fiv_ctl.v
rtl/mdt_fiv.v
rtl/mdt_sqrt.v
rtl/mdt_pk_thr.v
rtl/mdt_pk_cand.v
rtl/mdt_pk_rec.v
rtl/mdt_pk.v
rtl/mdt_lane.v
rtl/mdt_wr.v
rtl/mdt_top.v
