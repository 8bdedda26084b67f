// One tracker entry
//
// An entry holds one admitted transaction from allocation to retirement. After
// its line is released it reads the port buffer if the class has write data,
// passes the lookup, and then runs its own snoop round, back-invalidation,
// SLC and DRAM accesses and the response side by side, each tracked by its own
// pending bit. The line is handed on once the response and CompAck are done,
// while SLC writes owed for it keep the entry on the chain and wait for the
// writes of the entries ahead, and the entry retires when nothing is left. We
// keep the record, the phase and the lookup answer here, and each kind of work
// in a submodule of its own.
`include "slh_assert.svh"

module slh_tracker_entry
  import slh_pkg::*;
  import slh_core_pkg::*;
  import slh_tracker_pkg::*;
#(
    parameter build_e      Build = BuildHn,
    parameter int unsigned Index = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            [7:0] snoop_timeout_i,
    input logic            [7:0] compack_timeout_i,
    input requester_mask_t       urgent_hosts_i,
    input tc_entries_t           tc_entries_i,

    // Allocation and the admitted record
    input logic   alloc_i,
    input logic   adm_valid_i,
    input adm_t   adm_i,
    input stamp_t now_i,

    // Same-line chain
    input  logic       released_i,
    input  logic       clear_i,
    input  logic       bi_released_i,
    input  logic       bi_urgent_i,
    input  logic       bi_inherit_i,
    input  seen_t      seen_i,
    input  logic       queue_late_i,
    input  logic       contract_broken_i,
    output logic       broken_o,
    output op_e        op_o,
    output logic       busy_o,
    output logic       own_claim_o,
    output logic       hold_o,
    output line_addr_t line_o,
    output logic       passed_o,
    output logic       bi_claim_o,
    output line_addr_t bi_line_o,
    output logic       sv_claim_o,
    output line_addr_t sv_line_o,

    // Line passed along the chain over the port buffer bus
    input  logic  pass_src_valid_i,
    input  logic  pass_src_bi_i,
    input  logic  successor_i,
    input  logic  pass_taken_i,
    input  logic  pass_poison_i,
    input  logic  pass_void_i,
    input  logic  pass_line_bi_i,
    output logic  pass_avail_o,
    output logic  pass_poison_o,
    output logic  pass_void_o,
    output line_t pass_line_o,
    output logic  buf_pass_o,
    input  logic  bi_take_valid_i,
    input  logic  bi_waited_i,
    input  logic  bi_pass_taken_i,
    output logic  bi_pass_avail_o,

    // Pins for victim choice
    output logic     pin_valid_o,
    output slc_way_t pin_way_o,
    output logic     bi_pin_valid_o,
    output slc_way_t bi_pin_way_o,

    // Port buffer read. Data comes on the shared bus the cycle after the grant.
    output logic       buf_req_o,
    output requester_t requester_o,
    output buf_index_t buf_index_o,
    input  logic       buf_grant_i,
    input  line_t      buf_data_i,
    input  line_strb_t buf_strb_i,
    input  logic       buf_superseded_i,

    // Lookup pipeline
    output logic        lookup_req_o,
    output lookup_req_t lookup_o,
    input  logic        lookup_grant_i,
    input  logic        lookup_rsp_valid_i,
    input  lookup_rsp_t lookup_rsp_i,

    // Snoop engine
    output logic                           round_req_o,
    output snp_round_t                     round_o,
    input  logic                           round_grant_i,
    output logic                           bi_round_req_o,
    output snp_round_t                     bi_round_o,
    input  logic                           bi_round_grant_i,
    input  logic       [NumSnoopLanes-1:0] snp_data_valid_i,
    input  snp_data_t  [NumSnoopLanes-1:0] snp_data_i,
    input  logic                           own_done_valid_i,
    input  snp_done_t                      own_done_i,
    input  logic                           bi_done_valid_i,
    input  snp_done_t                      bi_done_i,

    // SLC data
    output logic          slc_req_o,
    output slc_data_req_t slc_o,
    input  logic          slc_grant_i,
    input  logic          slc_rsp_valid_i,
    input  slc_data_rsp_t slc_rsp_i,

    // Memory port
    output logic            mem_rd_valid_o,
    output mem_read_t       mem_rd_o,
    input  logic            mem_rd_data_valid_i,
    input  mem_read_data_t  mem_rd_data_i,
    input  logic            mem_rd_late_i,
    input  logic            mem_queue_valid_i,
    input  mem_queue_line_t mem_queue_line_i,
    output logic            mem_wr_req_o,
    output mem_write_t      mem_wr_o,
    input  logic            mem_wr_grant_i,
    input  logic            persist_done_i,
    input  logic            persist_error_i,

    // Responses to the requester port
    output logic      rsp_req_o,
    output home_rsp_t rsp_o,
    input  logic      rsp_grant_i,
    output logic      dat_req_o,
    output logic      dat_first_o,
    output home_dat_t dat_o,
    input  logic      dat_grant_i,

    // CompAck from the requester port
    input logic    compack_valid_i,
    input txn_id_t compack_txn_id_i,

    // Events
    output logic   done_o,
    output stamp_t eligible_stamp_o,
    output logic   eligible_wrapped_o,
    output logic   compack_miss_o
);

  localparam entry_t ThisEntry = entry_t'(Index);

  typedef enum logic [2:0] {
    PhaseFree      = 3'd0,
    PhaseAllocated = 3'd1,
    PhaseQueued    = 3'd2,
    PhaseLookup    = 3'd3,
    PhaseRun       = 3'd4
  } phase_e;

  // Transaction record
  phase_e                           phase_q;
  requester_t                       requester_q;
  op_e                              op_q;
  line_addr_t                       line_q;
  txn_id_t                          txn_id_q;
  buf_index_t                       buf_index_q;
  region_attr_t                     region_q;
  stamp_t                           stamp_q;
  logic                             own_claim_q;
  logic                             hold_q;

  // Port buffer
  logic                             buf_need_q;
  logic                             buf_capture_q;
  logic                             superseded_q;
  logic                             full_line_q;

  // Line buffers
  line_t                            data;
  line_t                            alt;
  line_strb_t                       wmask;
  line_t                            write_data;
  logic                             base_full;

  // Lookup result
  logic                             lookup_busy_q;
  lookup_kind_e                     lookup_kind_q;
  lookup_rsp_t                      result_q;

  // Own snoop round and reads
  logic                             round_busy;
  logic                             snoop_line;
  logic                             snoop_dirty;
  cluster_mask_t                    snoop_late;
  cluster_mask_t                    snoop_kept;
  logic                             sv_claim;
  line_addr_t                       sv_line;
  logic                             dram_busy;
  logic                             dram_err;
  logic                             round_settled;
  logic                             read_settled;
  logic                             dram_settled;

  // Back-invalidation
  logic                             bi_claim;
  line_addr_t                       bi_line;
  logic                             bi_round_busy;
  logic                             bi_lookup_need;
  logic                             bi_write_need_q;
  logic                             bi_write_slc_q;
  logic                             bi_pin_q;
  slc_way_t                         bi_way_q;
  logic                             bi_whole;
  logic                             bi_open;

  // Shared resource requests
  logic                             want_victim_read;
  logic                             want_slc_read;
  logic                             want_bi_slc;
  logic                             want_own_slc;
  logic                             want_bi_mem;
  logic                             want_own_mem;
  logic                             want_persist_mem;
  logic                             pick_access;
  logic                             bi_lookup_taken;
  logic                             bi_write_taken;
  logic                             rewrite_taken;
  logic                             drop_taken;
  logic                             own_write_taken;
  logic                             persist_taken;

  // Decision and follow-up work
  logic                             resolved;
  logic                             write_need;
  logic                             write_slc;
  line_strb_t                       write_strb;
  logic                             write_merge;
  logic                             persist_need;
  logic                             persist_wait;
  logic                             persist_barrier;
  logic                             drop_need;
  logic                             rewrite_need;
  cluster_mask_t                    rewrite_presence;
  logic                             rewrite_owner_valid;
  cluster_t                         rewrite_owner;
  logic                             decide_rewrite;
  logic                             decide_write_whole;
  logic                             decide_data;
  cache_state_e                     decide_state;
  resp_err_e                        decide_err;

  // Response
  logic                             responded;
  logic                             compack_need;
  cache_state_e                     rsp_state;
  logic                             last_response;

  // Incoming events for this entry
  logic                             adm_error;
  logic                             rsp_here;
  logic                             rsp_access;
  logic                             rsp_retry;
  logic                             rsp_rewrite;
  logic                             rsp_dirty;
  logic                             done_bi;
  logic                             slc_rsp_here;
  logic                             dram_beat_here;
  logic                             queue_line_here;
  logic          [BeatsPerLine-1:0] snoop_beat_now;
  logic                             snoop_whole;
  logic          [BeatsPerLine-1:0] bi_beat_now;

  assign adm_error = !adm_i.region.hit || !adm_i.region.host_ok || (adm_i.req.op == OpIllegal);
  assign rsp_here = lookup_rsp_valid_i && lookup_busy_q;
  assign rsp_access = rsp_here && (lookup_kind_q == LookupAccess) && !lookup_rsp_i.retry;
  assign rsp_retry = rsp_here && lookup_rsp_i.retry;

  // Sent back behind a back-invalidation, the entry starts its terms again
  logic restart;

  assign restart = rsp_retry && (lookup_kind_q == LookupAccess);
  assign rsp_rewrite = rsp_here && (lookup_kind_q == LookupFilterRewrite) && !lookup_rsp_i.retry;
  assign rsp_dirty = rsp_here && (lookup_kind_q == LookupSlcDirty);
  assign done_bi = bi_done_valid_i && bi_round_busy;

  // Line passing. An entry that has settled offers its line, and the entry
  // right behind takes it over the port buffer bus before it is released.
  // The taker then reads neither the SLC nor DRAM, except that an SLC clean
  // still copies the SLC's own dirty line. Its own snoop data still wins on
  // every beat, and a poisoned line counts as a failed DRAM read. An
  // entry sent back behind a back-invalidation keeps the line it took, which
  // is still the newest unless the back-invalidation passes another, or an
  // empty pass after a late answer, which leaves the entry with no line.
  logic pass_req;
  logic pass_grant;
  logic pass_capture_q;
  logic pass_have_q;
  logic pass_poison_q;
  logic pass_expected;
  logic pass_settled;
  logic line_out_q;
  logic line_poison_q;
  logic wrote_q;
  logic passed_on_q;
  logic line_err;
  logic bi_take_req;
  logic bi_take_capture;
  logic bi_pass_poison;
  logic bi_pass_void;

  assign pass_req = hold_q && pass_src_valid_i && (!pass_have_q || pass_src_bi_i) &&
      !pass_capture_q;
  assign pass_grant = pass_req && buf_grant_i;
  assign pass_expected = pass_have_q || pass_capture_q;
  assign pass_settled = !pass_capture_q;
  assign line_err = dram_err || pass_poison_q;

  // Settling: every source that can decide the outcome has answered
  logic settle;
  logic timed_out;
  logic base_whole;

  assign timed_out = snoop_late != '0;
  assign settle = (phase_q == PhaseRun) && own_claim_q && !resolved && round_settled &&
      read_settled && dram_settled && pass_settled;
  assign base_whole = base_full && !line_err;

  // Work still owed on the own line
  logic hold_work;
  logic slc_write_owed;
  logic hand_over;
  logic finish_line;
  logic retire;

  // A clean to physical storage hands the line on once its copy is in the
  // write queue, and only its response waits for the DRAM write response.
  // Write-queue writes still hold the line, because a successor's DRAM read is
  // issued with its lookup answer and must find them in the queue.
  assign hold_work = !resolved || (!responded && !persist_wait) || compack_need ||
      (write_need && !write_slc) || persist_need || drop_need || rewrite_need ||
      !round_settled || !read_settled || (lookup_busy_q && (lookup_kind_q != LookupSlcDirty)) ||
      (pass_avail_o && successor_i);
  assign slc_write_owed = write_need && write_slc;
  assign hand_over = hold_q && (phase_q == PhaseRun) && !hold_work;
  assign finish_line = own_claim_q && (phase_q == PhaseRun) && !hold_work && !slc_write_owed;
  assign retire = (phase_q == PhaseRun) && !own_claim_q && !hold_work && !slc_write_owed &&
      !pass_capture_q &&
      !bi_claim && !sv_claim && !dram_busy && !lookup_busy_q && !persist_wait;

  // What the entry wants from the shared ports
  logic access_ready;

  assign buf_req_o = pass_req || bi_take_req ||
      ((phase_q == PhaseQueued) && released_i && buf_need_q && !buf_capture_q);
  assign buf_pass_o = pass_req || bi_take_req;
  assign access_ready = (phase_q == PhaseQueued) && released_i && !buf_need_q && !buf_capture_q;

  assign want_bi_slc = (phase_q == PhaseRun) && bi_write_need_q && bi_write_slc_q;
  assign want_own_slc = (phase_q == PhaseRun) && clear_i && write_need && write_slc && !sv_claim;
  assign want_bi_mem = (phase_q == PhaseRun) && bi_write_need_q && !bi_write_slc_q;
  assign want_own_mem = (phase_q == PhaseRun) && clear_i && write_need && !write_slc;
  // The copy of a clean to physical storage goes to the write queue in the
  // same cycles as its SLC write, from the same buffer
  assign want_persist_mem = (phase_q == PhaseRun) && clear_i && persist_need;

  // Requests to the lookup, SLC data and memory write ports
  slh_tracker_entry_requests #(
      .Index(Index)
  ) u_requests (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .run_i                (phase_q == PhaseRun),
      .access_ready_i       (access_ready),
      .lookup_busy_i        (lookup_busy_q),
      .bi_lookup_need_i     (bi_lookup_need),
      .bi_claim_i           (bi_claim),
      .rewrite_need_i       (rewrite_need),
      .drop_need_i          (drop_need),
      .rewrite_dirty_i      (write_slc),
      .write_need_i         (write_need),
      .victim_read_i        (want_victim_read),
      .slc_read_i           (want_slc_read),
      .bi_slc_i             (want_bi_slc),
      .own_slc_i            (want_own_slc),
      .bi_mem_i             (want_bi_mem),
      .own_mem_i            (want_own_mem),
      .persist_mem_i        (want_persist_mem),
      .persist_barrier_i    (persist_barrier),
      .requester_i          (requester_q),
      .op_i                 (op_q),
      .line_i               (line_q),
      .full_line_i          (full_line_q),
      .superseded_i         (superseded_q),
      .shareable_i          (region_q.shareable),
      .time_critical_i      (region_q.time_critical),
      .way_mask_i           (region_q.way_mask),
      .passed_line_i        (pass_expected),
      .rewrite_presence_i   (rewrite_presence),
      .rewrite_owner_valid_i(rewrite_owner_valid),
      .rewrite_owner_i      (rewrite_owner),
      .slc_way_i            (result_q.slc_way),
      .victim_line_i        (sv_line),
      .bi_line_i            (bi_line),
      .bi_way_i             (bi_way_q),
      .alt_i                (alt),
      .write_data_i         (write_data),
      .write_strb_i         (write_strb),
      .lookup_req_o         (lookup_req_o),
      .lookup_o             (lookup_o),
      .lookup_grant_i       (lookup_grant_i),
      .pick_access_o        (pick_access),
      .slc_req_o            (slc_req_o),
      .slc_o                (slc_o),
      .slc_grant_i          (slc_grant_i),
      .mem_wr_req_o         (mem_wr_req_o),
      .mem_wr_o             (mem_wr_o),
      .mem_wr_grant_i       (mem_wr_grant_i),
      .bi_lookup_taken_o    (bi_lookup_taken),
      .rewrite_taken_o      (rewrite_taken),
      .drop_taken_o         (drop_taken),
      .bi_write_taken_o     (bi_write_taken),
      .own_write_taken_o    (own_write_taken),
      .persist_taken_o      (persist_taken)
  );

  // Outcome, once every source has answered
  slh_tracker_entry_outcome u_outcome (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .adm_valid_i          (adm_valid_i),
      .adm_error_i          (adm_error),
      .settle_i             (settle),
      .op_i                 (op_q),
      .result_i             (result_q),
      .superseded_i         (superseded_q),
      .full_line_i          (full_line_q),
      .wmask_i              (wmask),
      .snoop_line_i         (snoop_line),
      .snoop_dirty_i        (snoop_dirty),
      .snoop_late_i         (snoop_late),
      .snoop_kept_i         (snoop_kept),
      .base_whole_i         (base_whole),
      .dram_err_i           (line_err),
      .write_taken_i        (own_write_taken),
      .persist_taken_i      (persist_taken),
      .persist_done_i       (persist_done_i),
      .rewrite_taken_i      (rewrite_taken),
      .drop_taken_i         (drop_taken),
      .rewrite_retry_i      (rsp_retry && (lookup_kind_q == LookupFilterRewrite)),
      .drop_retry_i         (rsp_retry && (lookup_kind_q == LookupSlcDrop)),
      .resolved_o           (resolved),
      .write_need_o         (write_need),
      .write_slc_o          (write_slc),
      .write_strb_o         (write_strb),
      .write_merge_o        (write_merge),
      .persist_need_o       (persist_need),
      .persist_wait_o       (persist_wait),
      .persist_barrier_o    (persist_barrier),
      .drop_need_o          (drop_need),
      .rewrite_need_o       (rewrite_need),
      .rewrite_presence_o   (rewrite_presence),
      .rewrite_owner_valid_o(rewrite_owner_valid),
      .rewrite_owner_o      (rewrite_owner),
      .rewrite_o            (decide_rewrite),
      .write_whole_o        (decide_write_whole),
      .with_data_o          (decide_data),
      .state_o              (decide_state),
      .err_o                (decide_err)
  );

  // Response once the outcome is known and any DRAM copy is answered
  logic response_ready;

  assign response_ready = (phase_q == PhaseRun) && resolved && !persist_need && !persist_wait;

  // DRAM read, straight from the lookup answer
  assign mem_rd_valid_o = rsp_access && lookup_rsp_i.dram_read && !pass_expected;
  assign mem_rd_o = '{entry: ThisEntry, line: line_q, time_critical: region_q.time_critical};

  // Response and CompAck
  slh_tracker_entry_response u_response (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .compack_timeout_i(compack_timeout_i),
      .adm_valid_i      (adm_valid_i),
      .adm_err_i        (!adm_i.region.hit ? ErrDecode : ErrNonData),
      .adm_compack_i    (takes_compack(Build, adm_i.req.op, adm_i.requester)),
      .settle_i         (settle),
      .with_data_i      (decide_data),
      .state_i          (decide_state),
      .err_i            (decide_err),
      .persist_error_i  (persist_done_i && persist_error_i),
      .ready_i          (response_ready),
      .txn_id_i         (txn_id_q),
      .data_i           (data),
      .rsp_req_o        (rsp_req_o),
      .rsp_o            (rsp_o),
      .rsp_grant_i      (rsp_grant_i),
      .dat_req_o        (dat_req_o),
      .dat_first_o      (dat_first_o),
      .dat_o            (dat_o),
      .dat_grant_i      (dat_grant_i),
      .compack_valid_i  (compack_valid_i),
      .compack_txn_id_i (compack_txn_id_i),
      .last_o           (last_response),
      .responded_o      (responded),
      .compack_need_o   (compack_need),
      .state_o          (rsp_state),
      .compack_miss_o   (compack_miss_o)
  );

  // Admission, chain and lookup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhaseFree;
      requester_q <= '0;
      op_q <= OpIllegal;
      line_q <= '0;
      txn_id_q <= '0;
      buf_index_q <= '0;
      region_q <= '0;
      stamp_q <= '0;
      own_claim_q <= 1'b0;
      hold_q <= 1'b0;
      buf_need_q <= 1'b0;
      buf_capture_q <= 1'b0;
      superseded_q <= 1'b0;
      full_line_q <= 1'b0;
      lookup_busy_q <= 1'b0;
      lookup_kind_q <= LookupAccess;
      result_q <= '0;
    end else begin
      if (alloc_i) begin
        phase_q <= PhaseAllocated;
      end

      if (adm_valid_i) begin
        requester_q <= adm_i.requester;
        op_q <= adm_i.req.op;
        line_q <= adm_i.req.line;
        txn_id_q <= adm_i.req.txn_id;
        buf_index_q <= adm_i.req.buf_index;
        region_q <= adm_i.region;
        stamp_q <= adm_i.eligible_stamp;
        superseded_q <= 1'b0;
        full_line_q <= 1'b0;
        result_q <= '0;
        if (adm_error) begin
          phase_q <= PhaseRun;
          own_claim_q <= 1'b0;
          hold_q <= 1'b0;
          buf_need_q <= 1'b0;
        end else begin
          phase_q <= PhaseQueued;
          own_claim_q <= 1'b1;
          hold_q <= 1'b1;
          buf_need_q <= takes_buffer(adm_i.req.op);
        end
      end

      // Port buffer, read after release so a crossing snoop can still find it
      buf_capture_q <= buf_req_o && buf_grant_i && !buf_pass_o;
      if (buf_req_o && buf_grant_i && !buf_pass_o) begin
        buf_need_q <= 1'b0;
      end
      if (buf_capture_q) begin
        superseded_q <= buf_superseded_i && is_write_back(op_q);
        full_line_q  <= is_write_back(op_q) || (buf_strb_i == '1);
      end

      if (lookup_req_o && lookup_grant_i) begin
        lookup_busy_q <= 1'b1;
        lookup_kind_q <= lookup_o.kind;
        if (pick_access) begin
          phase_q <= PhaseLookup;
        end
      end

      if (rsp_here) begin
        lookup_busy_q <= 1'b0;
        if (lookup_kind_q == LookupAccess) begin
          if (lookup_rsp_i.retry) begin
            phase_q <= PhaseQueued;
          end else begin
            phase_q  <= PhaseRun;
            result_q <= lookup_rsp_i;
          end
        end
      end

      if (hand_over) begin
        hold_q <= 1'b0;
      end
      if (finish_line) begin
        own_claim_q <= 1'b0;
      end

      if (retire) begin
        phase_q <= PhaseFree;
      end
    end
  end

  // Line buffers
  slh_tracker_entry_data #(
      .Index(Index)
  ) u_data (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .adm_valid_i     (adm_valid_i),
      .capture_i       (buf_capture_q),
      .pass_i          (pass_capture_q),
      .pass_poison_i   (pass_poison_i),
      .pass_void_i     (pass_void_i),
      .bi_take_i       (bi_take_capture),
      .bi_open_i       (bi_open),
      .write_back_i    (is_write_back(op_q)),
      .buf_data_i      (buf_data_i),
      .buf_strb_i      (buf_strb_i),
      .snp_data_valid_i(snp_data_valid_i),
      .snp_data_i      (snp_data_i),
      .slc_valid_i     (slc_rsp_here),
      .slc_data_i      (slc_rsp_i.data),
      .dram_valid_i    (dram_beat_here),
      .dram_beat_i     (mem_rd_data_i.beat),
      .dram_data_i     (mem_rd_data_i.data),
      .dram_ok_i       (mem_rd_data_i.err == ErrOkay),
      .queue_valid_i   (queue_line_here),
      .queue_data_i    (mem_queue_line_i.data),
      .merge_i         (write_merge),
      .data_o          (data),
      .alt_o           (alt),
      .wmask_o         (wmask),
      .write_data_o    (write_data),
      .base_full_o     (base_full),
      .snoop_beat_o    (snoop_beat_now),
      .snoop_whole_o   (snoop_whole),
      .bi_beat_o       (bi_beat_now),
      .bi_whole_o      (bi_whole)
  );

  // What the entry passes on. A whole line it wrote, a line it read, snooped
  // and used, or one it took over and left alone is the newest, and so is the
  // error of a failed read. Snoop data that the class drops replaced the own
  // buffer, and a partial write without a whole base leaves the newest line
  // in the SLC only, so the entry then has nothing to pass.
  // After a timed-out round the buffer can hold beats of the late answer, or
  // a line whose dirty holder answered late, so the entry passes only a whole
  // line it writes and no error either. The entry behind then reads for
  // itself once the writes of this one are taken.
  logic line_now;

  assign line_now = decide_write_whole || decide_data || (!snoop_line && base_whole);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_capture_q <= 1'b0;
      pass_have_q <= 1'b0;
      pass_poison_q <= 1'b0;
      line_out_q <= 1'b0;
      line_poison_q <= 1'b0;
      wrote_q <= 1'b0;
      passed_on_q <= 1'b0;
    end else begin
      pass_capture_q <= pass_grant;
      if (adm_valid_i) begin
        pass_have_q <= 1'b0;
        pass_poison_q <= 1'b0;
        line_out_q <= 1'b0;
        line_poison_q <= 1'b0;
        wrote_q <= 1'b0;
        passed_on_q <= 1'b0;
      end
      if (pass_capture_q) begin
        pass_have_q   <= !pass_void_i;
        pass_poison_q <= pass_poison_i;
      end
      if (settle) begin
        line_out_q <= timed_out ? decide_write_whole : line_now;
        line_poison_q <= !timed_out && !line_now && line_err && !snoop_line;
        wrote_q <= decide_write_whole;
      end
      if (pass_taken_i) begin
        passed_on_q <= 1'b1;
      end
    end
  end

  // The bus carries the own line or the back-invalidation line, as the
  // grant of the previous cycle chose
  assign pass_avail_o  = hold_q && resolved && (line_out_q || line_poison_q) && !passed_on_q;
  assign pass_poison_o = pass_line_bi_i ? bi_pass_poison : line_poison_q;
  assign pass_void_o   = pass_line_bi_i && bi_pass_void;
  assign pass_line_o   = pass_line_bi_i ? alt : (wrote_q ? write_data : data);

  // Own snoop round, SLC reads and DRAM read. An SLC clean still reads its
  // dirty way when it took a line, because the lookup has marked the way
  // clean and the passed line can be newer cluster data that the way lacks.
  logic read_slc;

  assign read_slc = lookup_rsp_i.slc_hit && (!pass_expected || is_slc_clean(op_q)) && reads_slc(
      op_q, lookup_rsp_i.requester_lost, lookup_rsp_i.slc_dirty
  );

  slh_tracker_entry_sources #(
      .Index(Index)
  ) u_sources (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .adm_valid_i        (adm_valid_i),
      .run_i              (phase_q == PhaseRun),
      .clear_i            (clear_i),
      .answer_i           (rsp_access),
      .round_open_i       (lookup_rsp_i.snoop_valid && (lookup_rsp_i.snoop_targets != '0)),
      .victim_open_i      (lookup_rsp_i.slc_victim_valid && lookup_rsp_i.slc_victim_dirty),
      .victim_line_i      (lookup_rsp_i.slc_victim_line),
      .slc_read_open_i    (read_slc),
      .dram_open_i        (lookup_rsp_i.dram_read && !pass_expected),
      .round_req_o        (round_req_o),
      .round_o            (round_o),
      .round_grant_i      (round_grant_i),
      .round_opcode_i     (result_q.snoop_opcode),
      .round_targets_i    (result_q.snoop_targets),
      .line_i             (line_q),
      .own_done_valid_i   (own_done_valid_i),
      .own_done_i         (own_done_i),
      .round_busy_o       (round_busy),
      .snoop_line_o       (snoop_line),
      .snoop_dirty_o      (snoop_dirty),
      .snoop_late_o       (snoop_late),
      .snoop_kept_o       (snoop_kept),
      .victim_claim_o     (sv_claim),
      .victim_read_o      (want_victim_read),
      .victim_line_o      (sv_line),
      .slc_read_o         (want_slc_read),
      .slc_taken_i        (slc_req_o && slc_grant_i),
      .slc_rsp_valid_i    (slc_rsp_valid_i),
      .slc_rsp_entry_i    (slc_rsp_i.entry),
      .slc_here_o         (slc_rsp_here),
      .mem_rd_data_valid_i(mem_rd_data_valid_i),
      .mem_rd_data_entry_i(mem_rd_data_i.entry),
      .mem_rd_data_err_i  (mem_rd_data_i.err != ErrOkay),
      .mem_queue_valid_i  (mem_queue_valid_i),
      .mem_queue_entry_i  (mem_queue_line_i.entry),
      .dram_here_o        (dram_beat_here),
      .queue_here_o       (queue_line_here),
      .dram_busy_o        (dram_busy),
      .dram_err_o         (dram_err),
      .round_settled_o    (round_settled),
      .read_settled_o     (read_settled),
      .dram_settled_o     (dram_settled)
  );

  // Back-invalidation. A rewrite can allocate again, so it may bring one too.
  assign bi_open = (rsp_access || rsp_rewrite) && lookup_rsp_i.back_inval_valid &&
      (lookup_rsp_i.back_inval_targets != '0);

  slh_tracker_entry_back_inval #(
      .Index(Index)
  ) u_back_inval (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_i         (phase_q == PhaseRun),
      .released_i    (bi_released_i),
      .open_i        (bi_open),
      .open_line_i   (lookup_rsp_i.back_inval_line),
      .open_targets_i(lookup_rsp_i.back_inval_targets),
      .round_req_o   (bi_round_req_o),
      .round_o       (bi_round_o),
      .round_grant_i (bi_round_grant_i),
      .round_busy_o  (bi_round_busy),
      .done_i        (done_bi),
      .done_data_i   (bi_done_i.data),
      .done_dirty_i  (bi_done_i.data && bi_done_i.pass_dirty),
      .done_late_i   (bi_done_i.timed_out != '0),
      .lookup_need_o (bi_lookup_need),
      .lookup_taken_i(bi_lookup_taken),
      .lookup_retry_i(rsp_dirty && lookup_rsp_i.retry),
      .write_taken_i (bi_write_taken),
      .take_valid_i  (bi_take_valid_i),
      .take_grant_i  (buf_grant_i),
      .take_poison_i (pass_poison_i),
      .take_req_o    (bi_take_req),
      .take_capture_o(bi_take_capture),
      .waited_i      (bi_waited_i),
      .pass_taken_i  (bi_pass_taken_i),
      .pass_avail_o  (bi_pass_avail_o),
      .pass_poison_o (bi_pass_poison),
      .pass_void_o   (bi_pass_void),
      .claim_o       (bi_claim),
      .line_o        (bi_line)
  );

  // Dirty back-invalidation data goes to the SLC way found by its lookup, or
  // to memory on a miss. The way that held the victim line when the filter
  // evicted it stays pinned until then, so no fill can drop the line first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_write_need_q <= 1'b0;
      bi_write_slc_q <= 1'b0;
      bi_pin_q <= 1'b0;
      bi_way_q <= '0;
    end else begin
      if (bi_open) begin
        bi_pin_q <= lookup_rsp_i.back_inval_slc_hit;
        bi_way_q <= lookup_rsp_i.back_inval_slc_way;
      end

      if (rsp_dirty && !lookup_rsp_i.retry) begin
        bi_write_need_q <= 1'b1;
        bi_write_slc_q <= lookup_rsp_i.slc_hit;
        bi_pin_q <= lookup_rsp_i.slc_hit;
        bi_way_q <= lookup_rsp_i.slc_way;
      end

      if (bi_write_taken) begin
        bi_write_need_q <= 1'b0;
        bi_write_slc_q  <= 1'b0;
      end
    end
  end

  // Latency terms
  slh_tracker_entry_terms #(
      .Build(Build)
  ) u_terms (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .snoop_timeout_i  (snoop_timeout_i),
      .compack_timeout_i(compack_timeout_i),
      .urgent_hosts_i   (urgent_hosts_i),
      .tc_entries_i     (tc_entries_i),
      .adm_valid_i      (adm_valid_i),
      .requester_i      (requester_q),
      .op_i             (op_q),
      .urgent_i         (region_q.time_critical),
      .released_i       (released_i),
      .clear_i          (clear_i),
      .own_claim_i      (own_claim_q),
      .last_response_i  (last_response),
      .bi_claim_i       (bi_claim),
      .bi_released_i    (bi_released_i),
      .bi_urgent_i      (bi_urgent_i),
      .bi_inherit_i     (bi_inherit_i),
      .bi_done_i        (done_bi),
      .bi_late_i        (bi_done_i.timed_out != '0),
      .snoop_late_i     (timed_out),
      .dram_error_i     (dram_err),
      .dram_late_i      (mem_rd_late_i),
      .queue_late_i     (queue_late_i),
      .compack_miss_i   (compack_miss_o),
      .seen_i           (seen_i),
      .restart_i        (restart),
      .contract_broken_i(contract_broken_i),
      .broken_o         (broken_o)
  );

  // Outputs
  assign busy_o = phase_q != PhaseFree;
  assign op_o = op_q;
  assign own_claim_o = own_claim_q;
  assign hold_o = hold_q;
  assign line_o = line_q;
  assign passed_o = phase_q == PhaseRun;
  assign bi_claim_o = bi_claim;
  assign bi_line_o = bi_line;
  assign sv_claim_o = sv_claim;
  assign sv_line_o = sv_line;
  assign pin_valid_o = own_claim_q && (phase_q == PhaseRun) && result_q.slc_pin;
  assign pin_way_o = result_q.slc_way;
  assign bi_pin_valid_o = bi_claim && bi_pin_q;
  assign bi_pin_way_o = bi_way_q;
  assign requester_o = requester_q;
  assign buf_index_o = buf_index_q;
  assign done_o = last_response;
  assign eligible_stamp_o = stamp_q;

  // Latency past the stamp count
  // The monitors saturate the measured latency, so we flag the record once
  // 65536 cycles have passed since its stamp, which happens when the stamp
  // equals now_i + 1.
  logic wrapped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrapped_q <= 1'b0;
    end else if (adm_valid_i) begin
      wrapped_q <= adm_i.stamp_wrapped || (adm_i.eligible_stamp == now_i + 1'b1);
    end else if (stamp_q == now_i + 1'b1) begin
      wrapped_q <= 1'b1;
    end
  end

  assign eligible_wrapped_o = wrapped_q;

  // Fields that only other units read
  logic unused_fields;

  assign unused_fields = ^{
    adm_i.entry,
    adm_i.reclaimed,
    region_q.hit,
    region_q.host_ok,
    region_q.index,
    result_q.kind,
    result_q.entry,
    result_q.line,
    result_q.retry,
    result_q.filter_hit,
    result_q.snoop_valid,
    result_q.back_inval_valid,
    result_q.back_inval_line,
    result_q.back_inval_targets,
    result_q.back_inval_slc_hit,
    result_q.back_inval_slc_way,
    result_q.slc_dirty,
    result_q.slc_victim_valid,
    result_q.slc_victim_line,
    result_q.slc_victim_dirty,
    result_q.dram_read,
    bi_done_i.answered,
    bi_done_i.kept_copy
  };

  // Checks
  `SLH_ASSERT(AllocOnlyWhenFree, alloc_i |-> phase_q == PhaseFree)
  `SLH_ASSERT(AdmissionFollowsAlloc, adm_valid_i |-> phase_q == PhaseAllocated)
  `SLH_ASSERT(LookupAnswerExpected,
              lookup_rsp_valid_i && (lookup_rsp_i.entry == ThisEntry) |-> lookup_busy_q)
  `SLH_ASSERT(NoRetryForWayUpdates, rsp_retry |-> (lookup_kind_q != LookupSlcDrop))
  `SLH_ASSERT(RewriteWithBiSlotFree, rsp_rewrite && lookup_rsp_i.back_inval_valid |-> !bi_claim)
  // A round that can time out needs a filter hit, and only a miss allocates,
  // so a rewrite never waits for a back-invalidation of its own access.
  `SLH_ASSERT(RewriteFindsBiSlotFree, settle && decide_rewrite |-> !bi_claim)
  `SLH_ASSERT(AnsweredAccessWasReleased, rsp_access |-> released_i)
  `SLH_ASSERT(SnoopDataOnlyForOpenRound, (snoop_beat_now != '0) |-> round_busy)
  `SLH_ASSERT(BiDataOnlyForOpenRound, (bi_beat_now != '0) |-> bi_round_busy)
  // The port's line is dead once a timed-out outcome is decided, and only
  // then can the filter rewrite of an AXI write bring a back-invalidation
  `SLH_ASSERT(PortLineOrBiLine, takes_buffer(op_q) && bi_claim |-> resolved && timed_out)
  `SLH_ASSERT(BiWriteOnlyForClaim, bi_write_need_q |-> bi_claim)
  `SLH_ASSERT(BiSlcWriteToPinnedWay, want_bi_slc |-> bi_pin_valid_o)
  `SLH_ASSERT(
      UniqueGrantAfterSnoops,
      last_response && ((rsp_state == StateUC) || (rsp_state == StateUD) || (rsp_state == StateUCE)) |-> round_settled)
  `SLH_ASSERT(VictimReadBeforeFill, want_own_slc |-> !sv_claim)
  `SLH_ASSERT(RetireOnlyIdle, retire |-> !round_busy && !bi_round_busy && !dram_busy)
  `SLH_ASSERT(HoldWithinClaim, hold_q |-> own_claim_q)
  `SLH_ASSERT(PassTakenWhenOffered, pass_taken_i |-> pass_avail_o)
  `SLH_ASSERT(NoReadWithPass, ((want_slc_read && !is_slc_clean(op_q)) || mem_rd_valid_o) |->
              !pass_have_q && !pass_capture_q)
  `SLH_COVER(SlcCleanReadsOverPass, want_slc_read && pass_have_q)
  // A passed line is used only when the own round brought no data
  `SLH_ASSERT(RoundDataReplacesPass, settle && pass_have_q && snoop_line |-> snoop_whole)

  // Only the owner answers with data, so snoop data reaches a read's fill only
  // from a round that snooped the owner, whose lookup allocated the fill dirty
`ifdef SLH_ASSERTS_ON
  logic read_fill_snoop_beat;
  logic owner_in_round;

  assign read_fill_snoop_beat = (snoop_beat_now != '0) && result_q.slc_fill && is_read(
      op_q, result_q.requester_lost
  );
  assign owner_in_round = result_q.filter_owner_valid
      && result_q.snoop_targets[result_q.filter_owner];
`endif

  `SLH_ASSERT(ReadFillDataFromOwner, read_fill_snoop_beat |-> owner_in_round)

  // A line passed along the chain reaches the entry before its lookup, which
  // then allocates any fill dirty, so no clean way gets a line DRAM may lack
`ifdef SLH_ASSERTS_ON
  logic access_passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_passed_q <= 1'b0;
    end else if (lookup_req_o && lookup_grant_i && pick_access) begin
      access_passed_q <= lookup_o.passed_line;
    end
  end
`endif

  `SLH_ASSERT(PassedLineKnownAtLookup,
              ((phase_q == PhaseLookup) || (phase_q == PhaseRun)) && pass_expected |-> access_passed_q)
  `SLH_COVER(PassedLineToFill, settle && pass_have_q && !snoop_line && result_q.slc_fill)
  `SLH_ASSERT(PassOnlyBeforeRelease, pass_req |-> !released_i)
  `SLH_ASSERT(OneBufferRequest, !(pass_req && bi_take_req) && !(bi_take_req && buf_need_q))
  `SLH_ASSERT(BiPassTakenWhenOffered, bi_pass_taken_i |-> bi_pass_avail_o)
  // Round data of a back-invalidation replaces the line it took on every beat
  `SLH_ASSERT(BiRoundDataWhole, done_bi && bi_done_i.data |-> bi_whole)
  `SLH_COVER(LinePassed, pass_grant)
  `SLH_COVER(PassedLineReplacedByRound, settle && pass_have_q && snoop_line)
  `SLH_COVER(PoisonPassed, pass_capture_q && pass_poison_i)
  `SLH_ASSERT(ClaimOnlyForSlcWrite, own_claim_q && !hold_q |-> slc_write_owed || finish_line)

  // No work on the own line before the hand-over of the entries ahead, and no
  // SLC or memory access of it before their writes are taken
  `SLH_ASSERT(LookupAfterHandOver, lookup_req_o && pick_access |-> released_i)
  `SLH_ASSERT(RoundAfterHandOver, round_req_o |-> released_i)
  `SLH_ASSERT(ResponseAfterHandOver, (rsp_req_o || dat_req_o) && hold_q |-> released_i)
  `SLH_ASSERT(
      SlcAfterWritesAhead,
      slc_req_o && slc_grant_i && (slc_o.access != SlcReadToVictim) && (slc_o.line == line_q) |-> released_i && clear_i)
  `SLH_ASSERT(QueueAfterWritesAhead,
              mem_wr_req_o && mem_wr_grant_i && (mem_wr_o.line == line_q) |-> released_i && clear_i)
  `SLH_ASSERT(DramReadAfterWritesAhead, mem_rd_valid_o |-> released_i && clear_i)
  `SLH_COVER(HandOverBeforeSlcWrite, hand_over && slc_write_owed)
  `SLH_COVER(SlcWriteWaitsForWritesAhead,
             (phase_q == PhaseRun) && write_need && write_slc && !sv_claim && !clear_i)
  `SLH_COVER(SnoopTimeoutSeen, settle && timed_out)
  `SLH_COVER(BackInvalToSlc, want_bi_slc)

  // After a late answer an entry offers no line it did not write, and the
  // only line it writes is whole round data that came in time
  `SLH_ASSERT(TimedOutOffersOwnWrite, pass_avail_o && timed_out |-> wrote_q && !line_poison_q)
  `SLH_ASSERT(TimedOutWritesRoundLine,
              settle && timed_out && decide_write_whole |-> snoop_line && snoop_whole)
  `SLH_ASSERT(
      DirtyRewriteToPinnedWay,
      lookup_req_o && (lookup_o.kind == LookupFilterRewrite) && lookup_o.rewrite_dirty |-> result_q.slc_pin)
  `SLH_ASSERT(EmptyPassOnlyToOwnLine, bi_take_capture |-> !pass_void_i)
  `SLH_COVER(TimedOutOverPassedLine, settle && timed_out && pass_have_q)
  `SLH_COVER(EmptyPassDropsTakenLine, pass_capture_q && pass_void_i && pass_have_q)

`ifdef SLH_ASSERTS_ON
  // Beats of a round that ended late
  logic own_beats_q;
  logic bi_beats_q;
  logic bi_late_q;
  logic own_late_beats;
  logic bi_late_beats;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_beats_q <= 1'b0;
      bi_beats_q  <= 1'b0;
      bi_late_q   <= 1'b0;
    end else begin
      if (adm_valid_i) begin
        own_beats_q <= 1'b0;
      end else if (snoop_beat_now != '0) begin
        own_beats_q <= 1'b1;
      end
      if (bi_open) begin
        bi_beats_q <= 1'b0;
        bi_late_q  <= 1'b0;
      end else begin
        if (bi_beat_now != '0) begin
          bi_beats_q <= 1'b1;
        end
        if (done_bi) begin
          bi_late_q <= (bi_done_i.timed_out != '0) && !bi_done_i.data;
        end
      end
    end
  end

  assign own_late_beats = own_beats_q && timed_out && !snoop_line;
  assign bi_late_beats  = bi_beats_q && bi_late_q;

  // A late beat never stays in a line that is passed, written or answered with
  `SLH_ASSERT(LateBeatsNotPassed, own_late_beats |-> !pass_avail_o)
  `SLH_ASSERT(LateBeatsNotWritten,
              own_late_beats |-> !want_own_slc && !want_own_mem && !want_persist_mem)
  `SLH_ASSERT(LateBeatsNotAnswered, own_late_beats |-> !dat_req_o)
  `SLH_ASSERT(LateBiBeatsNotPassed, bi_late_beats && bi_pass_avail_o |-> bi_pass_void)
  `SLH_ASSERT(LateBiBeatsNotWritten, bi_late_beats |-> !want_bi_slc && !want_bi_mem)
  `SLH_COVER(LateBeatsDropped, settle && own_late_beats)
`endif

endmodule
