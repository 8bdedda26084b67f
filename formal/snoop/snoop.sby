# Snoop engine: unbounded proof and cover points

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc --keep-going pdr
cover: smtbmc yices

[script]
read_slang -DSLH_NO_ASSERT -I rtl/include rtl/pkg/slh_pkg.sv rtl/common/slh_rr_arb.sv rtl/core/slh_snoop.sv slh_snoop_formal.sv --top slh_snoop_formal
prep -top slh_snoop_formal
flatten
chformal -lower
async2sync
sim -clock clk_i -n 1 -w slh_snoop_formal
opt -full
techmap
opt -fast
opt -full

[files]
rtl/include/slh_assert.svh ../../rtl/include/slh_assert.svh
rtl/pkg/slh_pkg.sv ../../rtl/pkg/slh_pkg.sv
rtl/common/slh_rr_arb.sv ../../rtl/common/slh_rr_arb.sv
rtl/core/slh_snoop.sv ../../rtl/core/slh_snoop.sv
slh_snoop_formal.sv
