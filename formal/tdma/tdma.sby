# TDMA scheduler of both builds: unbounded proofs and cover points

[tasks]
hn
pool
cover

[options]
hn: mode prove
pool: mode prove
cover: mode cover
cover: depth 24

[engines]
hn: abc pdr
pool: abc pdr
cover: smtbmc yices

[script]
hn: read_slang -DSLH_NO_ASSERT -G Build=slh_pkg::BuildHn -I rtl/include rtl/pkg/slh_pkg.sv rtl/adm/slh_adm_pkg.sv rtl/common/slh_rr_arb.sv rtl/adm/slh_tdma.sv slh_tdma_formal.sv --top slh_tdma_formal
pool: read_slang -DSLH_NO_ASSERT -G Build=slh_pkg::BuildPool -I rtl/include rtl/pkg/slh_pkg.sv rtl/adm/slh_adm_pkg.sv rtl/common/slh_rr_arb.sv rtl/adm/slh_tdma.sv slh_tdma_formal.sv --top slh_tdma_formal
cover: read_slang -DSLH_NO_ASSERT -G Build=slh_pkg::BuildHn -I rtl/include rtl/pkg/slh_pkg.sv rtl/adm/slh_adm_pkg.sv rtl/common/slh_rr_arb.sv rtl/adm/slh_tdma.sv slh_tdma_formal.sv --top slh_tdma_formal
prep -top slh_tdma_formal
flatten
chformal -lower
async2sync
sim -clock clk_i -n 1 -w slh_tdma_formal
opt -full
techmap
opt -fast
opt -full

[files]
rtl/include/slh_assert.svh ../../rtl/include/slh_assert.svh
rtl/pkg/slh_pkg.sv ../../rtl/pkg/slh_pkg.sv
rtl/adm/slh_adm_pkg.sv ../../rtl/adm/slh_adm_pkg.sv
rtl/common/slh_rr_arb.sv ../../rtl/common/slh_rr_arb.sv
rtl/adm/slh_tdma.sv ../../rtl/adm/slh_tdma.sv
slh_tdma_formal.sv
