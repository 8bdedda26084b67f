# The default row of the free-row search is only used when a row is free
[options]

[gold]
read_slang -DSYNTHESIS -I gold/rtl/include gold/rtl/pkg/slh_pkg.sv gold/rtl/core/slh_core_pkg.sv gold/rtl/maint/slh_maint_pkg.sv gold/rtl/maint/slh_maint_regs.sv gold/rtl/maint/slh_maint_source.sv gold/rtl/maint/slh_maint.sv --top slh_maint
prep -top slh_maint
flatten
opt_clean

[gate]
read_slang -DSYNTHESIS -I rtl/include rtl/pkg/slh_pkg.sv rtl/core/slh_core_pkg.sv rtl/maint/slh_maint_pkg.sv rtl/maint/slh_maint_regs.sv rtl/maint/slh_maint_source.sv rtl/maint/slh_maint.sv --top slh_maint
prep -top slh_maint
flatten
opt_clean

# The search result itself differs when no row is free, so only the
# registers behind it are compared, with the take that guards them
[match *]
gold-nomatch free_row
gold-nomatch free_found
gold-nomatch source_take
gold-nomatch u_source.line_take_i

[strategy simple]
use sat
depth 1
timeout 60
