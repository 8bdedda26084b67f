// Proof wrapper of the TDMA scheduler
//
// Head requests, their region results, tracker entries, the shadow table, swap
// requests and the TC_ENTRIES limits are free. The frame position, the entry
// partition, the class rule and eligibility are rebuilt here from the interface
// specification, not taken from the scheduler.
module slh_tdma_formal
  import slh_pkg::*;
  import slh_adm_pkg::*;
#(
    parameter build_e Build = BuildHn
) (
    input logic clk_i,

    input logic         [NumRequesters-1:0] adm_valid_i,
    input adm_req_t     [NumRequesters-1:0] adm_req_i,
    input logic         [NumRequesters-1:0] head_known_i,
    input region_attr_t [NumRequesters-1:0] head_region_i,
    input tc_limit_t    [  NumClusters-1:0] tc_limit_i,
    input entry_mask_t                      entry_busy_i,
    input slot_table_t                      shadow_table_i,
    input logic                             swap_pending_i
);

  localparam int unsigned FrameWidth = $clog2(FrameCycles);
  localparam int unsigned SlotWidth = $clog2(SlotCycles);

  // Reset in the first cycle only. The proof script simulates that cycle and
  // starts the proof from the state it leaves.
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // Scheduler
  logic         [NumRequesters-1:0] adm_pop;
  logic                             alloc_valid;
  entry_t                           alloc_entry;
  logic                             sched_valid;
  adm_t                             sched;
  region_mask_t                     region_busy;
  logic                             swap_done;
  slot_table_t                      active_table;
  slot_index_t                      slot;

  slh_tdma #(
      .Build(Build)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .adm_valid_i     (adm_valid_i),
      .adm_req_i       (adm_req_i),
      .adm_pop_o       (adm_pop),
      .head_known_i    (head_known_i),
      .head_region_i   (head_region_i),
      .tc_limit_i      (tc_limit_i),
      .entry_busy_i    (entry_busy_i),
      .alloc_valid_o   (alloc_valid),
      .alloc_entry_o   (alloc_entry),
      .sched_valid_o   (sched_valid),
      .sched_o         (sched),
      .region_busy_o   (region_busy),
      .shadow_table_i  (shadow_table_i),
      .swap_pending_i  (swap_pending_i),
      .swap_done_o     (swap_done),
      .active_table_o  (active_table),
      .slot_o          (slot),
      .frame_parity_o  (),
      .now_o           (),
      .slot_spare_o    (),
      .slot_reclaimed_o()
  );

  // Entry partition as the interface specification gives it
  function automatic entry_mask_t own_entries(requester_t requester);
    entry_mask_t mask;
    int unsigned index;
    mask  = '0;
    index = 32'(requester);
    if (Build == BuildHn) begin
      if (index < 4) begin
        mask[2*index]   = 1'b1;
        mask[2*index+1] = 1'b1;
      end else if (index < 8) begin
        mask[8+index-4] = 1'b1;
      end else if (index == 8) begin
        mask[12] = 1'b1;
      end
    end else if (index <= 8) begin
      mask[index] = 1'b1;
    end
    return mask;
  endfunction

  localparam entry_mask_t SharedPool = (Build == BuildHn) ? 16'he000 : 16'hfe00;

  // Frame position, counted from reset
  logic        [FrameWidth-1:0] cycle_q;
  logic                         slot_start;
  logic                         frame_start;
  slot_index_t                  slot_now;

  assign slot_now    = cycle_q[FrameWidth-1:SlotWidth];
  assign slot_start  = cycle_q[SlotWidth-1:0] == '0;
  assign frame_start = cycle_q == '0;

  // The register block holds only limits of 1 and 2
  always_comb begin
    for (int unsigned c = 0; c < NumClusters; c++) begin
      assume (tc_limit_i[c] == 2'd1 || tc_limit_i[c] == 2'd2);
    end
  end

  // Class of each head, and the entries holding time-critical transactions
  logic        [NumRequesters-1:0] head_tc;
  entry_mask_t                     tc_entry_q;
  entry_mask_t                     tc_live;
  logic        [NumRequesters-1:0] tc_room;

  assign tc_live = tc_entry_q & entry_busy_i;

  always_comb begin
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      head_tc[r] = head_region_i[r].hit && head_region_i[r].host_ok && head_region_i[r].time_critical;
      tc_room[r] = 1'b1;
      if (Build == BuildHn && r < 4) begin
        tc_room[r] = $countones(tc_live & own_entries(requester_t'(r))) < 32'(tc_limit_i[r]);
      end
    end
  end

  // Eligibility of each requester, for its own slot and for a reclaimed one
  requester_t                      owner;
  entry_mask_t [NumRequesters-1:0] own_mask;
  entry_mask_t [NumRequesters-1:0] reclaim_mask;
  logic        [NumRequesters-1:0] own_ready;
  logic        [NumRequesters-1:0] reclaim_ready;
  logic                            owner_ready;
  logic                            owner_admitted;
  logic                            winner_tc;

  always_comb begin
    owner = active_table[slot_now];
    owner_ready = 1'b0;
    winner_tc = 1'b0;
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      own_mask[r] = (head_tc[r] && !tc_room[r]) ? '0 : own_entries(requester_t'(r));
      reclaim_mask[r] = head_tc[r] ? own_mask[r] : (own_mask[r] | SharedPool);
      own_ready[r] = adm_valid_i[r] && head_known_i[r] && ((own_mask[r] & ~entry_busy_i) != '0);
      reclaim_ready[r] = adm_valid_i[r] && head_known_i[r]
                         && ((reclaim_mask[r] & ~entry_busy_i) != '0);
      if (owner == requester_t'(r)) begin
        owner_ready = own_ready[r];
      end
      if (adm_pop[r]) begin
        winner_tc = head_tc[r];
      end
    end
    owner_admitted = 1'b0;
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      if ((owner == requester_t'(r)) && adm_pop[r]) begin
        owner_admitted = 1'b1;
      end
    end
  end

  // Admissions in this slot, and the last table
  logic                              started_q;
  logic                              admitted_q;
  slot_table_t                       table_q;
  logic                              swap_asked_q;
  slot_table_t                       shadow_q;
  logic                              popped_q;
  logic                              reclaimed_q;
  logic                              pool_busy_q;
  entry_t                            entry_q;
  logic          [NumRequesters-1:0] winner_q;
  region_attr_t                      region_q;
  logic                              tc_blocked_q;
  entry_mask_t                       live_q;
  region_index_t [   NumEntries-1:0] live_region_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      cycle_q <= '0;
      started_q <= 1'b0;
      admitted_q <= 1'b0;
      table_q <= '0;
      swap_asked_q <= 1'b0;
      shadow_q <= '0;
      popped_q <= 1'b0;
      reclaimed_q <= 1'b0;
      pool_busy_q <= 1'b0;
      entry_q <= '0;
      winner_q <= '0;
      region_q <= '0;
      tc_blocked_q <= 1'b0;
      tc_entry_q <= '0;
      live_q <= '0;
      live_region_q <= '0;
    end else begin
      cycle_q   <= cycle_q + 1'b1;
      started_q <= 1'b1;
      if (cycle_q[SlotWidth-1:0] == '1) begin
        admitted_q <= 1'b0;
      end else if (adm_pop != '0) begin
        admitted_q <= 1'b1;
      end
      table_q <= active_table;
      swap_asked_q <= swap_pending_i && (cycle_q == '1);
      shadow_q <= shadow_table_i;
      popped_q <= adm_pop != '0;
      reclaimed_q <= !(owner_admitted && owner_ready);
      pool_busy_q <= (entry_busy_i & SharedPool) == SharedPool;
      entry_q <= alloc_entry;
      winner_q <= adm_pop;
      region_q <= '0;
      for (int unsigned r = 0; r < NumRequesters; r++) begin
        if (adm_pop[r]) begin
          region_q <= head_region_i[r];
        end
      end
      tc_blocked_q <= (adm_valid_i & head_known_i & head_tc & ~reclaim_ready) != '0;

      // An entry holds what it was given from its admission while it stays busy
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (alloc_valid && (alloc_entry == entry_t'(e))) begin
          tc_entry_q[e] <= winner_tc;
          live_q[e] <= 1'b0;
          for (int unsigned r = 0; r < NumRequesters; r++) begin
            if (adm_pop[r]) begin
              live_q[e] <= head_region_i[r].hit;
              live_region_q[e] <= head_region_i[r].index;
            end
          end
        end else if (!entry_busy_i[e]) begin
          tc_entry_q[e] <= 1'b0;
          live_q[e] <= 1'b0;
        end
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // The scheduler keeps the same frame position
      assert (slot == slot_now);

      // Admissions only at slot start, one per slot at most, each with an entry
      assert ($countones(adm_pop) <= 1);
      assert (alloc_valid == (adm_pop != '0));
      if (adm_pop != '0) begin
        assert (slot_start);
        assert (!admitted_q);
        assert (!entry_busy_i[alloc_entry]);
      end

      // Only a head whose region is looked up is admitted. A time-critical one
      // goes into its own reserved entries only, and for a cluster only while
      // fewer of them than its limit hold time-critical transactions.
      for (int unsigned r = 0; r < NumRequesters; r++) begin
        if (adm_pop[r]) begin
          assert (head_known_i[r]);
          if (head_tc[r]) begin
            assert (own_entries(requester_t'(r)) [alloc_entry]);
            assert (!SharedPool[alloc_entry]);
            assert (tc_room[r]);
          end
        end
      end

      // A region reads busy while a transaction admitted under it is live
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (live_q[e] && entry_busy_i[e]) begin
          assert (region_busy[live_region_q[e]]);
        end
      end

      // A slot owner eligible at slot start is admitted in that slot, into
      // one of its own entries
      if (slot_start && owner_ready) begin
        assert (owner_admitted);
      end
      if (owner_admitted && owner_ready) begin
        assert (own_mask[owner][alloc_entry]);
      end

      // A reclaimed slot goes only to a requester eligible for it, into its
      // own entries or the pool (DR-16)
      for (int unsigned r = 0; r < NumRequesters; r++) begin
        if (adm_pop[r] && !(owner_admitted && owner_ready)) begin
          assert (!owner_ready);
          assert (reclaim_ready[r]);
          assert (reclaim_mask[r][alloc_entry]);
        end
      end

      // The admitted record names the winner and says whether the slot was
      // reclaimed, which it is whenever the owner had no own entry free
      assert (sched_valid == popped_q);
      if (popped_q) begin
        assert (sched.reclaimed == reclaimed_q);
        assert (sched.entry == entry_q);
        assert (winner_q[sched.requester]);
        assert (sched.region == region_q);
      end

      // The proof is not vacuous: slots are reclaimed into the pool, and an
      // owner wins its own slot while the pool is exhausted
      cover (popped_q && sched.reclaimed && (SharedPool[sched.entry]));
      cover (popped_q && !sched.reclaimed && pool_busy_q && (sched.requester == requester_t'(1)));

      // A time-critical head is held back while a best-effort one takes the
      // pool in a reclaimed slot, and a cluster at a limit of 1 holds one back
      // with a reserved entry free
      cover (popped_q && sched.reclaimed && SharedPool[sched.entry] && tc_blocked_q);
      cover (slot_start && adm_valid_i[0] && head_known_i[0] && head_tc[0] && !tc_room[0]
             && ((own_entries(
          requester_t'(0)
      ) & ~entry_busy_i) != '0));
      cover (popped_q && sched.reclaimed && sched.region.time_critical && sched.region.hit
             && sched.region.host_ok);

      // The active table changes only at a frame boundary, to the shadow
      // table of the cycle before
      if (started_q && (active_table != table_q)) begin
        assert (frame_start);
      end
      if (started_q && frame_start) begin
        assert (active_table == (swap_asked_q ? shadow_q : table_q));
      end
      if (swap_done) begin
        assert (cycle_q == '1);
      end
    end
  end

endmodule
