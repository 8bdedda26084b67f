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

  slh_top_pkg::cluster_in_t                      cluster_in;
  slh_top_pkg::cluster_out_t                     cluster_out;

  // Snoop channels between the engine and the cluster ports
  logic                      [  NumClusters-1:0] snp_valid;
  home_snp_t                 [  NumClusters-1:0] snp;
  logic                      [  NumClusters-1:0] srsp_valid;
  cluster_rsp_t              [  NumClusters-1:0] srsp;
  logic                      [NumSnoopLanes-1:0] sdat_valid;
  cluster_dat_t              [NumSnoopLanes-1:0] sdat;

  assign cluster_in.snoop_sent = snp_valid;

  // Cluster ports
  // They take rst_ni as it comes, because a cluster may return a credit in the
  // first cycle after reset.
  for (genvar c = 0; c < NumClusters; c++) begin : gen_cluster
    slh_cluster_port #(
        .Cluster(c)
    ) u_cluster_port (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .init_done_i         (cluster_out.init_done),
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
        .adm_valid_o         (cluster_in.adm_valid[c]),
        .adm_req_o           (cluster_in.adm_req[c]),
        .adm_pop_i           (cluster_out.adm_pop[c]),
        .port_rsp_valid_i    (cluster_out.port_rsp_valid[c]),
        .port_rsp_i          (cluster_out.port_rsp[c]),
        .port_dat_valid_i    (cluster_out.port_dat_valid[c]),
        .port_dat_i          (cluster_out.port_dat[c]),
        .buf_read_i          (cluster_out.buf_read[c]),
        .buf_index_i         (cluster_out.buf_index[c]),
        .buf_data_o          (cluster_in.buf_data[c]),
        .buf_strb_o          (cluster_in.buf_strb[c]),
        .buf_superseded_o    (cluster_in.buf_superseded[c]),
        .compack_valid_o     (cluster_in.compack_valid[c]),
        .compack_txn_id_o    (cluster_in.compack_txn_id[c]),
        .snp_valid_i         (snp_valid[c]),
        .snp_i               (snp[c]),
        .srsp_valid_o        (srsp_valid[c]),
        .srsp_o              (srsp[c]),
        .sdat_valid_o        (sdat_valid[c*ClusterSnoopLanes+:ClusterSnoopLanes]),
        .sdat_o              (sdat[c*ClusterSnoopLanes+:ClusterSnoopLanes]),
        .timeout_ids_i       (cluster_in.snoop_timeout_ids[c])
    );
  end

  // A late snoop response only ends its quarantine, so nothing reads it here
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [NumClusters-1:0] late_valid;
  snoop_id_t [NumClusters-1:0] late_id;
  /* verilator lint_on UNUSEDSIGNAL */

  // Snoop engine, on the synchronized reset of the core
  slh_snoop u_snoop (
      .clk_i             (clk_i),
      .rst_ni            (cluster_out.rst_n),
      .round_valid_i     (cluster_out.round_valid),
      .round_i           (cluster_out.round),
      .data_valid_o      (cluster_in.snp_data_valid),
      .data_o            (cluster_in.snp_data),
      .own_done_valid_o  (cluster_in.own_done_valid),
      .own_done_o        (cluster_in.own_done),
      .bi_done_valid_o   (cluster_in.bi_done_valid),
      .bi_done_o         (cluster_in.bi_done),
      .snp_valid_o       (snp_valid),
      .snp_o             (snp),
      .srsp_valid_i      (srsp_valid),
      .srsp_i            (srsp),
      .sdat_valid_i      (sdat_valid),
      .sdat_i            (sdat),
      .timeout_i         (cluster_out.snoop_timeout),
      .timeout_ids_o     (cluster_in.snoop_timeout_ids),
      .timeout_valid_o   (cluster_in.snoop_timeout_valid),
      .timeout_clusters_o(cluster_in.snoop_log.clusters),
      .timeout_id_o      (cluster_in.snoop_log.id),
      .timeout_line_o    (cluster_in.snoop_log.line),
      .late_valid_o      (late_valid),
      .late_id_o         (late_id)
  );

  slh_home_core #(
      .Build        (Build),
      .SlcKib       (SlcKib),
      .FilterEntries(FilterEntries)
  ) u_core (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cluster_i      (cluster_in),
      .cluster_o      (cluster_out),
      .io_aw_valid_i  (io_aw_valid_i),
      .io_aw_ready_o  (io_aw_ready_o),
      .io_aw_i        (io_aw_i),
      .io_w_valid_i   (io_w_valid_i),
      .io_w_ready_o   (io_w_ready_o),
      .io_w_i         (io_w_i),
      .io_b_valid_o   (io_b_valid_o),
      .io_b_ready_i   (io_b_ready_i),
      .io_b_o         (io_b_o),
      .io_ar_valid_i  (io_ar_valid_i),
      .io_ar_ready_o  (io_ar_ready_o),
      .io_ar_i        (io_ar_i),
      .io_r_valid_o   (io_r_valid_o),
      .io_r_ready_i   (io_r_ready_i),
      .io_r_o         (io_r_o),
      .dram_aw_valid_o(dram_aw_valid_o),
      .dram_aw_ready_i(dram_aw_ready_i),
      .dram_aw_o      (dram_aw_o),
      .dram_w_valid_o (dram_w_valid_o),
      .dram_w_ready_i (dram_w_ready_i),
      .dram_w_o       (dram_w_o),
      .dram_b_valid_i (dram_b_valid_i),
      .dram_b_ready_o (dram_b_ready_o),
      .dram_b_i       (dram_b_i),
      .dram_ar_valid_o(dram_ar_valid_o),
      .dram_ar_ready_i(dram_ar_ready_i),
      .dram_ar_o      (dram_ar_o),
      .dram_r_valid_i (dram_r_valid_i),
      .dram_r_ready_o (dram_r_ready_o),
      .dram_r_i       (dram_r_i),
      .apb_psel_i     (apb_psel_i),
      .apb_penable_i  (apb_penable_i),
      .apb_pwrite_i   (apb_pwrite_i),
      .apb_paddr_i    (apb_paddr_i),
      .apb_pwdata_i   (apb_pwdata_i),
      .apb_pstrb_i    (apb_pstrb_i),
      .apb_pprot_i    (apb_pprot_i),
      .apb_prdata_o   (apb_prdata_o),
      .apb_pready_o   (apb_pready_o),
      .apb_pslverr_o  (apb_pslverr_o),
      .irq_o          (irq_o)
  );

  // Checks
  `SLH_ASSERT_KNOWN(cluster_outputs_known, {cluster_req_credit_o, cluster_dat_credit_o,
                                            home_snp_valid_o, home_rsp_valid_o, home_dat_valid_o},
                    clk_i, cluster_out.rst_n)

endmodule
