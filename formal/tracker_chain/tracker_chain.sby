# Tracker chains: unbounded proof and cover points

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSLH_NO_ASSERT -I rtl/include rtl/pkg/slh_pkg.sv rtl/core/slh_tracker_chain.sv slh_tracker_chain_formal.sv --top slh_tracker_chain_formal
prep -top slh_tracker_chain_formal
flatten
chformal -lower
async2sync
sim -clock clk_i -n 1 -w slh_tracker_chain_formal
opt -full
techmap
opt -fast
opt -full

[files]
rtl/include/slh_assert.svh ../../rtl/include/slh_assert.svh
rtl/pkg/slh_pkg.sv ../../rtl/pkg/slh_pkg.sv
rtl/core/slh_tracker_chain.sv ../../rtl/core/slh_tracker_chain.sv
slh_tracker_chain_formal.sv
