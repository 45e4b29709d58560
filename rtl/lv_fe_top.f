// =============================================================================
// lv_fe_top.f : source files of the shipped build
// =============================================================================
common/lv_ram_1r1w.v
common/lv_ram_1r1w_macro.v
common/lv_ram_sp.v
common/lv_ram_sp_macro.v
ftq/lv_ftq.v
ftq/lv_ftq_cmt.v
ftq/lv_ftq_core.v
ftq/lv_ftq_cq.v
ftq/lv_ftq_entry.v
ftq/lv_ftq_fix.v
ftq/lv_ftq_front.v
ftq/lv_ftq_pd.v
ftq/lv_ftq_pred.v
ftq/lv_ftq_ptr.v
ftq/lv_ftq_redir.v
ftq/lv_ftq_store.v
ftq/lv_ftq_tail.v
ftq/lv_ftq_tq.v
bpd/lv_bpd.v
bpd/lv_bpd_bim.v
bpd/lv_bpd_fold.v
bpd/lv_bpd_hist.v
bpd/lv_bpd_loop.v
bpd/lv_bpd_sel.v
bpd/lv_bpd_tage.v
btb/lv_btb.v
btb/lv_btb_ind.v
btb/lv_btb_l0.v
btb/lv_btb_main.v
btb/lv_btb_ras.v
icache/lv_icache.v
icache/lv_icache_data.v
icache/lv_icache_f1.v
icache/lv_icache_fill.v
icache/lv_icache_tag.v
itlb/lv_itlb.v
itlb/lv_itlb_array.v
align/lv_align.v
align/lv_align_f2.v
align/lv_align_ib.v
align/lv_align_pd.v
align/lv_align_rgn.v
align/lv_align_rvc.v
dec/lv_dec.v
dec/lv_dec_rgn.v
dec/lv_dec_slot.v
dec/lv_dec_tag.v
conv/lv_conv.v
pred/lv_pred.v
pred/lv_pred_match.v
pred/lv_pred_rgn.v
pred/lv_pred_rgn_ftq.v
pred/lv_pred_snap.v
pred/lv_pred_table.v
ren/lv_ren.v
ren/lv_ren_ckpt.v
ren/lv_ren_dep.v
ren/lv_ren_freelist.v
ren/lv_ren_map.v
ren/lv_ren_out.v
ren/lv_ren_r1.v
ren/lv_ren_r2.v
ren/lv_ren_rat.v
ren/lv_ren_tq.v
crit/lv_crit.v
thr/lv_thr.v
csr/lv_csr.v
csr/lv_csr_cnt.v
csr/lv_csr_evt.v
lv_fe_top.v
