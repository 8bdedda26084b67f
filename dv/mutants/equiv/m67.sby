# m67 against the unchanged memory port reads, proved from reset, with cover points

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

# The copies are read one after the other and renamed, because both define
# slh_mem_reads. The miter's black boxes carry the module's parameters,
# which the renamed copies no longer take, so they are dropped.
[script]
read_slang -DSYNTHESIS -I gold/rtl/include gold/rtl/pkg/slh_pkg.sv gold/rtl/common/slh_rr_arb.sv gold/rtl/common/slh_age_matrix.sv gold/rtl/common/slh_class_arb.sv gold/rtl/core/slh_mem_reads.sv --top slh_mem_reads -G WriteDepth=2 -G VictimDepth=1
rename slh_mem_reads m67_gold
read_slang -DSYNTHESIS -I rtl/include rtl/pkg/slh_pkg.sv rtl/common/slh_rr_arb.sv rtl/common/slh_age_matrix.sv rtl/common/slh_class_arb.sv rtl/core/slh_mem_reads.sv --top slh_mem_reads -G WriteDepth=2 -G VictimDepth=1
rename slh_mem_reads m67_gate
read_slang -DSYNTHESIS -I rtl/include rtl/pkg/slh_pkg.sv rtl/common/slh_rr_arb.sv rtl/common/slh_age_matrix.sv rtl/common/slh_class_arb.sv rtl/core/slh_mem_reads.sv m67_miter.sv --top m67_miter --blackboxed-module slh_mem_reads
setparam -unset WriteDepth -unset VictimDepth -unset WriteIndexWidth -unset BurstLen -unset BurstSize -unset DramCache m67_miter/u_gold m67_miter/u_gate
chtype -set m67_gold m67_miter/u_gold
chtype -set m67_gate m67_miter/u_gate
hierarchy -check -top m67_miter
select -assert-none m67_miter/t:slh_mem_reads
prep -top m67_miter
flatten
async2sync

[files]
gold/rtl ../../../gold/rtl
rtl ../../../rtl
m67_miter.sv
