// Transaction tracker, the point of serialization
//
// Sixteen entries each run one admitted transaction to completion, all at the
// same time. Entries on one line are chained in admission order and released
// one at a time. Everything the entries share is granted time-critical work
// first and the oldest admission first within a class, with a best-effort
// turn, so every wait is bounded.
`include "slh_assert.svh"

module slh_tracker
  import slh_pkg::*;
  import slh_core_pkg::*;
  import slh_tracker_pkg::*;
#(
    parameter build_e      Build         = BuildHn,
    parameter int unsigned SlcKib        = 128,
    parameter int unsigned FilterEntries = 4096
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            [7:0] snoop_timeout_i,
    input logic            [7:0] compack_timeout_i,
    input requester_mask_t       urgent_hosts_i,
    input tc_entries_t           tc_entries_i,
    input stamp_t                now_i,

    // Admission
    input  logic        alloc_valid_i,
    input  entry_t      alloc_entry_i,
    input  logic        adm_valid_i,
    input  adm_t        adm_i,
    output entry_mask_t entry_busy_o,

    // Admission order of the entries, [a][b] when a came first
    output entry_mask_t [NumEntries-1:0] entry_older_o,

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

    // Snoop engine
    output logic                           round_valid_o,
    output snp_round_t                     round_o,
    input  logic       [NumSnoopLanes-1:0] snp_data_valid_i,
    input  snp_data_t  [NumSnoopLanes-1:0] snp_data_i,
    input  logic       [   NumEntries-1:0] own_done_valid_i,
    input  snp_done_t  [   NumEntries-1:0] own_done_i,
    input  logic       [   NumEntries-1:0] bi_done_valid_i,
    input  snp_done_t  [   NumEntries-1:0] bi_done_i,

    // Lookup pipeline
    output logic                         lookup_req_valid_o,
    output lookup_req_t                  lookup_req_o,
    input  logic                         lookup_req_ready_i,
    input  logic                         lookup_rsp_valid_i,
    input  lookup_rsp_t                  lookup_rsp_i,
    output logic        [NumEntries-1:0] pin_valid_o,
    output line_addr_t  [NumEntries-1:0] pin_line_o,
    output slc_way_t    [NumEntries-1:0] pin_way_o,
    output logic        [NumEntries-1:0] bi_pin_valid_o,
    output line_addr_t  [NumEntries-1:0] bi_pin_line_o,
    output slc_way_t    [NumEntries-1:0] bi_pin_way_o,
    output logic        [NumEntries-1:0] waiting_o,
    output line_addr_t  [NumEntries-1:0] entry_line_o,

    // SLC data banks
    output logic          slc_req_valid_o,
    output slc_data_req_t slc_req_o,
    input  logic          slc_req_ready_i,
    input  logic          slc_rsp_valid_i,
    input  slc_data_rsp_t slc_rsp_i,

    // Memory port
    output logic            mem_rd_valid_o,
    output mem_read_t       mem_rd_o,
    input  logic            mem_rd_data_valid_i,
    input  mem_read_data_t  mem_rd_data_i,
    input  entry_mask_t     mem_rd_late_i,
    input  logic            mem_queue_line_valid_i,
    input  mem_queue_line_t mem_queue_line_i,
    output logic            mem_wr_valid_o,
    output mem_write_t      mem_wr_o,
    input  logic            mem_wr_ready_i,
    input  logic            mem_wr_done_valid_i,
    input  mem_write_done_t mem_wr_done_i,
    input  logic            victim_valid_i,
    input  logic            victim_ready_i,

    // Events for the monitors
    output entry_mask_t                   txn_done_o,
    output requester_t   [NumEntries-1:0] txn_requester_o,
    output stamp_t       [NumEntries-1:0] txn_eligible_o,
    output entry_mask_t                   txn_wrapped_o,
    output stamp_t                        txn_finish_o,
    output logic                          filter_hit_o,
    output logic         [           2:0] snoops_sent_o,
    output logic                          back_inval_o,
    output logic                          compack_miss_o,
    output compack_log_t                  compack_log_o
);

  localparam int unsigned NumRounds = 2 * NumEntries;
  localparam int unsigned RoundIndexWidth = $clog2(NumRounds);
  localparam int unsigned SlcSetWidth = $clog2(slc_sets(SlcKib));

  // Entry outputs
  entry_mask_t                    busy;
  entry_mask_t                    own_claim;
  entry_mask_t                    hold;
  line_addr_t    [NumEntries-1:0] line;
  entry_mask_t                    passed;
  entry_mask_t                    bi_claim;
  line_addr_t    [NumEntries-1:0] bi_line;
  entry_mask_t                    sv_claim;
  line_addr_t    [NumEntries-1:0] sv_line;
  entry_mask_t                    released;
  entry_mask_t                    clear;
  entry_mask_t                    pass_src_valid;
  entry_mask_t                    pass_src_bi;
  entry_mask_t                    bi_take_valid;
  entry_t        [NumEntries-1:0] pass_src;
  entry_mask_t                    successor;
  entry_mask_t                    pass_taken;
  entry_mask_t                    bi_pass_taken;
  entry_mask_t                    bi_pass_avail;
  entry_mask_t                    pass_avail;
  entry_mask_t                    pass_poison;
  entry_mask_t                    pass_void;
  line_t         [NumEntries-1:0] pass_line;
  entry_mask_t                    buf_pass;
  entry_mask_t                    bi_released;
  entry_mask_t                    buf_req;
  requester_t    [NumEntries-1:0] requester;
  buf_index_t    [NumEntries-1:0] buf_index;
  entry_mask_t                    lookup_req;
  lookup_req_t   [NumEntries-1:0] lookup;
  entry_mask_t                    round_req;
  snp_round_t    [NumEntries-1:0] round;
  entry_mask_t                    bi_round_req;
  snp_round_t    [NumEntries-1:0] bi_round;
  entry_mask_t                    slc_req;
  slc_data_req_t [NumEntries-1:0] slc;
  entry_mask_t                    mem_rd_valid;
  mem_read_t     [NumEntries-1:0] mem_rd;
  entry_mask_t                    mem_wr_req;
  mem_write_t    [NumEntries-1:0] mem_wr;
  entry_mask_t                    rsp_req;
  home_rsp_t     [NumEntries-1:0] rsp;
  entry_mask_t                    dat_req;
  entry_mask_t                    dat_first;
  home_dat_t     [NumEntries-1:0] dat;
  entry_mask_t                    done;
  stamp_t        [NumEntries-1:0] eligible_stamp;
  entry_mask_t                    eligible_wrapped;
  entry_mask_t                    compack_miss;

  // Grants
  entry_mask_t                    buf_grant;
  entry_mask_t                    lookup_grant;
  entry_mask_t                    round_grant;
  entry_mask_t                    bi_round_grant;
  entry_mask_t                    slc_grant;
  entry_mask_t                    mem_wr_grant;
  entry_mask_t                    rsp_grant;
  entry_mask_t                    dat_grant;

  // Admission
  logic                           adm_error;

  assign adm_error = !adm_i.region.hit || !adm_i.region.host_ok || (adm_i.req.op == OpIllegal);

  // Admission order of the entries
  entry_mask_t [NumEntries-1:0] older;

  slh_age_matrix #(
      .NUM(NumEntries)
  ) u_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_valid_i),
      .alloc_index_i(alloc_entry_i),
      .live_i       (busy),
      .older_o      (older)
  );

  assign entry_older_o = older;

  // Classes and ages. A transaction's own work has the class of its region
  // and the age of its admission. Back-invalidation work has the class and
  // age of its entry, or of the oldest entry waiting behind it on the victim
  // line.
  entry_mask_t                  own_urgent;
  entry_mask_t [NumEntries-1:0] own_age;
  entry_mask_t [NumEntries-1:0] bi_waiters;
  entry_mask_t [NumEntries-1:0] bi_heir;
  entry_mask_t                  bi_inherited;
  entry_mask_t                  bi_urgent;
  entry_mask_t [NumEntries-1:0] bi_age;
  entry_mask_t                  bi_inherit;
  entry_mask_t                  bi_had_heir_q;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      own_urgent[e] = lookup[e].time_critical;
      own_age[e] = '0;
      own_age[e][e] = 1'b1;
    end
  end

  for (genvar a = 0; a < NumEntries; a++) begin : gen_heir
    always_comb begin
      for (int w = 0; w < NumEntries; w++) begin
        bi_heir[a][w] = bi_waiters[a][w] &&
            ((bi_waiters[a] & ~older[w]) == (entry_mask_t'(1) << w));
      end
      bi_inherited[a] = bi_waiters[a] != '0;
      bi_urgent[a] = bi_inherited[a] ? ((bi_heir[a] & own_urgent) != '0) : own_urgent[a];
      bi_age[a] = bi_inherited[a] ? bi_heir[a] : own_age[a];
    end
  end

  // The first cycle with a heir, for the back-invalidation term
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_had_heir_q <= '0;
    end else begin
      bi_had_heir_q <= bi_inherited;
    end
  end

  assign bi_inherit = bi_inherited & ~bi_had_heir_q;

  // Port buffer reads, one per cycle. The port registers the line, so the
  // shared bus carries the requester read in the previous cycle. The same bus
  // carries a line passed along a chain, from the entry that offers it and in
  // that entry's class, because the offering entry waits for it. A line that
  // a back-invalidation passes on goes with the back-invalidation's key.
  entry_mask_t                  buf_urgent;
  entry_mask_t [NumEntries-1:0] buf_age;
  logic                         pass_q;
  logic                         pass_bi_q;
  entry_t                       pass_src_q;
  entry_mask_t                  buf_arb_grant;
  entry_t                       buf_arb_index;
  logic                         buf_arb_valid;
  requester_t                   buf_requester_q;
  line_t                        buf_data;
  line_strb_t                   buf_strb;
  logic                         buf_superseded;

  slh_class_arb #(
      .NUM_REQ (NumEntries),
      .NUM_AGES(NumEntries),
      .TURN    (BestEffortTurn)
  ) u_buf_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (buf_req),
      .urgent_i     (buf_urgent),
      .age_i        (buf_age),
      .older_i      (older),
      .advance_i    (1'b1),
      .grant_o      (buf_arb_grant),
      .grant_index_o(buf_arb_index),
      .grant_valid_o(buf_arb_valid)
  );

  assign buf_grant = buf_arb_grant;

  always_comb begin
    pass_taken = '0;
    bi_pass_taken = '0;
    for (int e = 0; e < NumEntries; e++) begin
      buf_urgent[e] = own_urgent[e];
      buf_age[e] = own_age[e];
      if (buf_pass[e]) begin
        buf_urgent[e] = pass_src_bi[e] ? bi_urgent[pass_src[e]] : own_urgent[pass_src[e]];
        buf_age[e] = pass_src_bi[e] ? bi_age[pass_src[e]] : own_age[pass_src[e]];
      end
    end
    if (buf_arb_valid && buf_pass[buf_arb_index]) begin
      if (pass_src_bi[buf_arb_index]) begin
        bi_pass_taken[pass_src[buf_arb_index]] = 1'b1;
      end else begin
        pass_taken[pass_src[buf_arb_index]] = 1'b1;
      end
    end
  end

  always_comb begin
    buf_read_o  = '0;
    buf_index_o = '0;
    if (buf_arb_valid && !buf_pass[buf_arb_index]) begin
      buf_read_o[requester[buf_arb_index]]  = 1'b1;
      buf_index_o[requester[buf_arb_index]] = buf_index[buf_arb_index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_requester_q <= '0;
      pass_q <= 1'b0;
      pass_bi_q <= 1'b0;
      pass_src_q <= '0;
    end else begin
      buf_requester_q <= requester[buf_arb_index];
      pass_q <= buf_arb_valid && buf_pass[buf_arb_index];
      pass_bi_q <= buf_arb_valid && buf_pass[buf_arb_index] && pass_src_bi[buf_arb_index];
      pass_src_q <= pass_src[buf_arb_index];
    end
  end

  // Requester numbers run past the nine ports, so the selects are decoded
  always_comb begin
    buf_data = '0;
    buf_strb = '0;
    buf_superseded = 1'b0;
    for (int r = 0; r < NumRequesters; r++) begin
      if (buf_requester_q == requester_t'(r)) begin
        buf_data = buf_data_i[r];
        buf_strb = buf_strb_i[r];
        buf_superseded = buf_superseded_i[r];
      end
    end
    if (pass_q) begin
      buf_data = pass_line[pass_src_q];
    end
  end

  // CompAck of each entry's own requester
  entry_mask_t                  compack_valid;
  txn_id_t     [NumEntries-1:0] compack_txn_id;

  always_comb begin
    compack_valid  = '0;
    compack_txn_id = '0;
    for (int e = 0; e < NumEntries; e++) begin
      for (int r = 0; r < NumRequesters; r++) begin
        if (requester[e] == requester_t'(r)) begin
          compack_valid[e]  = compack_valid_i[r];
          compack_txn_id[e] = compack_txn_id_i[r];
        end
      end
    end
  end

  // Lookup requests. The pipeline wants a request held until it is taken,
  // so a stalled winner keeps the slot.
  entry_mask_t lookup_arb_req;
  entry_mask_t lookup_arb_grant;
  entry_t      lookup_arb_index;
  logic        lookup_arb_valid;
  logic        lookup_stall_q;
  entry_t      lookup_stall_index_q;

  always_comb begin
    lookup_arb_req = lookup_req;
    if (lookup_stall_q) begin
      lookup_arb_req = '0;
      lookup_arb_req[lookup_stall_index_q] = lookup_req[lookup_stall_index_q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_stall_q <= 1'b0;
      lookup_stall_index_q <= '0;
    end else begin
      lookup_stall_q <= lookup_arb_valid && !lookup_req_ready_i;
      lookup_stall_index_q <= lookup_arb_index;
    end
  end

  // The SLC lookup of a back-invalidation's dirty line is its work
  entry_mask_t                  lookup_urgent;
  entry_mask_t [NumEntries-1:0] lookup_age;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      if (lookup[e].kind == LookupSlcDirty) begin
        lookup_urgent[e] = bi_urgent[e];
        lookup_age[e] = bi_age[e];
      end else begin
        lookup_urgent[e] = own_urgent[e];
        lookup_age[e] = own_age[e];
      end
    end
  end

  slh_class_arb #(
      .NUM_REQ (NumEntries),
      .NUM_AGES(NumEntries),
      .TURN    (BestEffortTurn)
  ) u_lookup_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (lookup_arb_req),
      .urgent_i     (lookup_urgent),
      .age_i        (lookup_age),
      .older_i      (older),
      .advance_i    (lookup_req_ready_i),
      .grant_o      (lookup_arb_grant),
      .grant_index_o(lookup_arb_index),
      .grant_valid_o(lookup_arb_valid)
  );

  assign lookup_req_valid_o = lookup_arb_valid;
  assign lookup_req_o = lookup[lookup_arb_index];
  assign lookup_grant = lookup_req_ready_i ? lookup_arb_grant : '0;

  // Lookup answers for the entries and the chains
  entry_mask_t lookup_rsp_valid;
  logic        answer_valid;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      lookup_rsp_valid[e] = lookup_rsp_valid_i && (lookup_rsp_i.entry == entry_t'(e));
    end
  end

  assign answer_valid = lookup_rsp_valid_i && !lookup_rsp_i.retry &&
      ((lookup_rsp_i.kind == LookupAccess) || (lookup_rsp_i.kind == LookupFilterRewrite));

  // Snoop rounds: own rounds and back-invalidations share one issue slot
  logic [NumRounds-1:0] round_arb_req;
  logic [NumRounds-1:0] round_arb_urgent;
  entry_mask_t [NumRounds-1:0] round_arb_age;
  logic [NumRounds-1:0] round_arb_grant;
  logic [RoundIndexWidth-1:0] round_arb_index;
  logic round_arb_valid;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      round_arb_req[2*e] = round_req[e];
      round_arb_req[2*e+1] = bi_round_req[e];
      round_arb_urgent[2*e] = own_urgent[e];
      round_arb_urgent[2*e+1] = bi_urgent[e];
      round_arb_age[2*e] = own_age[e];
      round_arb_age[2*e+1] = bi_age[e];
      round_grant[e] = round_arb_grant[2*e];
      bi_round_grant[e] = round_arb_grant[2*e+1];
    end
  end

  slh_class_arb #(
      .NUM_REQ (NumRounds),
      .NUM_AGES(NumEntries),
      .TURN    (BestEffortTurn)
  ) u_round_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (round_arb_req),
      .urgent_i     (round_arb_urgent),
      .age_i        (round_arb_age),
      .older_i      (older),
      .advance_i    (1'b1),
      .grant_o      (round_arb_grant),
      .grant_index_o(round_arb_index),
      .grant_valid_o(round_arb_valid)
  );

  assign round_valid_o = round_arb_valid;
  assign round_o = round_arb_index[0] ? bi_round[round_arb_index[RoundIndexWidth-1:1]] :
      round[round_arb_index[RoundIndexWidth-1:1]];

  // SLC data requests. Every access goes in class and age order. A victim
  // read takes the most urgent of its entry's key, the key of the oldest
  // entry waiting for the victim line and, while the entry holds a
  // back-invalidation, that one's key, because the waiters and the dirty
  // line's write both sit behind it. The entry's other accesses take the more
  // urgent of its own key and the back-invalidation's, because its own SLC
  // read goes before the dirty line's write. The data banks refuse a victim
  // read only while the victim buffer is full, and a refused winner would
  // hold every other access, so victim reads sit out from a refusal until the
  // buffer drains.
  entry_mask_t [NumEntries-1:0] sv_waiters;
  entry_mask_t [NumEntries-1:0] sv_heir;
  entry_mask_t                  sv_heir_urgent;
  entry_mask_t                  sv_heir_ahead;
  entry_mask_t                  slc_victim;
  entry_mask_t                  slc_bi_ahead;
  entry_mask_t                  slc_urgent;
  entry_mask_t [NumEntries-1:0] slc_age;
  entry_mask_t                  slc_arb_req;
  entry_mask_t                  slc_arb_grant;
  entry_t                       slc_arb_index;
  logic                         slc_arb_valid;
  logic                         victim_pop;
  logic                         victim_full_q;

  // Key a is ahead of key b: more urgent, or of the class and older
  function automatic logic key_ahead(logic urgent_a, entry_mask_t age_a, logic urgent_b,
                                     entry_mask_t age_b, entry_mask_t [NumEntries-1:0] order);
    logic earlier;
    earlier = 1'b0;
    for (int x = 0; x < NumEntries; x++) begin
      if (age_a[x]) begin
        earlier |= (order[x] & age_b) != '0;
      end
    end
    return (urgent_a && !urgent_b) || ((urgent_a == urgent_b) && earlier);
  endfunction

  for (genvar a = 0; a < NumEntries; a++) begin : gen_victim_heir
    always_comb begin
      for (int w = 0; w < NumEntries; w++) begin
        sv_heir[a][w] = sv_waiters[a][w] &&
            ((sv_waiters[a] & ~older[w]) == (entry_mask_t'(1) << w));
      end
      sv_heir_urgent[a] = (sv_heir[a] & own_urgent) != '0;
      sv_heir_ahead[a] = (sv_heir[a] != '0) &&
          key_ahead(sv_heir_urgent[a], sv_heir[a], own_urgent[a], own_age[a], older);
    end
  end

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      slc_victim[e] = slc[e].access == SlcReadToVictim;
      slc_bi_ahead[e] = bi_claim[e] &&
          key_ahead(bi_urgent[e], bi_age[e], own_urgent[e], own_age[e], older);
      slc_urgent[e] = own_urgent[e];
      slc_age[e] = own_age[e];
      if (slc_victim[e] && sv_heir_ahead[e]) begin
        slc_urgent[e] = sv_heir_urgent[e];
        slc_age[e] = sv_heir[e];
      end
      if (slc_bi_ahead[e] && key_ahead(
              bi_urgent[e], bi_age[e], slc_urgent[e], slc_age[e], older
          )) begin
        slc_urgent[e] = bi_urgent[e];
        slc_age[e] = bi_age[e];
      end
    end
  end

  assign victim_pop  = victim_valid_i && victim_ready_i;
  assign slc_arb_req = victim_full_q ? (slc_req & ~slc_victim) : slc_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_full_q <= 1'b0;
    end else if (victim_pop) begin
      victim_full_q <= 1'b0;
    end else if (slc_req_valid_o && !slc_req_ready_i) begin
      victim_full_q <= 1'b1;
    end
  end

  slh_class_arb #(
      .NUM_REQ (NumEntries),
      .NUM_AGES(NumEntries),
      .TURN    (BestEffortTurn)
  ) u_slc_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (slc_arb_req),
      .urgent_i     (slc_urgent),
      .age_i        (slc_age),
      .older_i      (older),
      .advance_i    (slc_req_ready_i),
      .grant_o      (slc_arb_grant),
      .grant_index_o(slc_arb_index),
      .grant_valid_o(slc_arb_valid)
  );

  assign slc_req_valid_o = slc_arb_valid;
  assign slc_req_o = slc[slc_arb_index];
  assign slc_grant = slc_req_ready_i ? slc_arb_grant : '0;

  // Memory reads come straight from the lookup answer, one per cycle
  always_comb begin
    mem_rd_valid_o = 1'b0;
    mem_rd_o = '0;
    for (int e = 0; e < NumEntries; e++) begin
      if (mem_rd_valid[e]) begin
        mem_rd_valid_o = 1'b1;
        mem_rd_o = mem_rd[e];
      end
    end
  end

  // Memory writes, time critical first, then oldest. Two writes of one line
  // never wait here together, because an entry writes its line only once the
  // writes of the entries ahead are taken, so the queue still sees each line's
  // writes in age order. The victim buffer has a queue port of its own and counts as
  // time critical and older than every entry. The queue gives a freed line to
  // a tracker write before the victim buffer, so after each tracker write that
  // went in while a victim waited, the tracker holds back until that victim
  // is in.
  entry_mask_t                  mem_urgent;
  entry_mask_t [NumEntries-1:0] mem_age;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      if (mem_wr[e].kind == MemWriteBackInval) begin
        mem_urgent[e] = bi_urgent[e];
        mem_age[e] = bi_age[e];
      end else begin
        mem_urgent[e] = own_urgent[e];
        mem_age[e] = own_age[e];
      end
    end
  end

  entry_mask_t mem_arb_req;
  entry_mask_t mem_arb_grant;
  entry_t      mem_arb_index;
  logic        mem_arb_valid;
  logic        yield_q;

  assign mem_arb_req = yield_q ? '0 : mem_wr_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      yield_q <= 1'b0;
    end else if (!victim_valid_i || victim_pop) begin
      yield_q <= 1'b0;
    end else if (mem_wr_valid_o && mem_wr_ready_i) begin
      yield_q <= 1'b1;
    end
  end

  slh_class_arb #(
      .NUM_REQ (NumEntries),
      .NUM_AGES(NumEntries),
      .TURN    (BestEffortTurn)
  ) u_mem_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (mem_arb_req),
      .urgent_i     (mem_urgent),
      .age_i        (mem_age),
      .older_i      (older),
      .advance_i    (mem_wr_ready_i),
      .grant_o      (mem_arb_grant),
      .grant_index_o(mem_arb_index),
      .grant_valid_o(mem_arb_valid)
  );

  assign mem_wr_valid_o = mem_arb_valid;
  assign mem_wr_o = mem_wr[mem_arb_index];
  assign mem_wr_grant = mem_wr_ready_i ? mem_arb_grant : '0;

  // Clean to physical storage completions
  entry_mask_t persist_done;
  logic        persist_error;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      persist_done[e] = mem_wr_done_valid_i && (mem_wr_done_i.entry == entry_t'(e));
    end
  end

  assign persist_error = mem_wr_done_i.err != ErrOkay;

  // TC_ENTRIES for the term checks. A lowered field keeps its old value until
  // the tracker is empty, because transactions admitted under the old value
  // can still be in flight.
  tc_entries_t tc_checked_q;
  tc_entries_t tc_checked;

  always_comb begin
    for (int c = 0; c < NumClusters; c++) begin
      tc_checked[c] = (tc_entries_i[c] > tc_checked_q[c]) ? tc_entries_i[c] : tc_checked_q[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tc_checked_q <= '0;
    end else if (busy == '0) begin
      tc_checked_q <= tc_entries_i;
    end else begin
      tc_checked_q <= tc_checked;
    end
  end

  // What a new transaction finds ahead of it on its line, for the check of
  // its whole latency
  seen_t                        adm_seen;
  op_e         [NumEntries-1:0] entry_op;
  entry_mask_t                  entry_broken;
  logic                         contract_broken;
  logic                         queue_late;

`ifdef SLH_ASSERTS_ON
  always_comb begin
    adm_seen = '0;
    for (int x = 0; x < NumEntries; x++) begin
      if (own_claim[x] && (line[x] == adm_i.req.line) && (entry_t'(x) != adm_i.entry)) begin
        if (32'(requester[x]) == MaintRequester) begin
          adm_seen.engine += 4'd1;
        end else begin
          adm_seen.peers += 4'd1;
        end
        if (drops_line(entry_op[x])) begin
          adm_seen.dropping += 4'd1;
        end
      end
      if (bi_claim[x] && (bi_line[x] == adm_i.req.line)) begin
        adm_seen.back_inval = 1'b1;
      end
      if (busy[x] && (entry_t'(x) != adm_i.entry) &&
          (own_urgent[x] == adm_i.region.time_critical)) begin
        adm_seen.older += 4'd1;
      end
    end
    if (answer_valid && lookup_rsp_i.back_inval_valid &&
        (lookup_rsp_i.back_inval_line == adm_i.req.line)) begin
      adm_seen.back_inval = 1'b1;
    end
  end
`else
  assign adm_seen = '0;
`endif

  assign contract_broken = entry_broken != '0;

  // The write queue has room for every victim while DRAM answers writes
  // within the controller's write rule, so a victim that waits for room
  // means that rule is broken. The latency checks are excused from then on,
  // as for a late snoop.
  assign queue_late = victim_valid_i && !victim_ready_i;

  // Entries
  for (genvar e = 0; e < NumEntries; e++) begin : gen_entry
    slh_tracker_entry #(
        .Build(Build),
        .Index(e)
    ) u_entry (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .snoop_timeout_i    (snoop_timeout_i),
        .compack_timeout_i  (compack_timeout_i),
        .urgent_hosts_i     (urgent_hosts_i),
        .tc_entries_i       (tc_checked),
        .alloc_i            (alloc_valid_i && (alloc_entry_i == entry_t'(e))),
        .adm_valid_i        (adm_valid_i && (adm_i.entry == entry_t'(e))),
        .adm_i              (adm_i),
        .now_i              (now_i),
        .released_i         (released[e]),
        .clear_i            (clear[e]),
        .bi_released_i      (bi_released[e]),
        .bi_urgent_i        (bi_urgent[e]),
        .bi_inherit_i       (bi_inherit[e]),
        .seen_i             (adm_seen),
        .queue_late_i       (queue_late),
        .contract_broken_i  (contract_broken),
        .broken_o           (entry_broken[e]),
        .op_o               (entry_op[e]),
        .busy_o             (busy[e]),
        .own_claim_o        (own_claim[e]),
        .hold_o             (hold[e]),
        .pass_src_valid_i   (pass_src_valid[e]),
        .pass_src_bi_i      (pass_src_bi[e]),
        .successor_i        (successor[e]),
        .pass_taken_i       (pass_taken[e]),
        .pass_poison_i      (pass_poison[pass_src_q]),
        .pass_void_i        (pass_void[pass_src_q]),
        .pass_line_bi_i     (pass_bi_q),
        .pass_avail_o       (pass_avail[e]),
        .pass_poison_o      (pass_poison[e]),
        .pass_void_o        (pass_void[e]),
        .pass_line_o        (pass_line[e]),
        .buf_pass_o         (buf_pass[e]),
        .bi_take_valid_i    (bi_take_valid[e]),
        .bi_waited_i        (bi_inherited[e]),
        .bi_pass_taken_i    (bi_pass_taken[e]),
        .bi_pass_avail_o    (bi_pass_avail[e]),
        .line_o             (line[e]),
        .passed_o           (passed[e]),
        .bi_claim_o         (bi_claim[e]),
        .bi_line_o          (bi_line[e]),
        .sv_claim_o         (sv_claim[e]),
        .sv_line_o          (sv_line[e]),
        .pin_valid_o        (pin_valid_o[e]),
        .pin_way_o          (pin_way_o[e]),
        .bi_pin_valid_o     (bi_pin_valid_o[e]),
        .bi_pin_way_o       (bi_pin_way_o[e]),
        .buf_req_o          (buf_req[e]),
        .requester_o        (requester[e]),
        .buf_index_o        (buf_index[e]),
        .buf_grant_i        (buf_grant[e]),
        .buf_data_i         (buf_data),
        .buf_strb_i         (buf_strb),
        .buf_superseded_i   (buf_superseded),
        .lookup_req_o       (lookup_req[e]),
        .lookup_o           (lookup[e]),
        .lookup_grant_i     (lookup_grant[e]),
        .lookup_rsp_valid_i (lookup_rsp_valid[e]),
        .lookup_rsp_i       (lookup_rsp_i),
        .round_req_o        (round_req[e]),
        .round_o            (round[e]),
        .round_grant_i      (round_grant[e]),
        .bi_round_req_o     (bi_round_req[e]),
        .bi_round_o         (bi_round[e]),
        .bi_round_grant_i   (bi_round_grant[e]),
        .snp_data_valid_i   (snp_data_valid_i),
        .snp_data_i         (snp_data_i),
        .own_done_valid_i   (own_done_valid_i[e]),
        .own_done_i         (own_done_i[e]),
        .bi_done_valid_i    (bi_done_valid_i[e]),
        .bi_done_i          (bi_done_i[e]),
        .slc_req_o          (slc_req[e]),
        .slc_o              (slc[e]),
        .slc_grant_i        (slc_grant[e]),
        .slc_rsp_valid_i    (slc_rsp_valid_i),
        .slc_rsp_i          (slc_rsp_i),
        .mem_rd_valid_o     (mem_rd_valid[e]),
        .mem_rd_o           (mem_rd[e]),
        .mem_rd_data_valid_i(mem_rd_data_valid_i),
        .mem_rd_data_i      (mem_rd_data_i),
        .mem_rd_late_i      (mem_rd_late_i[e]),
        .mem_queue_valid_i  (mem_queue_line_valid_i),
        .mem_queue_line_i   (mem_queue_line_i),
        .mem_wr_req_o       (mem_wr_req[e]),
        .mem_wr_o           (mem_wr[e]),
        .mem_wr_grant_i     (mem_wr_grant[e]),
        .persist_done_i     (persist_done[e]),
        .persist_error_i    (persist_error),
        .rsp_req_o          (rsp_req[e]),
        .rsp_o              (rsp[e]),
        .rsp_grant_i        (rsp_grant[e]),
        .dat_req_o          (dat_req[e]),
        .dat_first_o        (dat_first[e]),
        .dat_o              (dat[e]),
        .dat_grant_i        (dat_grant[e]),
        .compack_valid_i    (compack_valid[e]),
        .compack_txn_id_i   (compack_txn_id[e]),
        .done_o             (done[e]),
        .eligible_stamp_o   (eligible_stamp[e]),
        .eligible_wrapped_o (eligible_wrapped[e]),
        .compack_miss_o     (compack_miss[e])
    );
  end

  assign entry_busy_o = busy;
  assign pin_line_o = line;
  assign bi_pin_line_o = bi_line;
  assign entry_line_o = line;

  // Same-line chains
  slh_tracker_chain u_chain (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .adm_valid_i      (adm_valid_i && !adm_error),
      .adm_entry_i      (adm_i.entry),
      .adm_line_i       (adm_i.req.line),
      .answer_valid_i   (answer_valid),
      .answer_entry_i   (lookup_rsp_i.entry),
      .answer_bi_valid_i(lookup_rsp_i.back_inval_valid && (lookup_rsp_i.back_inval_targets != '0)),
      .answer_bi_line_i (lookup_rsp_i.back_inval_line),
      .answer_sv_valid_i(lookup_rsp_i.slc_victim_valid && lookup_rsp_i.slc_victim_dirty),
      .answer_sv_line_i (lookup_rsp_i.slc_victim_line),
      .own_claim_i      (own_claim),
      .hold_i           (hold),
      .pass_avail_i     (pass_avail),
      .bi_pass_avail_i  (bi_pass_avail),
      .line_i           (line),
      .passed_i         (passed),
      .bi_claim_i       (bi_claim),
      .bi_line_i        (bi_line),
      .sv_claim_i       (sv_claim),
      .sv_line_i        (sv_line),
      .released_o       (released),
      .clear_o          (clear),
      .pass_src_valid_o (pass_src_valid),
      .bi_take_valid_o  (bi_take_valid),
      .pass_src_o       (pass_src),
      .pass_src_bi_o    (pass_src_bi),
      .successor_o      (successor),
      .bi_released_o    (bi_released),
      .waiting_o        (waiting_o),
      .bi_waiters_o     (bi_waiters),
      .sv_waiters_o     (sv_waiters)
  );

  // Responses
  slh_tracker_reply #(
      .Build(Build)
  ) u_reply (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .requester_i     (requester),
      .urgent_i        (own_urgent),
      .older_i         (older),
      .rsp_req_i       (rsp_req),
      .rsp_i           (rsp),
      .rsp_grant_o     (rsp_grant),
      .dat_req_i       (dat_req),
      .dat_first_i     (dat_first),
      .dat_i           (dat),
      .dat_grant_o     (dat_grant),
      .port_rsp_valid_o(port_rsp_valid_o),
      .port_rsp_o      (port_rsp_o),
      .port_dat_valid_o(port_dat_valid_o),
      .port_dat_o      (port_dat_o)
  );

  // Events
  assign txn_done_o = done;
  assign txn_requester_o = requester;
  assign txn_eligible_o = eligible_stamp;
  assign txn_wrapped_o = eligible_wrapped;
  assign txn_finish_o = now_i;
  assign filter_hit_o = answer_valid && (lookup_rsp_i.kind == LookupAccess) &&
      lookup_rsp_i.filter_used && lookup_rsp_i.filter_hit;
  assign snoops_sent_o = round_valid_o ? 3'($countones(round_o.targets)) : 3'd0;
  assign back_inval_o = round_valid_o && round_o.back_inval;
  assign compack_miss_o = compack_miss != '0;

  // Lowest entry that missed its CompAck, for the log
  always_comb begin
    compack_log_o = '0;
    for (int e = NumEntries - 1; e >= 0; e--) begin
      if (compack_miss[e]) begin
        compack_log_o.requester = requester[e];
        compack_log_o.txn_id = rsp[e].txn_id;
        compack_log_o.line = line[e];
      end
    end
  end

  logic unused_wr_done;

  assign unused_wr_done = ^{mem_wr_done_i.line, FilterEntries};

  // Checks
  `SLH_ASSERT(AllocFree, alloc_valid_i |-> !busy[alloc_entry_i])
  `SLH_ASSERT(AdmitAllocated, adm_valid_i |-> busy[adm_i.entry])
  `SLH_ASSERT(OneReadPerCycle, $onehot0(mem_rd_valid))
  `SLH_ASSERT(LookupHeld,
              lookup_req_valid_o && !lookup_req_ready_i |=> lookup_req_valid_o && $stable
              (lookup_req_o))
  `SLH_ASSERT(SlcRefusesOnlyVictims,
              slc_req_valid_o && !slc_req_ready_i |-> slc_req_o.access == SlcReadToVictim)
  `SLH_ASSERT(VictimReadsWaitForRoom,
              victim_full_q |-> !(slc_req_valid_o && (slc_req_o.access == SlcReadToVictim)))
  `SLH_ASSERT(TrackerYieldsToVictim, yield_q |-> !mem_wr_valid_o)
  `SLH_COVER(VictimBufferFull, victim_full_q && (slc_req & slc_victim) != '0)
  `SLH_COVER(TrackerYields, yield_q && mem_wr_req != '0)
  `SLH_ASSERT(MemWriteHeld, mem_wr_valid_o && !mem_wr_ready_i |=> mem_wr_valid_o)
  `SLH_ASSERT(SnoopDoneForOpenRound, ((own_done_valid_i | bi_done_valid_i) & ~busy) == '0)
  `SLH_ASSERT_KNOWN(LookupValidKnown, lookup_req_valid_o)
  `SLH_ASSERT_KNOWN(RoundValidKnown, round_valid_o)
  `SLH_ASSERT_KNOWN(SlcValidKnown, slc_req_valid_o)
  `SLH_ASSERT_KNOWN(MemValidKnown, mem_wr_valid_o)
  `SLH_ASSERT_KNOWN(BusyKnown, entry_busy_o)

  // Pinned ways in one set belong to one line
  logic pin_conflict;

  always_comb begin
    pin_conflict = 1'b0;
    for (int a = 0; a < NumEntries; a++) begin
      for (int b = 0; b < NumEntries; b++) begin
        if ((a != b) && pin_valid_o[a] && pin_valid_o[b] && (pin_way_o[a] == pin_way_o[b]) &&
            (line[a][SlcSetWidth-1:0] == line[b][SlcSetWidth-1:0])) begin
          pin_conflict |= line[a] != line[b];
        end
      end
    end
  end

  `SLH_ASSERT(PinnedWayHasOneLine, !pin_conflict)

`ifdef SLH_ASSERTS_ON
  // Every request to a shared resource is granted within a fixed number of
  // grants to others, by class, counted for the worst region table: every
  // other entry older and of the class. Cycles in which the resource itself
  // is not ready do not count, because they are bounded by its own contract.
  // A change of a request's class or age starts its count again.
  localparam uses_t Uses = transaction_uses(Build);
  localparam int unsigned Others = NumEntries - 1;
  localparam int unsigned UrgentLookupLimit = urgent_grants(Others * 32'(Uses.entry));
  localparam int unsigned UrgentRoundLimit = urgent_grants(Others * 32'(Uses.round));
  localparam int unsigned UrgentSlcLimit = urgent_grants(Others * 32'(Uses.slc));
  localparam int unsigned UrgentWriteLimit = urgent_grants(Others * 32'(Uses.write));
  localparam int unsigned UrgentBufferLimit = urgent_grants(Others * 32'(Uses.buffer));
  localparam int unsigned RelaxedLookupLimit = relaxed_grants(Others * 32'(Uses.entry), 1'b1);
  localparam int unsigned RelaxedRoundLimit = relaxed_grants(Others * 32'(Uses.round), 1'b1);
  localparam int unsigned RelaxedSlcLimit = relaxed_grants(Others * 32'(Uses.slc), 1'b1);
  localparam int unsigned RelaxedWriteLimit = relaxed_grants(Others * 32'(Uses.write), 1'b1);
  localparam int unsigned RelaxedBufferLimit = relaxed_grants(Others * 32'(Uses.buffer), 1'b1);
  localparam int unsigned ResponseWaitLimit = NumEntries;
  // A best-effort line waits at most 8 * (E + uC + 1) cycles, and a requester
  // holds at most 8 entries, two of them time critical
  localparam int unsigned MaxRequesterEntries = 8;
  localparam int unsigned DataWaitLimit =
      2 * BeatsPerLine * (MaxRequesterEntries + EntriesPerCluster + 1);

  typedef logic [15:0] wait_t;

  entry_mask_t                  lookup_urgent_q;
  entry_mask_t [NumEntries-1:0] lookup_age_q;
  logic        [ NumRounds-1:0] round_urgent_q;
  entry_mask_t [ NumRounds-1:0] round_age_q;
  entry_mask_t                  slc_urgent_q;
  entry_mask_t [NumEntries-1:0] slc_age_q;
  entry_mask_t                  mem_urgent_q;
  entry_mask_t [NumEntries-1:0] mem_age_q;
  wait_t       [NumEntries-1:0] lookup_wait_q;
  wait_t       [NumEntries-1:0] round_wait_q;
  wait_t       [NumEntries-1:0] bi_round_wait_q;
  wait_t       [NumEntries-1:0] slc_wait_q;
  wait_t       [NumEntries-1:0] mem_wait_q;
  wait_t       [NumEntries-1:0] buf_wait_q;
  wait_t       [NumEntries-1:0] rsp_wait_q;
  wait_t       [NumEntries-1:0] dat_wait_q;

  function automatic wait_t waited(wait_t count, logic waiting, logic granted);
    if (granted) begin
      return '0;
    end
    return waiting ? count + 1'b1 : count;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_urgent_q <= '0;
      lookup_age_q <= '0;
      round_urgent_q <= '0;
      round_age_q <= '0;
      slc_urgent_q <= '0;
      slc_age_q <= '0;
      mem_urgent_q <= '0;
      mem_age_q <= '0;
      lookup_wait_q <= '0;
      round_wait_q <= '0;
      bi_round_wait_q <= '0;
      slc_wait_q <= '0;
      mem_wait_q <= '0;
      buf_wait_q <= '0;
      rsp_wait_q <= '0;
      dat_wait_q <= '0;
    end else begin
      lookup_urgent_q <= lookup_urgent;
      lookup_age_q <= lookup_age;
      round_urgent_q <= round_arb_urgent;
      round_age_q <= round_arb_age;
      slc_urgent_q <= slc_urgent;
      slc_age_q <= slc_age;
      mem_urgent_q <= mem_urgent;
      mem_age_q <= mem_age;
      for (int e = 0; e < NumEntries; e++) begin
        lookup_wait_q[e] <= waited(
            lookup_wait_q[e],
            lookup_req[e] && !lookup_grant[e] && lookup_req_ready_i,
            !lookup_req[e] || lookup_grant[e] || (lookup_urgent[e] != lookup_urgent_q[e]) ||
                (lookup_age[e] != lookup_age_q[e])
        );
        round_wait_q[e] <= waited(
            round_wait_q[e], round_req[e] && !round_grant[e], !round_req[e] || round_grant[e]
        );
        bi_round_wait_q[e] <= waited(
            bi_round_wait_q[e],
            bi_round_req[e] && !bi_round_grant[e],
            !bi_round_req[e] || bi_round_grant[e] ||
                (round_arb_urgent[2*e+1] != round_urgent_q[2*e+1]) ||
                (round_arb_age[2*e+1] != round_age_q[2*e+1])
        );
        slc_wait_q[e] <= waited(
            slc_wait_q[e],
            slc_arb_req[e] && !slc_grant[e] && slc_req_ready_i,
            slc_grant[e] || !slc_req[e] || (slc_urgent[e] != slc_urgent_q[e]) ||
                (slc_age[e] != slc_age_q[e])
        );
        mem_wait_q[e] <= waited(
            mem_wait_q[e],
            mem_arb_req[e] && !mem_wr_grant[e] && mem_wr_ready_i,
            mem_wr_grant[e] || (mem_urgent[e] != mem_urgent_q[e]) || (mem_age[e] != mem_age_q[e])
        );
        buf_wait_q[e] <= waited(
            buf_wait_q[e], buf_req[e] && !buf_grant[e], !buf_req[e] || buf_grant[e]
        );
        rsp_wait_q[e] <= waited(
            rsp_wait_q[e], rsp_req[e] && !rsp_grant[e], !rsp_req[e] || rsp_grant[e]
        );
        dat_wait_q[e] <= waited(
            dat_wait_q[e], dat_req[e] && !dat_grant[e], !dat_req[e] || dat_grant[e]
        );
      end
    end
  end

  // Lines one transaction puts into the write queue, victims included. The
  // queue depth rests on two per transaction, a timed-out one included.
  logic        [NumEntries-1:0][1:0] queue_lines_q;
  entry_mask_t                       queue_line_taken;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      queue_line_taken[e] = (slc_grant[e] && slc_victim[e]) ||
          (mem_wr_grant[e] && !((mem_wr[e].kind == MemWritePersist) && (mem_wr[e].strb == '0)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_lines_q <= '0;
    end else begin
      for (int e = 0; e < NumEntries; e++) begin
        if (alloc_valid_i && (alloc_entry_i == entry_t'(e))) begin
          queue_lines_q[e] <= '0;
        end else begin
          if (queue_line_taken[e] && (queue_lines_q[e] != 2'd3)) begin
            queue_lines_q[e] <= queue_lines_q[e] + 2'd1;
          end
        end
      end
    end
  end

  // The urgent-first port keeps each line's writes in age order only while no
  // two writes of one line wait at it together
  logic same_line_writes;

  always_comb begin
    same_line_writes = 1'b0;
    for (int a = 0; a < NumEntries; a++) begin
      for (int b = a + 1; b < NumEntries; b++) begin
        if (mem_wr_req[a] && mem_wr_req[b] && (mem_wr[a].line == mem_wr[b].line)) begin
          same_line_writes = 1'b1;
        end
      end
    end
  end

  `SLH_ASSERT(OneWritePerLineAtPort, !same_line_writes)

  for (genvar e = 0; e < NumEntries; e++) begin : gen_bound
    wait_t lookup_limit;
    wait_t round_limit;
    wait_t bi_round_limit;
    wait_t slc_limit;
    wait_t mem_limit;
    wait_t buf_limit;

    assign lookup_limit = wait_t'(lookup_urgent[e] ? UrgentLookupLimit : RelaxedLookupLimit);
    assign round_limit = wait_t'(own_urgent[e] ? UrgentRoundLimit : RelaxedRoundLimit);
    assign bi_round_limit = wait_t'(bi_urgent[e] ? UrgentRoundLimit : RelaxedRoundLimit);
    assign slc_limit = wait_t'(slc_urgent[e] ? UrgentSlcLimit : RelaxedSlcLimit);
    assign mem_limit = wait_t'(mem_urgent[e] ? UrgentWriteLimit : RelaxedWriteLimit);
    assign buf_limit = wait_t'(buf_urgent[e] ? UrgentBufferLimit : RelaxedBufferLimit);

    `SLH_ASSERT(LookupGrantBounded, lookup_wait_q[e] <= lookup_limit)
    `SLH_ASSERT(RoundGrantBounded, round_wait_q[e] <= round_limit)
    `SLH_ASSERT(BackInvalRoundGrantBounded, bi_round_wait_q[e] <= bi_round_limit)
    `SLH_ASSERT(SlcGrantBounded, slc_wait_q[e] <= slc_limit)
    `SLH_ASSERT(MemWriteGrantBounded, mem_wait_q[e] <= mem_limit)
    `SLH_ASSERT(BufferGrantBounded, buf_wait_q[e] <= buf_limit)
    `SLH_ASSERT(ResponseGrantBounded, rsp_wait_q[e] < wait_t'(ResponseWaitLimit))
    `SLH_ASSERT(DataGrantBounded, dat_wait_q[e] <= wait_t'(DataWaitLimit))
    `SLH_ASSERT(TwoQueueLinesPerTransaction, queue_lines_q[e] <= 2'd2)
  end

  // Back-invalidation keys: the heir is the oldest waiter, and the key stays
  // while the claim is held
  entry_mask_t [NumEntries-1:0] bi_heir_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_heir_q <= '0;
    end else begin
      bi_heir_q <= bi_heir;
    end
  end

  for (genvar a = 0; a < NumEntries; a++) begin : gen_heir_checks
    `SLH_ASSERT(HeirIsOneWaiter,
                bi_inherited[a] |-> $onehot(bi_heir[a]) && ((bi_heir[a] & ~bi_waiters[a]) == '0))
    `SLH_ASSERT(HeirIsLive, (bi_heir[a] & ~busy) == '0)
    `SLH_ASSERT(HeirKeptWhileClaimed,
                bi_had_heir_q[a] && bi_claim[a] |-> bi_inherited[a] && (bi_heir[a] == bi_heir_q[a]))
    `SLH_ASSERT(BackInvalTakesHeirKey,
                bi_inherited[a] |-> (bi_age[a] == bi_heir[a]) &&
                (bi_urgent[a] == ((bi_heir[a] & own_urgent) != '0)))
    `SLH_ASSERT(BackInvalOwnKeyAlone,
                !bi_inherited[a] |-> (bi_age[a] == own_age[a]) && (bi_urgent[a] == own_urgent[a]))
    `SLH_COVER(InheritedAgeInEffect,
               bi_inherited[a] && (bi_round_req[a] ||
               (lookup_req[a] && (lookup[a].kind == LookupSlcDirty)) ||
               (mem_wr_req[a] && (mem_wr[a].kind == MemWriteBackInval)) ||
               (slc_req[a] && slc_bi_ahead[a])))
    `SLH_COVER(InheritedClassRaised, bi_inherited[a] && bi_urgent[a] && !own_urgent[a])
    for (genvar w = 0; w < NumEntries; w++) begin : gen_waiter
      `SLH_ASSERT(HeirIsOldestWaiter,
                  bi_heir[a][w] |-> (bi_waiters[a] & ~older[w]) == (entry_mask_t'(1) << w))
    end
  end

  // A later admission is never granted ahead of an older waiting request of
  // its class, checked on the admission order at the entry arbiters
  function automatic logic age_before(entry_mask_t first, entry_mask_t second,
                                      entry_mask_t [NumEntries-1:0] order);
    logic earlier;
    earlier = 1'b0;
    for (int a = 0; a < NumEntries; a++) begin
      if (first[a]) begin
        earlier |= (order[a] & second) != '0;
      end
    end
    return earlier;
  endfunction

  logic lookup_passed;
  logic mem_passed;
  logic buf_passed;

  always_comb begin
    lookup_passed = 1'b0;
    mem_passed = 1'b0;
    buf_passed = 1'b0;
    for (int y = 0; y < NumEntries; y++) begin
      lookup_passed |= lookup_arb_valid && lookup_arb_req[y] &&
          (lookup_urgent[y] == lookup_urgent[lookup_arb_index]) &&
          age_before(
          lookup_age[y], lookup_age[lookup_arb_index], older
      );
      mem_passed |= mem_arb_valid && mem_arb_req[y] &&
          (mem_urgent[y] == mem_urgent[mem_arb_index]) &&
          age_before(
          mem_age[y], mem_age[mem_arb_index], older
      );
      buf_passed |= buf_arb_valid && buf_req[y] &&
          (buf_urgent[y] == buf_urgent[buf_arb_index]) &&
          age_before(
          buf_age[y], buf_age[buf_arb_index], older
      );
    end
  end

  // At the SLC data port a victim read goes in the order of the key it
  // carries. That key is its entry's own, a waiter's or the entry's
  // back-invalidation's, and never behind any of them.
  logic        slc_passed;
  entry_mask_t slc_victim_behind;
  entry_mask_t slc_victim_foreign;

  always_comb begin
    slc_passed = 1'b0;
    for (int y = 0; y < NumEntries; y++) begin
      slc_passed |= slc_arb_valid && slc_arb_req[y] &&
          (slc_urgent[y] == slc_urgent[slc_arb_index]) &&
          age_before(slc_age[y], slc_age[slc_arb_index], older);
    end
    for (int a = 0; a < NumEntries; a++) begin
      slc_victim_behind[a] = key_ahead(own_urgent[a], own_age[a], slc_urgent[a], slc_age[a], older)
          || (bi_claim[a] && key_ahead(bi_urgent[a], bi_age[a], slc_urgent[a], slc_age[a], older));
      slc_victim_foreign[a] = !((slc_urgent[a] == own_urgent[a]) && (slc_age[a] == own_age[a])) &&
          !(bi_claim[a] && (slc_urgent[a] == bi_urgent[a]) && (slc_age[a] == bi_age[a]));
      for (int w = 0; w < NumEntries; w++) begin
        if (sv_waiters[a][w]) begin
          slc_victim_behind[a] |= key_ahead(
              own_urgent[w], own_age[w], slc_urgent[a], slc_age[a], older
          );
          if ((slc_urgent[a] == own_urgent[w]) && (slc_age[a] == own_age[w])) begin
            slc_victim_foreign[a] = 1'b0;
          end
        end
      end
      slc_victim_behind[a] &= slc_req[a] && slc_victim[a];
      slc_victim_foreign[a] &= slc_req[a] && slc_victim[a];
    end
  end

  `SLH_ASSERT(SlcOldestOfClass, !slc_passed)
  `SLH_ASSERT(SlcVictimReadKeyOfWaiters, (slc_victim_behind | slc_victim_foreign) == '0)
  `SLH_COVER(SlcVictimReadRaised, (slc_req & slc_victim & sv_heir_ahead) != '0)
  `SLH_COVER(SlcVictimReadBackInvalKey,
             (slc_req & slc_victim & slc_bi_ahead & ~sv_heir_ahead) != '0)
  `SLH_ASSERT(LookupOldestOfClass, !lookup_passed)
  `SLH_ASSERT(WriteOldestOfClass, !mem_passed)
  `SLH_ASSERT(BufferOldestOfClass, !buf_passed)
`endif

endmodule
