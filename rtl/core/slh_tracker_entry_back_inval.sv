// Back-invalidation of one tracker entry
//
// A lookup that evicts a filter line hands its presence to the entry, which
// claims the victim line and sends SnpCleanInvalid to every present cluster
// once the chain lets it. Dirty data that comes back is looked up in the SLC,
// and the claim is held until the entry has written it there on a hit, or
// else to memory.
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
    input  logic       done_dirty_i,

    // SLC lookup and write of the dirty line
    output logic lookup_need_o,
    input  logic lookup_taken_i,
    input  logic lookup_retry_i,
    input  logic write_taken_i,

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q <= 1'b0;
      line_q <= '0;
      targets_q <= '0;
      round_need_q <= 1'b0;
      round_busy_q <= 1'b0;
      lookup_need_q <= 1'b0;
    end else begin
      // A rewrite can allocate again, so it may bring a back-invalidation too.
      // It is issued only while no other one is open.
      if (open_i) begin
        claim_q <= 1'b1;
        line_q <= open_line_i;
        targets_q <= open_targets_i;
        round_need_q <= 1'b1;
      end

      if (round_req_o && round_grant_i) begin
        round_need_q <= 1'b0;
        round_busy_q <= 1'b1;
      end

      if (done_i) begin
        round_busy_q <= 1'b0;
        if (done_dirty_i) begin
          lookup_need_q <= 1'b1;
        end else begin
          claim_q <= 1'b0;
        end
      end

      if (lookup_taken_i) begin
        lookup_need_q <= 1'b0;
      end
      if (lookup_retry_i) begin
        lookup_need_q <= 1'b1;
      end

      if (write_taken_i) begin
        claim_q <= 1'b0;
      end
    end
  end

  assign round_req_o = run_i && round_need_q && released_i;
  assign round_o = '{
          entry: ThisEntry,
          back_inval: 1'b1,
          opcode: SnpCleanInvalid,
          targets: targets_q,
          line: line_q
      };
  assign round_busy_o = round_busy_q;
  assign lookup_need_o = lookup_need_q;
  assign claim_o = claim_q;
  assign line_o = line_q;

  `SLH_ASSERT(RoundOnlyForClaim, round_need_q || round_busy_q |-> claim_q)

endmodule
