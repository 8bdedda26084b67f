+incdir+rtl/include
rtl/pkg/slh_pkg.sv
rtl/common/slh_fifo.sv
rtl/common/slh_ram_sp.sv
rtl/common/slh_ram_2p.sv
rtl/common/slh_rr_arb.sv
rtl/common/slh_age_matrix.sv
rtl/common/slh_class_arb.sv
rtl/core/slh_slc_data.sv
rtl/core/slh_mem_persist.sv
rtl/core/slh_mem_reads.sv
rtl/core/slh_mem_port.sv
dv/units/memory/tb_memory.sv
