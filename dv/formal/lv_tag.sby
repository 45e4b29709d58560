# =============================================================================
# lv_tag.sby : guard-tag pool proofs at four tags
# =============================================================================

[tasks]
t4_prove t4 kind
t4_cover t4 cover

[options]
kind: mode prove
kind: depth 2
cover: mode cover
cover: depth 12

[engines]
kind: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -I inc --top lv_tag_formal lv_dec_tag.v lv_tag_formal.sv
prep -top lv_tag_formal

[files]
t4: inc/lv_params.vh ../../build/formal/tag_t4/lv_params.vh
inc/lv_uop.vh ../../rtl/include/lv_uop.vh
inc/lv_pred.vh ../../rtl/include/lv_pred.vh
lv_dec_tag.v ../../rtl/dec/lv_dec_tag.v
lv_tag_formal.sv lv_tag_formal.sv
