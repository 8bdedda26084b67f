+incdir+rtl/include
rtl/pkg/slh_pkg.sv
rtl/common/slh_rst_sync.sv
rtl/common/slh_fifo.sv
rtl/common/slh_rr_arb.sv
rtl/common/slh_age_matrix.sv
rtl/common/slh_class_arb.sv
rtl/common/slh_ram_sp.sv
rtl/common/slh_ram_2p.sv
