// Coherent home node: four cluster ports and four IO-coherent AXI ports
module slh_hn_top
  import slh_pkg::*;
  import slh_adm_pkg::*;
#(
    parameter int unsigned SlcKib        = 128,
    parameter int unsigned FilterEntries = 4096
) (
    input logic clk_i,
    input logic rst_ni,

    // Cluster ports
    input  logic         [NumClusters-1:0] cluster_req_valid_i,
    input  cluster_req_t [NumClusters-1:0] cluster_req_i,
    output logic         [NumClusters-1:0] cluster_req_credit_o,
    input  logic         [NumClusters-1:0] cluster_rsp_valid_i,
    input  cluster_rsp_t [NumClusters-1:0] cluster_rsp_i,
    input  logic         [NumClusters-1:0] cluster_dat_valid_i,
    input  cluster_dat_t [NumClusters-1:0] cluster_dat_i,
    output logic         [NumClusters-1:0] cluster_dat_credit_o,
    output logic         [NumClusters-1:0] home_snp_valid_o,
    output home_snp_t    [NumClusters-1:0] home_snp_o,
    output logic         [NumClusters-1:0] home_rsp_valid_o,
    output home_rsp_t    [NumClusters-1:0] home_rsp_o,
    input  logic         [NumClusters-1:0] home_rsp_credit_i,
    output logic         [NumClusters-1:0] home_dat_valid_o,
    output home_dat_t    [NumClusters-1:0] home_dat_o,
    input  logic         [NumClusters-1:0] home_dat_credit_i,

    // AXI4 slave ports
    input  logic    [NumHnIoPorts-1:0] io_aw_valid_i,
    output logic    [NumHnIoPorts-1:0] io_aw_ready_o,
    input  axi_ax_t [NumHnIoPorts-1:0] io_aw_i,
    input  logic    [NumHnIoPorts-1:0] io_w_valid_i,
    output logic    [NumHnIoPorts-1:0] io_w_ready_o,
    input  axi_w_t  [NumHnIoPorts-1:0] io_w_i,
    output logic    [NumHnIoPorts-1:0] io_b_valid_o,
    input  logic    [NumHnIoPorts-1:0] io_b_ready_i,
    output axi_b_t  [NumHnIoPorts-1:0] io_b_o,
    input  logic    [NumHnIoPorts-1:0] io_ar_valid_i,
    output logic    [NumHnIoPorts-1:0] io_ar_ready_o,
    input  axi_ax_t [NumHnIoPorts-1:0] io_ar_i,
    output logic    [NumHnIoPorts-1:0] io_r_valid_o,
    input  logic    [NumHnIoPorts-1:0] io_r_ready_i,
    output axi_r_t  [NumHnIoPorts-1:0] io_r_o,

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

  `include "slh_assert.svh"

  localparam build_e Build = BuildHn;

  // Reset
  // The register block and the cluster adapters take rst_ni as it comes,
  // because the APB master and the clusters may start a transfer or grant a
  // credit in the first cycle after reset, two cycles before the synchronized
  // reset releases the rest of the block. The release of rst_ni is synchronous
  // to clk_i, as the interface reset of every port requires.
  logic rst_n;

  slh_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Registers
  cfg_t        cfg;
  slot_table_t shadow_table;
  slot_table_t active_table;
  logic        swap_pending;
  logic        swap_done;
  slot_index_t slot;
  logic        frame_parity;
  logic        init_done;
  logic        snoop_timeout_event;
  logic        compack_miss;
  logic        dram_write_error;
  logic        dram_read_error;

  // Monitor and log sources
  entry_mask_t                  txn_done;
  requester_t  [NumEntries-1:0] txn_requester;
  stamp_t      [NumEntries-1:0] txn_eligible;
  stamp_t                       txn_finish;
  logic                         filter_hit;
  logic                         back_inval;
  logic                         slot_spare;
  logic                         slot_reclaimed;
  snoop_log_t                   snoop_log;
  compack_log_t                 compack_log;
  dram_log_t                    dram_write_log;
  dram_log_t                    dram_read_log;
  logic        [NumClusters-1:0] snoop_sent;

  // Maintenance window
  logic        maint_reg_valid;
  reg_req_t    maint_reg;
  reg_rsp_t    maint_reg_rsp;
  logic        maint_done;
  logic        maint_error;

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
      .snoop_timeout_i   (snoop_timeout_event),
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
      .filter_hit_i      (filter_hit),
      .snoop_sent_i      (snoop_sent),
      .back_inval_i      (back_inval),
      .slot_reclaimed_i  (slot_reclaimed),
      .slot_spare_i      (slot_spare),
      .snoop_log_i       (snoop_log),
      .compack_log_i     (compack_log),
      .dram_write_log_i  (dram_write_log),
      .dram_read_log_i   (dram_read_log)
  );

  // Requester signals, indexed by requester number
  logic         [NumRequesters-1:0] adm_valid;
  adm_req_t     [NumRequesters-1:0] adm_req;
  logic         [NumRequesters-1:0] adm_pop;
  logic         [NumRequesters-1:0] port_rsp_valid;
  home_rsp_t    [NumRequesters-1:0] port_rsp;
  logic         [NumRequesters-1:0] port_dat_valid;
  home_dat_t    [NumRequesters-1:0] port_dat;
  logic         [NumRequesters-1:0] buf_read;
  buf_index_t   [NumRequesters-1:0] buf_index;
  line_t        [NumRequesters-1:0] buf_data;
  line_strb_t   [NumRequesters-1:0] buf_strb;
  logic         [NumRequesters-1:0] buf_superseded;
  logic         [NumRequesters-1:0] compack_valid;
  txn_id_t      [NumRequesters-1:0] compack_txn_id;

  // Snoop channels between the engine and the adapters
  logic         [  NumClusters-1:0] snp_valid;
  home_snp_t    [  NumClusters-1:0] snp;
  logic         [  NumClusters-1:0] srsp_valid;
  cluster_rsp_t [  NumClusters-1:0] srsp;
  logic         [  NumClusters-1:0] sdat_valid;
  cluster_dat_t [  NumClusters-1:0] sdat;

  // Cluster ports
  for (genvar c = 0; c < NumClusters; c++) begin : gen_cluster
    slh_cluster_port #(
        .Cluster(c)
    ) u_cluster_port (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .init_done_i         (init_done),
        .cluster_req_valid_i (cluster_req_valid_i[c]),
        .cluster_req_i       (cluster_req_i[c]),
        .cluster_req_credit_o(cluster_req_credit_o[c]),
        .cluster_rsp_valid_i (cluster_rsp_valid_i[c]),
        .cluster_rsp_i       (cluster_rsp_i[c]),
        .cluster_dat_valid_i (cluster_dat_valid_i[c]),
        .cluster_dat_i       (cluster_dat_i[c]),
        .cluster_dat_credit_o(cluster_dat_credit_o[c]),
        .home_snp_valid_o    (home_snp_valid_o[c]),
        .home_snp_o          (home_snp_o[c]),
        .home_rsp_valid_o    (home_rsp_valid_o[c]),
        .home_rsp_o          (home_rsp_o[c]),
        .home_rsp_credit_i   (home_rsp_credit_i[c]),
        .home_dat_valid_o    (home_dat_valid_o[c]),
        .home_dat_o          (home_dat_o[c]),
        .home_dat_credit_i   (home_dat_credit_i[c]),
        .adm_valid_o         (adm_valid[c]),
        .adm_req_o           (adm_req[c]),
        .adm_pop_i           (adm_pop[c]),
        .port_rsp_valid_i    (port_rsp_valid[c]),
        .port_rsp_i          (port_rsp[c]),
        .port_dat_valid_i    (port_dat_valid[c]),
        .port_dat_i          (port_dat[c]),
        .buf_read_i          (buf_read[c]),
        .buf_index_i         (buf_index[c]),
        .buf_data_o          (buf_data[c]),
        .buf_strb_o          (buf_strb[c]),
        .buf_superseded_o    (buf_superseded[c]),
        .compack_valid_o     (compack_valid[c]),
        .compack_txn_id_o    (compack_txn_id[c]),
        .snp_valid_i         (snp_valid[c]),
        .snp_i               (snp[c]),
        .srsp_valid_o        (srsp_valid[c]),
        .srsp_o              (srsp[c]),
        .sdat_valid_o        (sdat_valid[c]),
        .sdat_o              (sdat[c]),
        .timeout_valid_i     (snoop_timeout_event),
        .timeout_clusters_i  (snoop_log.clusters),
        .timeout_id_i        (snoop_log.id)
    );
  end

  // IO ports
  for (genvar p = 0; p < NumHnIoPorts; p++) begin : gen_io
    localparam int unsigned Requester = FirstHnIoRequester + p;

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
  // The engine inside the back end offers requester 8's head. It has no write
  // data and sends no CompAck.
  assign buf_data[MaintRequester]       = '0;
  assign buf_strb[MaintRequester]       = '0;
  assign buf_superseded[MaintRequester] = 1'b0;
  assign compack_valid[MaintRequester]  = 1'b0;
  assign compack_txn_id[MaintRequester] = '0;

  assign snoop_sent = snp_valid;

  // A late snoop response only ends its quarantine, so nothing reads it here
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [NumClusters-1:0] late_valid;
  snoop_id_t [NumClusters-1:0] late_id;
  /* verilator lint_on UNUSEDSIGNAL */

  // Admission
  entry_mask_t                     entry_busy;
  logic                            alloc_valid;
  entry_t                          alloc_entry;
  logic                            sched_valid;
  adm_t                            sched;
  stamp_t                          now;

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

  // Back end
  logic                         round_valid;
  snp_round_t                   round;
  logic       [NumClusters-1:0] snp_data_valid;
  snp_data_t  [NumClusters-1:0] snp_data;
  logic                         snp_done_valid;
  snp_done_t                    snp_done;

  slh_home_core #(
      .Build        (Build),
      .SlcKib       (SlcKib),
      .FilterEntries(FilterEntries)
  ) u_core (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .maint_rst_ni      (rst_ni),
      .regions_i         (cfg.regions),
      .locked_ways_i     (cfg.locked_ways),
      .snoop_timeout_i   (cfg.snoop_timeout),
      .compack_timeout_i (cfg.compack_timeout),
      .tc_entries_i      (tc_limit),
      .now_i             (now),
      .alloc_valid_i     (alloc_valid),
      .alloc_entry_i     (alloc_entry),
      .sched_valid_i     (sched_valid),
      .sched_i           (sched),
      .entry_busy_o      (entry_busy),
      .init_done_o       (init_done),
      .port_rsp_valid_o  (port_rsp_valid),
      .port_rsp_o        (port_rsp),
      .port_dat_valid_o  (port_dat_valid),
      .port_dat_o        (port_dat),
      .buf_read_o        (buf_read),
      .buf_index_o       (buf_index),
      .buf_data_i        (buf_data),
      .buf_strb_i        (buf_strb),
      .buf_superseded_i  (buf_superseded),
      .compack_valid_i   (compack_valid),
      .compack_txn_id_i  (compack_txn_id),
      .round_valid_o     (round_valid),
      .round_o           (round),
      .snp_data_valid_i  (snp_data_valid),
      .snp_data_i        (snp_data),
      .snp_done_valid_i  (snp_done_valid),
      .snp_done_i        (snp_done),
      .dram_aw_valid_o   (dram_aw_valid_o),
      .dram_aw_ready_i   (dram_aw_ready_i),
      .dram_aw_o         (dram_aw_o),
      .dram_w_valid_o    (dram_w_valid_o),
      .dram_w_ready_i    (dram_w_ready_i),
      .dram_w_o          (dram_w_o),
      .dram_b_valid_i    (dram_b_valid_i),
      .dram_b_ready_o    (dram_b_ready_o),
      .dram_b_i          (dram_b_i),
      .dram_ar_valid_o   (dram_ar_valid_o),
      .dram_ar_ready_i   (dram_ar_ready_i),
      .dram_ar_o         (dram_ar_o),
      .dram_r_valid_i    (dram_r_valid_i),
      .dram_r_ready_o    (dram_r_ready_o),
      .dram_r_i          (dram_r_i),
      .maint_reg_valid_i (maint_reg_valid),
      .maint_reg_i       (maint_reg),
      .maint_reg_o       (maint_reg_rsp),
      .maint_adm_valid_o (adm_valid[MaintRequester]),
      .maint_adm_req_o   (adm_req[MaintRequester]),
      .maint_adm_pop_i   (adm_pop[MaintRequester]),
      .compack_miss_o    (compack_miss),
      .dram_write_error_o(dram_write_error),
      .dram_read_error_o (dram_read_error),
      .maint_done_o      (maint_done),
      .maint_error_o     (maint_error),
      .txn_done_o        (txn_done),
      .txn_requester_o   (txn_requester),
      .txn_eligible_o    (txn_eligible),
      .txn_finish_o      (txn_finish),
      .filter_hit_o      (filter_hit),
      .back_inval_o      (back_inval),
      .compack_log_o     (compack_log),
      .dram_write_log_o  (dram_write_log),
      .dram_read_log_o   (dram_read_log)
  );

  // Snoop engine
  slh_snoop u_snoop (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .round_valid_i     (round_valid),
      .round_i           (round),
      .data_valid_o      (snp_data_valid),
      .data_o            (snp_data),
      .done_valid_o      (snp_done_valid),
      .done_o            (snp_done),
      .snp_valid_o       (snp_valid),
      .snp_o             (snp),
      .srsp_valid_i      (srsp_valid),
      .srsp_i            (srsp),
      .sdat_valid_i      (sdat_valid),
      .sdat_i            (sdat),
      .timeout_i         (cfg.snoop_timeout),
      .timeout_valid_o   (snoop_timeout_event),
      .timeout_clusters_o(snoop_log.clusters),
      .timeout_id_o      (snoop_log.id),
      .timeout_line_o    (snoop_log.line),
      .late_valid_o      (late_valid),
      .late_id_o         (late_id)
  );

  // Checks
  `SLH_ASSERT_KNOWN(irq_known, irq_o, clk_i, rst_n)

endmodule
