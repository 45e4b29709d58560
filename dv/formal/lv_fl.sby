# =============================================================================
# lv_fl.sby : free-list proofs at small sizes
# =============================================================================

[tasks]
e6_prove  prove
e8_prove  prove
e12_prove prove
e6_cover  cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
e6_prove: read_slang -D FORMAL -I inc --top lv_fl_formal -G ENTRIES=6 -G IDX_W=3 -G FIRST=2 lv_ren_freelist.v lv_fl_formal.sv
e8_prove: read_slang -D FORMAL -I inc --top lv_fl_formal -G ENTRIES=8 -G IDX_W=3 -G FIRST=2 lv_ren_freelist.v lv_fl_formal.sv
e12_prove: read_slang -D FORMAL -I inc --top lv_fl_formal -G ENTRIES=12 -G IDX_W=4 -G FIRST=2 lv_ren_freelist.v lv_fl_formal.sv
e6_cover: read_slang -D FORMAL -I inc --top lv_fl_formal -G ENTRIES=6 -G IDX_W=3 -G FIRST=2 lv_ren_freelist.v lv_fl_formal.sv
prep -top lv_fl_formal

[files]
inc/lv_params.vh ../../rtl/include/lv_params.vh
lv_ren_freelist.v ../../rtl/ren/lv_ren_freelist.v
lv_fl_formal.sv lv_fl_formal.sv
