+incdir+rtl/include
rtl/pkg/slh_pkg.sv
rtl/adm/slh_adm_pkg.sv
rtl/core/slh_core_pkg.sv
rtl/core/slh_tracker_pkg.sv
rtl/port/slh_io_pkg.sv
rtl/maint/slh_maint_pkg.sv
rtl/common/slh_rst_sync.sv
rtl/common/slh_fifo.sv
rtl/common/slh_rr_arb.sv
rtl/common/slh_age_matrix.sv
rtl/common/slh_class_arb.sv
rtl/common/slh_ram_sp.sv
rtl/common/slh_ram_2p.sv
rtl/port/slh_io_wdata.sv
rtl/port/slh_io_split.sv
rtl/port/slh_io_offer.sv
rtl/port/slh_io_rdata.sv
rtl/port/slh_io_port.sv
rtl/adm/slh_tdma.sv
rtl/adm/slh_region.sv
rtl/regs/slh_monitor.sv
rtl/regs/slh_logs.sv
rtl/regs/slh_regs.sv
rtl/core/slh_coh_table.sv
rtl/core/slh_filter.sv
rtl/core/slh_slc_tags.sv
rtl/core/slh_lookup_store.sv
rtl/core/slh_lookup.sv
rtl/core/slh_tracker_chain.sv
rtl/core/slh_tracker_decide.sv
rtl/core/slh_tracker_reply.sv
rtl/core/slh_tracker_entry_data.sv
rtl/core/slh_tracker_entry_sources.sv
rtl/core/slh_tracker_entry_back_inval.sv
rtl/core/slh_tracker_entry_outcome.sv
rtl/core/slh_tracker_entry_requests.sv
rtl/core/slh_tracker_entry_response.sv
rtl/core/slh_tracker_entry_terms.sv
rtl/core/slh_tracker_entry.sv
rtl/core/slh_tracker.sv
rtl/core/slh_slc_data.sv
rtl/core/slh_mem_persist.sv
rtl/core/slh_mem_reads.sv
rtl/core/slh_mem_port.sv
rtl/maint/slh_maint_regs.sv
rtl/maint/slh_maint_source.sv
rtl/maint/slh_maint.sv
rtl/top/slh_top_pkg.sv
rtl/top/slh_home_core.sv
rtl/top/slh_pool_top.sv
