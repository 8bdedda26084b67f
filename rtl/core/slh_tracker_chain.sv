// Same-line chains of the tracker
//
// Every entry claims its own line from admission until it finishes with it,
// and may later claim a back-invalidation line and a dirty SLC victim line.
// A new entry waits for every live claim on its line, so entries on one line
// run in admission order. It is released when every entry ahead has handed
// the line over, and its line is clear once their SLC writes are taken too.
// An entry that has settled offers its line to the entry right behind it,
// which takes it before it is released. A back-invalidation waits for the
// entries on its line that have passed the lookup, takes the line from the
// last of them, and passes its own line on to the first entry behind it.
`include "slh_assert.svh"

module slh_tracker_chain
  import slh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // New entry, not an error
    input logic       adm_valid_i,
    input entry_t     adm_entry_i,
    input line_addr_t adm_line_i,

    // Lookup answer of an access that was not sent back
    input logic       answer_valid_i,
    input entry_t     answer_entry_i,
    input logic       answer_bi_valid_i,
    input line_addr_t answer_bi_line_i,
    input logic       answer_sv_valid_i,
    input line_addr_t answer_sv_line_i,

    // Claims held by the entries
    input logic       [NumEntries-1:0] own_claim_i,
    input logic       [NumEntries-1:0] hold_i,
    input logic       [NumEntries-1:0] pass_avail_i,
    input logic       [NumEntries-1:0] bi_pass_avail_i,
    input line_addr_t [NumEntries-1:0] line_i,
    input logic       [NumEntries-1:0] passed_i,
    input logic       [NumEntries-1:0] bi_claim_i,
    input line_addr_t [NumEntries-1:0] bi_line_i,
    input logic       [NumEntries-1:0] sv_claim_i,
    input line_addr_t [NumEntries-1:0] sv_line_i,

    output logic [NumEntries-1:0] released_o,
    output logic [NumEntries-1:0] clear_o,
    output logic [NumEntries-1:0] pass_src_valid_o,
    output logic [NumEntries-1:0] bi_take_valid_o,
    output entry_t [NumEntries-1:0] pass_src_o,
    output logic [NumEntries-1:0] pass_src_bi_o,
    output logic [NumEntries-1:0] successor_o,
    output logic [NumEntries-1:0] bi_released_o,
    output logic [NumEntries-1:0] waiting_o,
    // Row a lists the entries waiting for the back-invalidation of a, or for
    // the SLC victim that a reads out
    output logic [NumEntries-1:0][NumEntries-1:0] bi_waiters_o,
    output logic [NumEntries-1:0][NumEntries-1:0] sv_waiters_o
);

  // Row e lists the entries that e waits for, by the kind of claim
  entry_mask_t [NumEntries-1:0] wait_own_q;
  entry_mask_t [NumEntries-1:0] wait_bi_q;
  entry_mask_t [NumEntries-1:0] wait_sv_q;
  entry_mask_t [NumEntries-1:0] bi_wait_own_q;
  entry_mask_t [NumEntries-1:0] bi_wait_sv_q;

  entry_mask_t [NumEntries-1:0] wait_own_set;
  entry_mask_t [NumEntries-1:0] wait_bi_set;
  entry_mask_t [NumEntries-1:0] wait_sv_set;
  entry_mask_t [NumEntries-1:0] bi_wait_own_set;
  entry_mask_t [NumEntries-1:0] bi_wait_sv_set;

  // Compares
  entry_mask_t adm_hit_own;
  entry_mask_t adm_hit_bi;
  entry_mask_t adm_hit_sv;
  entry_mask_t bi_hit_own;
  entry_mask_t bi_hit_sv;
  entry_mask_t sv_hit_own;

  always_comb begin
    for (int x = 0; x < NumEntries; x++) begin
      adm_hit_own[x] = own_claim_i[x] && (line_i[x] == adm_line_i);
      adm_hit_bi[x]  = bi_claim_i[x] && (bi_line_i[x] == adm_line_i);
      adm_hit_sv[x]  = sv_claim_i[x] && (sv_line_i[x] == adm_line_i);
      bi_hit_own[x]  = own_claim_i[x] && (line_i[x] == answer_bi_line_i);
      bi_hit_sv[x]   = sv_claim_i[x] && (sv_line_i[x] == answer_bi_line_i);
      sv_hit_own[x]  = own_claim_i[x] && (line_i[x] == answer_sv_line_i);
    end
  end

  // Claims made by this cycle's lookup answer also count for the new entry
  logic new_bi;
  logic new_sv;

  assign new_bi = answer_valid_i && answer_bi_valid_i;
  assign new_sv = answer_valid_i && answer_sv_valid_i;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      wait_own_set[e] = '0;
      wait_bi_set[e] = '0;
      wait_sv_set[e] = '0;
      bi_wait_own_set[e] = '0;
      bi_wait_sv_set[e] = '0;

      // New entry behind every claim on its line
      if (adm_valid_i && (adm_entry_i == entry_t'(e))) begin
        wait_own_set[e] = adm_hit_own;
        wait_bi_set[e]  = adm_hit_bi;
        wait_sv_set[e]  = adm_hit_sv;
        if (new_bi && (answer_bi_line_i == adm_line_i)) begin
          wait_bi_set[e][answer_entry_i] = 1'b1;
        end
        if (new_sv && (answer_sv_line_i == adm_line_i)) begin
          wait_sv_set[e][answer_entry_i] = 1'b1;
        end
        wait_own_set[e][e] = 1'b0;
      end

      // Entries on a victim line that have not passed the lookup wait for it. A
      // lookup in the pipeline is retried, a request awaiting its grant withdrawn.
      if (new_bi && bi_hit_own[e] && !passed_i[e] && (answer_entry_i != entry_t'(e))) begin
        wait_bi_set[e][answer_entry_i] = 1'b1;
      end
      if (new_sv && sv_hit_own[e] && !passed_i[e] && (answer_entry_i != entry_t'(e))) begin
        wait_sv_set[e][answer_entry_i] = 1'b1;
      end

      // The back-invalidation goes behind the entries that have passed
      if (new_bi && (answer_entry_i == entry_t'(e))) begin
        bi_wait_own_set[e] = bi_hit_own & passed_i;
        bi_wait_sv_set[e] = bi_hit_sv;
        bi_wait_own_set[e][e] = 1'b0;
        bi_wait_sv_set[e][e] = 1'b0;
      end
    end
  end

  // A bit stays while the claim it waits for is held. An entry that finished
  // on a passed line can retire while a claim it waited for is still held,
  // so its rows restart at admission.
  entry_mask_t [NumEntries-1:0] kept;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      kept[e] = (adm_valid_i && (adm_entry_i == entry_t'(e))) ? '0 : '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_own_q <= '0;
      wait_bi_q <= '0;
      wait_sv_q <= '0;
      bi_wait_own_q <= '0;
      bi_wait_sv_q <= '0;
    end else begin
      for (int e = 0; e < NumEntries; e++) begin
        wait_own_q[e] <= (wait_own_q[e] & own_claim_i & kept[e]) | wait_own_set[e];
        wait_bi_q[e] <= (wait_bi_q[e] & bi_claim_i & kept[e]) | wait_bi_set[e];
        wait_sv_q[e] <= (wait_sv_q[e] & sv_claim_i & kept[e]) | wait_sv_set[e];
        bi_wait_own_q[e] <= (bi_wait_own_q[e] & own_claim_i & kept[e]) | bi_wait_own_set[e];
        bi_wait_sv_q[e] <= (bi_wait_sv_q[e] & sv_claim_i & kept[e]) | bi_wait_sv_set[e];
      end
    end
  end

  // Release
  // A wait ends in the first cycle its claim is no longer held, one cycle
  // before the wait bit clears, because every hand-over on a chain counts in
  // the line hold terms of the latency bound. An entry ahead that still owes
  // an SLC write keeps its claim but no longer holds the line.
  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      released_o[e] = own_claim_i[e] && ((wait_own_q[e] & hold_i) == '0) &&
          ((wait_bi_q[e] & bi_claim_i) == '0) && ((wait_sv_q[e] & sv_claim_i) == '0);
      clear_o[e] = released_o[e] && ((wait_own_q[e] & own_claim_i) == '0);
      bi_released_o[e] = ((bi_wait_own_q[e] & own_claim_i) == '0) &&
          ((bi_wait_sv_q[e] & sv_claim_i) == '0);
      waiting_o[e] = own_claim_i[e] && !passed_i[e] &&
          ((wait_own_q[e] != '0) || (wait_bi_q[e] != '0));
    end
  end

  always_comb begin
    for (int a = 0; a < NumEntries; a++) begin
      for (int e = 0; e < NumEntries; e++) begin
        bi_waiters_o[a][e] = bi_claim_i[a] && own_claim_i[e] && wait_bi_q[e][a];
        sv_waiters_o[a][e] = sv_claim_i[a] && own_claim_i[e] && wait_sv_q[e][a];
      end
    end
  end

  // Line passing. The taker waits for nothing but the hand-over of the one
  // holder that offers, so at most one entry takes each line. The first entry
  // behind a back-invalidation takes the back-invalidation's line instead,
  // even over a line it took before it was sent back, and the
  // back-invalidation takes its line from the last entry ahead of it.
  entry_mask_t [NumEntries-1:0] offers;
  entry_mask_t [NumEntries-1:0] bi_offers;
  entry_mask_t [NumEntries-1:0] ahead_offers;
  logic        [NumEntries-1:0] taker;
  logic        [NumEntries-1:0] bi_taker;
  logic        [NumEntries-1:0] ahead_taker;
  entry_mask_t [NumEntries-1:0] takers_of;
  entry_mask_t [NumEntries-1:0] bi_takers_of;

  always_comb begin
    successor_o  = '0;
    takers_of    = '0;
    bi_takers_of = '0;
    for (int e = 0; e < NumEntries; e++) begin
      offers[e] = wait_own_q[e] & hold_i & pass_avail_i;
      taker[e] = own_claim_i[e] && hold_i[e] && (offers[e] != '0) &&
          ((wait_own_q[e] & hold_i) == offers[e]) && ((wait_bi_q[e] & bi_claim_i) == '0) &&
          ((wait_sv_q[e] & sv_claim_i) == '0);
      bi_offers[e] = wait_bi_q[e] & bi_claim_i & bi_pass_avail_i;
      bi_taker[e] = own_claim_i[e] && hold_i[e] && (bi_offers[e] != '0) &&
          ((wait_bi_q[e] & bi_claim_i) == bi_offers[e]) && ((wait_own_q[e] & hold_i) == '0) &&
          ((wait_sv_q[e] & sv_claim_i) == '0);
      ahead_offers[e] = bi_wait_own_q[e] & hold_i & pass_avail_i;
      ahead_taker[e] = bi_claim_i[e] && (ahead_offers[e] != '0) &&
          ((bi_wait_own_q[e] & hold_i) == ahead_offers[e]);

      pass_src_valid_o[e] = taker[e] || bi_taker[e];
      pass_src_bi_o[e] = bi_taker[e];
      bi_take_valid_o[e] = ahead_taker[e];
      pass_src_o[e] = '0;
      for (int x = 0; x < NumEntries; x++) begin
        if (bi_taker[e] ? bi_offers[e][x] : (ahead_taker[e] ? ahead_offers[e][x] : offers[e][x])) begin
          pass_src_o[e] = entry_t'(x);
        end
        if ((taker[e] && offers[e][x]) || (ahead_taker[e] && ahead_offers[e][x])) begin
          successor_o[x]  = 1'b1;
          takers_of[x][e] = 1'b1;
        end
        if (bi_taker[e] && bi_offers[e][x]) begin
          bi_takers_of[x][e] = 1'b1;
        end
      end
    end
  end

  // Checks
  entry_mask_t [NumEntries-1:0] waits_for;
  logic                         self_wait;
  logic                         mutual_wait;
  logic                         shared_release;
  logic                         bi_meets_holder;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      waits_for[e] = wait_own_q[e] | wait_bi_q[e] | wait_sv_q[e];
    end
    self_wait = 1'b0;
    mutual_wait = 1'b0;
    shared_release = 1'b0;
    bi_meets_holder = 1'b0;
    for (int e = 0; e < NumEntries; e++) begin
      self_wait |= waits_for[e][e] || bi_wait_own_q[e][e] || bi_wait_sv_q[e][e];
      for (int f = 0; f < NumEntries; f++) begin
        if (e != f) begin
          mutual_wait |= waits_for[e][f] && waits_for[f][e];
          shared_release |= released_o[e] && released_o[f] && hold_i[e] && hold_i[f] &&
              (line_i[e] == line_i[f]);
          bi_meets_holder |= bi_claim_i[e] && bi_released_o[e] && released_o[f] && passed_i[f] &&
              (bi_line_i[e] == line_i[f]);
        end
      end
    end
  end

  `SLH_ASSERT(NoSelfWait, !self_wait)
  for (genvar e = 0; e < NumEntries; e++) begin : gen_offer
    `SLH_ASSERT(OneOfferAhead, $onehot0(offers[e]) && $onehot0(bi_offers[e]) && $onehot0(
                ahead_offers[e]))
    `SLH_ASSERT(TakerNotReleased, taker[e] || bi_taker[e] |-> !released_o[e])
    `SLH_ASSERT(OneTakerPerLine, $onehot0(takers_of[e]) && $onehot0(bi_takers_of[e]))
    `SLH_ASSERT(OneTakeAtATime, !(pass_src_valid_o[e] && bi_take_valid_o[e]))
    // Nothing is left ahead of the entry that takes a back-invalidation's
    // line, so no newer line can still be on its way to the SLC
    `SLH_ASSERT(BackInvalLineIsNewest, bi_taker[e] |-> (wait_own_q[e] & own_claim_i) == '0)
  end
  `SLH_ASSERT(ChainsAcyclic, !mutual_wait)
  `SLH_ASSERT(OneHolderPerLine, !shared_release)
  `SLH_ASSERT(HoldWithinClaim, (hold_i & ~own_claim_i) == '0)
  `SLH_ASSERT(BackInvalAloneOnLine, !bi_meets_holder)
  `SLH_ASSERT(
      AdmittedEntryHoldsNothing,
      adm_valid_i |-> !own_claim_i[adm_entry_i] && !bi_claim_i[adm_entry_i] && !sv_claim_i[adm_entry_i])
  `SLH_ASSERT(AnswerFromLiveEntry, answer_valid_i |-> hold_i[answer_entry_i])
  `SLH_ASSERT(PassedEntryReleased, (own_claim_i & passed_i & ~released_o) == '0)

  // An entry admitted behind a live claim on its line waits for its hand-over,
  // and its line is clear only once that claim has ended. The clear check also
  // ends with the claim of the entry behind, because an entry that took a
  // passed line can retire and be admitted again, for another line, while the
  // entry ahead still owes its SLC write.
  for (genvar e = 0; e < NumEntries; e++) begin : gen_order_ahead
    for (genvar f = 0; f < NumEntries; f++) begin : gen_order_behind
      if (e != f) begin : gen_pair
        `SLH_ASSERT(ReleasedInAdmissionOrder,
                    adm_valid_i && (adm_entry_i == entry_t'(f)) && adm_hit_own[e] |=>
                    !released_o[f] until !hold_i[e])
        `SLH_ASSERT(ClearAfterWritesAhead,
                    adm_valid_i && (adm_entry_i == entry_t'(f)) && adm_hit_own[e] |=>
                    !clear_o[f] until (!own_claim_i[e] || !own_claim_i[f]))
        `SLH_ASSERT(WaitsOnItsOwnLine,
                    wait_own_q[f][e] && own_claim_i[e] && own_claim_i[f] |-> line_i[e] == line_i[f])
      end
    end
  end

  // Latency term A: an entry that finds no claim on its line is released in
  // the cycle after its admission reaches the tracker
  logic adm_clear;

  assign adm_clear = ((adm_hit_own | adm_hit_bi | adm_hit_sv) == '0) &&
      !(new_bi && (answer_bi_line_i == adm_line_i)) && !(new_sv && (answer_sv_line_i == adm_line_i));

  `SLH_ASSERT(TermA, adm_valid_i && adm_clear |=> released_o[$past(adm_entry_i)])
  `SLH_COVER(TermAChecked, adm_valid_i && adm_clear)

  `SLH_COVER(EntryChained, adm_valid_i && (adm_hit_own != '0))
  `SLH_COVER(ReleasedBeforeClear, (released_o & ~clear_o) != '0)
  `SLH_COVER(EntryBehindBackInval, new_bi && ((bi_hit_own & ~passed_i) != '0))
  `SLH_COVER(ReusedWhileAheadClaims, adm_valid_i && ((wait_own_q[adm_entry_i] & own_claim_i) != '0))

endmodule
