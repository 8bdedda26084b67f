`verilator_config

// The Python agents drive and read the flat signals of the testbench tops only
public_flat_rw -module "tb_hn" -var "*"
public_flat_rw -module "tb_memory" -var "*"

// Flops and strobes that some hn tests read or set through the hierarchy
public_flat_rw -module "slh_home_core" -var "alloc_valid"
public_flat_rw -module "slh_mem_port" -var "wq_count_q"
public_flat_rw -module "slh_mem_port" -var "push_wr"
public_flat_rw -module "slh_mem_port" -var "push_victim"
public_flat_rw -module "slh_mem_port" -var "armed_q"
public_flat_rw -module "slh_mem_port" -var "take_wr"
public_flat_rw -module "slh_mem_port" -var "wr_persist"
public_flat_rw -module "slh_monitor" -var "over_count_q"
public_flat_rw -module "slh_monitor" -var "event_count_q"
public_flat_rw -module "slh_maint_regs" -var "lines_q"
public_flat_rw -module "slh_maint_regs" -var "errors_q"

// Entry state that test_slc_write_behind_hand_over and test_chain_entry_reused
// sample every cycle
public_flat_rw -module "slh_tracker_entry" -var "phase_q"
public_flat_rw -module "slh_tracker_entry" -var "own_claim_q"
public_flat_rw -module "slh_tracker_entry" -var "hold_q"
public_flat_rw -module "slh_tracker_entry" -var "line_q"
public_flat_rw -module "slh_tracker_entry" -var "write_need"
public_flat_rw -module "slh_tracker_entry" -var "write_slc"
public_flat_rw -module "slh_tracker_entry" -var "sv_claim"
public_flat_rw -module "slh_tracker_entry" -var "clear_i"
public_flat_rw -module "slh_tracker_entry" -var "pass_capture_q"

// The class of an entry, which test_slc_clean_passed_line samples with the
// entry state above to see its case reached
public_flat_rw -module "slh_tracker_entry" -var "op_q"

// Line passing that test_back_inval_late_void_pass samples to see its case reached
public_flat_rw -module "slh_tracker_entry" -var "pass_have_q"
public_flat_rw -module "slh_tracker_entry" -var "pass_void_i"

// Tracker requests that the line-passing tests count (dv/tests/lib/line_reads.py)
public_flat_rw -module "slh_home_core" -var "mem_rd_valid"
public_flat_rw -module "slh_home_core" -var "mem_rd"
public_flat_rw -module "slh_home_core" -var "slc_req_valid"
public_flat_rw -module "slh_home_core" -var "slc_req_ready"
public_flat_rw -module "slh_home_core" -var "slc_req"

// Return path of the write queue that test_queue_return_order samples
public_flat_rw -module "slh_mem_reads" -var "state_q"
public_flat_rw -module "slh_mem_reads" -var "serve_valid_o"
public_flat_rw -module "slh_mem_reads" -var "serve_ready_i"
public_flat_rw -module "slh_mem_reads" -var "serve_entry_o"

// SLC requests that test_victim_read_raised samples to see its case reached
public_flat_rw -module "slh_tracker" -var "slc_req"
public_flat_rw -module "slh_tracker" -var "slc_victim"
public_flat_rw -module "slh_tracker" -var "sv_heir_ahead"
