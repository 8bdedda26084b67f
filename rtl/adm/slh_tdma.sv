// TDMA admission scheduler
//
// We run a frame of 32 slots of 8 cycles and admit at most one head request per
// slot, decided in the first cycle of the slot. The slot owner wins when its head
// has its region looked up and one of its own reserved entries is open to the
// head's class. Otherwise the slot is reclaimed and a round-robin pick among the
// other eligible requesters gets it. Time-critical heads only ever take their own
// reserved entries, a cluster within its TC_ENTRIES limit, and best-effort heads
// may also take the pool in a reclaimed slot. A requested table swap is applied
// only at the end of a frame, so every frame runs on one table.
module slh_tdma
  import slh_pkg::*;
  import slh_adm_pkg::*;
#(
    parameter build_e Build = BuildHn
) (
    input logic clk_i,
    input logic rst_ni,

    // Head requests of the ports
    input  logic     [NumRequesters-1:0] adm_valid_i,
    input  adm_req_t [NumRequesters-1:0] adm_req_i,
    output logic     [NumRequesters-1:0] adm_pop_o,

    // Region of each head, one cycle behind it
    input logic         [NumRequesters-1:0] head_known_i,
    input region_attr_t [NumRequesters-1:0] head_region_i,
    input tc_limit_t    [  NumClusters-1:0] tc_limit_i,

    // Tracker entries
    input  entry_mask_t entry_busy_i,
    output logic        alloc_valid_o,
    output entry_t      alloc_entry_o,

    // Admitted record, one cycle after the decision
    output logic sched_valid_o,
    output adm_t sched_o,

    // Regions with a live transaction admitted under them
    output region_mask_t region_busy_o,

    // Schedule tables
    input  slot_table_t shadow_table_i,
    input  logic        swap_pending_i,
    output logic        swap_done_o,
    output slot_table_t active_table_o,
    output slot_index_t slot_o,
    output logic        frame_parity_o,

    // Time base and slot events
    output stamp_t now_o,
    output logic   slot_spare_o,
    output logic   slot_reclaimed_o
);

  `include "slh_assert.svh"

  localparam int unsigned FrameCycleWidth = $clog2(FrameCycles);
  localparam int unsigned SlotCycleWidth = $clog2(SlotCycles);
  localparam int unsigned RequesterIndexWidth = $clog2(NumRequesters);
  localparam entry_mask_t PoolEntries = pool_entries(Build);

  typedef logic [FrameCycleWidth-1:0] frame_cycle_t;

  function automatic entry_mask_t lowest_entry(entry_mask_t mask);
    entry_mask_t lowest;
    lowest = '0;
    for (int i = NumEntries - 1; i >= 0; i--) begin
      if (mask[i]) begin
        lowest = '0;
        lowest[i] = 1'b1;
      end
    end
    return lowest;
  endfunction

  function automatic entry_t encode_entry(entry_mask_t onehot);
    entry_t index;
    index = '0;
    for (int unsigned i = 0; i < NumEntries; i++) begin
      if (onehot[i]) begin
        index |= entry_t'(i);
      end
    end
    return index;
  endfunction

  // Frame position and time base
  frame_cycle_t frame_cycle_q;
  logic         frame_parity_q;
  stamp_t       now_q;
  slot_index_t  slot;
  logic         slot_start;
  logic         frame_end;

  assign slot       = frame_cycle_q[FrameCycleWidth-1:SlotCycleWidth];
  assign slot_start = frame_cycle_q[SlotCycleWidth-1:0] == '0;
  assign frame_end  = frame_cycle_q == '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_cycle_q  <= '0;
      frame_parity_q <= 1'b0;
      now_q          <= '0;
    end else begin
      frame_cycle_q <= frame_cycle_q + 1'b1;
      now_q         <= now_q + 1'b1;
      if (frame_end) begin
        frame_parity_q <= !frame_parity_q;
      end
    end
  end

  // Active table
  slot_table_t active_q;

  assign swap_done_o = frame_end && swap_pending_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= reset_slot_table(Build);
    end else if (swap_done_o) begin
      active_q <= shadow_table_i;
    end
  end

  // Time-critical entries held by each requester
  entry_mask_t                     tc_held_q;
  entry_mask_t                     tc_held;
  logic        [NumRequesters-1:0] tc_room;

  assign tc_held = tc_held_q & entry_busy_i;

  always_comb begin
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      tc_room[r] = 1'b1;
      if (Build == BuildHn && r < NumClusters) begin
        tc_room[r] = $countones(tc_held & reserved_entries(Build, requester_t'(r))) <
            32'(tc_limit_i[r]);
      end
    end
  end

  // Eligibility
  logic        [NumRequesters-1:0] head_tc;
  entry_mask_t                     pool_free;
  entry_mask_t [NumRequesters-1:0] reserved_free;
  entry_mask_t [NumRequesters-1:0] reserved_open;
  entry_mask_t [NumRequesters-1:0] pool_open;
  logic        [NumRequesters-1:0] own_eligible;
  logic        [NumRequesters-1:0] reclaim_eligible;

  assign pool_free = PoolEntries & ~entry_busy_i;

  always_comb begin
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      head_tc[r] = head_region_i[r].hit && head_region_i[r].host_ok
                   && head_region_i[r].time_critical;
      reserved_free[r] = reserved_entries(Build, requester_t'(r)) & ~entry_busy_i;
      reserved_open[r] = (head_tc[r] && !tc_room[r]) ? '0 : reserved_free[r];
      pool_open[r] = head_tc[r] ? '0 : pool_free;
      own_eligible[r] = adm_valid_i[r] && head_known_i[r] && (reserved_open[r] != '0);
      reclaim_eligible[r] = adm_valid_i[r] && head_known_i[r]
                            && ((reserved_open[r] | pool_open[r]) != '0);
    end
  end

  // Slot owner
  requester_t                     owner;
  logic       [NumRequesters-1:0] owner_onehot;
  logic                           owner_ready;

  assign owner = active_q[slot];

  always_comb begin
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      owner_onehot[r] = owner == requester_t'(r);
    end
  end

  assign owner_ready = (own_eligible & owner_onehot) != '0;

  // Reclamation
  logic [      NumRequesters-1:0] reclaim_grant;
  logic [RequesterIndexWidth-1:0] reclaim_index;
  logic                           reclaim_any;
  logic                           reclaim;

  assign reclaim = slot_start && !owner_ready && reclaim_any;

  slh_rr_arb #(
      .NUM_REQ(NumRequesters)
  ) u_reclaim_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (reclaim_eligible),
      .advance_i    (reclaim),
      .grant_o      (reclaim_grant),
      .grant_index_o(reclaim_index),
      .grant_valid_o(reclaim_any)
  );

  // Decision and entry pick
  logic         [NumRequesters-1:0] grant;
  requester_t                       winner;
  entry_mask_t                      winner_reserved_open;
  entry_mask_t                      winner_pool_open;
  entry_mask_t                      alloc_onehot;
  adm_req_t                         winner_req;
  region_attr_t                     winner_region;
  logic                             winner_tc;

  always_comb begin
    grant  = '0;
    winner = owner;
    if (slot_start && owner_ready) begin
      grant = owner_onehot;
    end else if (reclaim) begin
      grant  = reclaim_grant;
      winner = requester_t'(reclaim_index);
    end
  end

  always_comb begin
    winner_reserved_open = '0;
    winner_pool_open     = '0;
    winner_req           = '0;
    winner_region        = '0;
    winner_tc            = 1'b0;
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      if (grant[r]) begin
        winner_reserved_open |= reserved_open[r];
        winner_pool_open |= pool_open[r];
        winner_req |= adm_req_i[r];
        winner_region |= head_region_i[r];
        winner_tc |= head_tc[r];
      end
    end
  end

  // An owned slot always has an open reserved entry, so only a best-effort head
  // in a reclaimed slot falls back to the pool.
  assign alloc_onehot = lowest_entry(
      (winner_reserved_open != '0) ? winner_reserved_open : winner_pool_open
  );
  assign alloc_valid_o = grant != '0;
  assign alloc_entry_o = encode_entry(alloc_onehot);
  assign adm_pop_o = grant;

  // Eligibility stamps
  // A head that can use its own reserved entry stays so until it is admitted,
  // because only its own admissions take those entries, unless software rewrites
  // its region or TC_ENTRIES meanwhile. Pool eligibility can come and go, and we
  // keep the first cycle it was seen for that head.
  // A head can wait for admission longer than the stamp counts, so each stamp
  // carries a flag set once 65536 cycles have passed since it. The stamp is
  // 65535 cycles old when it equals now_q + 1.
  logic   [NumRequesters-1:0] own_seen_q;
  logic   [NumRequesters-1:0] reclaim_seen_q;
  stamp_t [NumRequesters-1:0] own_stamp_q;
  stamp_t [NumRequesters-1:0] reclaim_stamp_q;
  logic   [NumRequesters-1:0] own_wrapped_q;
  logic   [NumRequesters-1:0] reclaim_wrapped_q;
  stamp_t [NumRequesters-1:0] own_since;
  stamp_t [NumRequesters-1:0] reclaim_since;
  logic   [NumRequesters-1:0] own_wraps;
  logic   [NumRequesters-1:0] reclaim_wraps;
  stamp_t                     stamp_top;

  assign stamp_top = now_q + 1'b1;

  always_comb begin
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      own_since[r] = own_seen_q[r] ? own_stamp_q[r] : now_q;
      reclaim_since[r] = reclaim_seen_q[r] ? reclaim_stamp_q[r] : now_q;
      own_wraps[r] = own_seen_q[r] && (own_wrapped_q[r] || (own_stamp_q[r] == stamp_top));
      reclaim_wraps[r] = reclaim_seen_q[r] &&
          (reclaim_wrapped_q[r] || (reclaim_stamp_q[r] == stamp_top));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_seen_q        <= '0;
      reclaim_seen_q    <= '0;
      own_stamp_q       <= '0;
      reclaim_stamp_q   <= '0;
      own_wrapped_q     <= '0;
      reclaim_wrapped_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NumRequesters; r++) begin
        own_wrapped_q[r]     <= own_wraps[r];
        reclaim_wrapped_q[r] <= reclaim_wraps[r];
        if (grant[r]) begin
          own_seen_q[r]     <= 1'b0;
          reclaim_seen_q[r] <= 1'b0;
        end else begin
          if (own_eligible[r] && !own_seen_q[r]) begin
            own_seen_q[r]  <= 1'b1;
            own_stamp_q[r] <= now_q;
          end
          if (reclaim_eligible[r] && !reclaim_seen_q[r]) begin
            reclaim_seen_q[r]  <= 1'b1;
            reclaim_stamp_q[r] <= now_q;
          end
        end
      end
    end
  end

  // Admitted record
  stamp_t winner_stamp;
  logic   winner_wrapped;
  logic   sched_valid_q;
  adm_t   sched_q;

  always_comb begin
    winner_stamp   = '0;
    winner_wrapped = 1'b0;
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      if (grant[r]) begin
        winner_stamp |= reclaim ? reclaim_since[r] : own_since[r];
        winner_wrapped |= reclaim ? reclaim_wraps[r] : own_wraps[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_valid_q <= 1'b0;
    end else begin
      sched_valid_q <= alloc_valid_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_o) begin
      sched_q.entry          <= alloc_entry_o;
      sched_q.requester      <= winner;
      sched_q.req            <= winner_req;
      sched_q.region         <= winner_region;
      sched_q.eligible_stamp <= winner_stamp;
      sched_q.stamp_wrapped  <= winner_wrapped;
      sched_q.reclaimed      <= reclaim;
    end
  end

  assign sched_valid_o = sched_valid_q;
  assign sched_o       = sched_q;

  // Per-entry record of class and region
  logic          [NumEntries-1:0] region_hit_q;
  region_index_t [NumEntries-1:0] region_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tc_held_q      <= '0;
      region_hit_q   <= '0;
      region_index_q <= '0;
    end else begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (alloc_onehot[e] && alloc_valid_o) begin
          tc_held_q[e]      <= winner_tc;
          region_hit_q[e]   <= winner_region.hit;
          region_index_q[e] <= winner_region.index;
        end else if (!entry_busy_i[e]) begin
          tc_held_q[e]    <= 1'b0;
          region_hit_q[e] <= 1'b0;
        end
      end
    end
  end

  // Region busy status
  region_mask_t region_busy_d;
  region_mask_t region_busy_q;

  always_comb begin
    region_busy_d = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      if (entry_busy_i[e] && region_hit_q[e]) begin
        region_busy_d[region_index_q[e]] = 1'b1;
      end
    end
    if (alloc_valid_o && winner_region.hit) begin
      region_busy_d[winner_region.index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_busy_q <= '0;
    end else begin
      region_busy_q <= region_busy_d;
    end
  end

  assign region_busy_o = region_busy_q;

  // Slot events
  logic slot_spare_q;
  logic slot_reclaimed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_spare_q     <= 1'b0;
      slot_reclaimed_q <= 1'b0;
    end else begin
      slot_spare_q     <= slot_start && !owner_ready;
      slot_reclaimed_q <= reclaim;
    end
  end

  assign slot_spare_o     = slot_spare_q;
  assign slot_reclaimed_o = slot_reclaimed_q;

  assign active_table_o   = active_q;
  assign slot_o           = slot;
  assign frame_parity_o   = frame_parity_q;
  assign now_o            = now_q;

  // Checks
  `SLH_ASSERT_INIT(frame_is_power_of_two, FrameCycles == (1 << FrameCycleWidth))
  `SLH_ASSERT_INIT(slot_is_power_of_two, SlotCycles == (1 << SlotCycleWidth))
  `SLH_ASSERT(one_admission, $onehot0(adm_pop_o))
  `SLH_ASSERT(admit_at_slot_start, alloc_valid_o |-> slot_start)
  `SLH_ASSERT(admit_complete_head, (adm_pop_o & ~adm_valid_i) == '0)
  `SLH_ASSERT(alloc_free_entry, alloc_valid_o |-> !entry_busy_i[alloc_entry_o])
  `SLH_ASSERT(alloc_busy_next, alloc_valid_o |=> entry_busy_i[$past(alloc_entry_o)])
  `SLH_ASSERT(alloc_one_entry, alloc_valid_o |-> $onehot(alloc_onehot))
  `SLH_ASSERT(owned_uses_reserved, alloc_valid_o && !reclaim |-> (alloc_onehot & ~reserved_entries(
                                   Build, winner)) == '0)
  `SLH_ASSERT(reclaimed_uses_reserved_or_pool, reclaim |-> (alloc_onehot & ~(reserved_entries(
                                               Build, winner) | PoolEntries)) == '0)
  `SLH_ASSERT(swap_at_frame_end, swap_done_o |-> frame_end)
  `SLH_ASSERT(table_changes_at_frame_end, !$stable(active_q) |-> $past(frame_end))
  `SLH_ASSERT(one_admission_per_slot, alloc_valid_o |=> !alloc_valid_o [* (SlotCycles - 1)])
  `SLH_ASSERT(reclaim_for_unready_owner, alloc_valid_o |-> reclaim == !owner_ready)
  `SLH_ASSERT(reclaim_to_eligible, reclaim |-> (grant & ~reclaim_eligible) == '0)
  `SLH_ASSERT(admit_known_head, (adm_pop_o & ~head_known_i) == '0)
  `SLH_ASSERT(tc_never_in_pool, alloc_valid_o && winner_tc |-> (alloc_onehot & ~reserved_entries(
                                Build, winner)) == '0)
  `SLH_ASSERT(tc_recorded, alloc_valid_o |=> tc_held_q[$past(alloc_entry_o)] == $past(winner_tc))
  `SLH_ASSERT_KNOWN(adm_valid_known, adm_valid_i)
  `SLH_ASSERT_KNOWN(entry_busy_known, entry_busy_i)
  `SLH_ASSERT_KNOWN(swap_pending_known, swap_pending_i)

  for (genvar r = 0; r < NumRequesters; r++) begin : gen_requester_checks
    localparam entry_mask_t Reserved = reserved_entries(Build, requester_t'(r));

    // A slot owner ready at slot start is always admitted
    `SLH_ASSERT(ready_owner_admitted,
                slot_start && active_q[slot] == requester_t'(r) && adm_valid_i[r] && head_known_i[r]
                && (Reserved & ~entry_busy_i) != '0 && (!head_tc[r] || tc_room[r]) |-> adm_pop_o[r])

    // A complete head stays offered, unchanged, until it is admitted
    `SLH_ASSERT(head_held, adm_valid_i[r] && !adm_pop_o[r] |=> adm_valid_i[r])
    `SLH_ASSERT(head_stable, adm_valid_i[r] && !adm_pop_o[r] |=> $stable(adm_req_i[r]))
  end

  `SLH_COVER(slot_reclaimed, reclaim)
  `SLH_COVER(reclaimed_from_pool, reclaim && winner_reserved_open == '0)
  `SLH_COVER(
      tc_kept_from_pool,
      reclaim && !winner_tc && (winner_reserved_open == '0) && ((adm_valid_i & head_known_i & head_tc & ~reclaim_eligible) != '0))
  `SLH_COVER(table_swapped, swap_done_o)

endmodule
