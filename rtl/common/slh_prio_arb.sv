// Round-robin arbiter with an urgent class
//
// Requesters flagged in urgent_i are served first, round-robin among
// themselves, and the others share the cycles that no urgent requester wants.
// One pointer serves both classes, so while an urgent request waits, every
// other urgent requester is granted at most once ahead of it.
`include "slh_assert.svh"

module slh_prio_arb #(
    parameter int unsigned NUM_REQ = 4,
    localparam int unsigned IndexWidth = (NUM_REQ > 1) ? $clog2(NUM_REQ) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [   NUM_REQ-1:0] req_i,
    input  logic [   NUM_REQ-1:0] urgent_i,
    input  logic                  advance_i,
    output logic [   NUM_REQ-1:0] grant_o,
    output logic [IndexWidth-1:0] grant_index_o,
    output logic                  grant_valid_o
);

  logic [   NUM_REQ-1:0] above_last;
  logic [   NUM_REQ-1:0] urgent_req;
  logic [   NUM_REQ-1:0] class_req;
  logic [   NUM_REQ-1:0] masked_req;
  logic [   NUM_REQ-1:0] winner_req;
  logic [IndexWidth-1:0] winner_index;
  logic [IndexWidth-1:0] last_d;
  logic [IndexWidth-1:0] last_q;

  // Urgent class first, then requesters after the last winner
  always_comb begin
    for (int unsigned i = 0; i < NUM_REQ; i++) begin
      above_last[i] = i > 32'(last_q);
    end
  end

  assign urgent_req = req_i & urgent_i;
  assign class_req  = (urgent_req != '0) ? urgent_req : req_i;
  assign masked_req = class_req & above_last;
  assign winner_req = (masked_req != '0) ? masked_req : class_req;

  // Lowest set bit wins
  always_comb begin
    winner_index = '0;
    for (int i = NUM_REQ - 1; i >= 0; i--) begin
      if (winner_req[i]) begin
        winner_index = IndexWidth'(i);
      end
    end
  end

  always_comb begin
    grant_o = '0;
    if (req_i != '0) begin
      grant_o[winner_index] = 1'b1;
    end
  end

  assign grant_index_o = winner_index;
  assign grant_valid_o = req_i != '0;

  // Priority pointer
  assign last_d = (advance_i && grant_valid_o) ? winner_index : last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= IndexWidth'(NUM_REQ - 1);
    end else begin
      last_q <= last_d;
    end
  end

  // Checks
  `SLH_ASSERT_INIT(requesters_nonzero, NUM_REQ > 0)
  `SLH_ASSERT(grant_onehot, $onehot0(grant_o))
  `SLH_ASSERT(grant_to_requester, (grant_o & ~req_i) == '0)
  `SLH_ASSERT(grant_when_requested, (req_i != '0) |-> grant_valid_o)
  `SLH_ASSERT(urgent_served_first, (urgent_req != '0) |-> ((grant_o & urgent_req) != '0))
  `SLH_ASSERT(index_matches_grant, grant_valid_o |-> grant_o[grant_index_o])
  `SLH_ASSERT(last_in_range, 32'(last_q) < NUM_REQ)
  `SLH_ASSERT_KNOWN(req_known, req_i)
  `SLH_ASSERT_KNOWN(urgent_known, urgent_i)
  `SLH_ASSERT_KNOWN(advance_known, advance_i)

endmodule
