// Home node without its cluster side, shared by the hn and pool builds
//
// Requests from the AXI ports, the maintenance engine and, in the hn build, the
// cluster ports of the top have their region looked up and are admitted by the
// TDMA scheduler into the tracker, which runs them against the lookup pipeline,
// the SLC data banks and the memory port. Everything the cluster ports and the
// snoop engine exchange with the core travels in cluster_i and cluster_o, which
// the pool build leaves idle.
`include "slh_assert.svh"

module slh_home_core
  import slh_pkg::*;
  import slh_adm_pkg::*;
#(
    parameter build_e      Build         = BuildHn,
    parameter int unsigned SlcKib        = 128,
    parameter int unsigned FilterEntries = 4096
) (
    input logic clk_i,
    input logic rst_ni,

    // Cluster ports and snoop engine of the hn build, idle in the pool build
    /* verilator lint_off UNUSEDSIGNAL */
    input  slh_top_pkg::cluster_in_t  cluster_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output slh_top_pkg::cluster_out_t cluster_o,

    // AXI4 slave ports
    input  logic    [num_io_ports(Build)-1:0] io_aw_valid_i,
    output logic    [num_io_ports(Build)-1:0] io_aw_ready_o,
    input  axi_ax_t [num_io_ports(Build)-1:0] io_aw_i,
    input  logic    [num_io_ports(Build)-1:0] io_w_valid_i,
    output logic    [num_io_ports(Build)-1:0] io_w_ready_o,
    input  axi_w_t  [num_io_ports(Build)-1:0] io_w_i,
    output logic    [num_io_ports(Build)-1:0] io_b_valid_o,
    input  logic    [num_io_ports(Build)-1:0] io_b_ready_i,
    output axi_b_t  [num_io_ports(Build)-1:0] io_b_o,
    input  logic    [num_io_ports(Build)-1:0] io_ar_valid_i,
    output logic    [num_io_ports(Build)-1:0] io_ar_ready_o,
    input  axi_ax_t [num_io_ports(Build)-1:0] io_ar_i,
    output logic    [num_io_ports(Build)-1:0] io_r_valid_o,
    input  logic    [num_io_ports(Build)-1:0] io_r_ready_i,
    output axi_r_t  [num_io_ports(Build)-1:0] io_r_o,

    // AXI4 master to the DRAM controller
    output logic     dram_aw_valid_o,
    input  logic     dram_aw_ready_i,
    output dram_ax_t dram_aw_o,
    output logic     dram_w_valid_o,
    input  logic     dram_w_ready_i,
    output axi_w_t   dram_w_o,
    input  logic     dram_b_valid_i,
    output logic     dram_b_ready_o,
    input  dram_b_t  dram_b_i,
    output logic     dram_ar_valid_o,
    input  logic     dram_ar_ready_i,
    output dram_ax_t dram_ar_o,
    input  logic     dram_r_valid_i,
    output logic     dram_r_ready_o,
    input  dram_r_t  dram_r_i,

    // APB4
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [ApbDataWidth-1:0] apb_pwdata_i,
    input  logic [             3:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    output logic [ApbDataWidth-1:0] apb_prdata_o,
    output logic                    apb_pready_o,
    output logic                    apb_pslverr_o,

    output logic irq_o
);

  localparam int unsigned NumIoPorts = num_io_ports(Build);
  localparam int unsigned FirstIoRequester = first_io_requester(Build);
  localparam int unsigned VictimDepth = 4;

  // Reset
  // The register block, the maintenance engine and the cluster adapters of the
  // top take rst_ni as it comes, because the APB master and the clusters may
  // start a transfer or grant a credit in the first cycle after reset, two
  // cycles before the synchronized reset releases the rest of the block. The
  // release of rst_ni is synchronous to clk_i, as the interface reset of every
  // port requires.
  logic rst_n;

  slh_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  assign cluster_o.rst_n = rst_n;

  // Registers
  logic                           init_done;
  cfg_t                           cfg;
  slot_table_t                    shadow_table;
  slot_table_t                    active_table;
  logic                           swap_pending;
  logic                           swap_done;
  slot_index_t                    slot;
  logic                           frame_parity;
  logic                           compack_miss;
  logic                           dram_write_error;
  logic                           dram_read_error;

  // Monitor and log sources
  entry_mask_t                    txn_done;
  requester_t   [ NumEntries-1:0] txn_requester;
  stamp_t       [ NumEntries-1:0] txn_eligible;
  entry_mask_t                    txn_wrapped;
  stamp_t                         txn_finish;
  logic                           filter_hit;
  logic                           back_inval;
  logic                           slot_spare;
  logic                           slot_reclaimed;
  compack_log_t                   compack_log;
  dram_log_t                      dram_write_log;
  dram_log_t                      dram_read_log;

  // Maintenance window
  logic                           maint_reg_valid;
  reg_req_t                       maint_reg;
  reg_rsp_t                       maint_reg_rsp;
  logic                           maint_done;
  logic                           maint_error;

  // Time-critical admission controls
  tc_limit_t    [NumClusters-1:0] tc_limit;
  region_mask_t                   region_busy;

  slh_regs #(
      .Build        (Build),
      .SlcKib       (SlcKib),
      .FilterEntries(FilterEntries)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .apb_psel_i        (apb_psel_i),
      .apb_penable_i     (apb_penable_i),
      .apb_pwrite_i      (apb_pwrite_i),
      .apb_paddr_i       (apb_paddr_i),
      .apb_pwdata_i      (apb_pwdata_i),
      .apb_pstrb_i       (apb_pstrb_i),
      .apb_pprot_i       (apb_pprot_i),
      .apb_prdata_o      (apb_prdata_o),
      .apb_pready_o      (apb_pready_o),
      .apb_pslverr_o     (apb_pslverr_o),
      .irq_o             (irq_o),
      .cfg_o             (cfg),
      .shadow_table_o    (shadow_table),
      .swap_pending_o    (swap_pending),
      .swap_done_i       (swap_done),
      .active_table_i    (active_table),
      .slot_i            (slot),
      .frame_parity_i    (frame_parity),
      .init_done_i       (init_done),
      .tc_limit_o        (tc_limit),
      .region_busy_i     (region_busy),
      .snoop_timeout_i   (cluster_i.snoop_timeout_valid),
      .compack_timeout_i (compack_miss),
      .dram_write_error_i(dram_write_error),
      .dram_read_error_i (dram_read_error),
      .maint_reg_valid_o (maint_reg_valid),
      .maint_reg_o       (maint_reg),
      .maint_reg_i       (maint_reg_rsp),
      .maint_done_i      (maint_done),
      .maint_error_i     (maint_error),
      .txn_finish_i      (txn_finish),
      .txn_done_i        (txn_done),
      .txn_requester_i   (txn_requester),
      .txn_eligible_i    (txn_eligible),
      .txn_wrapped_i     (txn_wrapped),
      .filter_hit_i      (filter_hit),
      .snoop_sent_i      (cluster_i.snoop_sent),
      .back_inval_i      (back_inval),
      .slot_reclaimed_i  (slot_reclaimed),
      .slot_spare_i      (slot_spare),
      .snoop_log_i       (cluster_i.snoop_log),
      .compack_log_i     (compack_log),
      .dram_write_log_i  (dram_write_log),
      .dram_read_log_i   (dram_read_log)
  );

  assign cluster_o.init_done     = init_done;
  assign cluster_o.snoop_timeout = cfg.snoop_timeout;

  // Requester signals, indexed by requester number
  logic       [NumRequesters-1:0] adm_valid;
  adm_req_t   [NumRequesters-1:0] adm_req;
  logic       [NumRequesters-1:0] adm_pop;
  logic       [NumRequesters-1:0] port_rsp_valid;
  home_rsp_t  [NumRequesters-1:0] port_rsp;
  logic       [NumRequesters-1:0] port_dat_valid;
  home_dat_t  [NumRequesters-1:0] port_dat;
  logic       [NumRequesters-1:0] buf_read;
  buf_index_t [NumRequesters-1:0] buf_index;
  line_t      [NumRequesters-1:0] buf_data;
  line_strb_t [NumRequesters-1:0] buf_strb;
  logic       [NumRequesters-1:0] buf_superseded;
  logic       [NumRequesters-1:0] compack_valid;
  txn_id_t    [NumRequesters-1:0] compack_txn_id;

  // Cluster requesters
  // The hn build numbers the clusters ahead of its AXI ports. The pool build
  // gives those numbers to its own AXI ports.
  if (Build == BuildHn) begin : gen_clusters
    assign adm_valid[NumClusters-1:0]      = cluster_i.adm_valid;
    assign adm_req[NumClusters-1:0]        = cluster_i.adm_req;
    assign buf_data[NumClusters-1:0]       = cluster_i.buf_data;
    assign buf_strb[NumClusters-1:0]       = cluster_i.buf_strb;
    assign buf_superseded[NumClusters-1:0] = cluster_i.buf_superseded;
    assign compack_valid[NumClusters-1:0]  = cluster_i.compack_valid;
    assign compack_txn_id[NumClusters-1:0] = cluster_i.compack_txn_id;

    assign cluster_o.adm_pop               = adm_pop[NumClusters-1:0];
    assign cluster_o.port_rsp_valid        = port_rsp_valid[NumClusters-1:0];
    assign cluster_o.port_rsp              = port_rsp[NumClusters-1:0];
    assign cluster_o.port_dat_valid        = port_dat_valid[NumClusters-1:0];
    assign cluster_o.port_dat              = port_dat[NumClusters-1:0];
    assign cluster_o.buf_read              = buf_read[NumClusters-1:0];
    assign cluster_o.buf_index             = buf_index[NumClusters-1:0];
  end else begin : gen_no_clusters
    assign cluster_o.adm_pop        = '0;
    assign cluster_o.port_rsp_valid = '0;
    assign cluster_o.port_rsp       = '0;
    assign cluster_o.port_dat_valid = '0;
    assign cluster_o.port_dat       = '0;
    assign cluster_o.buf_read       = '0;
    assign cluster_o.buf_index      = '0;
  end

  // IO ports
  for (genvar p = 0; p < NumIoPorts; p++) begin : gen_io
    localparam int unsigned Requester = FirstIoRequester + p;

    slh_io_port #(
        .Build    (Build),
        .Requester(Requester)
    ) u_io_port (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .init_done_i     (init_done),
        .aw_valid_i      (io_aw_valid_i[p]),
        .aw_ready_o      (io_aw_ready_o[p]),
        .aw_i            (io_aw_i[p]),
        .w_valid_i       (io_w_valid_i[p]),
        .w_ready_o       (io_w_ready_o[p]),
        .w_i             (io_w_i[p]),
        .b_valid_o       (io_b_valid_o[p]),
        .b_ready_i       (io_b_ready_i[p]),
        .b_o             (io_b_o[p]),
        .ar_valid_i      (io_ar_valid_i[p]),
        .ar_ready_o      (io_ar_ready_o[p]),
        .ar_i            (io_ar_i[p]),
        .r_valid_o       (io_r_valid_o[p]),
        .r_ready_i       (io_r_ready_i[p]),
        .r_o             (io_r_o[p]),
        .adm_valid_o     (adm_valid[Requester]),
        .adm_req_o       (adm_req[Requester]),
        .adm_pop_i       (adm_pop[Requester]),
        .port_rsp_valid_i(port_rsp_valid[Requester]),
        .port_rsp_i      (port_rsp[Requester]),
        .port_dat_valid_i(port_dat_valid[Requester]),
        .port_dat_i      (port_dat[Requester]),
        .buf_read_i      (buf_read[Requester]),
        .buf_index_i     (buf_index[Requester]),
        .buf_data_o      (buf_data[Requester]),
        .buf_strb_o      (buf_strb[Requester]),
        .buf_superseded_o(buf_superseded[Requester])
    );

    // AXI masters send no CompAck
    assign compack_valid[Requester]  = 1'b0;
    assign compack_txn_id[Requester] = '0;
  end

  // Maintenance requester
  // The engine below offers requester 8's head. It has no write data and sends
  // no CompAck.
  assign buf_data[MaintRequester]       = '0;
  assign buf_strb[MaintRequester]       = '0;
  assign buf_superseded[MaintRequester] = 1'b0;
  assign compack_valid[MaintRequester]  = 1'b0;
  assign compack_txn_id[MaintRequester] = '0;

  // Admission
  entry_mask_t                      entry_busy;
  entry_mask_t  [   NumEntries-1:0] entry_older;
  logic                             alloc_valid;
  entry_t                           alloc_entry;
  logic                             sched_valid;
  adm_t                             sched;
  stamp_t                           now;

  // Region lookup of the heads
  logic         [NumRequesters-1:0] head_known;
  region_attr_t [NumRequesters-1:0] head_region;

  slh_region u_region (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .head_valid_i (adm_valid),
      .head_req_i   (adm_req),
      .head_pop_i   (adm_pop),
      .regions_i    (cfg.regions),
      .head_known_o (head_known),
      .head_region_o(head_region)
  );

  slh_tdma #(
      .Build(Build)
  ) u_tdma (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .adm_valid_i     (adm_valid),
      .adm_req_i       (adm_req),
      .adm_pop_o       (adm_pop),
      .head_known_i    (head_known),
      .head_region_i   (head_region),
      .tc_limit_i      (tc_limit),
      .entry_busy_i    (entry_busy),
      .alloc_valid_o   (alloc_valid),
      .alloc_entry_o   (alloc_entry),
      .sched_valid_o   (sched_valid),
      .sched_o         (sched),
      .region_busy_o   (region_busy),
      .shadow_table_i  (shadow_table),
      .swap_pending_i  (swap_pending),
      .swap_done_o     (swap_done),
      .active_table_o  (active_table),
      .slot_o          (slot),
      .frame_parity_o  (frame_parity),
      .now_o           (now),
      .slot_spare_o    (slot_spare),
      .slot_reclaimed_o(slot_reclaimed)
  );


  // The monitors count snoops at the cluster channels, where a quarantined
  // target gets none, so the tracker's count of round targets has no reader.
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [2:0] snoops_sent;
  /* verilator lint_on UNUSEDSIGNAL */

  // Requesters that reach a time-critical region, for the term checks
  requester_mask_t       urgent_hosts;

  always_comb begin
    urgent_hosts = '0;
    for (int i = 0; i < NumRegions; i++) begin
      if (cfg.regions[i].enable && cfg.regions[i].time_critical) begin
        urgent_hosts |= cfg.regions[i].host_mask;
      end
    end
  end

  // Tracker
  logic                                       lookup_req_valid;
  slh_core_pkg::lookup_req_t                  lookup_req;
  logic                                       lookup_req_ready;
  logic                                       lookup_rsp_valid;
  slh_core_pkg::lookup_rsp_t                  lookup_rsp;
  logic                      [NumEntries-1:0] pin_valid;
  line_addr_t                [NumEntries-1:0] pin_line;
  slc_way_t                  [NumEntries-1:0] pin_way;
  logic                      [NumEntries-1:0] bi_pin_valid;
  line_addr_t                [NumEntries-1:0] bi_pin_line;
  slc_way_t                  [NumEntries-1:0] bi_pin_way;
  logic                      [NumEntries-1:0] waiting;
  line_addr_t                [NumEntries-1:0] entry_line;
  logic                                       slc_req_valid;
  slc_data_req_t                              slc_req;
  logic                                       slc_req_ready;
  logic                                       slc_rsp_valid;
  slc_data_rsp_t                              slc_rsp;
  logic                                       mem_rd_valid;
  mem_read_t                                  mem_rd;
  logic                                       mem_rd_data_valid;
  mem_read_data_t                             mem_rd_data;
  logic                      [NumEntries-1:0] mem_rd_late;
  logic                                       mem_queue_line_valid;
  mem_queue_line_t                            mem_queue_line;
  logic                                       mem_wr_valid;
  mem_write_t                                 mem_wr;
  logic                                       mem_wr_ready;
  logic                                       mem_wr_done_valid;
  mem_write_done_t                            mem_wr_done;
  logic                                       victim_valid;
  logic                                       victim_ready;

  slh_tracker #(
      .Build        (Build),
      .SlcKib       (SlcKib),
      .FilterEntries(FilterEntries)
  ) u_tracker (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .snoop_timeout_i       (cfg.snoop_timeout),
      .compack_timeout_i     (cfg.compack_timeout),
      .urgent_hosts_i        (urgent_hosts),
      .tc_entries_i          (tc_limit),
      .now_i                 (now),
      .alloc_valid_i         (alloc_valid),
      .alloc_entry_i         (alloc_entry),
      .adm_valid_i           (sched_valid),
      .adm_i                 (sched),
      .entry_busy_o          (entry_busy),
      .entry_older_o         (entry_older),
      .port_rsp_valid_o      (port_rsp_valid),
      .port_rsp_o            (port_rsp),
      .port_dat_valid_o      (port_dat_valid),
      .port_dat_o            (port_dat),
      .buf_read_o            (buf_read),
      .buf_index_o           (buf_index),
      .buf_data_i            (buf_data),
      .buf_strb_i            (buf_strb),
      .buf_superseded_i      (buf_superseded),
      .compack_valid_i       (compack_valid),
      .compack_txn_id_i      (compack_txn_id),
      .round_valid_o         (cluster_o.round_valid),
      .round_o               (cluster_o.round),
      .snp_data_valid_i      (cluster_i.snp_data_valid),
      .snp_data_i            (cluster_i.snp_data),
      .own_done_valid_i      (cluster_i.own_done_valid),
      .own_done_i            (cluster_i.own_done),
      .bi_done_valid_i       (cluster_i.bi_done_valid),
      .bi_done_i             (cluster_i.bi_done),
      .lookup_req_valid_o    (lookup_req_valid),
      .lookup_req_o          (lookup_req),
      .lookup_req_ready_i    (lookup_req_ready),
      .lookup_rsp_valid_i    (lookup_rsp_valid),
      .lookup_rsp_i          (lookup_rsp),
      .pin_valid_o           (pin_valid),
      .pin_line_o            (pin_line),
      .pin_way_o             (pin_way),
      .bi_pin_valid_o        (bi_pin_valid),
      .bi_pin_line_o         (bi_pin_line),
      .bi_pin_way_o          (bi_pin_way),
      .waiting_o             (waiting),
      .entry_line_o          (entry_line),
      .slc_req_valid_o       (slc_req_valid),
      .slc_req_o             (slc_req),
      .slc_req_ready_i       (slc_req_ready),
      .slc_rsp_valid_i       (slc_rsp_valid),
      .slc_rsp_i             (slc_rsp),
      .mem_rd_valid_o        (mem_rd_valid),
      .mem_rd_o              (mem_rd),
      .mem_rd_data_valid_i   (mem_rd_data_valid),
      .mem_rd_data_i         (mem_rd_data),
      .mem_rd_late_i         (mem_rd_late),
      .mem_queue_line_valid_i(mem_queue_line_valid),
      .mem_queue_line_i      (mem_queue_line),
      .mem_wr_valid_o        (mem_wr_valid),
      .mem_wr_o              (mem_wr),
      .mem_wr_ready_i        (mem_wr_ready),
      .mem_wr_done_valid_i   (mem_wr_done_valid),
      .mem_wr_done_i         (mem_wr_done),
      .victim_valid_i        (victim_valid),
      .victim_ready_i        (victim_ready),
      .txn_done_o            (txn_done),
      .txn_requester_o       (txn_requester),
      .txn_eligible_o        (txn_eligible),
      .txn_wrapped_o         (txn_wrapped),
      .txn_finish_o          (txn_finish),
      .filter_hit_o          (filter_hit),
      .snoops_sent_o         (snoops_sent),
      .back_inval_o          (back_inval),
      .compack_miss_o        (compack_miss),
      .compack_log_o         (compack_log)
  );

  // Lookup pipeline, with the maintenance engine's tag walk
  localparam int unsigned SlcSetWidth = $clog2(slc_sets(SlcKib));

  logic                                         walk_req;
  logic                       [SlcSetWidth-1:0] walk_set;
  logic                                         walk_ready;
  logic                                         walk_valid;
  slh_core_pkg::slc_tag_set_t                   walk_tags;

  slh_lookup #(
      .Build        (Build),
      .SlcKib       (SlcKib),
      .FilterEntries(FilterEntries)
  ) u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .req_valid_i   (lookup_req_valid),
      .req_i         (lookup_req),
      .req_ready_o   (lookup_req_ready),
      .rsp_valid_o   (lookup_rsp_valid),
      .rsp_o         (lookup_rsp),
      .pin_valid_i   (pin_valid),
      .pin_line_i    (pin_line),
      .pin_way_i     (pin_way),
      .bi_pin_valid_i(bi_pin_valid),
      .bi_pin_line_i (bi_pin_line),
      .bi_pin_way_i  (bi_pin_way),
      .waiting_i     (waiting),
      .entry_line_i  (entry_line),
      .locked_ways_i (cfg.locked_ways),
      .walk_req_i    (walk_req),
      .walk_set_i    (walk_set),
      .walk_ready_o  (walk_ready),
      .walk_valid_o  (walk_valid),
      .walk_set_o    (walk_tags),
      .init_done_o   (init_done)
  );

  // SLC data banks
  mem_write_t                   victim;
  // Buffer slots and the two read stages
  logic       [VictimDepth+1:0] victim_line_valid;
  line_addr_t [VictimDepth+1:0] victim_line;

  slh_slc_data #(
      .SlcKib     (SlcKib),
      .VictimDepth(VictimDepth)
  ) u_slc_data (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .req_valid_i        (slc_req_valid),
      .req_i              (slc_req),
      .req_ready_o        (slc_req_ready),
      .rsp_valid_o        (slc_rsp_valid),
      .rsp_o              (slc_rsp),
      .victim_valid_o     (victim_valid),
      .victim_o           (victim),
      .victim_ready_i     (victim_ready),
      .victim_line_valid_o(victim_line_valid),
      .victim_line_o      (victim_line)
  );

  // Memory port
  slh_mem_port #(
      .WriteDepth (MemWriteDepth),
      .VictimDepth(VictimDepth)
  ) u_mem_port (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .rd_valid_i         (mem_rd_valid),
      .rd_i               (mem_rd),
      .entry_older_i      (entry_older),
      .rd_data_valid_o    (mem_rd_data_valid),
      .rd_data_o          (mem_rd_data),
      .queue_line_valid_o (mem_queue_line_valid),
      .queue_line_o       (mem_queue_line),
      .wr_valid_i         (mem_wr_valid),
      .wr_i               (mem_wr),
      .wr_ready_o         (mem_wr_ready),
      .victim_valid_i     (victim_valid),
      .victim_i           (victim),
      .victim_ready_o     (victim_ready),
      .wr_done_valid_o    (mem_wr_done_valid),
      .wr_done_o          (mem_wr_done),
      .victim_line_valid_i(victim_line_valid),
      .victim_line_i      (victim_line),
      .dram_aw_valid_o    (dram_aw_valid_o),
      .dram_aw_ready_i    (dram_aw_ready_i),
      .dram_aw_o          (dram_aw_o),
      .dram_w_valid_o     (dram_w_valid_o),
      .dram_w_ready_i     (dram_w_ready_i),
      .dram_w_o           (dram_w_o),
      .dram_b_valid_i     (dram_b_valid_i),
      .dram_b_ready_o     (dram_b_ready_o),
      .dram_b_i           (dram_b_i),
      .dram_ar_valid_o    (dram_ar_valid_o),
      .dram_ar_ready_i    (dram_ar_ready_i),
      .dram_ar_o          (dram_ar_o),
      .dram_r_valid_i     (dram_r_valid_i),
      .dram_r_ready_o     (dram_r_ready_o),
      .dram_r_i           (dram_r_i),
      .write_error_o      (dram_write_error),
      .write_error_line_o (dram_write_log.line),
      .write_error_resp_o (dram_write_log.resp),
      .read_error_o       (dram_read_error),
      .read_error_line_o  (dram_read_log.line),
      .read_error_resp_o  (dram_read_log.resp),
      .read_late_o        (mem_rd_late)
  );

  // Maintenance engine
  slh_maint #(
      .Build (Build),
      .SlcKib(SlcKib)
  ) u_maint (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reg_valid_i       (maint_reg_valid),
      .reg_i             (maint_reg),
      .reg_o             (maint_reg_rsp),
      .done_o            (maint_done),
      .error_o           (maint_error),
      .regions_i         (cfg.regions),
      .init_done_i       (init_done),
      .adm_valid_o       (adm_valid[MaintRequester]),
      .adm_req_o         (adm_req[MaintRequester]),
      .adm_pop_i         (adm_pop[MaintRequester]),
      .rsp_valid_i       (port_rsp_valid[MaintRequester]),
      .rsp_i             (port_rsp[MaintRequester]),
      .write_done_valid_i(mem_wr_done_valid),
      .write_done_entry_i(mem_wr_done.entry),
      .write_done_line_i (mem_wr_done.line),
      .write_done_err_i  (mem_wr_done.err),
      .txn_requester_i   (txn_requester),
      .walk_req_o        (walk_req),
      .walk_set_o        (walk_set),
      .walk_ready_i      (walk_ready),
      .walk_valid_i      (walk_valid),
      .walk_set_i        (walk_tags)
  );

  // Checks
  `SLH_ASSERT(nothing_admitted_before_init, !init_done |-> !alloc_valid, clk_i, rst_n)
  `SLH_ASSERT(maintenance_gets_no_data,
              !port_dat_valid[MaintRequester] && !buf_read[MaintRequester], clk_i, rst_n)
  `SLH_ASSERT_KNOWN(irq_known, irq_o, clk_i, rst_n)
  `SLH_ASSERT(pool_sends_no_snoop_round, (Build == BuildHn) || !cluster_o.round_valid, clk_i, rst_n)

endmodule
