+incdir+rtl/include
rtl/pkg/slh_pkg.sv
rtl/common/slh_rr_arb.sv
rtl/common/slh_age_matrix.sv
rtl/common/slh_class_arb.sv
rtl/core/slh_core_pkg.sv
rtl/core/slh_tracker_pkg.sv
rtl/core/slh_tracker_decide.sv
rtl/core/slh_tracker_chain.sv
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
dv/units/tracker/tb_tracker.sv
