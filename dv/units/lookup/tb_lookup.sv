// Lookup pipeline with its structs opened into plain signals for cocotb
module tb_lookup
  import slh_pkg::*;
  import slh_core_pkg::*;
#(
    parameter build_e      Build         = BuildHn,
    parameter int unsigned SlcKib        = 32,
    parameter int unsigned FilterEntries = 1024
);

  logic                                         clk;
  logic                                         rst_n;

  // Request fields
  logic                                         req_valid;
  logic                                         req_ready;
  logic          [                         2:0] req_kind;
  entry_t                                       req_entry;
  requester_t                                   req_requester;
  logic          [                         4:0] req_op;
  line_addr_t                                   req_line;
  logic                                         req_full_line;
  logic                                         req_superseded;
  logic                                         req_shareable;
  logic                                         req_time_critical;
  slc_way_mask_t                                req_way_mask;
  logic                                         req_passed_line;
  cluster_mask_t                                req_rewrite_presence;
  logic                                         req_rewrite_owner_valid;
  cluster_t                                     req_rewrite_owner;
  slc_way_t                                     req_slc_way;

  // Tracker state
  logic          [              NumEntries-1:0] pin_valid;
  logic          [NumEntries*LineAddrWidth-1:0] pin_line;
  logic          [  NumEntries*SlcWayWidth-1:0] pin_way;
  logic          [              NumEntries-1:0] bi_pin_valid;
  logic          [NumEntries*LineAddrWidth-1:0] bi_pin_line;
  logic          [  NumEntries*SlcWayWidth-1:0] bi_pin_way;
  logic          [              NumEntries-1:0] waiting;
  logic          [NumEntries*LineAddrWidth-1:0] entry_line;
  slc_way_mask_t                                locked_ways;
  logic                                         init_done;

  // SLC tag walk, idle unless a test drives it
  logic                                         walk_req = 1'b0;
  logic          [$clog2(slc_sets(SlcKib))-1:0] walk_set = '0;
  logic                                         walk_ready;
  logic                                         walk_valid;
  slc_tag_set_t                                 walk_tags;

  lookup_req_t                                  req;
  lookup_rsp_t                                  rsp;
  logic                                         rsp_valid;

  always_comb begin
    req                     = '0;
    req.kind                = lookup_kind_e'(req_kind);
    req.entry               = req_entry;
    req.requester           = req_requester;
    req.op                  = op_e'(req_op);
    req.line                = req_line;
    req.full_line           = req_full_line;
    req.superseded          = req_superseded;
    req.shareable           = req_shareable;
    req.time_critical       = req_time_critical;
    req.way_mask            = req_way_mask;
    req.passed_line         = req_passed_line;
    req.rewrite_presence    = req_rewrite_presence;
    req.rewrite_owner_valid = req_rewrite_owner_valid;
    req.rewrite_owner       = req_rewrite_owner;
    req.slc_way             = req_slc_way;
  end

  slh_lookup #(
      .Build        (Build),
      .SlcKib       (SlcKib),
      .FilterEntries(FilterEntries)
  ) u_lookup (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .req_valid_i   (req_valid),
      .req_i         (req),
      .req_ready_o   (req_ready),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .pin_valid_i   (pin_valid),
      .pin_line_i    (pin_line),
      .pin_way_i     (pin_way),
      .bi_pin_valid_i(bi_pin_valid),
      .bi_pin_line_i (bi_pin_line),
      .bi_pin_way_i  (bi_pin_way),
      .waiting_i     (waiting),
      .entry_line_i  (entry_line),
      .locked_ways_i (locked_ways),
      .walk_req_i    (walk_req),
      .walk_set_i    (walk_set),
      .walk_ready_o  (walk_ready),
      .walk_valid_o  (walk_valid),
      .walk_set_o    (walk_tags),
      .init_done_o   (init_done)
  );

  // Response fields
  logic          [2:0] rsp_kind;
  entry_t              rsp_entry;
  line_addr_t          rsp_line;
  logic                rsp_retry;
  logic                rsp_filter_used;
  logic                rsp_filter_hit;
  cluster_mask_t       rsp_filter_presence;
  logic                rsp_filter_owner_valid;
  cluster_t            rsp_filter_owner;
  logic                rsp_requester_lost;
  logic                rsp_grant_valid;
  logic          [2:0] rsp_grant_state;
  logic                rsp_snoop_valid;
  logic          [1:0] rsp_snoop_opcode;
  cluster_mask_t       rsp_snoop_targets;
  logic                rsp_snoop_dirty_to_slc;
  logic                rsp_back_inval_valid;
  line_addr_t          rsp_back_inval_line;
  cluster_mask_t       rsp_back_inval_targets;
  logic                rsp_back_inval_slc_hit;
  slc_way_t            rsp_back_inval_slc_way;
  logic                rsp_slc_hit;
  logic                rsp_slc_dirty;
  logic                rsp_slc_fill;
  slc_way_t            rsp_slc_way;
  logic                rsp_slc_pin;
  logic                rsp_slc_victim_valid;
  line_addr_t          rsp_slc_victim_line;
  logic                rsp_slc_victim_dirty;
  logic                rsp_dram_read;

  assign rsp_kind               = rsp.kind;
  assign rsp_entry              = rsp.entry;
  assign rsp_line               = rsp.line;
  assign rsp_retry              = rsp.retry;
  assign rsp_filter_used        = rsp.filter_used;
  assign rsp_filter_hit         = rsp.filter_hit;
  assign rsp_filter_presence    = rsp.filter_presence;
  assign rsp_filter_owner_valid = rsp.filter_owner_valid;
  assign rsp_filter_owner       = rsp.filter_owner;
  assign rsp_requester_lost     = rsp.requester_lost;
  assign rsp_grant_valid        = rsp.grant_valid;
  assign rsp_grant_state        = rsp.grant_state;
  assign rsp_snoop_valid        = rsp.snoop_valid;
  assign rsp_snoop_opcode       = rsp.snoop_opcode;
  assign rsp_snoop_targets      = rsp.snoop_targets;
  assign rsp_snoop_dirty_to_slc = rsp.snoop_dirty_to_slc;
  assign rsp_back_inval_valid   = rsp.back_inval_valid;
  assign rsp_back_inval_line    = rsp.back_inval_line;
  assign rsp_back_inval_targets = rsp.back_inval_targets;
  assign rsp_back_inval_slc_hit = rsp.back_inval_slc_hit;
  assign rsp_back_inval_slc_way = rsp.back_inval_slc_way;
  assign rsp_slc_hit            = rsp.slc_hit;
  assign rsp_slc_dirty          = rsp.slc_dirty;
  assign rsp_slc_fill           = rsp.slc_fill;
  assign rsp_slc_way            = rsp.slc_way;
  assign rsp_slc_pin            = rsp.slc_pin;
  assign rsp_slc_victim_valid   = rsp.slc_victim_valid;
  assign rsp_slc_victim_line    = rsp.slc_victim_line;
  assign rsp_slc_victim_dirty   = rsp.slc_victim_dirty;
  assign rsp_dram_read          = rsp.dram_read;

endmodule
