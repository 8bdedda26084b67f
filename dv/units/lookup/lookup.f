+incdir+rtl/include
rtl/pkg/slh_pkg.sv
rtl/core/slh_core_pkg.sv
rtl/common/slh_ram_2p.sv
rtl/core/slh_lookup_store.sv
rtl/core/slh_filter.sv
rtl/core/slh_slc_tags.sv
rtl/core/slh_coh_table.sv
rtl/core/slh_lookup.sv
