// Requests of one tracker entry to the shared lookup, SLC and memory ports
//
// Each port gets at most one request from the entry per cycle, chosen by a
// fixed priority among the pending bits of the entry. A lookup request that
// the pipeline did not take is offered again unchanged in the next cycle,
// unless it is an access request and the entry was sent back meanwhile.
`include "slh_assert.svh"

module slh_tracker_entry_requests
  import slh_pkg::*;
  import slh_core_pkg::*;
#(
    parameter int unsigned Index = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic run_i,
    input logic access_ready_i,
    input logic lookup_busy_i,

    // Pending work
    input logic bi_lookup_need_i,
    input logic bi_claim_i,
    input logic rewrite_need_i,
    input logic drop_need_i,
    input logic rewrite_dirty_i,
    input logic write_need_i,
    input logic victim_read_i,
    input logic slc_read_i,
    input logic bi_slc_i,
    input logic own_slc_i,
    input logic bi_mem_i,
    input logic own_mem_i,
    input logic persist_mem_i,
    input logic persist_barrier_i,

    // Transaction record and data
    input requester_t    requester_i,
    input op_e           op_i,
    input line_addr_t    line_i,
    input logic          full_line_i,
    input logic          superseded_i,
    input logic          shareable_i,
    input logic          time_critical_i,
    input slc_way_mask_t way_mask_i,
    input logic          passed_line_i,
    input cluster_mask_t rewrite_presence_i,
    input logic          rewrite_owner_valid_i,
    input cluster_t      rewrite_owner_i,
    input slc_way_t      slc_way_i,
    input line_addr_t    victim_line_i,
    input line_addr_t    bi_line_i,
    input slc_way_t      bi_way_i,
    input line_t         alt_i,
    input line_t         write_data_i,
    input line_strb_t    write_strb_i,

    // Lookup pipeline
    output logic        lookup_req_o,
    output lookup_req_t lookup_o,
    input  logic        lookup_grant_i,
    output logic        pick_access_o,

    // SLC data and memory writes
    output logic          slc_req_o,
    output slc_data_req_t slc_o,
    input  logic          slc_grant_i,
    output logic          mem_wr_req_o,
    output mem_write_t    mem_wr_o,
    input  logic          mem_wr_grant_i,

    // Work taken this cycle
    output logic bi_lookup_taken_o,
    output logic rewrite_taken_o,
    output logic drop_taken_o,
    output logic bi_write_taken_o,
    output logic own_write_taken_o,
    output logic persist_taken_o
);

  localparam entry_t ThisEntry = entry_t'(Index);

  logic want_access;
  logic want_bi_lookup;
  logic want_rewrite;
  logic want_drop;

  assign want_access = access_ready_i && !lookup_busy_i;
  assign want_bi_lookup = run_i && bi_lookup_need_i && !lookup_busy_i;
  assign want_rewrite = run_i && rewrite_need_i && !bi_claim_i && !lookup_busy_i;
  assign want_drop = run_i && drop_need_i && !write_need_i && !lookup_busy_i;

  // A rewrite takes the drop with it, even ahead of a queue write of the line,
  // so a late snoop answer costs one lookup after settling. Nobody reads the
  // line before the hand-over, which waits for both.
  logic rewrite_drop;

  assign rewrite_drop = drop_need_i;

  // A request the pipeline did not take is offered again unchanged. An
  // access request is withdrawn instead once the entry has been sent back
  // behind a new back-invalidation or SLC victim on its line, because the
  // lookup retries only the lookups it accepted within RecentDepth of the
  // victim's. The pipeline refuses requests only in its init walk, before
  // any answer can send an entry back, so no stalled winner is withdrawn.
  logic         lookup_hold_q;
  lookup_kind_e lookup_hold_kind_q;
  logic         hold_withdrawn;
  logic         pick_access;
  logic         pick_bi_lookup;
  logic         pick_rewrite;
  logic         pick_drop;

  assign hold_withdrawn = lookup_hold_q && (lookup_hold_kind_q == LookupAccess) && !access_ready_i;

  always_comb begin
    pick_access = 1'b0;
    pick_bi_lookup = 1'b0;
    pick_rewrite = 1'b0;
    pick_drop = 1'b0;
    if (lookup_hold_q && !hold_withdrawn) begin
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
    lookup_o.requester = requester_i;
    lookup_o.op = op_i;
    lookup_o.line = line_i;
    lookup_o.full_line = full_line_i;
    lookup_o.superseded = superseded_i;
    lookup_o.shareable = shareable_i;
    lookup_o.time_critical = time_critical_i;
    lookup_o.way_mask = way_mask_i;
    lookup_o.rewrite_presence = rewrite_presence_i;
    lookup_o.rewrite_owner_valid = rewrite_owner_valid_i;
    lookup_o.rewrite_owner = rewrite_owner_i;
    lookup_o.slc_way = slc_way_i;
    if (pick_access) begin
      lookup_o.kind = LookupAccess;
      lookup_o.passed_line = passed_line_i;
    end else if (pick_bi_lookup) begin
      lookup_o.kind = LookupSlcDirty;
      lookup_o.line = bi_line_i;
    end else if (pick_rewrite) begin
      lookup_o.kind = LookupFilterRewrite;
      lookup_o.rewrite_drop = rewrite_drop;
      lookup_o.rewrite_dirty = rewrite_dirty_i && !rewrite_drop;
    end else begin
      lookup_o.kind = LookupSlcDrop;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_hold_q <= 1'b0;
      lookup_hold_kind_q <= LookupAccess;
    end else begin
      lookup_hold_q <= lookup_req_o && !lookup_grant_i;
      lookup_hold_kind_q <= lookup_o.kind;
    end
  end

  // SLC data: the victim read goes first, because the fill overwrites its way
  assign slc_req_o = victim_read_i || slc_read_i || bi_slc_i || own_slc_i;

  always_comb begin
    slc_o = '0;
    slc_o.entry = ThisEntry;
    slc_o.line = line_i;
    slc_o.way = slc_way_i;
    slc_o.strb = '1;
    if (victim_read_i) begin
      slc_o.access = SlcReadToVictim;
      slc_o.line   = victim_line_i;
    end else if (slc_read_i) begin
      slc_o.access = SlcReadToEntry;
    end else if (bi_slc_i) begin
      slc_o.access = SlcWrite;
      slc_o.line = bi_line_i;
      slc_o.way = bi_way_i;
      slc_o.data = alt_i;
    end else begin
      slc_o.access = SlcWrite;
      slc_o.data   = write_data_i;
      slc_o.strb   = write_strb_i;
    end
  end

  // Memory writes
  assign mem_wr_req_o = bi_mem_i || own_mem_i || persist_mem_i;

  always_comb begin
    mem_wr_o = '0;
    mem_wr_o.entry = ThisEntry;
    if (bi_mem_i) begin
      mem_wr_o.kind = MemWriteBackInval;
      mem_wr_o.line = bi_line_i;
      mem_wr_o.data = alt_i;
      mem_wr_o.strb = '1;
    end else if (own_mem_i) begin
      mem_wr_o.kind = MemWriteNoAlloc;
      mem_wr_o.line = line_i;
      mem_wr_o.data = write_data_i;
      mem_wr_o.strb = write_strb_i;
    end else begin
      mem_wr_o.kind = MemWritePersist;
      mem_wr_o.line = line_i;
      mem_wr_o.data = write_data_i;
      mem_wr_o.strb = persist_barrier_i ? '0 : '1;
    end
  end

  // Work taken
  assign pick_access_o = pick_access;
  assign bi_lookup_taken_o = lookup_req_o && lookup_grant_i && pick_bi_lookup;
  assign rewrite_taken_o = lookup_req_o && lookup_grant_i && pick_rewrite;
  assign drop_taken_o = lookup_req_o && lookup_grant_i && (pick_drop || (pick_rewrite && rewrite_drop));
  assign bi_write_taken_o = (bi_slc_i && slc_grant_i && !victim_read_i && !slc_read_i) ||
      (bi_mem_i && mem_wr_grant_i);
  assign own_write_taken_o = (own_slc_i && slc_grant_i && !victim_read_i && !slc_read_i &&
      !bi_slc_i) || (own_mem_i && mem_wr_grant_i && !bi_mem_i);
  assign persist_taken_o = persist_mem_i && mem_wr_grant_i && !bi_mem_i && !own_mem_i;

  `SLH_ASSERT(OneLookupKind, $onehot0({pick_access, pick_bi_lookup, pick_rewrite, pick_drop}))
  `SLH_ASSERT(AccessOnlyWhenReady, pick_access |-> access_ready_i)
  `SLH_COVER(HeldAccessWithdrawn, hold_withdrawn)

endmodule
