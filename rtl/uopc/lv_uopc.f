// =============================================================================
// lv_uopc.f : source files of the micro-op cache
// =============================================================================
../common/lv_ram_sp.v
../common/lv_ram_sp_macro.v
../common/lv_pd_check.v
lv_uopc_tag.v
lv_uopc_data.v
lv_uopc_u2.v
lv_uopc_q.v
lv_uopc_ord.v
lv_uopc_bld.v
lv_uopc.v
