+incdir+rtl/include
rtl/pkg/slh_pkg.sv
rtl/common/slh_rr_arb.sv
rtl/common/slh_age_matrix.sv
rtl/common/slh_class_arb.sv
rtl/core/slh_tracker_reply.sv
dv/units/reply/tb_tracker_reply.sv
