// Flat AXI, DRAM and APB signals and their checks, shared by the testbench tops
`ifndef TB_AXI_SVH
`define TB_AXI_SVH

// Signals of AXI slave port p (io<p>_awid and so on)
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

// Packed AXI slave ports of the top
`define TB_AXI_PORTS(count) \
  logic    [count-1:0] io_aw_valid; \
  logic    [count-1:0] io_aw_ready; \
  axi_ax_t [count-1:0] io_aw; \
  logic    [count-1:0] io_w_valid; \
  logic    [count-1:0] io_w_ready; \
  axi_w_t  [count-1:0] io_w; \
  logic    [count-1:0] io_b_valid; \
  logic    [count-1:0] io_b_ready; \
  axi_b_t  [count-1:0] io_b; \
  logic    [count-1:0] io_ar_valid; \
  logic    [count-1:0] io_ar_ready; \
  axi_ax_t [count-1:0] io_ar; \
  logic    [count-1:0] io_r_valid; \
  logic    [count-1:0] io_r_ready; \
  axi_r_t  [count-1:0] io_r;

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

// DRAM master and APB slave, flat and packed
`define TB_DRAM_APB_SIGNALS \
  logic [3:0]   dram_awid; \
  logic [39:0]  dram_awaddr; \
  logic [7:0]   dram_awlen; \
  logic [2:0]   dram_awsize; \
  logic [1:0]   dram_awburst; \
  logic [3:0]   dram_awcache; \
  logic [2:0]   dram_awprot; \
  logic         dram_awvalid; \
  logic         dram_awready; \
  logic [127:0] dram_wdata; \
  logic [15:0]  dram_wstrb; \
  logic         dram_wlast; \
  logic         dram_wvalid; \
  logic         dram_wready; \
  logic [3:0]   dram_bid; \
  logic [1:0]   dram_bresp; \
  logic         dram_bvalid; \
  logic         dram_bready; \
  logic [3:0]   dram_arid; \
  logic [39:0]  dram_araddr; \
  logic [7:0]   dram_arlen; \
  logic [2:0]   dram_arsize; \
  logic [1:0]   dram_arburst; \
  logic [3:0]   dram_arcache; \
  logic [2:0]   dram_arprot; \
  logic         dram_arvalid; \
  logic         dram_arready; \
  logic [3:0]   dram_rid; \
  logic [127:0] dram_rdata; \
  logic [1:0]   dram_rresp; \
  logic         dram_rlast; \
  logic         dram_rvalid; \
  logic         dram_rready; \
  logic         apb_psel; \
  logic         apb_penable; \
  logic         apb_pwrite; \
  logic [15:0]  apb_paddr; \
  logic [31:0]  apb_pwdata; \
  logic [3:0]   apb_pstrb; \
  logic [2:0]   apb_pprot; \
  logic [31:0]  apb_prdata; \
  logic         apb_pready; \
  logic         apb_pslverr; \
  logic         irq; \
  dram_ax_t     dram_aw; \
  axi_w_t       dram_w; \
  dram_b_t      dram_b; \
  dram_ax_t     dram_ar; \
  dram_r_t      dram_r;

`define TB_DRAM_CONNECT \
  assign dram_awid    = dram_aw.id; \
  assign dram_awaddr  = dram_aw.addr; \
  assign dram_awlen   = dram_aw.len; \
  assign dram_awsize  = dram_aw.size; \
  assign dram_awburst = dram_aw.burst; \
  assign dram_awcache = dram_aw.cache; \
  assign dram_awprot  = dram_aw.prot; \
  assign dram_wdata   = dram_w.data; \
  assign dram_wstrb   = dram_w.strb; \
  assign dram_wlast   = dram_w.last; \
  assign dram_b.id    = dram_bid; \
  assign dram_b.resp  = axi_resp_e'(dram_bresp); \
  assign dram_arid    = dram_ar.id; \
  assign dram_araddr  = dram_ar.addr; \
  assign dram_arlen   = dram_ar.len; \
  assign dram_arsize  = dram_ar.size; \
  assign dram_arburst = dram_ar.burst; \
  assign dram_arcache = dram_ar.cache; \
  assign dram_arprot  = dram_ar.prot; \
  assign dram_r.id    = dram_rid; \
  assign dram_r.data  = dram_rdata; \
  assign dram_r.resp  = axi_resp_e'(dram_rresp); \
  assign dram_r.last  = dram_rlast;

// Connections of the AXI slave, DRAM and APB ports and the interrupt, last in
// the port list of the top
`define TB_TOP_PORTS \
    .io_aw_valid_i  (io_aw_valid), \
    .io_aw_ready_o  (io_aw_ready), \
    .io_aw_i        (io_aw), \
    .io_w_valid_i   (io_w_valid), \
    .io_w_ready_o   (io_w_ready), \
    .io_w_i         (io_w), \
    .io_b_valid_o   (io_b_valid), \
    .io_b_ready_i   (io_b_ready), \
    .io_b_o         (io_b), \
    .io_ar_valid_i  (io_ar_valid), \
    .io_ar_ready_o  (io_ar_ready), \
    .io_ar_i        (io_ar), \
    .io_r_valid_o   (io_r_valid), \
    .io_r_ready_i   (io_r_ready), \
    .io_r_o         (io_r), \
    .dram_aw_valid_o(dram_awvalid), \
    .dram_aw_ready_i(dram_awready), \
    .dram_aw_o      (dram_aw), \
    .dram_w_valid_o (dram_wvalid), \
    .dram_w_ready_i (dram_wready), \
    .dram_w_o       (dram_w), \
    .dram_b_valid_i (dram_bvalid), \
    .dram_b_ready_o (dram_bready), \
    .dram_b_i       (dram_b), \
    .dram_ar_valid_o(dram_arvalid), \
    .dram_ar_ready_i(dram_arready), \
    .dram_ar_o      (dram_ar), \
    .dram_r_valid_i (dram_rvalid), \
    .dram_r_ready_o (dram_rready), \
    .dram_r_i       (dram_r), \
    .apb_psel_i     (apb_psel), \
    .apb_penable_i  (apb_penable), \
    .apb_pwrite_i   (apb_pwrite), \
    .apb_paddr_i    (apb_paddr), \
    .apb_pwdata_i   (apb_pwdata), \
    .apb_pstrb_i    (apb_pstrb), \
    .apb_pprot_i    (apb_pprot), \
    .apb_prdata_o   (apb_prdata), \
    .apb_pready_o   (apb_pready), \
    .apb_pslverr_o  (apb_pslverr), \
    .irq_o          (irq)

// A failing check calls the tb_fail function of the testbench
`define TB_CHECK(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) else tb_fail(`"name`");

// DRAM bursts are whole lines, and their sources hold valid and payload
// until ready
`define TB_DRAM_CHECKS \
  `TB_CHECK(dram_aw_line, dram_awvalid |-> dram_awlen == 8'd3 && dram_awsize == 3'd4 && \
      dram_awburst == 2'd1 && dram_awaddr[5:0] == 6'd0 && \
      (dram_awid == DramWriteId || dram_awid == DramPersistId) && \
      dram_awcache == 4'b0011 && dram_awprot == 3'b000) \
  `TB_CHECK(dram_ar_line, dram_arvalid |-> dram_arlen == 8'd3 && dram_arsize == 3'd4 && \
      dram_arburst == 2'd1 && dram_araddr[5:0] == 6'd0 && dram_arcache == 4'b0011 && \
      dram_arprot == 3'b000) \
  `TB_CHECK(dram_aw_stable, dram_awvalid && !dram_awready |=> dram_awvalid && $stable(dram_aw)) \
  `TB_CHECK(dram_w_stable, dram_wvalid && !dram_wready |=> dram_wvalid && $stable(dram_w)) \
  `TB_CHECK(dram_ar_stable, dram_arvalid && !dram_arready |=> dram_arvalid && $stable(dram_ar)) \
  logic [1:0] dram_w_beat; \
  always_ff @(posedge clk_i or negedge rst_ni) begin \
    if (!rst_ni) begin \
      dram_w_beat <= '0; \
    end else if (dram_wvalid && dram_wready) begin \
      dram_w_beat <= dram_w_beat + 2'd1; \
    end \
  end \
  `TB_CHECK(dram_w_last, dram_wvalid |-> dram_wlast == (dram_w_beat == 2'd3))

// Checks of AXI slave port p, placed in a generate loop over the ports: W
// only after its AW, stable responses, and at most MaxOutstanding
// transactions from the address handshake to the B or the last R beat
`define TB_IO_CHECKS(p) \
  int unsigned outstanding; \
  int unsigned started; \
  int unsigned ended; \
  int unsigned w_open; \
  assign started = 32'(io_aw_valid[p] && io_aw_ready[p]) + 32'(io_ar_valid[p] && io_ar_ready[p]); \
  assign ended = 32'(io_b_valid[p] && io_b_ready[p]) + \
      32'(io_r_valid[p] && io_r_ready[p] && io_r[p].last); \
  always_ff @(posedge clk_i or negedge rst_ni) begin \
    if (!rst_ni) begin \
      outstanding <= 0; \
      w_open <= 0; \
    end else begin \
      outstanding <= outstanding + started - ended; \
      w_open <= w_open + 32'(io_aw_valid[p] && io_aw_ready[p]) - \
          32'(io_w_valid[p] && io_w_ready[p] && io_w[p].last); \
    end \
  end \
  `TB_CHECK(w_after_aw, w_open == 0 |-> !io_w_ready[p]) \
  `TB_CHECK(b_stable, io_b_valid[p] && !io_b_ready[p] |=> io_b_valid[p] && $stable(io_b[p])) \
  `TB_CHECK(r_stable, io_r_valid[p] && !io_r_ready[p] |=> io_r_valid[p] && $stable(io_r[p])) \
  `TB_CHECK(outstanding_limit, outstanding + started <= MaxOutstanding + ended)

`endif
