// One tracker entry
//
// An entry holds one admitted transaction from allocation to retirement. After
// its line is released it reads the port buffer if the class has write data,
// passes the lookup, and then runs its own snoop round, back-invalidation,
// SLC and DRAM accesses and the response side by side, each tracked by its own
// pending bit. The line is handed on once the response, CompAck and every SLC
// write owed for it are done, and the entry retires when nothing is left.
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

    input logic [7:0] compack_timeout_i,

    // Allocation and the admitted record
    input logic alloc_i,
    input logic adm_valid_i,
    input adm_t adm_i,

    // Same-line chain
    input  logic       released_i,
    input  logic       bi_released_i,
    output logic       busy_o,
    output logic       own_claim_o,
    output line_addr_t line_o,
    output logic       passed_o,
    output logic       bi_claim_o,
    output line_addr_t bi_line_o,
    output logic       sv_claim_o,
    output line_addr_t sv_line_o,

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
    output logic                         round_req_o,
    output snp_round_t                   round_o,
    input  logic                         round_grant_i,
    output logic                         bi_round_req_o,
    output snp_round_t                   bi_round_o,
    input  logic                         bi_round_grant_i,
    input  logic       [NumClusters-1:0] snp_data_valid_i,
    input  snp_data_t  [NumClusters-1:0] snp_data_i,
    input  logic                         snp_done_valid_i,
    input  snp_done_t                    snp_done_i,

    // SLC data
    output logic          slc_req_o,
    output slc_data_req_t slc_o,
    input  logic          slc_grant_i,
    input  logic          slc_rsp_valid_i,
    input  slc_data_rsp_t slc_rsp_i,

    // Memory port
    output logic           mem_rd_valid_o,
    output mem_read_t      mem_rd_o,
    input  logic           mem_rd_data_valid_i,
    input  mem_read_data_t mem_rd_data_i,
    output logic           mem_wr_req_o,
    output mem_write_t     mem_wr_o,
    input  logic           mem_wr_grant_i,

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
    output logic   compack_miss_o
);

  localparam entry_t ThisEntry = entry_t'(Index);
  localparam logic [7:0] CompAckSlack = 8'd4;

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

  // Port buffer
  logic                             buf_need_q;
  logic                             buf_capture_q;
  logic                             superseded_q;
  logic                             full_line_q;

  // Line buffers. The own buffer collects snoop, SLC and DRAM data; the other
  // one holds either the port's write line or back-invalidation data.
  line_t                            data_q;
  line_t                            alt_q;
  line_strb_t                       wmask_q;
  logic          [BeatsPerLine-1:0] snoop_beats_q;
  logic          [BeatsPerLine-1:0] base_beats_q;

  // Lookup result
  logic                             lookup_busy_q;
  lookup_kind_e                     lookup_kind_q;
  lookup_rsp_t                      result_q;

  // Own snoop round
  logic                             round_need_q;
  logic                             round_busy_q;
  logic                             snoop_line_q;
  logic                             snoop_dirty_q;
  cluster_mask_t                    snoop_late_q;
  cluster_mask_t                    snoop_kept_q;

  // Back-invalidation
  logic                             bi_claim_q;
  line_addr_t                       bi_line_q;
  cluster_mask_t                    bi_targets_q;
  logic                             bi_round_need_q;
  logic                             bi_round_busy_q;
  logic                             bi_lookup_need_q;
  logic                             bi_write_need_q;
  logic                             bi_write_slc_q;
  slc_way_t                         bi_way_q;

  // SLC victim and data reads
  logic                             sv_claim_q;
  line_addr_t                       sv_line_q;
  logic                             slc_read_need_q;
  logic                             slc_read_busy_q;

  // DRAM read
  logic                             dram_busy_q;
  logic          [BeatIndexWidth:0] dram_beats_q;
  logic                             dram_err_q;

  // Decision and follow-up work
  logic                             resolved_q;
  logic                             write_need_q;
  logic                             write_slc_q;
  line_strb_t                       write_strb_q;
  logic                             write_merge_q;
  logic                             drop_need_q;
  logic                             rewrite_need_q;
  cluster_mask_t                    rewrite_presence_q;
  logic                             rewrite_owner_valid_q;
  cluster_t                         rewrite_owner_q;

  // Response
  logic                             with_data_q;
  logic                             responded_q;
  beat_index_t                      dat_beat_q;
  cache_state_e                     state_q;
  resp_err_e                        err_q;
  logic                             compack_need_q;
  logic          [             7:0] compack_timer_q;

  // Incoming events for this entry
  logic                             adm_error;
  logic                             rsp_here;
  logic                             rsp_access;
  logic                             rsp_retry;
  logic                             rsp_rewrite;
  logic                             done_own;
  logic                             done_bi;
  logic                             slc_rsp_here;
  logic                             dram_beat_here;
  logic          [BeatsPerLine-1:0] snoop_beat_now;
  logic          [BeatsPerLine-1:0] bi_beat_now;
  line_t                            snoop_line_now;
  line_t                            bi_line_now;

  assign adm_error = !adm_i.region.hit || !adm_i.region.host_ok || (adm_i.req.op == OpIllegal);
  assign rsp_here = lookup_rsp_valid_i && lookup_busy_q;
  assign rsp_access = rsp_here && (lookup_kind_q == LookupAccess) && !lookup_rsp_i.retry;
  assign rsp_retry = rsp_here && lookup_rsp_i.retry;
  assign rsp_rewrite = rsp_here && (lookup_kind_q == LookupFilterRewrite) && !lookup_rsp_i.retry;
  assign done_own = snp_done_valid_i && (snp_done_i.entry == ThisEntry) && !snp_done_i.back_inval &&
      round_busy_q;
  assign done_bi = snp_done_valid_i && (snp_done_i.entry == ThisEntry) && snp_done_i.back_inval &&
      bi_round_busy_q;
  assign slc_rsp_here = slc_rsp_valid_i && (slc_rsp_i.entry == ThisEntry) && slc_read_busy_q;
  assign dram_beat_here = mem_rd_data_valid_i && (mem_rd_data_i.entry == ThisEntry) && dram_busy_q;

  // Snoop beats for this entry, at most one cluster per round
  always_comb begin
    snoop_beat_now = '0;
    bi_beat_now = '0;
    snoop_line_now = '0;
    bi_line_now = '0;
    for (int c = 0; c < NumClusters; c++) begin
      if (snp_data_valid_i[c] && (snp_data_i[c].entry == ThisEntry)) begin
        if (snp_data_i[c].back_inval) begin
          bi_beat_now[snp_data_i[c].beat] = 1'b1;
          bi_line_now[BeatWidth*snp_data_i[c].beat+:BeatWidth] = snp_data_i[c].data;
        end else begin
          snoop_beat_now[snp_data_i[c].beat] = 1'b1;
          snoop_line_now[BeatWidth*snp_data_i[c].beat+:BeatWidth] = snp_data_i[c].data;
        end
      end
    end
  end

  // Settling: every source that can decide the outcome has answered
  logic round_settled;
  logic read_settled;
  logic dram_settled;
  logic settle;
  logic timed_out;
  logic base_whole;

  assign round_settled = !round_need_q && !round_busy_q;
  assign read_settled = !slc_read_need_q && !slc_read_busy_q;
  assign timed_out = snoop_late_q != '0;
  assign dram_settled = !dram_busy_q || snoop_line_q || timed_out;
  assign settle = (phase_q == PhaseRun) && own_claim_q && !resolved_q && round_settled &&
      read_settled && dram_settled;
  assign base_whole = (base_beats_q == '1) && !dram_err_q;

  logic          decide_write;
  logic          decide_write_slc;
  line_strb_t    decide_strb;
  logic          decide_merge;
  logic          decide_drop;
  logic          decide_rewrite;
  logic          decide_data;
  resp_err_e     decide_err;
  cache_state_e  decide_state;
  cluster_mask_t new_presence;
  logic          new_owner_valid;

  slh_tracker_decide u_decide (
      .op_i         (op_q),
      .result_i     (result_q),
      .superseded_i (superseded_q),
      .full_line_i  (full_line_q),
      .wmask_i      (wmask_q),
      .snoop_line_i (snoop_line_q),
      .snoop_dirty_i(snoop_dirty_q),
      .snoop_late_i (snoop_late_q),
      .snoop_kept_i (snoop_kept_q),
      .base_whole_i (base_whole),
      .dram_err_i   (dram_err_q),
      .write_o      (decide_write),
      .write_slc_o  (decide_write_slc),
      .strb_o       (decide_strb),
      .merge_o      (decide_merge),
      .drop_o       (decide_drop),
      .rewrite_o    (decide_rewrite),
      .data_o       (decide_data),
      .err_o        (decide_err),
      .state_o      (decide_state),
      .presence_o   (new_presence),
      .owner_valid_o(new_owner_valid)
  );

  // Work still owed on the own line
  logic line_work;
  logic finish_line;
  logic retire;

  assign line_work = !resolved_q || !responded_q || compack_need_q || write_need_q ||
      drop_need_q || rewrite_need_q || round_need_q || round_busy_q || slc_read_need_q ||
      slc_read_busy_q || (lookup_busy_q && (lookup_kind_q != LookupSlcDirty));
  assign finish_line = own_claim_q && (phase_q == PhaseRun) && !line_work;
  assign retire = (phase_q == PhaseRun) && !own_claim_q && !line_work && !bi_claim_q &&
      !sv_claim_q && !dram_busy_q && !lookup_busy_q;

  // Shared resource requests
  logic want_access;
  logic want_bi_lookup;
  logic want_rewrite;
  logic want_drop;
  logic want_victim_read;
  logic want_slc_read;
  logic want_bi_slc;
  logic want_own_slc;
  logic want_bi_mem;
  logic want_own_mem;

  assign buf_req_o = (phase_q == PhaseQueued) && released_i && buf_need_q && !buf_capture_q;

  assign want_access = (phase_q == PhaseQueued) && released_i && !buf_need_q && !buf_capture_q &&
      !lookup_busy_q;
  assign want_bi_lookup = (phase_q == PhaseRun) && bi_lookup_need_q && !lookup_busy_q;
  assign want_rewrite = (phase_q == PhaseRun) && rewrite_need_q && !bi_claim_q && !lookup_busy_q;
  assign want_drop = (phase_q == PhaseRun) && drop_need_q && !write_need_q && !lookup_busy_q;

  // A request the pipeline did not take is offered again unchanged, even if
  // the entry was sent back to wait meanwhile. The lookup then retries it.
  logic         lookup_hold_q;
  lookup_kind_e lookup_hold_kind_q;
  logic         pick_access;
  logic         pick_bi_lookup;
  logic         pick_rewrite;
  logic         pick_drop;

  always_comb begin
    pick_access = 1'b0;
    pick_bi_lookup = 1'b0;
    pick_rewrite = 1'b0;
    pick_drop = 1'b0;
    if (lookup_hold_q) begin
      pick_access = lookup_hold_kind_q == LookupAccess;
      pick_bi_lookup = lookup_hold_kind_q == LookupSlcDirty;
      pick_rewrite = lookup_hold_kind_q == LookupFilterRewrite;
      pick_drop = lookup_hold_kind_q == LookupSlcDrop;
    end else if (want_access) begin
      pick_access = 1'b1;
    end else if (want_bi_lookup) begin
      pick_bi_lookup = 1'b1;
    end else if (want_rewrite) begin
      pick_rewrite = 1'b1;
    end else begin
      pick_drop = want_drop;
    end
  end

  assign lookup_req_o = pick_access || pick_bi_lookup || pick_rewrite || pick_drop;

  always_comb begin
    lookup_o = '0;
    lookup_o.entry = ThisEntry;
    lookup_o.requester = requester_q;
    lookup_o.op = op_q;
    lookup_o.line = line_q;
    lookup_o.full_line = full_line_q;
    lookup_o.superseded = superseded_q;
    lookup_o.shareable = region_q.shareable;
    lookup_o.time_critical = region_q.time_critical;
    lookup_o.way_mask = region_q.way_mask;
    lookup_o.rewrite_presence = rewrite_presence_q;
    lookup_o.rewrite_owner_valid = rewrite_owner_valid_q;
    lookup_o.rewrite_owner = rewrite_owner_q;
    lookup_o.slc_way = result_q.slc_way;
    if (pick_access) begin
      lookup_o.kind = LookupAccess;
    end else if (pick_bi_lookup) begin
      lookup_o.kind = LookupSlcDirty;
      lookup_o.line = bi_line_q;
    end else if (pick_rewrite) begin
      lookup_o.kind = LookupFilterRewrite;
    end else begin
      lookup_o.kind = LookupSlcDrop;
    end
  end

  // Snoop rounds
  assign round_req_o = (phase_q == PhaseRun) && round_need_q;
  assign round_o = '{
          entry: ThisEntry,
          back_inval: 1'b0,
          opcode: result_q.snoop_opcode,
          targets: result_q.snoop_targets,
          line: line_q
      };
  assign bi_round_req_o = (phase_q == PhaseRun) && bi_round_need_q && bi_released_i;
  assign bi_round_o = '{
          entry: ThisEntry,
          back_inval: 1'b1,
          opcode: SnpCleanInvalid,
          targets: bi_targets_q,
          line: bi_line_q
      };

  // SLC data: the victim read goes first, because the fill overwrites its way
  assign want_victim_read = (phase_q == PhaseRun) && sv_claim_q;
  assign want_slc_read = (phase_q == PhaseRun) && slc_read_need_q;
  assign want_bi_slc = (phase_q == PhaseRun) && bi_write_need_q && bi_write_slc_q;
  assign want_own_slc = (phase_q == PhaseRun) && write_need_q && write_slc_q && !sv_claim_q;
  assign slc_req_o = want_victim_read || want_slc_read || want_bi_slc || want_own_slc;

  line_t write_data;

  assign write_data = write_merge_q ? ((alt_q & byte_mask(
      wmask_q
  )) | (data_q & ~byte_mask(
      wmask_q
  ))) : data_q;

  always_comb begin
    slc_o = '0;
    slc_o.entry = ThisEntry;
    slc_o.line = line_q;
    slc_o.way = result_q.slc_way;
    slc_o.strb = '1;
    if (want_victim_read) begin
      slc_o.access = SlcReadToVictim;
      slc_o.line   = sv_line_q;
    end else if (want_slc_read) begin
      slc_o.access = SlcReadToEntry;
    end else if (want_bi_slc) begin
      slc_o.access = SlcWrite;
      slc_o.line = bi_line_q;
      slc_o.way = bi_way_q;
      slc_o.data = alt_q;
    end else begin
      slc_o.access = SlcWrite;
      slc_o.data   = write_data;
      slc_o.strb   = write_strb_q;
    end
  end

  // Memory writes
  assign want_bi_mem  = (phase_q == PhaseRun) && bi_write_need_q && !bi_write_slc_q;
  assign want_own_mem = (phase_q == PhaseRun) && write_need_q && !write_slc_q;
  assign mem_wr_req_o = want_bi_mem || want_own_mem;

  always_comb begin
    mem_wr_o = '0;
    mem_wr_o.entry = ThisEntry;
    if (want_bi_mem) begin
      mem_wr_o.kind = MemWriteBackInval;
      mem_wr_o.line = bi_line_q;
      mem_wr_o.data = alt_q;
      mem_wr_o.strb = '1;
    end else begin
      mem_wr_o.kind = MemWriteNoAlloc;
      mem_wr_o.line = line_q;
      mem_wr_o.data = write_data;
      mem_wr_o.strb = write_strb_q;
    end
  end

  // DRAM read, straight from the lookup answer
  assign mem_rd_valid_o = rsp_access && lookup_rsp_i.dram_read;
  assign mem_rd_o = '{entry: ThisEntry, line: line_q};

  // Responses
  assign rsp_req_o = (phase_q == PhaseRun) && resolved_q && !responded_q && !with_data_q;
  assign rsp_o = '{txn_id: txn_id_q, state: state_q, err: err_q};
  assign dat_req_o = (phase_q == PhaseRun) && resolved_q && !responded_q && with_data_q;
  assign dat_first_o = dat_beat_q == '0;
  assign dat_o = '{
          txn_id: txn_id_q,
          state: state_q,
          err: ErrOkay,
          beat: dat_beat_q,
          data: data_q[BeatWidth*dat_beat_q+:BeatWidth]
      };

  logic last_response;
  logic compack_expired;

  // The allowance covers the port's registers on the response and CompAck paths
  assign compack_expired = {1'b0, compack_timer_q} >= ({1'b0, compack_timeout_i} + {1'b0, CompAckSlack});

  assign last_response = (rsp_req_o && rsp_grant_i) ||
      (dat_req_o && dat_grant_i && (dat_beat_q == beat_index_t'(BeatsPerLine - 1)));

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
      buf_need_q <= 1'b0;
      buf_capture_q <= 1'b0;
      superseded_q <= 1'b0;
      full_line_q <= 1'b0;
      lookup_busy_q <= 1'b0;
      lookup_kind_q <= LookupAccess;
      lookup_hold_q <= 1'b0;
      lookup_hold_kind_q <= LookupAccess;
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
          buf_need_q <= 1'b0;
        end else begin
          phase_q <= PhaseQueued;
          own_claim_q <= 1'b1;
          buf_need_q <= takes_buffer(adm_i.req.op);
        end
      end

      // Port buffer, read after release so a crossing snoop can still find it
      buf_capture_q <= buf_req_o && buf_grant_i;
      if (buf_req_o && buf_grant_i) begin
        buf_need_q <= 1'b0;
      end
      if (buf_capture_q) begin
        superseded_q <= buf_superseded_i && is_write_back(op_q);
        full_line_q  <= is_write_back(op_q) || (buf_strb_i == '1);
      end

      lookup_hold_q <= lookup_req_o && !lookup_grant_i;
      lookup_hold_kind_q <= lookup_o.kind;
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

      if (finish_line) begin
        own_claim_q <= 1'b0;
      end

      if (retire) begin
        phase_q <= PhaseFree;
      end
    end
  end

  // Line buffers. Snoop data wins over SLC and DRAM data on every beat.
  always_ff @(posedge clk_i) begin
    if (buf_capture_q) begin
      alt_q <= buf_data_i;
    end else if (bi_beat_now != '0) begin
      alt_q <= (alt_q & ~beat_mask(bi_beat_now)) | (bi_line_now & beat_mask(bi_beat_now));
    end

    if (snoop_beat_now != '0) begin
      data_q <= (data_q & ~beat_mask(snoop_beat_now)) |
          (snoop_line_now & beat_mask(snoop_beat_now));
    end else if (slc_rsp_here) begin
      data_q <= (data_q & beat_mask(snoop_beats_q)) | (slc_rsp_i.data & ~beat_mask(snoop_beats_q));
    end else if (dram_beat_here && !snoop_beats_q[mem_rd_data_i.beat]) begin
      data_q[BeatWidth*mem_rd_data_i.beat+:BeatWidth] <= mem_rd_data_i.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wmask_q <= '0;
      snoop_beats_q <= '0;
      base_beats_q <= '0;
    end else begin
      if (adm_valid_i) begin
        wmask_q <= '0;
        snoop_beats_q <= '0;
        base_beats_q <= '0;
      end
      if (buf_capture_q) begin
        wmask_q <= is_write_back(op_q) ? '1 : buf_strb_i;
      end
      if (!adm_valid_i) begin
        snoop_beats_q <= snoop_beats_q | snoop_beat_now;
      end
      if (slc_rsp_here) begin
        base_beats_q <= '1;
      end
      if (dram_beat_here && (mem_rd_data_i.err == ErrOkay)) begin
        base_beats_q[mem_rd_data_i.beat] <= 1'b1;
      end
    end
  end

  // Own round, SLC reads, DRAM read and the SLC victim
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_need_q <= 1'b0;
      round_busy_q <= 1'b0;
      snoop_line_q <= 1'b0;
      snoop_dirty_q <= 1'b0;
      snoop_late_q <= '0;
      snoop_kept_q <= '0;
      sv_claim_q <= 1'b0;
      sv_line_q <= '0;
      slc_read_need_q <= 1'b0;
      slc_read_busy_q <= 1'b0;
      dram_busy_q <= 1'b0;
      dram_beats_q <= '0;
      dram_err_q <= 1'b0;
    end else begin
      if (adm_valid_i) begin
        snoop_line_q <= 1'b0;
        snoop_dirty_q <= 1'b0;
        snoop_late_q <= '0;
        snoop_kept_q <= '0;
        dram_err_q <= 1'b0;
      end

      if (rsp_access) begin
        round_need_q <= lookup_rsp_i.snoop_valid && (lookup_rsp_i.snoop_targets != '0);
        sv_claim_q <= lookup_rsp_i.slc_victim_valid && lookup_rsp_i.slc_victim_dirty;
        sv_line_q <= lookup_rsp_i.slc_victim_line;
        slc_read_need_q <= lookup_rsp_i.slc_hit && is_read(op_q, lookup_rsp_i.requester_lost);
        if (lookup_rsp_i.dram_read) begin
          dram_busy_q  <= 1'b1;
          dram_beats_q <= '0;
        end
      end

      if (round_req_o && round_grant_i) begin
        round_need_q <= 1'b0;
        round_busy_q <= 1'b1;
      end
      if (done_own) begin
        round_busy_q  <= 1'b0;
        snoop_line_q  <= snp_done_i.data;
        snoop_dirty_q <= snp_done_i.data && snp_done_i.pass_dirty;
        snoop_late_q  <= snp_done_i.timed_out;
        snoop_kept_q  <= snp_done_i.kept_copy;
      end

      if (slc_req_o && slc_grant_i) begin
        if (want_victim_read) begin
          sv_claim_q <= 1'b0;
        end else if (want_slc_read) begin
          slc_read_need_q <= 1'b0;
          slc_read_busy_q <= 1'b1;
        end
      end
      if (slc_rsp_here) begin
        slc_read_busy_q <= 1'b0;
      end

      if (dram_beat_here) begin
        dram_beats_q <= dram_beats_q + 1'b1;
        if (mem_rd_data_i.err != ErrOkay) begin
          dram_err_q <= 1'b1;
        end
        if (dram_beats_q == (BeatIndexWidth + 1)'(BeatsPerLine - 1)) begin
          dram_busy_q <= 1'b0;
        end
      end
    end
  end

  // Back-invalidation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_claim_q <= 1'b0;
      bi_line_q <= '0;
      bi_targets_q <= '0;
      bi_round_need_q <= 1'b0;
      bi_round_busy_q <= 1'b0;
      bi_lookup_need_q <= 1'b0;
      bi_write_need_q <= 1'b0;
      bi_write_slc_q <= 1'b0;
      bi_way_q <= '0;
    end else begin
      // A rewrite can allocate again, so it may bring a back-invalidation too.
      // It is issued only while no other one is open.
      if ((rsp_access || rsp_rewrite) && lookup_rsp_i.back_inval_valid &&
          (lookup_rsp_i.back_inval_targets != '0)) begin
        bi_claim_q <= 1'b1;
        bi_line_q <= lookup_rsp_i.back_inval_line;
        bi_targets_q <= lookup_rsp_i.back_inval_targets;
        bi_round_need_q <= 1'b1;
      end

      if (bi_round_req_o && bi_round_grant_i) begin
        bi_round_need_q <= 1'b0;
        bi_round_busy_q <= 1'b1;
      end

      if (done_bi) begin
        bi_round_busy_q <= 1'b0;
        if (snp_done_i.data && snp_done_i.pass_dirty) begin
          bi_lookup_need_q <= 1'b1;
        end else begin
          bi_claim_q <= 1'b0;
        end
      end

      if (lookup_req_o && lookup_grant_i && pick_bi_lookup) begin
        bi_lookup_need_q <= 1'b0;
      end
      if (rsp_here && (lookup_kind_q == LookupSlcDirty)) begin
        if (lookup_rsp_i.retry) begin
          bi_lookup_need_q <= 1'b1;
        end else begin
          bi_write_need_q <= 1'b1;
          bi_write_slc_q <= lookup_rsp_i.slc_hit;
          bi_way_q <= lookup_rsp_i.slc_way;
        end
      end

      if ((want_bi_slc && slc_grant_i && !want_victim_read && !want_slc_read) ||
          (want_bi_mem && mem_wr_grant_i)) begin
        bi_write_need_q <= 1'b0;
        bi_write_slc_q <= 1'b0;
        bi_claim_q <= 1'b0;
      end
    end
  end

  // Decision, follow-up work and response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolved_q <= 1'b0;
      write_need_q <= 1'b0;
      write_slc_q <= 1'b0;
      write_strb_q <= '0;
      write_merge_q <= 1'b0;
      drop_need_q <= 1'b0;
      rewrite_need_q <= 1'b0;
      rewrite_presence_q <= '0;
      rewrite_owner_valid_q <= 1'b0;
      rewrite_owner_q <= '0;
      with_data_q <= 1'b0;
      responded_q <= 1'b0;
      dat_beat_q <= '0;
      state_q <= StateI;
      err_q <= ErrOkay;
      compack_need_q <= 1'b0;
      compack_timer_q <= '0;
    end else begin
      if (adm_valid_i) begin
        resolved_q <= adm_error;
        with_data_q <= 1'b0;
        responded_q <= 1'b0;
        dat_beat_q <= '0;
        state_q <= StateI;
        err_q <= !adm_i.region.hit ? ErrDecode : ErrNonData;
        compack_need_q <= takes_compack(Build, adm_i.req.op, adm_i.requester);
        compack_timer_q <= '0;
        write_merge_q <= 1'b0;
      end

      if (settle) begin
        resolved_q <= 1'b1;
        write_need_q <= decide_write;
        write_slc_q <= decide_write_slc;
        write_strb_q <= decide_strb;
        write_merge_q <= decide_merge;
        drop_need_q <= decide_drop;
        rewrite_need_q <= decide_rewrite;
        rewrite_presence_q <= new_presence;
        rewrite_owner_valid_q <= new_owner_valid;
        rewrite_owner_q <= result_q.filter_owner;
        with_data_q <= decide_data;
        state_q <= decide_state;
        err_q <= decide_err;
      end

      if ((want_own_slc && slc_grant_i && !want_victim_read && !want_slc_read && !want_bi_slc) ||
          (want_own_mem && mem_wr_grant_i && !want_bi_mem)) begin
        write_need_q <= 1'b0;
      end

      if (lookup_req_o && lookup_grant_i && pick_rewrite) begin
        rewrite_need_q <= 1'b0;
      end
      if (lookup_req_o && lookup_grant_i && pick_drop) begin
        drop_need_q <= 1'b0;
      end
      if (rsp_retry && (lookup_kind_q == LookupFilterRewrite)) begin
        rewrite_need_q <= 1'b1;
      end
      if (rsp_retry && (lookup_kind_q == LookupSlcDrop)) begin
        drop_need_q <= 1'b1;
      end

      if (dat_req_o && dat_grant_i) begin
        dat_beat_q <= dat_beat_q + 1'b1;
      end
      if (last_response) begin
        responded_q <= 1'b1;
        compack_timer_q <= '0;
      end

      // CompAck, or its timer
      if (responded_q && compack_need_q) begin
        compack_timer_q <= compack_timer_q + 8'd1;
        if (compack_valid_i && (compack_txn_id_i == txn_id_q)) begin
          compack_need_q <= 1'b0;
        end else if (compack_expired) begin
          compack_need_q <= 1'b0;
        end
      end
    end
  end

  assign compack_miss_o = responded_q && compack_need_q &&
      !(compack_valid_i && (compack_txn_id_i == txn_id_q)) && compack_expired;

  // Outputs
  assign busy_o = phase_q != PhaseFree;
  assign own_claim_o = own_claim_q;
  assign line_o = line_q;
  assign passed_o = phase_q == PhaseRun;
  assign bi_claim_o = bi_claim_q;
  assign bi_line_o = bi_line_q;
  assign sv_claim_o = sv_claim_q;
  assign sv_line_o = sv_line_q;
  assign pin_valid_o = own_claim_q && (phase_q == PhaseRun) && result_q.slc_pin;
  assign pin_way_o = result_q.slc_way;
  assign bi_pin_valid_o = bi_write_need_q && bi_write_slc_q;
  assign bi_pin_way_o = bi_way_q;
  assign requester_o = requester_q;
  assign buf_index_o = buf_index_q;
  assign done_o = last_response;
  assign eligible_stamp_o = stamp_q;

  // Fields that only other units read
  logic unused_fields;

  assign unused_fields = ^{
    adm_i.entry,
    adm_i.reclaimed,
    snp_done_i.answered,
    mem_rd_data_i.from_queue,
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
    result_q.slc_dirty,
    result_q.slc_victim_valid,
    result_q.slc_victim_line,
    result_q.slc_victim_dirty,
    result_q.dram_read
  };

  // Checks
  `SLH_ASSERT(AllocOnlyWhenFree, alloc_i |-> phase_q == PhaseFree)
  `SLH_ASSERT(AdmissionFollowsAlloc, adm_valid_i |-> phase_q == PhaseAllocated)
  `SLH_ASSERT(LookupAnswerExpected,
              lookup_rsp_valid_i && (lookup_rsp_i.entry == ThisEntry) |-> lookup_busy_q)
  `SLH_ASSERT(NoRetryForWayUpdates, rsp_retry |-> (lookup_kind_q != LookupSlcDrop))
  `SLH_ASSERT(RewriteWithBiSlotFree, rsp_rewrite && lookup_rsp_i.back_inval_valid |-> !bi_claim_q)
  // A round that can time out needs a filter hit, and only a miss allocates,
  // so a rewrite never waits for a back-invalidation of its own access.
  `SLH_ASSERT(RewriteFindsBiSlotFree, settle && decide_rewrite |-> !bi_claim_q)
  `SLH_ASSERT(AnsweredAccessWasReleased, rsp_access |-> released_i)
  `SLH_ASSERT(SnoopDataOnlyForOpenRound, (snoop_beat_now != '0) |-> round_busy_q)
  `SLH_ASSERT(BiDataOnlyForOpenRound, (bi_beat_now != '0) |-> bi_round_busy_q)
  `SLH_ASSERT(OneSnoopBeatPerCycle, $onehot0(snoop_beat_now) && $onehot0(bi_beat_now))
  `SLH_ASSERT(SlcDataExpected,
              slc_rsp_valid_i && (slc_rsp_i.entry == ThisEntry) |-> slc_read_busy_q)
  `SLH_ASSERT(DramDataExpected,
              mem_rd_data_valid_i && (mem_rd_data_i.entry == ThisEntry) |-> dram_busy_q)
  `SLH_ASSERT(PortLineOrBiLine, !(takes_buffer(op_q) && bi_claim_q))
  `SLH_ASSERT(BeatsOnlyAfterStart, dat_req_o && !dat_first_o |-> dat_grant_i)
  `SLH_ASSERT(
      UniqueGrantAfterSnoops,
      last_response && ((state_q == StateUC) || (state_q == StateUD) || (state_q == StateUCE)) |-> round_settled)
  `SLH_ASSERT(NoDataWithError, dat_req_o |-> err_q == ErrOkay)
  `SLH_ASSERT(ErrorResponseIsStateI, rsp_req_o && (err_q != ErrOkay) |-> state_q == StateI)
  `SLH_ASSERT(FillWrittenOrDropped, settle && result_q.slc_fill |-> decide_write || decide_drop)
  `SLH_ASSERT(VictimReadBeforeFill, want_own_slc |-> !sv_claim_q)
  `SLH_ASSERT(RetireOnlyIdle, retire |-> !round_busy_q && !bi_round_busy_q && !dram_busy_q)
  `SLH_COVER(SnoopTimeoutSeen, settle && timed_out)
  `SLH_COVER(CompAckMissed, compack_miss_o)
  `SLH_COVER(BackInvalToSlc, want_bi_slc)

endmodule
