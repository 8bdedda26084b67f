// Back-invalidation of one tracker entry
//
// A lookup that evicts a filter line hands its presence to the entry, which
// claims the victim line and sends SnpCleanInvalid to every present cluster
// once the chain lets it. Dirty data that comes back is looked up in the SLC
// and written there on a hit, or else to memory. Like any entry on a chain,
// the back-invalidation takes the line from the entry ahead on the victim line
// before its round, lets its own round data replace it, and passes the result
// to the entry behind before it gives up the claim. A round that times out
// passes only the dirty line it writes, or else an empty pass that makes the
// entry behind drop any line it kept and read for itself.
`include "slh_assert.svh"

module slh_tracker_entry_back_inval
  import slh_pkg::*;
#(
    parameter int unsigned Index = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic run_i,
    input logic released_i,

    // Lookup answer that evicted a filter line
    input logic          open_i,
    input line_addr_t    open_line_i,
    input cluster_mask_t open_targets_i,

    // Snoop round
    output logic       round_req_o,
    output snp_round_t round_o,
    input  logic       round_grant_i,
    output logic       round_busy_o,
    input  logic       done_i,
    input  logic       done_data_i,
    input  logic       done_dirty_i,
    input  logic       done_late_i,

    // SLC lookup and write of the dirty line
    output logic lookup_need_o,
    input  logic lookup_taken_i,
    input  logic lookup_retry_i,
    input  logic write_taken_i,

    // Line taken from the entry ahead on the victim line
    input  logic take_valid_i,
    input  logic take_grant_i,
    input  logic take_poison_i,
    output logic take_req_o,
    output logic take_capture_o,

    // Line passed to the entry behind
    input  logic waited_i,
    input  logic pass_taken_i,
    output logic pass_avail_o,
    output logic pass_poison_o,
    output logic pass_void_o,

    output logic       claim_o,
    output line_addr_t line_o
);

  localparam entry_t ThisEntry = entry_t'(Index);

  logic          claim_q;
  line_addr_t    line_q;
  cluster_mask_t targets_q;
  logic          round_need_q;
  logic          round_busy_q;
  logic          lookup_need_q;

  // Line passing
  logic          take_capture_q;
  logic          taken_line_q;
  logic          taken_poison_q;
  logic          round_line_q;
  logic          void_q;
  logic          passed_on_q;
  logic          linger_q;
  logic          line_held;
  logic          work_ends;
  logic          pass_owed;

  assign line_held = round_line_q || void_q || taken_line_q || taken_poison_q ||
      (done_i && (done_data_i || done_late_i));
  assign work_ends = (done_i && !done_dirty_i) || write_taken_i;
  assign pass_owed = line_held && waited_i && !passed_on_q && !pass_taken_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= 1'b0;
      line_q <= '0;
      targets_q <= '0;
      round_need_q <= 1'b0;
      round_busy_q <= 1'b0;
      lookup_need_q <= 1'b0;
      take_capture_q <= 1'b0;
      taken_line_q <= 1'b0;
      taken_poison_q <= 1'b0;
      round_line_q <= 1'b0;
      void_q <= 1'b0;
      passed_on_q <= 1'b0;
      linger_q <= 1'b0;
    end else begin
      // A rewrite can allocate again, so it may bring a back-invalidation too.
      // It is issued only while no other one is open.
      if (open_i) begin
        claim_q <= 1'b1;
        line_q <= open_line_i;
        targets_q <= open_targets_i;
        round_need_q <= 1'b1;
        taken_line_q <= 1'b0;
        taken_poison_q <= 1'b0;
        round_line_q <= 1'b0;
        void_q <= 1'b0;
        passed_on_q <= 1'b0;
      end

      take_capture_q <= take_req_o && take_grant_i;
      if (take_capture_q) begin
        taken_line_q   <= !take_poison_i;
        taken_poison_q <= take_poison_i;
      end

      if (round_req_o && round_grant_i) begin
        round_need_q <= 1'b0;
        round_busy_q <= 1'b1;
      end

      if (done_i) begin
        round_busy_q <= 1'b0;
        round_line_q <= done_data_i;
        if (done_dirty_i) begin
          lookup_need_q <= 1'b1;
        end
      end

      // After a late answer the taken line or clean round data can be a value
      // whose only dirty holder answered late, and beats of the late cluster
      // can sit in the line, so we keep only a dirty line that we write
      if (done_i && done_late_i) begin
        round_line_q <= done_dirty_i;
        void_q <= !done_dirty_i;
        taken_line_q <= 1'b0;
        taken_poison_q <= 1'b0;
      end

      if (lookup_taken_i) begin
        lookup_need_q <= 1'b0;
      end
      if (lookup_retry_i) begin
        lookup_need_q <= 1'b1;
      end

      // The claim outlasts the work while the entry behind still has to take
      // the line, because it reads neither the SLC nor DRAM after a pass.
      if (work_ends) begin
        claim_q  <= 1'b0;
        linger_q <= pass_owed;
      end
      if (pass_taken_i) begin
        passed_on_q <= 1'b1;
        linger_q <= 1'b0;
      end
      if (linger_q && !waited_i) begin
        linger_q <= 1'b0;
      end
    end
  end

  assign take_req_o = run_i && claim_q && round_need_q && take_valid_i && !taken_line_q &&
      !taken_poison_q && !take_capture_q;
  assign take_capture_o = take_capture_q;

  assign round_req_o = run_i && round_need_q && released_i && !take_capture_q;
  assign round_o = '{
          entry: ThisEntry,
          back_inval: 1'b1,
          opcode: SnpCleanInvalid,
          targets: targets_q,
          line: line_q
      };
  assign round_busy_o = round_busy_q;
  assign lookup_need_o = lookup_need_q;
  assign claim_o = claim_q || linger_q;
  assign line_o = line_q;

  // Round data, else the line taken from ahead, else nothing. After a late
  // answer, the dirty round line or an empty pass.
  assign pass_avail_o = claim_o && !round_need_q && !round_busy_q &&
      (round_line_q || void_q || taken_line_q || taken_poison_q) && !passed_on_q;
  assign pass_poison_o = !round_line_q && taken_poison_q;
  assign pass_void_o = void_q;

  `SLH_ASSERT(RoundOnlyForClaim, round_need_q || round_busy_q |-> claim_q)
  `SLH_ASSERT(LingerOnlyAfterWork, linger_q |-> !claim_q && !round_busy_q && !lookup_need_q)
  `SLH_ASSERT(OpenWhenFree, open_i |-> !claim_o)
  // The claim is never given up while a waiting entry still has to take the
  // line, so the entry behind never reads a line older than the one we hold
  `SLH_ASSERT(PassBeforeHandOver, pass_avail_o && waited_i && !pass_taken_i |=> claim_o)
  `SLH_ASSERT(VoidOnlyAlone, void_q |-> !round_line_q && !taken_line_q && !taken_poison_q)
  `SLH_COVER(BackInvalTookLine, take_capture_q && !take_poison_i)
  `SLH_COVER(BackInvalPassedRoundLine, pass_taken_i && round_line_q)
  `SLH_COVER(BackInvalPassedTakenLine, pass_taken_i && !round_line_q && taken_line_q)
  `SLH_COVER(BackInvalLingered, linger_q)

endmodule
