# =============================================================================
# lv_ftq_ptr.sby : FTQ pointer proofs at four and six entries
# =============================================================================

[tasks]
n4_pdr   n4 pdr
n6_pdr   n6 pdr
n6_cover n6 cover

[options]
pdr: mode prove
cover: mode cover
cover: depth 20

[engines]
# The anytime schedule is toggled off, because its time limit for each
# output makes the search depend on the load of the machine
pdr: abc pdr -l
cover: smtbmc yices

[script]
read_slang -D FORMAL -I inc --top lv_ftq_ptr_formal lv_ftq_ptr.v lv_ftq_formal.sv lv_ftq_ptr_formal.sv
prep -top lv_ftq_ptr_formal

[files]
n4: inc/lv_params.vh ../../build/formal/ftq_n4/lv_params.vh
n6: inc/lv_params.vh ../../build/formal/ftq_n6/lv_params.vh
inc/lv_uop.vh ../../rtl/include/lv_uop.vh
inc/lv_ftq_ptr.vh ../../rtl/include/lv_ftq_ptr.vh
lv_ftq_ptr.v ../../rtl/ftq/lv_ftq_ptr.v
lv_ftq_formal.sv lv_ftq_formal.sv
lv_ftq_ptr_formal.sv lv_ftq_ptr_formal.sv
