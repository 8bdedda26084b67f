// Testbench top of slh_hn_top with flat signals for the Python agents

`include "slh_assert.svh"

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

`define TB_AXI_SIGNALS(p) \
  logic [5:0]   io``p``_awid; \
  logic [39:0]  io``p``_awaddr; \
  logic [7:0]   io``p``_awlen; \
  logic [2:0]   io``p``_awsize; \
  logic [1:0]   io``p``_awburst; \
  logic         io``p``_awlock; \
  logic [3:0]   io``p``_awcache; \
  logic [2:0]   io``p``_awprot; \
  logic [3:0]   io``p``_awqos; \
  logic         io``p``_awuser; \
  logic         io``p``_awvalid; \
  logic         io``p``_awready; \
  logic [127:0] io``p``_wdata; \
  logic [15:0]  io``p``_wstrb; \
  logic         io``p``_wlast; \
  logic         io``p``_wvalid; \
  logic         io``p``_wready; \
  logic [5:0]   io``p``_bid; \
  logic [1:0]   io``p``_bresp; \
  logic         io``p``_bvalid; \
  logic         io``p``_bready; \
  logic [5:0]   io``p``_arid; \
  logic [39:0]  io``p``_araddr; \
  logic [7:0]   io``p``_arlen; \
  logic [2:0]   io``p``_arsize; \
  logic [1:0]   io``p``_arburst; \
  logic         io``p``_arlock; \
  logic [3:0]   io``p``_arcache; \
  logic [2:0]   io``p``_arprot; \
  logic [3:0]   io``p``_arqos; \
  logic         io``p``_aruser; \
  logic         io``p``_arvalid; \
  logic         io``p``_arready; \
  logic [5:0]   io``p``_rid; \
  logic [127:0] io``p``_rdata; \
  logic [1:0]   io``p``_rresp; \
  logic         io``p``_rlast; \
  logic         io``p``_rvalid; \
  logic         io``p``_rready;

`define TB_AXI_CONNECT(p) \
  assign io_aw_valid[p]       = io``p``_awvalid; \
  assign io``p``_awready      = io_aw_ready[p]; \
  assign io_aw[p].id          = io``p``_awid; \
  assign io_aw[p].addr        = io``p``_awaddr; \
  assign io_aw[p].len         = io``p``_awlen; \
  assign io_aw[p].size        = io``p``_awsize; \
  assign io_aw[p].burst       = axi_burst_e'(io``p``_awburst); \
  assign io_aw[p].lock        = io``p``_awlock; \
  assign io_aw[p].cache       = io``p``_awcache; \
  assign io_aw[p].prot        = io``p``_awprot; \
  assign io_aw[p].qos         = io``p``_awqos; \
  assign io_aw[p].user        = io``p``_awuser; \
  assign io_w_valid[p]        = io``p``_wvalid; \
  assign io``p``_wready       = io_w_ready[p]; \
  assign io_w[p].data         = io``p``_wdata; \
  assign io_w[p].strb         = io``p``_wstrb; \
  assign io_w[p].last         = io``p``_wlast; \
  assign io``p``_bvalid       = io_b_valid[p]; \
  assign io_b_ready[p]        = io``p``_bready; \
  assign io``p``_bid          = io_b[p].id; \
  assign io``p``_bresp        = io_b[p].resp; \
  assign io_ar_valid[p]       = io``p``_arvalid; \
  assign io``p``_arready      = io_ar_ready[p]; \
  assign io_ar[p].id          = io``p``_arid; \
  assign io_ar[p].addr        = io``p``_araddr; \
  assign io_ar[p].len         = io``p``_arlen; \
  assign io_ar[p].size        = io``p``_arsize; \
  assign io_ar[p].burst       = axi_burst_e'(io``p``_arburst); \
  assign io_ar[p].lock        = io``p``_arlock; \
  assign io_ar[p].cache       = io``p``_arcache; \
  assign io_ar[p].prot        = io``p``_arprot; \
  assign io_ar[p].qos         = io``p``_arqos; \
  assign io_ar[p].user        = io``p``_aruser; \
  assign io``p``_rvalid       = io_r_valid[p]; \
  assign io_r_ready[p]        = io``p``_rready; \
  assign io``p``_rid          = io_r[p].id; \
  assign io``p``_rdata        = io_r[p].data; \
  assign io``p``_rresp        = io_r[p].resp; \
  assign io``p``_rlast        = io_r[p].last;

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

  logic [3:0]   dram_awid;
  logic [39:0]  dram_awaddr;
  logic [7:0]   dram_awlen;
  logic [2:0]   dram_awsize;
  logic [1:0]   dram_awburst;
  logic [3:0]   dram_awcache;
  logic [2:0]   dram_awprot;
  logic         dram_awvalid;
  logic         dram_awready;
  logic [127:0] dram_wdata;
  logic [15:0]  dram_wstrb;
  logic         dram_wlast;
  logic         dram_wvalid;
  logic         dram_wready;
  logic [3:0]   dram_bid;
  logic [1:0]   dram_bresp;
  logic         dram_bvalid;
  logic         dram_bready;
  logic [3:0]   dram_arid;
  logic [39:0]  dram_araddr;
  logic [7:0]   dram_arlen;
  logic [2:0]   dram_arsize;
  logic [1:0]   dram_arburst;
  logic [3:0]   dram_arcache;
  logic [2:0]   dram_arprot;
  logic         dram_arvalid;
  logic         dram_arready;
  logic [3:0]   dram_rid;
  logic [127:0] dram_rdata;
  logic [1:0]   dram_rresp;
  logic         dram_rlast;
  logic         dram_rvalid;
  logic         dram_rready;

  logic         apb_psel;
  logic         apb_penable;
  logic         apb_pwrite;
  logic [15:0]  apb_paddr;
  logic [31:0]  apb_pwdata;
  logic [3:0]   apb_pstrb;
  logic [2:0]   apb_pprot;
  logic [31:0]  apb_prdata;
  logic         apb_pready;
  logic         apb_pslverr;
  logic         irq;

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

  logic    [NumHnIoPorts-1:0] io_aw_valid;
  logic    [NumHnIoPorts-1:0] io_aw_ready;
  axi_ax_t [NumHnIoPorts-1:0] io_aw;
  logic    [NumHnIoPorts-1:0] io_w_valid;
  logic    [NumHnIoPorts-1:0] io_w_ready;
  axi_w_t  [NumHnIoPorts-1:0] io_w;
  logic    [NumHnIoPorts-1:0] io_b_valid;
  logic    [NumHnIoPorts-1:0] io_b_ready;
  axi_b_t  [NumHnIoPorts-1:0] io_b;
  logic    [NumHnIoPorts-1:0] io_ar_valid;
  logic    [NumHnIoPorts-1:0] io_ar_ready;
  axi_ax_t [NumHnIoPorts-1:0] io_ar;
  logic    [NumHnIoPorts-1:0] io_r_valid;
  logic    [NumHnIoPorts-1:0] io_r_ready;
  axi_r_t  [NumHnIoPorts-1:0] io_r;

  dram_ax_t dram_aw;
  axi_w_t   dram_w;
  dram_b_t  dram_b;
  dram_ax_t dram_ar;
  dram_r_t  dram_r;

  `TB_CLUSTER_CONNECT(0)
  `TB_CLUSTER_CONNECT(1)
  `TB_CLUSTER_CONNECT(2)
  `TB_CLUSTER_CONNECT(3)

  `TB_AXI_CONNECT(0)
  `TB_AXI_CONNECT(1)
  `TB_AXI_CONNECT(2)
  `TB_AXI_CONNECT(3)

  assign dram_awid    = dram_aw.id;
  assign dram_awaddr  = dram_aw.addr;
  assign dram_awlen   = dram_aw.len;
  assign dram_awsize  = dram_aw.size;
  assign dram_awburst = dram_aw.burst;
  assign dram_awcache = dram_aw.cache;
  assign dram_awprot  = dram_aw.prot;
  assign dram_wdata   = dram_w.data;
  assign dram_wstrb   = dram_w.strb;
  assign dram_wlast   = dram_w.last;
  assign dram_b.id    = dram_bid;
  assign dram_b.resp  = axi_resp_e'(dram_bresp);
  assign dram_arid    = dram_ar.id;
  assign dram_araddr  = dram_ar.addr;
  assign dram_arlen   = dram_ar.len;
  assign dram_arsize  = dram_ar.size;
  assign dram_arburst = dram_ar.burst;
  assign dram_arcache = dram_ar.cache;
  assign dram_arprot  = dram_ar.prot;
  assign dram_r.id    = dram_rid;
  assign dram_r.data  = dram_rdata;
  assign dram_r.resp  = axi_resp_e'(dram_rresp);
  assign dram_r.last  = dram_rlast;

  slh_hn_top #(
    .SlcKib       (SlcKib),
    .FilterEntries(FilterEntries)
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
    .io_aw_valid_i       (io_aw_valid),
    .io_aw_ready_o       (io_aw_ready),
    .io_aw_i             (io_aw),
    .io_w_valid_i        (io_w_valid),
    .io_w_ready_o        (io_w_ready),
    .io_w_i              (io_w),
    .io_b_valid_o        (io_b_valid),
    .io_b_ready_i        (io_b_ready),
    .io_b_o              (io_b),
    .io_ar_valid_i       (io_ar_valid),
    .io_ar_ready_o       (io_ar_ready),
    .io_ar_i             (io_ar),
    .io_r_valid_o        (io_r_valid),
    .io_r_ready_i        (io_r_ready),
    .io_r_o              (io_r),
    .dram_aw_valid_o     (dram_awvalid),
    .dram_aw_ready_i     (dram_awready),
    .dram_aw_o           (dram_aw),
    .dram_w_valid_o      (dram_wvalid),
    .dram_w_ready_i      (dram_wready),
    .dram_w_o            (dram_w),
    .dram_b_valid_i      (dram_bvalid),
    .dram_b_ready_o      (dram_bready),
    .dram_b_i            (dram_b),
    .dram_ar_valid_o     (dram_arvalid),
    .dram_ar_ready_i     (dram_arready),
    .dram_ar_o           (dram_ar),
    .dram_r_valid_i      (dram_rvalid),
    .dram_r_ready_o      (dram_rready),
    .dram_r_i            (dram_r),
    .apb_psel_i          (apb_psel),
    .apb_penable_i       (apb_penable),
    .apb_pwrite_i        (apb_pwrite),
    .apb_paddr_i         (apb_paddr),
    .apb_pwdata_i        (apb_pwdata),
    .apb_pstrb_i         (apb_pstrb),
    .apb_pprot_i         (apb_pprot),
    .apb_prdata_o        (apb_prdata),
    .apb_pready_o        (apb_pready),
    .apb_pslverr_o       (apb_pslverr),
    .irq_o               (irq)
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

`define TB_CHECK(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) else tb_fail(`"name`");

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

  // DRAM bursts are whole lines
  `TB_CHECK(dram_aw_line, dram_awvalid |-> dram_awlen == 8'd3 && dram_awsize == 3'd4 &&
      dram_awburst == 2'd1 && dram_awaddr[5:0] == 6'd0 && dram_awid == DramWriteId &&
      dram_awcache == 4'b0011 && dram_awprot == 3'b000)
  `TB_CHECK(dram_ar_line, dram_arvalid |-> dram_arlen == 8'd3 && dram_arsize == 3'd4 &&
      dram_arburst == 2'd1 && dram_araddr[5:0] == 6'd0 && dram_arcache == 4'b0011 &&
      dram_arprot == 3'b000)

  // AXI sources hold valid and payload until ready
  `TB_CHECK(dram_aw_stable, dram_awvalid && !dram_awready |=> dram_awvalid && $stable(dram_aw))
  `TB_CHECK(dram_w_stable, dram_wvalid && !dram_wready |=> dram_wvalid && $stable(dram_w))
  `TB_CHECK(dram_ar_stable, dram_arvalid && !dram_arready |=> dram_arvalid && $stable(dram_ar))

  logic [1:0] dram_w_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dram_w_beat <= '0;
    end else if (dram_wvalid && dram_wready) begin
      dram_w_beat <= dram_w_beat + 2'd1;
    end
  end

  `TB_CHECK(dram_w_last, dram_wvalid |-> dram_wlast == (dram_w_beat == 2'd3))

  // Stable AXI responses and the limit of 16 transactions per port, each
  // counted from its address handshake to its B or last R beat
  localparam int unsigned MaxOutstanding = 16;

  for (genvar p = 0; p < NumHnIoPorts; p++) begin : gen_io_checks
    int unsigned outstanding;
    int unsigned started;
    int unsigned ended;

    assign started = 32'(io_aw_valid[p] && io_aw_ready[p]) + 32'(io_ar_valid[p] && io_ar_ready[p]);
    assign ended = 32'(io_b_valid[p] && io_b_ready[p]) +
        32'(io_r_valid[p] && io_r_ready[p] && io_r[p].last);

    // AWs taken whose last W beat is not yet in
    int unsigned w_open;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding <= 0;
        w_open <= 0;
      end else begin
        outstanding <= outstanding + started - ended;
        w_open <= w_open + 32'(io_aw_valid[p] && io_aw_ready[p]) -
            32'(io_w_valid[p] && io_w_ready[p] && io_w[p].last);
      end
    end

    `TB_CHECK(w_after_aw, w_open == 0 |-> !io_w_ready[p])

    `TB_CHECK(b_stable, io_b_valid[p] && !io_b_ready[p] |=> io_b_valid[p] && $stable(io_b[p]))
    `TB_CHECK(r_stable, io_r_valid[p] && !io_r_ready[p] |=> io_r_valid[p] && $stable(io_r[p]))
    `TB_CHECK(outstanding_limit, outstanding + started <= MaxOutstanding + ended)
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

`ifdef SLH_ASSERTS_ON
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
