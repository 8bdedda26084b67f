// Coherent cluster port adapter
//
// We decode the six cluster channels, grant request and write-back credits for
// the queue slots and line buffers we have, and offer the oldest request for
// admission once its write data is buffered and its response room is reserved
// from the credits the cluster gave us. Responses and read data from the
// tracker are registered on their way out, and unused reservations go back to
// the pool when a transaction is answered.
module slh_cluster_port
  import slh_pkg::*;
#(
    parameter int unsigned Cluster = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Cluster channels
    input  logic         cluster_req_valid_i,
    input  cluster_req_t cluster_req_i,
    output logic         cluster_req_credit_o,
    input  logic         cluster_rsp_valid_i,
    input  cluster_rsp_t cluster_rsp_i,
    input  logic         cluster_dat_valid_i,
    input  cluster_dat_t cluster_dat_i,
    output logic         cluster_dat_credit_o,
    output logic         home_snp_valid_o,
    output home_snp_t    home_snp_o,
    output logic         home_rsp_valid_o,
    output home_rsp_t    home_rsp_o,
    input  logic         home_rsp_credit_i,
    output logic         home_dat_valid_o,
    output home_dat_t    home_dat_o,
    input  logic         home_dat_credit_i,

    // Admission
    output logic     adm_valid_o,
    output adm_req_t adm_req_o,
    input  logic     adm_pop_i,

    // Tracker
    input  logic       port_rsp_valid_i,
    input  home_rsp_t  port_rsp_i,
    input  logic       port_dat_valid_i,
    input  home_dat_t  port_dat_i,
    input  logic       buf_read_i,
    input  buf_index_t buf_index_i,
    output line_t      buf_data_o,
    output line_strb_t buf_strb_o,
    output logic       buf_superseded_o,
    output logic       compack_valid_o,
    output txn_id_t    compack_txn_id_o,

    // Snoop engine
    input  logic                                   snp_valid_i,
    input  home_snp_t                              snp_i,
    output logic                                   srsp_valid_o,
    output cluster_rsp_t                           srsp_o,
    output logic           [ClusterSnoopLanes-1:0] sdat_valid_o,
    output cluster_dat_t   [ClusterSnoopLanes-1:0] sdat_o,
    input  snoop_id_mask_t                         timeout_ids_i
);


  `include "slh_assert.svh"

  localparam int unsigned RequestSlots = 4;
  localparam int unsigned LineBuffers = ClusterWbBuffers;
  localparam int unsigned MaxHomeCredits = 15;
  localparam int unsigned NumTxnIds = 2 ** TxnIdWidth;
  localparam int unsigned SlotCountWidth = $clog2(RequestSlots + 1);
  localparam int unsigned BufferWidth = $clog2(LineBuffers);
  localparam int unsigned BufferCountWidth = $clog2(LineBuffers + 1);
  localparam int unsigned HomeCreditWidth = $clog2(MaxHomeCredits + 1);
  localparam req_opcode_e LastOpcode = ReqCleanPhysical;

  typedef logic [SlotCountWidth-1:0] slot_count_t;
  typedef logic [BufferCountWidth-1:0] buffer_count_t;
  typedef logic [HomeCreditWidth-1:0] home_credit_t;

  typedef struct packed {
    op_e        op;
    line_addr_t line;
    txn_id_t    txn_id;
    buf_index_t buf_index;
    logic       writeback;
    logic       data_reserve;
  } queue_entry_t;

  // Input registers
  logic         req_valid_q;
  cluster_req_t req_q;
  logic         rsp_valid_q;
  cluster_rsp_t rsp_q;
  logic         dat_valid_q;
  cluster_dat_t dat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
      dat_valid_q <= 1'b0;
      dat_q <= '0;
    end else begin
      req_valid_q <= cluster_req_valid_i;
      rsp_valid_q <= cluster_rsp_valid_i;
      dat_valid_q <= cluster_dat_valid_i;
      if (cluster_req_valid_i) begin
        req_q <= cluster_req_i;
      end
      if (cluster_rsp_valid_i) begin
        rsp_q <= cluster_rsp_i;
      end
      if (cluster_dat_valid_i) begin
        dat_q <= cluster_dat_i;
      end
    end
  end

  // Request decode
  logic         req_writeback;
  logic         req_data_reserve;
  op_e          req_op;
  queue_entry_t req_entry;
  buf_index_t   alloc_index;

  assign req_writeback = (req_q.opcode == ReqWriteBackFull) || (req_q.opcode == ReqWriteCleanFull);
  assign req_data_reserve = (req_q.opcode == ReqReadShared) || (req_q.opcode == ReqReadUnique)
                          || (req_q.opcode == ReqCleanUnique) || (req_q.opcode == ReqMakeUnique);
  assign req_op = (req_q.opcode <= LastOpcode) ? op_e'({1'b0, req_q.opcode}) : OpIllegal;

  always_comb begin
    req_entry.op = req_op;
    req_entry.line = req_q.line;
    req_entry.txn_id = req_q.txn_id;
    req_entry.buf_index = req_writeback ? alloc_index : '0;
    req_entry.writeback = req_writeback;
    req_entry.data_reserve = req_data_reserve;
  end

  // Admission queue
  logic         queue_ready;
  logic         head_valid;
  queue_entry_t head;
  slot_count_t  queue_count;

  slh_fifo #(
      .DEPTH             (RequestSlots),
      .payload_t         (queue_entry_t),
      .INPUT_STABLE_CHECK(1'b0)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_valid_q),
      .in_ready_o (queue_ready),
      .in_data_i  (req_entry),
      .out_valid_o(head_valid),
      .out_ready_i(adm_pop_i),
      .out_data_o (head),
      .count_o    (queue_count)
  );

  // Write-back buffers and crossings
  logic [LineBuffers-1:0] buffer_in_use;
  logic [LineBuffers-1:0] buffer_complete;

  slh_cluster_wb #(
      .LineBuffers(LineBuffers)
  ) u_wb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_valid_i   (req_valid_q && req_writeback),
      .alloc_txn_id_i  (req_q.txn_id),
      .alloc_line_i    (req_q.line),
      .alloc_index_o   (alloc_index),
      .in_use_o        (buffer_in_use),
      .complete_o      (buffer_complete),
      .dat_valid_i     (dat_valid_q),
      .dat_i           (dat_q),
      .rsp_valid_i     (rsp_valid_q),
      .rsp_i           (rsp_q),
      .snp_valid_i     (snp_valid_i),
      .snp_i           (snp_i),
      .timeout_ids_i   (timeout_ids_i),
      .buf_read_i      (buf_read_i),
      .buf_index_i     (buf_index_i),
      .buf_data_o      (buf_data_o),
      .buf_superseded_o(buf_superseded_o),
      .release_valid_i (port_rsp_valid_i),
      .release_txn_id_i(port_rsp_i.txn_id),
      .srsp_valid_o    (srsp_valid_o),
      .srsp_o          (srsp_o),
      .sdat_valid_o    (sdat_valid_o),
      .sdat_o          (sdat_o)
  );

  assign buf_strb_o = '1;

  // Response room
  logic                         head_reserved_q;
  logic                         head_complete;
  logic                         reserve;
  home_credit_t                 rsp_avail_q;
  home_credit_t                 dat_avail_q;
  home_credit_t                 rsp_avail_d;
  home_credit_t                 dat_avail_d;
  logic                         rsp_return;
  logic                         dat_return;
  logic         [NumTxnIds-1:0] data_reserved_q;

  assign head_complete = !head.writeback || buffer_complete[head.buf_index[BufferWidth-1:0]];
  assign reserve = head_valid && !head_reserved_q && (rsp_avail_q != '0)
                 && (!head.data_reserve || (dat_avail_q != '0));

  // A read answered with data leaves its response credit unused, and one
  // answered with a dataless response leaves its data credit unused.
  assign rsp_return = port_dat_valid_i && (port_dat_i.beat == beat_index_t'(BeatsPerLine - 1))
                    && data_reserved_q[port_dat_i.txn_id];
  assign dat_return = port_rsp_valid_i && data_reserved_q[port_rsp_i.txn_id];

  always_comb begin
    rsp_avail_d = rsp_avail_q;
    dat_avail_d = dat_avail_q;
    if (home_rsp_credit_i) begin
      rsp_avail_d = rsp_avail_d + 1'b1;
    end
    if (rsp_return) begin
      rsp_avail_d = rsp_avail_d + 1'b1;
    end
    if (reserve) begin
      rsp_avail_d = rsp_avail_d - 1'b1;
    end
    if (home_dat_credit_i) begin
      dat_avail_d = dat_avail_d + 1'b1;
    end
    if (dat_return) begin
      dat_avail_d = dat_avail_d + 1'b1;
    end
    if (reserve && head.data_reserve) begin
      dat_avail_d = dat_avail_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_reserved_q <= 1'b0;
      rsp_avail_q <= '0;
      dat_avail_q <= '0;
      data_reserved_q <= '0;
    end else begin
      rsp_avail_q <= rsp_avail_d;
      dat_avail_q <= dat_avail_d;
      if (adm_pop_i) begin
        head_reserved_q <= 1'b0;
      end else if (reserve) begin
        head_reserved_q <= 1'b1;
      end
      if (rsp_return) begin
        data_reserved_q[port_dat_i.txn_id] <= 1'b0;
      end
      if (dat_return) begin
        data_reserved_q[port_rsp_i.txn_id] <= 1'b0;
      end
      if (adm_pop_i && head.data_reserve) begin
        data_reserved_q[head.txn_id] <= 1'b1;
      end
    end
  end

  // Offer to admission
  assign adm_valid_o = head_valid && head_reserved_q && head_complete;

  always_comb begin
    adm_req_o.op = head.op;
    adm_req_o.line = head.line;
    adm_req_o.strb = head.writeback ? '1 : '0;
    adm_req_o.txn_id = head.txn_id;
    adm_req_o.buf_index = head.buf_index;
  end

  // Credits to the cluster
  slot_count_t   req_credits_q;
  slot_count_t   req_credits_d;
  buffer_count_t dat_credits_q;
  buffer_count_t dat_credits_d;
  buffer_count_t buffers_used;
  logic          grant_req;
  logic          grant_dat;
  logic          req_credit_q;
  logic          dat_credit_q;

  always_comb begin
    buffers_used = '0;
    for (int b = 0; b < LineBuffers; b++) begin
      buffers_used = buffers_used + buffer_count_t'(buffer_in_use[b]);
    end
  end

  assign grant_req = init_done_i
                   && (32'(queue_count) - 32'(adm_pop_i) + 32'(req_credits_q) < RequestSlots);
  assign grant_dat = init_done_i && (32'(buffers_used) + 32'(dat_credits_q) < LineBuffers);

  always_comb begin
    req_credits_d = req_credits_q;
    dat_credits_d = dat_credits_q;
    if (grant_req) begin
      req_credits_d = req_credits_d + 1'b1;
    end
    if (req_valid_q) begin
      req_credits_d = req_credits_d - 1'b1;
    end
    if (grant_dat) begin
      dat_credits_d = dat_credits_d + 1'b1;
    end
    if (req_valid_q && req_writeback) begin
      dat_credits_d = dat_credits_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_credits_q <= '0;
      dat_credits_q <= '0;
      req_credit_q  <= 1'b0;
      dat_credit_q  <= 1'b0;
    end else begin
      req_credits_q <= req_credits_d;
      dat_credits_q <= dat_credits_d;
      req_credit_q  <= grant_req;
      dat_credit_q  <= grant_dat;
    end
  end

  assign cluster_req_credit_o = req_credit_q;
  assign cluster_dat_credit_o = dat_credit_q;

  // CompAck to the tracker, straight from the pins. The tracker only
  // compares it with its entries' tags, which fits behind the input budget,
  // and the cycle saved comes off every line hold.
  assign compack_valid_o = cluster_rsp_valid_i && (cluster_rsp_i.kind == ClusterRspCompAck);
  assign compack_txn_id_o = cluster_rsp_i.id;

  // Snoops pass straight through
  assign home_snp_valid_o = snp_valid_i;
  assign home_snp_o = snp_i;

  // Responses and read data to the cluster
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      home_rsp_valid_o <= 1'b0;
      home_rsp_o <= '0;
      home_dat_valid_o <= 1'b0;
      home_dat_o <= '0;
    end else begin
      home_rsp_valid_o <= port_rsp_valid_i;
      home_dat_valid_o <= port_dat_valid_i;
      if (port_rsp_valid_i) begin
        home_rsp_o <= port_rsp_i;
      end
      if (port_dat_valid_i) begin
        home_dat_o <= port_dat_i;
      end
    end
  end

  // Checks
`ifdef SLH_ASSERTS_ON
  logic        [NumTxnIds-1:0] outstanding_q;
  beat_index_t                 next_home_beat_q;
  logic                        rsp_completes;
  logic                        dat_completes;

  assign rsp_completes = port_rsp_valid_i;
  assign dat_completes = port_dat_valid_i && (port_dat_i.beat == beat_index_t'(BeatsPerLine - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      next_home_beat_q <= '0;
    end else begin
      if (rsp_completes) begin
        outstanding_q[port_rsp_i.txn_id] <= 1'b0;
      end
      if (dat_completes) begin
        outstanding_q[port_dat_i.txn_id] <= 1'b0;
      end
      if (adm_pop_i) begin
        outstanding_q[head.txn_id] <= 1'b1;
      end
      if (port_dat_valid_i) begin
        next_home_beat_q <= port_dat_i.beat + 1'b1;
      end
    end
  end

  `SLH_ASSERT(txn_id_unique, adm_pop_i |-> !outstanding_q[head.txn_id])
  `SLH_ASSERT(rsp_has_reservation, port_rsp_valid_i |-> outstanding_q[port_rsp_i.txn_id])
  `SLH_ASSERT(
      dat_has_reservation,
      port_dat_valid_i |-> outstanding_q[port_dat_i.txn_id] && data_reserved_q[port_dat_i.txn_id])
  `SLH_ASSERT(home_beats_in_order, port_dat_valid_i |-> port_dat_i.beat == next_home_beat_q)
`endif

  `SLH_ASSERT_INIT(cluster_in_range, Cluster < NumClusters)
  `SLH_ASSERT(request_has_credit, req_valid_q |-> req_credits_q != '0)
  `SLH_ASSERT(writeback_has_credit, req_valid_q && req_writeback |-> dat_credits_q != '0)
  `SLH_ASSERT(queue_has_room, req_valid_q |-> queue_ready)
  `SLH_ASSERT(request_credits_bounded, 32'(queue_count) + 32'(req_credits_q) <= RequestSlots)
  `SLH_ASSERT(data_credits_bounded, 32'(buffers_used) + 32'(dat_credits_q) <= LineBuffers)
  `SLH_ASSERT(no_credit_before_init, !init_done_i |-> !grant_req && !grant_dat)
  `SLH_ASSERT(pop_only_offered, adm_pop_i |-> adm_valid_o)
  `SLH_ASSERT(offer_complete, adm_valid_o |-> head_reserved_q && (!head.writeback || head_complete))
  `SLH_ASSERT(offer_held, adm_valid_o && !adm_pop_i |=> adm_valid_o && $stable(adm_req_o))
  `SLH_ASSERT(rsp_pool_no_overflow,
              32'(rsp_avail_q) + 32'(home_rsp_credit_i) + 32'(rsp_return) <= MaxHomeCredits)
  `SLH_ASSERT(dat_pool_no_overflow,
              32'(dat_avail_q) + 32'(home_dat_credit_i) + 32'(dat_return) <= MaxHomeCredits)
  `SLH_ASSERT_KNOWN(req_valid_known, cluster_req_valid_i)
  `SLH_ASSERT_KNOWN(rsp_valid_known, cluster_rsp_valid_i)
  `SLH_ASSERT_KNOWN(dat_valid_known, cluster_dat_valid_i)
  `SLH_ASSERT_KNOWN(pop_known, adm_pop_i)
  `SLH_ASSERT_KNOWN(rsp_credit_known, home_rsp_credit_i)
  `SLH_ASSERT_KNOWN(dat_credit_known, home_dat_credit_i)
  `SLH_COVER(crossing_superseded, buf_read_i ##1 buf_superseded_o)

endmodule
