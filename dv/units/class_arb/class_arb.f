+incdir+rtl/include
rtl/common/slh_rr_arb.sv
rtl/common/slh_class_arb.sv
dv/units/class_arb/tb_class_arb.sv
