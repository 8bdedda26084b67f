# Class arbiter on the admission order: unbounded proof and cover points

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSLH_NO_ASSERT -I rtl/include rtl/common/slh_age_matrix.sv rtl/common/slh_class_arb.sv slh_class_arb_formal.sv --top slh_class_arb_formal
prep -top slh_class_arb_formal
flatten
chformal -lower
async2sync
sim -clock clk_i -n 1 -w slh_class_arb_formal
opt -full
techmap
opt -fast
opt -full

[files]
rtl/include/slh_assert.svh ../../rtl/include/slh_assert.svh
rtl/common/slh_age_matrix.sv ../../rtl/common/slh_age_matrix.sv
rtl/common/slh_class_arb.sv ../../rtl/common/slh_class_arb.sv
slh_class_arb_formal.sv
