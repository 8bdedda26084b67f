// Latency monitors and event counters behind the 0x800 register window
//
// Every tracker entry reports the cycle its last response beat leaves, and we
// take its latency from the eligibility stamp it carried since admission. The
// first stage registers each entry's latency and whether it broke its bound,
// and the second folds them into the requester's maximum and over-bound count.
// Several entries of one requester can finish in the same cycle, so the fold
// takes the largest of them. A latency past 65535 cycles is counted as 65535.
module slh_monitor
  import slh_pkg::*;
#(
    parameter build_e Build = BuildHn
) (
    input logic clk_i,
    input logic rst_ni,

    // Register window
    input  logic     reg_valid_i,
    input  reg_req_t reg_i,
    output reg_rsp_t reg_o,

    // Completed transactions
    input stamp_t                       now_i,
    input entry_mask_t                  txn_done_i,
    input requester_t  [NumEntries-1:0] txn_requester_i,
    input stamp_t      [NumEntries-1:0] txn_eligible_i,
    input entry_mask_t                  txn_wrapped_i,

    // Events
    input logic                             filter_hit_i,
    input logic [$clog2(NumClusters+1)-1:0] snoops_sent_i,
    input logic                             back_inval_i,
    input logic                             slot_reclaimed_i,
    input logic                             slot_spare_i,

    output logic bound_violation_o
);

  `include "slh_assert.svh"

  localparam int unsigned LatencyWidth = StampWidth;
  localparam int unsigned OverWidth = 16;
  localparam int unsigned EventWidth = 32;
  localparam int unsigned NumEvents = 5;
  localparam int unsigned SnoopCountWidth = $clog2(NumClusters + 1);
  localparam int unsigned FieldWidth = 2;
  localparam int unsigned RequesterFieldWidth = 4;
  localparam logic [RegWindowOffsetWidth-1:0] EventBase = 8'hA0;

  typedef logic [LatencyWidth-1:0] latency_t;
  typedef logic [OverWidth-1:0] over_count_t;
  typedef logic [EventWidth-1:0] event_count_t;
  typedef logic [$clog2(NumEntries+1)-1:0] entry_count_t;

  typedef enum logic [FieldWidth-1:0] {
    FieldMaxLatency = 2'd0,
    FieldBound      = 2'd1,
    FieldOverCount  = 2'd2
  } field_e;

  typedef enum int unsigned {
    EventFilterHits     = 0,
    EventSnoopsSent     = 1,
    EventBackInvals     = 2,
    EventReclaimedSlots = 3,
    EventIdleSlots      = 4
  } event_e;

  // Entries a requester can hold, so the fold of each requester keeps only
  // those inputs after constant propagation
  function automatic entry_mask_t candidate_entries(requester_t requester);
    return reserved_entries(Build, requester) | pool_entries(Build);
  endfunction

  function automatic latency_t larger(latency_t first, latency_t second);
    return (first > second) ? first : second;
  endfunction

  // Register decode
  logic   [ RequesterFieldWidth-1:0] decode_requester;
  field_e                            decode_field;
  logic                              decode_requester_valid;
  logic                              decode_event_valid;
  logic   [   $clog2(NumEvents)-1:0] decode_event;
  logic   [RegWindowOffsetWidth-1:0] event_offset;

  assign decode_requester = reg_i.offset[7:4];
  assign decode_field = field_e'(reg_i.offset[3:2]);
  assign decode_requester_valid = (32'(decode_requester) < NumRequesters) &&
      (reg_i.offset[3:2] != 2'd3) && (reg_i.offset[1:0] == 2'b00);
  assign event_offset = reg_i.offset - EventBase;
  assign decode_event = event_offset[2+:$clog2(NumEvents)];
  assign decode_event_valid = (reg_i.offset >= EventBase) &&
      (32'(event_offset) < 4 * NumEvents) && (reg_i.offset[1:0] == 2'b00);

  logic write;
  latency_t byte_mask;

  assign write = reg_valid_i && reg_i.write;
  assign byte_mask = {{8{reg_i.strb[1]}}, {8{reg_i.strb[0]}}};

  // Register state
  latency_t        [NumRequesters-1:0] max_latency_q;
  latency_t        [NumRequesters-1:0] bound_q;
  over_count_t     [NumRequesters-1:0] over_count_q;
  event_count_t    [    NumEvents-1:0] event_count_q;

  // Completion stage
  logic            [   NumEntries-1:0] over_q;
  latency_t        [   NumEntries-1:0] latency_q;
  latency_t        [   NumEntries-1:0] latency;
  latency_t        [   NumEntries-1:0] entry_bound;

  // The requester of each completion is kept decoded, so the fold's maximum
  // tree starts from a flop rather than a compare.
  requester_mask_t [   NumEntries-1:0] done_for_q;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      latency[e] = txn_wrapped_i[e] ? '1 : now_i - txn_eligible_i[e];
      entry_bound[e] = (32'(txn_requester_i[e]) < NumRequesters) ? bound_q[txn_requester_i[e]] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      over_q <= '0;
      done_for_q <= '0;
    end else begin
      for (int e = 0; e < NumEntries; e++) begin
        over_q[e] <= txn_done_i[e] && (entry_bound[e] != '0) && (latency[e] > entry_bound[e]);
        for (int r = 0; r < NumRequesters; r++) begin
          done_for_q[e][r] <= txn_done_i[e] && (txn_requester_i[e] == requester_t'(r));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < NumEntries; e++) begin
      if (txn_done_i[e]) begin
        latency_q[e] <= latency[e];
      end
    end
  end

  // Fold per requester
  latency_t     [NumRequesters-1:0] fold_max;
  entry_count_t [NumRequesters-1:0] fold_over;
  logic         [NumRequesters-1:0] fold_any;

  always_comb begin
    for (int r = 0; r < NumRequesters; r++) begin
      latency_t level[NumEntries];
      logic [NumEntries-1:0] hit;
      for (int e = 0; e < NumEntries; e++) begin
        hit[e]   = candidate_entries(requester_t'(r)) [e] && done_for_q[e][r];
        level[e] = hit[e] ? latency_q[e] : '0;
      end
      for (int width = NumEntries / 2; width >= 1; width /= 2) begin
        for (int e = 0; e < width; e++) begin
          level[e] = larger(level[2*e], level[2*e+1]);
        end
      end
      fold_max[r]  = level[0];
      fold_over[r] = '0;
      fold_any[r]  = 1'b0;
      for (int e = 0; e < NumEntries; e++) begin
        if (hit[e]) begin
          fold_any[r]  = 1'b1;
          fold_over[r] = fold_over[r] + entry_count_t'(over_q[e]);
        end
      end
    end
  end

  // Event stage
  // The scheduler flags a slot in the cycle after the slot starts, so the slot
  // events skip this stage and fold in step with the others. The staged events
  // lead event_e, so the stage holds only those.
  localparam int unsigned NumStagedEvents = EventBackInvals + 1;

  logic [NumStagedEvents-1:0][SnoopCountWidth-1:0] event_step_q;
  logic [      NumEvents-1:0][SnoopCountWidth-1:0] event_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_step_q <= '0;
    end else begin
      event_step_q[EventFilterHits] <= SnoopCountWidth'(filter_hit_i);
      event_step_q[EventSnoopsSent] <= snoops_sent_i;
      event_step_q[EventBackInvals] <= SnoopCountWidth'(back_inval_i);
    end
  end

  always_comb begin
    event_step[NumStagedEvents-1:0] = event_step_q;
    event_step[EventReclaimedSlots] = SnoopCountWidth'(slot_reclaimed_i);
    event_step[EventIdleSlots] = SnoopCountWidth'(slot_spare_i);
  end

  // Register updates
  // A clearing write acts as if the register had been zero at the start of the
  // cycle, so a completion or event folded in that cycle is kept. The clear
  // selects after the adders, because the APB address arrives late.
  logic [NumRequesters-1:0] clear_max;
  logic [NumRequesters-1:0] clear_over;
  logic [    NumEvents-1:0] clear_event;

  // Requester and event selects, compared rather than indexed so that the
  // unused codes of the offset fields select nothing
  logic [NumRequesters-1:0] requester_select;
  logic [    NumEvents-1:0] event_select;

  always_comb begin
    for (int r = 0; r < NumRequesters; r++) begin
      requester_select[r] = decode_requester_valid && (32'(decode_requester) == r);
    end
    for (int i = 0; i < NumEvents; i++) begin
      event_select[i] = decode_event_valid && (32'(decode_event) == i);
    end
  end

  assign clear_max   = (write && (decode_field == FieldMaxLatency)) ? requester_select : '0;
  assign clear_over  = (write && (decode_field == FieldOverCount)) ? requester_select : '0;
  assign clear_event = write ? event_select : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      max_latency_q <= '0;
      over_count_q  <= '0;
      event_count_q <= '0;
    end else begin
      for (int r = 0; r < NumRequesters; r++) begin
        logic [OverWidth:0] over_sum;
        over_sum = {1'b0, over_count_q[r]} + (OverWidth + 1)'(fold_over[r]);
        if (clear_max[r]) begin
          max_latency_q[r] <= fold_any[r] ? fold_max[r] : '0;
        end else if (fold_any[r]) begin
          max_latency_q[r] <= larger(max_latency_q[r], fold_max[r]);
        end
        if (clear_over[r]) begin
          over_count_q[r] <= over_count_t'(fold_over[r]);
        end else begin
          over_count_q[r] <= over_sum[OverWidth] ? '1 : over_sum[OverWidth-1:0];
        end
      end
      for (int i = 0; i < NumEvents; i++) begin
        logic [EventWidth:0] event_sum;
        event_sum = {1'b0, event_count_q[i]} + (EventWidth + 1)'(event_step[i]);
        if (clear_event[i]) begin
          event_count_q[i] <= event_count_t'(event_step[i]);
        end else begin
          event_count_q[i] <= event_sum[EventWidth] ? '1 : event_sum[EventWidth-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q <= '0;
    end else if (write && (decode_field == FieldBound)) begin
      for (int r = 0; r < NumRequesters; r++) begin
        if (requester_select[r]) begin
          bound_q[r] <= (bound_q[r] & ~byte_mask) | (reg_i.wdata[LatencyWidth-1:0] & byte_mask);
        end
      end
    end
  end

  // Read word
  always_comb begin
    reg_o = '0;
    reg_o.error = !decode_requester_valid && !decode_event_valid;
    for (int r = 0; r < NumRequesters; r++) begin
      if (requester_select[r]) begin
        case (decode_field)
          FieldMaxLatency: reg_o.rdata[LatencyWidth-1:0] = max_latency_q[r];
          FieldBound:      reg_o.rdata[LatencyWidth-1:0] = bound_q[r];
          FieldOverCount:  reg_o.rdata[OverWidth-1:0] = over_count_q[r];
          default:         reg_o.rdata = '0;
        endcase
      end
    end
    for (int i = 0; i < NumEvents; i++) begin
      if (event_select[i]) begin
        reg_o.rdata = event_count_q[i];
      end
    end
  end

  assign bound_violation_o = over_q != '0;

  // Checks
`ifdef SLH_ASSERTS_ON
  // Entries that completed in the cycle before, as the fold sees them
  entry_mask_t done;

  for (genvar e = 0; e < NumEntries; e++) begin : gen_done
    assign done[e] = done_for_q[e] != '0;
  end
`endif

  `SLH_ASSERT_INIT(fields_fit, NumRequesters <= 16 && EventWidth == ApbDataWidth)
  `SLH_ASSERT_INIT(staged_events_lead,
                   EventReclaimedSlots == NumStagedEvents && EventIdleSlots == NumStagedEvents + 1)
  `SLH_ASSERT_KNOWN(done_known, txn_done_i)
  `SLH_ASSERT_KNOWN(events_known, {filter_hit_i, snoops_sent_i, back_inval_i, slot_reclaimed_i,
                                   slot_spare_i})
  `SLH_ASSERT(snoops_bounded, 32'(snoops_sent_i) <= NumClusters)
  `SLH_ASSERT(reclaim_is_spare, slot_reclaimed_i |-> slot_spare_i)
  `SLH_ASSERT(over_needs_done, (over_q & ~done) == '0)

  for (genvar e = 0; e < NumEntries; e++) begin : gen_entry_checks
    `SLH_ASSERT(done_by_candidate, txn_done_i[e] |-> candidate_entries(txn_requester_i[e]) [e])
    `SLH_ASSERT(done_by_requester, txn_done_i[e] |-> 32'(txn_requester_i[e]) < NumRequesters)
  end

  for (genvar r = 0; r < NumRequesters; r++) begin : gen_requester_checks
    `SLH_ASSERT(max_kept, !clear_max[r] |=> max_latency_q[r] >= $past(max_latency_q[r]))
    `SLH_ASSERT(over_kept, !clear_over[r] |=> over_count_q[r] >= $past(over_count_q[r]))
  end

  `SLH_COVER(two_done_same_cycle, $countones(done) > 1)
  `SLH_COVER(bound_violation, bound_violation_o)
  `SLH_COVER(clear_while_counting, clear_event != '0 && event_step != '0)

endmodule
