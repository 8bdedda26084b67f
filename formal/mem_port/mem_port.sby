# Memory port: unbounded proof and cover points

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
read_slang -DSLH_NO_ASSERT -I rtl/include rtl/pkg/slh_pkg.sv rtl/common/slh_age_matrix.sv rtl/common/slh_class_arb.sv rtl/common/slh_ram_2p.sv rtl/core/slh_mem_persist.sv rtl/core/slh_mem_reads.sv rtl/core/slh_mem_port.sv slh_mem_port_formal.sv --top slh_mem_port_formal
prep -top slh_mem_port_formal
flatten
chformal -lower
async2sync
sim -clock clk_i -n 1 -w slh_mem_port_formal
opt -full
techmap
opt -fast
opt -full

[files]
rtl/include/slh_assert.svh ../../rtl/include/slh_assert.svh
rtl/pkg/slh_pkg.sv ../../rtl/pkg/slh_pkg.sv
rtl/common/slh_age_matrix.sv ../../rtl/common/slh_age_matrix.sv
rtl/common/slh_class_arb.sv ../../rtl/common/slh_class_arb.sv
rtl/common/slh_ram_2p.sv ../../rtl/common/slh_ram_2p.sv
rtl/core/slh_mem_persist.sv ../../rtl/core/slh_mem_persist.sv
rtl/core/slh_mem_reads.sv ../../rtl/core/slh_mem_reads.sv
rtl/core/slh_mem_port.sv ../../rtl/core/slh_mem_port.sv
slh_mem_port_formal.sv
