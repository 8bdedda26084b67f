// Back end shared by the hn and pool builds
//
// An admitted request, its region already looked up, goes straight into the
// tracker, which runs it against the lookup pipeline, the SLC data banks and the
// memory port. The top keeps its own port adapters, scheduler, region lookup and
// registers, and the hn top attaches the snoop engine to the round channels. The
// maintenance engine sits here too, because it walks the SLC tags through the
// lookup pipeline.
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
    // Top reset as it comes, for the maintenance engine and its registers
    input logic maint_rst_ni,

    // Configuration
    input region_cfg_t   [NumRegions-1:0] regions_i,
    input slc_way_mask_t                  locked_ways_i,
    input logic          [           7:0] snoop_timeout_i,
    input logic          [           7:0] compack_timeout_i,
    input tc_limit_t     [ NumClusters-1:0] tc_entries_i,

    // Scheduler
    input  stamp_t      now_i,
    input  logic        alloc_valid_i,
    input  entry_t      alloc_entry_i,
    input  logic        sched_valid_i,
    input  adm_t        sched_i,
    output entry_mask_t entry_busy_o,
    output logic        init_done_o,

    // Requester ports
    output logic       [NumRequesters-1:0] port_rsp_valid_o,
    output home_rsp_t  [NumRequesters-1:0] port_rsp_o,
    output logic       [NumRequesters-1:0] port_dat_valid_o,
    output home_dat_t  [NumRequesters-1:0] port_dat_o,
    output logic       [NumRequesters-1:0] buf_read_o,
    output buf_index_t [NumRequesters-1:0] buf_index_o,
    input  line_t      [NumRequesters-1:0] buf_data_i,
    input  line_strb_t [NumRequesters-1:0] buf_strb_i,
    input  logic       [NumRequesters-1:0] buf_superseded_i,
    input  logic       [NumRequesters-1:0] compack_valid_i,
    input  txn_id_t    [NumRequesters-1:0] compack_txn_id_i,

    // Snoop rounds
    output logic                         round_valid_o,
    output snp_round_t                   round_o,
    input  logic       [NumClusters-1:0] snp_data_valid_i,
    input  snp_data_t  [NumClusters-1:0] snp_data_i,
    input  logic                         snp_done_valid_i,
    input  snp_done_t                    snp_done_i,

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

    // Maintenance engine: register window and admission of requester 8
    input  logic     maint_reg_valid_i,
    input  reg_req_t maint_reg_i,
    output reg_rsp_t maint_reg_o,
    output logic     maint_adm_valid_o,
    output adm_req_t maint_adm_req_o,
    input  logic     maint_adm_pop_i,

    // Status events
    output logic compack_miss_o,
    output logic dram_write_error_o,
    output logic dram_read_error_o,
    output logic maint_done_o,
    output logic maint_error_o,

    // Monitor and log sources
    output entry_mask_t                  txn_done_o,
    output requester_t  [NumEntries-1:0] txn_requester_o,
    output stamp_t      [NumEntries-1:0] txn_eligible_o,
    output stamp_t                       txn_finish_o,
    output logic                         filter_hit_o,
    output logic                         back_inval_o,
    output compack_log_t                 compack_log_o,
    output dram_log_t                    dram_write_log_o,
    output dram_log_t                    dram_read_log_o
);

  localparam int unsigned VictimDepth = 4;

  // The monitors count snoops at the cluster channels, where a quarantined
  // target gets none, so the tracker's count of round targets has no reader.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [           2:0] snoops_sent;
  /* verilator lint_on UNUSEDSIGNAL */

  // Requesters that reach a time-critical region, for the term checks
  requester_mask_t              urgent_hosts;

  always_comb begin
    urgent_hosts = '0;
    for (int i = 0; i < NumRegions; i++) begin
      if (regions_i[i].enable && regions_i[i].time_critical) begin
        urgent_hosts |= regions_i[i].host_mask;
      end
    end
  end

  // TC_ENTRIES for the term checks. A lowered field keeps its old value until
  // the tracker is empty, because transactions admitted under the old value
  // can still be in flight.
  tc_limit_t [NumClusters-1:0] tc_checked_q;
  tc_limit_t [NumClusters-1:0] tc_checked;

  always_comb begin
    for (int c = 0; c < NumClusters; c++) begin
      tc_checked[c] = (tc_entries_i[c] > tc_checked_q[c]) ? tc_entries_i[c] : tc_checked_q[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tc_checked_q <= {NumClusters{TcLimitReset}};
    end else if (entry_busy_o == '0) begin
      tc_checked_q <= tc_entries_i;
    end else begin
      tc_checked_q <= tc_checked;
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
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .snoop_timeout_i    (snoop_timeout_i),
      .compack_timeout_i  (compack_timeout_i),
      .urgent_hosts_i     (urgent_hosts),
      .tc_entries_i       (tc_checked),
      .now_i              (now_i),
      .alloc_valid_i      (alloc_valid_i),
      .alloc_entry_i      (alloc_entry_i),
      .adm_valid_i        (sched_valid_i),
      .adm_i              (sched_i),
      .entry_busy_o       (entry_busy_o),
      .port_rsp_valid_o   (port_rsp_valid_o),
      .port_rsp_o         (port_rsp_o),
      .port_dat_valid_o   (port_dat_valid_o),
      .port_dat_o         (port_dat_o),
      .buf_read_o         (buf_read_o),
      .buf_index_o        (buf_index_o),
      .buf_data_i         (buf_data_i),
      .buf_strb_i         (buf_strb_i),
      .buf_superseded_i   (buf_superseded_i),
      .compack_valid_i    (compack_valid_i),
      .compack_txn_id_i   (compack_txn_id_i),
      .round_valid_o      (round_valid_o),
      .round_o            (round_o),
      .snp_data_valid_i   (snp_data_valid_i),
      .snp_data_i         (snp_data_i),
      .snp_done_valid_i   (snp_done_valid_i),
      .snp_done_i         (snp_done_i),
      .lookup_req_valid_o (lookup_req_valid),
      .lookup_req_o       (lookup_req),
      .lookup_req_ready_i (lookup_req_ready),
      .lookup_rsp_valid_i (lookup_rsp_valid),
      .lookup_rsp_i       (lookup_rsp),
      .pin_valid_o        (pin_valid),
      .pin_line_o         (pin_line),
      .pin_way_o          (pin_way),
      .bi_pin_valid_o     (bi_pin_valid),
      .bi_pin_line_o      (bi_pin_line),
      .bi_pin_way_o       (bi_pin_way),
      .waiting_o          (waiting),
      .entry_line_o       (entry_line),
      .slc_req_valid_o    (slc_req_valid),
      .slc_req_o          (slc_req),
      .slc_req_ready_i    (slc_req_ready),
      .slc_rsp_valid_i    (slc_rsp_valid),
      .slc_rsp_i          (slc_rsp),
      .mem_rd_valid_o     (mem_rd_valid),
      .mem_rd_o           (mem_rd),
      .mem_rd_data_valid_i(mem_rd_data_valid),
      .mem_rd_data_i      (mem_rd_data),
      .mem_queue_line_valid_i(mem_queue_line_valid),
      .mem_queue_line_i   (mem_queue_line),
      .mem_wr_valid_o     (mem_wr_valid),
      .mem_wr_o           (mem_wr),
      .mem_wr_ready_i     (mem_wr_ready),
      .mem_wr_done_valid_i(mem_wr_done_valid),
      .mem_wr_done_i      (mem_wr_done),
      .victim_valid_i     (victim_valid),
      .victim_ready_i     (victim_ready),
      .txn_done_o         (txn_done_o),
      .txn_requester_o    (txn_requester_o),
      .txn_eligible_o     (txn_eligible_o),
      .txn_finish_o       (txn_finish_o),
      .filter_hit_o       (filter_hit_o),
      .snoops_sent_o      (snoops_sent),
      .back_inval_o       (back_inval_o),
      .compack_miss_o     (compack_miss_o),
      .compack_log_o      (compack_log_o)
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
      .rst_ni        (rst_ni),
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
      .locked_ways_i (locked_ways_i),
      .walk_req_i    (walk_req),
      .walk_set_i    (walk_set),
      .walk_ready_o  (walk_ready),
      .walk_valid_o  (walk_valid),
      .walk_set_o    (walk_tags),
      .init_done_o   (init_done_o)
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
      .rst_ni             (rst_ni),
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
      .rst_ni             (rst_ni),
      .rd_valid_i         (mem_rd_valid),
      .rd_i               (mem_rd),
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
      .write_error_o      (dram_write_error_o),
      .write_error_line_o (dram_write_log_o.line),
      .write_error_resp_o (dram_write_log_o.resp),
      .read_error_o       (dram_read_error_o),
      .read_error_line_o  (dram_read_log_o.line),
      .read_error_resp_o  (dram_read_log_o.resp)
  );

  // Maintenance engine
  // Only clean to physical storage asks for its write response, and the
  // engine keeps one line operation per line, so the line names the row.
  logic maint_write_done;

  assign maint_write_done = mem_wr_done_valid &&
      (txn_requester_o[mem_wr_done.entry] == requester_t'(MaintRequester));

  slh_maint #(
      .Build (Build),
      .SlcKib(SlcKib)
  ) u_maint (
      .clk_i             (clk_i),
      .rst_ni            (maint_rst_ni),
      .reg_valid_i       (maint_reg_valid_i),
      .reg_i             (maint_reg_i),
      .reg_o             (maint_reg_o),
      .done_o            (maint_done_o),
      .error_o           (maint_error_o),
      .regions_i         (regions_i),
      .init_done_i       (init_done_o),
      .adm_valid_o       (maint_adm_valid_o),
      .adm_req_o         (maint_adm_req_o),
      .adm_pop_i         (maint_adm_pop_i),
      .rsp_valid_i       (port_rsp_valid_o[MaintRequester]),
      .rsp_i             (port_rsp_o[MaintRequester]),
      .write_done_valid_i(maint_write_done),
      .write_done_line_i (mem_wr_done.line),
      .write_done_err_i  (mem_wr_done.err),
      .walk_req_o        (walk_req),
      .walk_set_o        (walk_set),
      .walk_ready_i      (walk_ready),
      .walk_valid_i      (walk_valid),
      .walk_set_i        (walk_tags)
  );

  // Checks
  `SLH_ASSERT(nothing_admitted_before_init, !init_done_o |-> !alloc_valid_i, clk_i, rst_ni)
  `SLH_ASSERT(maintenance_gets_no_data,
              !port_dat_valid_o[MaintRequester] && !buf_read_o[MaintRequester], clk_i, rst_ni)

endmodule
