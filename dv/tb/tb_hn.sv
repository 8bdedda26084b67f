// Testbench top of slh_hn_top with flat signals for the Python agents

`include "slh_assert.svh"
`include "dv/tb/tb_axi.svh"

`define TB_CLUSTER_SIGNALS(n) \
  logic         c``n``_req_valid; \
  logic [3:0]   c``n``_req_opcode; \
  logic [5:0]   c``n``_req_txn_id; \
  logic [33:0]  c``n``_req_line; \
  logic         c``n``_req_credit; \
  logic         c``n``_rsp_valid; \
  logic         c``n``_rsp_kind; \
  logic [5:0]   c``n``_rsp_id; \
  logic [2:0]   c``n``_rsp_state; \
  logic         c``n``_rsp_data; \
  logic         c``n``_rsp_pass_dirty; \
  logic         c``n``_dat_valid; \
  logic         c``n``_dat_kind; \
  logic [5:0]   c``n``_dat_id; \
  logic [1:0]   c``n``_dat_beat; \
  logic [127:0] c``n``_dat_data; \
  logic         c``n``_dat_credit; \
  logic         c``n``_snp_valid; \
  logic [1:0]   c``n``_snp_opcode; \
  logic [4:0]   c``n``_snp_id; \
  logic [33:0]  c``n``_snp_line; \
  logic         c``n``_home_rsp_valid; \
  logic [5:0]   c``n``_home_rsp_txn_id; \
  logic [2:0]   c``n``_home_rsp_state; \
  logic [1:0]   c``n``_home_rsp_err; \
  logic         c``n``_home_rsp_credit; \
  logic         c``n``_home_dat_valid; \
  logic [5:0]   c``n``_home_dat_txn_id; \
  logic [2:0]   c``n``_home_dat_state; \
  logic [1:0]   c``n``_home_dat_err; \
  logic [1:0]   c``n``_home_dat_beat; \
  logic [127:0] c``n``_home_dat_data; \
  logic         c``n``_home_dat_credit;

`define TB_CLUSTER_CONNECT(n) \
  assign cluster_req_valid[n]         = c``n``_req_valid; \
  assign cluster_req[n].opcode        = req_opcode_e'(c``n``_req_opcode); \
  assign cluster_req[n].txn_id        = c``n``_req_txn_id; \
  assign cluster_req[n].line          = c``n``_req_line; \
  assign c``n``_req_credit            = cluster_req_credit[n]; \
  assign cluster_rsp_valid[n]         = c``n``_rsp_valid; \
  assign cluster_rsp[n].kind          = cluster_rsp_kind_e'(c``n``_rsp_kind); \
  assign cluster_rsp[n].id            = c``n``_rsp_id; \
  assign cluster_rsp[n].state         = cache_state_e'(c``n``_rsp_state); \
  assign cluster_rsp[n].data          = c``n``_rsp_data; \
  assign cluster_rsp[n].pass_dirty    = c``n``_rsp_pass_dirty; \
  assign cluster_dat_valid[n]         = c``n``_dat_valid; \
  assign cluster_dat[n].kind          = cluster_dat_kind_e'(c``n``_dat_kind); \
  assign cluster_dat[n].id            = c``n``_dat_id; \
  assign cluster_dat[n].beat          = c``n``_dat_beat; \
  assign cluster_dat[n].data          = c``n``_dat_data; \
  assign c``n``_dat_credit            = cluster_dat_credit[n]; \
  assign c``n``_snp_valid             = home_snp_valid[n]; \
  assign c``n``_snp_opcode            = home_snp[n].opcode; \
  assign c``n``_snp_id                = home_snp[n].id; \
  assign c``n``_snp_line              = home_snp[n].line; \
  assign c``n``_home_rsp_valid        = home_rsp_valid[n]; \
  assign c``n``_home_rsp_txn_id       = home_rsp[n].txn_id; \
  assign c``n``_home_rsp_state        = home_rsp[n].state; \
  assign c``n``_home_rsp_err          = home_rsp[n].err; \
  assign home_rsp_credit[n]           = c``n``_home_rsp_credit; \
  assign c``n``_home_dat_valid        = home_dat_valid[n]; \
  assign c``n``_home_dat_txn_id       = home_dat[n].txn_id; \
  assign c``n``_home_dat_state        = home_dat[n].state; \
  assign c``n``_home_dat_err          = home_dat[n].err; \
  assign c``n``_home_dat_beat         = home_dat[n].beat; \
  assign c``n``_home_dat_data         = home_dat[n].data; \
  assign home_dat_credit[n]           = c``n``_home_dat_credit;

module tb_hn
  import slh_pkg::*;
#(
  parameter int unsigned SlcKib = 128,
  parameter int unsigned FilterEntries = 4096,
  parameter int unsigned WatchLines = 64
) (
  input logic clk_i,
  input logic rst_ni
);

  localparam int unsigned WalkCycles = (filter_sets(FilterEntries) > slc_sets(SlcKib)) ?
      filter_sets(FilterEntries) : slc_sets(SlcKib);
  localparam int unsigned StateBits = 3;

  // Flat signals driven and read by the Python agents
  `TB_CLUSTER_SIGNALS(0)
  `TB_CLUSTER_SIGNALS(1)
  `TB_CLUSTER_SIGNALS(2)
  `TB_CLUSTER_SIGNALS(3)

  `TB_AXI_SIGNALS(0)
  `TB_AXI_SIGNALS(1)
  `TB_AXI_SIGNALS(2)
  `TB_AXI_SIGNALS(3)

  `TB_DRAM_APB_SIGNALS

  // Line states published by the cluster models: three bits per cluster and
  // watched line, at bit offset 3 * (cluster * WatchLines + slot)
  logic [NumClusters*WatchLines*StateBits-1:0] tb_line_state;
  logic                                        tb_state_check;
  int unsigned                                 tb_error_count;

  // Line address of each watched slot, and the slots in a shareable region
  logic [WatchLines*LineAddrWidth-1:0]         tb_line_addr;
  logic [WatchLines-1:0]                       tb_line_tracked;

  // Per-cycle activity in one read: for cluster c, bits 5c to 5c+4 are the
  // request credit, write-back credit, snoop, response and data valids
  logic [NumClusters*5-1:0] tb_cluster_activity;
  logic [4:0]               tb_dram_activity;

  // Packed ports of the top
  logic         [NumClusters-1:0] cluster_req_valid;
  cluster_req_t [NumClusters-1:0] cluster_req;
  logic         [NumClusters-1:0] cluster_req_credit;
  logic         [NumClusters-1:0] cluster_rsp_valid;
  cluster_rsp_t [NumClusters-1:0] cluster_rsp;
  logic         [NumClusters-1:0] cluster_dat_valid;
  cluster_dat_t [NumClusters-1:0] cluster_dat;
  logic         [NumClusters-1:0] cluster_dat_credit;
  logic         [NumClusters-1:0] home_snp_valid;
  home_snp_t    [NumClusters-1:0] home_snp;
  logic         [NumClusters-1:0] home_rsp_valid;
  home_rsp_t    [NumClusters-1:0] home_rsp;
  logic         [NumClusters-1:0] home_rsp_credit;
  logic         [NumClusters-1:0] home_dat_valid;
  home_dat_t    [NumClusters-1:0] home_dat;
  logic         [NumClusters-1:0] home_dat_credit;

  `TB_AXI_PORTS(NumHnIoPorts)

  `TB_CLUSTER_CONNECT(0)
  `TB_CLUSTER_CONNECT(1)
  `TB_CLUSTER_CONNECT(2)
  `TB_CLUSTER_CONNECT(3)

  `TB_AXI_CONNECT(0)
  `TB_AXI_CONNECT(1)
  `TB_AXI_CONNECT(2)
  `TB_AXI_CONNECT(3)

  `TB_DRAM_CONNECT

  // A netlist has its sizes built in, so it takes no parameters. The run must
  // set SlcKib and FilterEntries to the sizes it was synthesized at.
  slh_hn_top #(
`ifndef SLH_NETLIST
    .SlcKib       (SlcKib),
    .FilterEntries(FilterEntries)
`endif
  ) u_dut (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .cluster_req_valid_i (cluster_req_valid),
    .cluster_req_i       (cluster_req),
    .cluster_req_credit_o(cluster_req_credit),
    .cluster_rsp_valid_i (cluster_rsp_valid),
    .cluster_rsp_i       (cluster_rsp),
    .cluster_dat_valid_i (cluster_dat_valid),
    .cluster_dat_i       (cluster_dat),
    .cluster_dat_credit_o(cluster_dat_credit),
    .home_snp_valid_o    (home_snp_valid),
    .home_snp_o          (home_snp),
    .home_rsp_valid_o    (home_rsp_valid),
    .home_rsp_o          (home_rsp),
    .home_rsp_credit_i   (home_rsp_credit),
    .home_dat_valid_o    (home_dat_valid),
    .home_dat_o          (home_dat),
    .home_dat_credit_i   (home_dat_credit),
    `TB_TOP_PORTS
  );

  for (genvar c = 0; c < NumClusters; c++) begin : gen_activity
    assign tb_cluster_activity[5*c+:5] = {home_dat_valid[c], home_rsp_valid[c], home_snp_valid[c],
                                          cluster_dat_credit[c], cluster_req_credit[c]};
  end

  assign tb_dram_activity = {dram_bready, dram_rready, dram_wvalid, dram_awvalid, dram_arvalid};

  // Cycle count and checks
  int unsigned cycles_since_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_since_reset <= 0;
    end else if (cycles_since_reset != 32'hffff_ffff) begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end

  initial begin
    tb_error_count = 0;
  end

  function automatic void tb_fail(string name);
    tb_error_count++;
    $error("tb_hn: check %s failed %0d cycles after reset", name, cycles_since_reset);
  endfunction

  // Everything a port may accept or start stays low in reset
  logic any_accept;
  logic any_start;

  assign any_accept = |cluster_req_credit || |cluster_dat_credit || |io_aw_ready || |io_w_ready ||
      |io_ar_ready;
  assign any_start = |home_snp_valid || |home_rsp_valid || |home_dat_valid || |io_b_valid ||
      |io_r_valid || dram_awvalid || dram_wvalid || dram_arvalid;

  reset_quiet: assert property (@(posedge clk_i) !rst_ni |-> !any_accept && !any_start)
    else tb_fail("reset_quiet");

  // No port takes or starts anything while the arrays are walked
  `TB_CHECK(walk_quiet, cycles_since_reset < WalkCycles |-> !any_accept && !any_start)

  `TB_CHECK(outputs_known, !$isunknown({cluster_req_credit, cluster_dat_credit, home_snp_valid,
      home_rsp_valid, home_dat_valid, io_aw_ready, io_w_ready, io_ar_ready, io_b_valid,
      io_r_valid, dram_awvalid, dram_wvalid, dram_arvalid, dram_bready, dram_rready,
      apb_pready, irq}))

  `TB_CHECK(apb_no_wait, apb_pready)

  `TB_DRAM_CHECKS

  // AXI ports
  localparam int unsigned MaxOutstanding = 16;

  for (genvar p = 0; p < NumHnIoPorts; p++) begin : gen_io_checks
    `TB_IO_CHECKS(p)

    // A place that ends is free from the next cycle, never in the same one
    `TB_CHECK(full_port_holds_aw, outstanding == MaxOutstanding |-> !io_aw_ready[p])
    `TB_CHECK(full_port_holds_ar, outstanding == MaxOutstanding |-> !io_ar_ready[p])
  end

  // Read data beats of one line come in order and carry one tag and state
  for (genvar c = 0; c < NumClusters; c++) begin : gen_cluster_checks
    logic [1:0]   next_beat;
    txn_id_t      line_txn_id;
    cache_state_e line_state;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_beat   <= '0;
        line_txn_id <= '0;
        line_state  <= StateI;
      end else if (home_dat_valid[c]) begin
        next_beat <= home_dat[c].beat + 2'd1;
        if (home_dat[c].beat == '0) begin
          line_txn_id <= home_dat[c].txn_id;
          line_state  <= home_dat[c].state;
        end
      end
    end

    `TB_CHECK(dat_beat_order, home_dat_valid[c] |-> home_dat[c].beat == next_beat)
    `TB_CHECK(dat_same_line, home_dat_valid[c] && home_dat[c].beat != '0 |->
        home_dat[c].txn_id == line_txn_id && home_dat[c].state == line_state)
    `TB_CHECK(dat_no_error, home_dat_valid[c] |-> home_dat[c].err == ErrOkay)
    `TB_CHECK(dat_granted_state, home_dat_valid[c] |-> home_dat[c].state inside
        {StateSC, StateUC, StateUD})
    `TB_CHECK(rsp_error_state, home_rsp_valid[c] && home_rsp[c].err != ErrOkay |->
        home_rsp[c].state == StateI)
  end

  // Single writer or many readers, and at most one dirty owner, over the
  // lines the cluster models publish
  for (genvar slot = 0; slot < WatchLines; slot++) begin : gen_line_checks
    cache_state_e [NumClusters-1:0] states;
    int unsigned valid_count;
    int unsigned unique_count;
    int unsigned dirty_count;

    always_comb begin
      valid_count  = 0;
      unique_count = 0;
      dirty_count  = 0;
      for (int c = 0; c < NumClusters; c++) begin
        states[c] = cache_state_e'(tb_line_state[StateBits*(c*WatchLines+slot)+:StateBits]);
        if (states[c] != StateI) valid_count++;
        if (states[c] inside {StateUC, StateUD, StateUCE}) unique_count++;
        if (states[c] inside {StateSD, StateUD}) dirty_count++;
      end
    end

    `TB_CHECK(single_writer, tb_state_check && unique_count != 0 |-> valid_count == 1)
    `TB_CHECK(one_dirty_owner, tb_state_check |-> dirty_count <= 1)
  end

`ifdef SLH_NETLIST
  initial begin
    $display("tb_hn: netlist run, filter presence check off (it reads the lookup's copy)");
  end
`elsif SLH_ASSERTS_ON
  // Snoop filter presence covers every copy of a tracked line
`define TB_LOOKUP u_dut.u_core.u_lookup

  localparam int unsigned FilterSets = filter_sets(FilterEntries);
  localparam int unsigned FilterSetWidth = $clog2(FilterSets);
  localparam int unsigned FilterTagWidth = LineAddrWidth - FilterSetWidth;
  localparam int unsigned OwnerWidth = $clog2(NumClusters);

  typedef struct packed {
    logic                      valid;
    logic [FilterTagWidth-1:0] tag;
    cluster_mask_t             presence;
    logic                      owner_valid;
    logic [OwnerWidth-1:0]     owner;
  } filter_row_way_t;

  typedef struct packed {
    filter_row_way_t [FilterWays-1:0] ways;
    logic [FilterWayWidth-1:0]        next_victim;
  } filter_row_t;

  // Line of every open snoop, to match the snoop answers
  line_addr_t snoop_line_q[NumClusters][2**SnoopIdWidth];
  logic       [NumClusters-1:0] answer_valid;
  line_addr_t [NumClusters-1:0] answer_line;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumClusters; c++) begin
      if (home_snp_valid[c]) begin
        snoop_line_q[c][home_snp[c].id] <= home_snp[c].line;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumClusters; c++) begin
      answer_valid[c] = cluster_rsp_valid[c] && cluster_rsp[c].kind == ClusterRspSnoop;
      answer_line[c]  = snoop_line_q[c][cluster_rsp[c].id[SnoopIdWidth-1:0]];
    end
  end

  for (genvar slot = 0; slot < WatchLines; slot++) begin : gen_filter_checks
    line_addr_t    line;
    filter_row_t   row;
    cluster_mask_t present;
    cluster_mask_t held;
    cluster_mask_t snooped;
    cluster_mask_t answered;
    cluster_mask_t excused;
    cluster_mask_t awaiting_q;

    assign line = tb_line_addr[LineAddrWidth*slot+:LineAddrWidth];

    // The store writes its reference copy at the same edge that raises the
    // lookup response, so the row and the response below belong to one cycle.
    always_comb begin
      row     = filter_row_t'(`TB_LOOKUP.gen_filter.u_filter.u_store.reference_q[
          line[FilterSetWidth-1:0]]);
      present = '0;
      for (int way = 0; way < FilterWays; way++) begin
        if (row.ways[way].valid && row.ways[way].tag == line[LineAddrWidth-1:FilterSetWidth]) begin
          present = row.ways[way].presence;
        end
      end
      for (int c = 0; c < NumClusters; c++) begin
        held[c] = tb_line_state[StateBits*(c*WatchLines+slot)+:StateBits] != StateI;
      end
    end

    // A lookup drops the clusters it snoops or back-invalidates before the
    // snoop goes out, and a back-invalidation can wait behind a grant still on
    // its way. Such a copy is excused until the cluster answers a snoop of the
    // line without it, or until the filter takes it back after a snoop timeout.
    // An answer that keeps the copy can belong to an older SnpShared.
    always_comb begin
      snooped  = '0;
      answered = '0;
      if (`TB_LOOKUP.rsp_valid_o && !`TB_LOOKUP.rsp_o.retry) begin
        if (`TB_LOOKUP.rsp_o.snoop_valid && `TB_LOOKUP.rsp_o.line == line) begin
          snooped |= `TB_LOOKUP.rsp_o.snoop_targets;
        end
        if (`TB_LOOKUP.rsp_o.back_inval_valid && `TB_LOOKUP.rsp_o.back_inval_line == line) begin
          snooped |= `TB_LOOKUP.rsp_o.back_inval_targets;
        end
      end
      for (int c = 0; c < NumClusters; c++) begin
        answered[c] = answer_valid[c] && answer_line[c] == line;
      end
    end

    assign excused = snooped | awaiting_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        awaiting_q <= '0;
      end else begin
        awaiting_q <= excused & ~(answered & ~held) & ~present;
      end
    end

    `TB_CHECK(filter_covers_copies, tb_state_check && tb_line_tracked[slot] |->
        (held & ~excused & ~present) == '0)
  end

`undef TB_LOOKUP
`endif

endmodule
