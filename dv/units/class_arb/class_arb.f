+incdir+rtl/include
rtl/common/slh_age_matrix.sv
rtl/common/slh_class_arb.sv
dv/units/class_arb/tb_class_arb.sv
