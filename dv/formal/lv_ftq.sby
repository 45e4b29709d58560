# =============================================================================
# lv_ftq.sby : FTQ pointer-order checks at four and six entries
# =============================================================================

[tasks]
n4_bmc   n4 bmc
n4_cover n4 cover
n6_bmc   n6 bmc

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 10

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -I inc --top lv_ftq lv_ftq.v lv_ftq_cmt.v lv_ftq_core.v lv_ftq_cq.v lv_ftq_entry.v lv_ftq_fix.v lv_ftq_front.v lv_ftq_pd.v lv_ftq_pred.v lv_ftq_ptr.v lv_ftq_redir.v lv_ftq_store.v lv_ftq_tail.v lv_ftq_tq.v lv_ram_1r1w.v lv_ram_1r1w_macro.v fakeram7_128x64.v fakeram7_2048x39.v fakeram7_256x256.v fakeram7_256x32.v fakeram7_256x34.v fakeram7_64x21.v fakeram7_64x25.v fakeram7_64x256.v fakeram7_64x28.v fakeregfile_128x64.v fakeregfile_32x46.v fakeregfile_64x64.v lv_ftq_formal.sv lv_ftq_bind.sv
prep -top lv_ftq

# Copy-queue pairs as flops
# Each of the 64 pairs can be written from any of the six rename slots, which
# as an array gives the solver 384 write ports a step. Flops leave six enables
# on each word and the same behaviour.
select -assert-count 2 lv_ftq/u_tq.u_cq.lv_cq_ptr_q lv_ftq/u_tq.u_cq.lv_cq_tq_q
memory_map lv_ftq/u_tq.u_cq.lv_cq_ptr_q lv_ftq/u_tq.u_cq.lv_cq_tq_q
opt -fast

[files]
n4: inc/lv_params.vh ../../build/formal/ftq_n4/lv_params.vh
n6: inc/lv_params.vh ../../build/formal/ftq_n6/lv_params.vh
inc/lv_uop.vh ../../rtl/include/lv_uop.vh
inc/lv_pred.vh ../../rtl/include/lv_pred.vh
inc/lv_ftq_ptr.vh ../../rtl/include/lv_ftq_ptr.vh
inc/lv_pred.vh ../../rtl/include/lv_pred.vh
lv_ftq.v ../../rtl/ftq/lv_ftq.v
lv_ftq_cmt.v ../../rtl/ftq/lv_ftq_cmt.v
lv_ftq_core.v ../../rtl/ftq/lv_ftq_core.v
lv_ftq_cq.v ../../rtl/ftq/lv_ftq_cq.v
lv_ftq_entry.v ../../rtl/ftq/lv_ftq_entry.v
lv_ftq_fix.v ../../rtl/ftq/lv_ftq_fix.v
lv_ftq_front.v ../../rtl/ftq/lv_ftq_front.v
lv_ftq_pd.v ../../rtl/ftq/lv_ftq_pd.v
lv_ftq_pred.v ../../rtl/ftq/lv_ftq_pred.v
lv_ftq_ptr.v ../../rtl/ftq/lv_ftq_ptr.v
lv_ftq_redir.v ../../rtl/ftq/lv_ftq_redir.v
lv_ftq_store.v ../../rtl/ftq/lv_ftq_store.v
lv_ftq_tail.v ../../rtl/ftq/lv_ftq_tail.v
lv_ftq_tq.v ../../rtl/ftq/lv_ftq_tq.v
lv_ram_1r1w.v ../../rtl/common/lv_ram_1r1w.v
lv_ram_1r1w_macro.v ../../rtl/common/lv_ram_1r1w_macro.v
fakeram7_128x64.v ../models/asap7/fakeram7_128x64.v
fakeram7_2048x39.v ../models/asap7/fakeram7_2048x39.v
fakeram7_256x256.v ../models/asap7/fakeram7_256x256.v
fakeram7_256x32.v ../models/asap7/fakeram7_256x32.v
fakeram7_256x34.v ../models/asap7/fakeram7_256x34.v
fakeram7_64x21.v ../models/asap7/fakeram7_64x21.v
fakeram7_64x25.v ../models/asap7/fakeram7_64x25.v
fakeram7_64x256.v ../models/asap7/fakeram7_64x256.v
fakeram7_64x28.v ../models/asap7/fakeram7_64x28.v
fakeregfile_128x64.v ../models/asap7/fakeregfile_128x64.v
fakeregfile_32x46.v ../models/asap7/fakeregfile_32x46.v
fakeregfile_64x64.v ../models/asap7/fakeregfile_64x64.v
lv_ftq_formal.sv lv_ftq_formal.sv
lv_ftq_bind.sv lv_ftq_bind.sv
