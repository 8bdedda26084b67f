+incdir+rtl/include
rtl/common/slh_rr_arb.sv
rtl/core/slh_tracker_arb.sv
dv/units/tracker_arb/tb_tracker_arb.sv
