[options]

[gold]
read_slang -DSYNTHESIS -I rtl/include rtl/pkg/slh_pkg.sv rtl/common/slh_fifo.sv rtl/common/slh_ram_sp.sv rtl/common/slh_ram_2p.sv rtl/common/slh_rr_arb.sv rtl/common/slh_class_arb.sv rtl/core/slh_mem_persist.sv rtl/core/slh_mem_reads.sv rtl/core/slh_mem_port.sv dv/mutants/equiv/m27_mem_port.sv --top m27_mem_port -G Mutant=0 -G WriteDepth=2 -G VictimDepth=1
prep -top m27_mem_port
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS -I rtl/include rtl/pkg/slh_pkg.sv rtl/common/slh_fifo.sv rtl/common/slh_ram_sp.sv rtl/common/slh_ram_2p.sv rtl/common/slh_rr_arb.sv rtl/common/slh_class_arb.sv rtl/core/slh_mem_persist.sv rtl/core/slh_mem_reads.sv rtl/core/slh_mem_port.sv dv/mutants/equiv/m27_mem_port.sv --top m27_mem_port -G Mutant=1 -G WriteDepth=2 -G VictimDepth=1
prep -top m27_mem_port
memory_map
opt_clean

# These nets carry the idle read value and may differ, so only the registers
# and outputs behind them are compared
[match *]
gold-nomatch read
gold-nomatch u_port.rd_i
gold-nomatch u_port.serve_entry
gold-nomatch u_port.serve_slot
gold-nomatch u_port.serve_ready
gold-nomatch u_port.u_reads.rd_i
gold-nomatch u_port.u_reads.check_*
gold-nomatch u_port.u_reads.wq_hit*
gold-nomatch u_port.u_reads.victim_hit
gold-nomatch u_port.u_reads.serve
gold-nomatch u_port.u_reads.serve_*
gold-nomatch u_port.u_reads.queue_match
gold-nomatch u_port.u_reads.slot_match
gold-nomatch u_port.u_reads.match_twice
gold-nomatch u_port.u_reads.youngest_offset
gold-nomatch u_port.u_reads.take_*
gold-nomatch u_port.u_reads.wait_victim

[strategy simple]
use sat
depth 1
timeout 10

[strategy word]
use sby
depth 1
engine smtbmc bitwuzla
