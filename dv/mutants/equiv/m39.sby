# m39 against the unchanged line source, proved from reset, with cover points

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
# slh_maint_source. The miter's black boxes carry the module's parameters,
# which the renamed copies no longer take, so they are dropped.
[script]
read_slang -DSYNTHESIS -I gold/rtl/include gold/rtl/pkg/slh_pkg.sv gold/rtl/core/slh_core_pkg.sv gold/rtl/maint/slh_maint_pkg.sv gold/rtl/maint/slh_maint_source.sv --top slh_maint_source
rename slh_maint_source m39_gold
read_slang -DSYNTHESIS -I rtl/include rtl/pkg/slh_pkg.sv rtl/core/slh_core_pkg.sv rtl/maint/slh_maint_pkg.sv rtl/maint/slh_maint_source.sv --top slh_maint_source
rename slh_maint_source m39_gate
read_slang -DSYNTHESIS -I rtl/include rtl/pkg/slh_pkg.sv rtl/core/slh_core_pkg.sv rtl/maint/slh_maint_pkg.sv rtl/maint/slh_maint_source.sv m39_miter.sv --top m39_miter --blackboxed-module slh_maint_source
setparam -unset SlcKib -unset SetWidth -unset LastSet m39_miter/u_gold m39_miter/u_gate
chtype -set m39_gold m39_miter/u_gold
chtype -set m39_gate m39_miter/u_gate
hierarchy -check -top m39_miter
select -assert-none m39_miter/t:slh_maint_source
prep -top m39_miter
flatten
select -assert-count 1 m39_miter/w:u_gold.invalidate_q
select -assert-count 1 m39_miter/w:u_gate.invalidate_q
async2sync

[files]
gold/rtl ../../../gold/rtl
rtl ../../../rtl
m39_miter.sv
