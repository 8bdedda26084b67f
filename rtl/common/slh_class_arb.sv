// Urgent-first round-robin arbiter with a best-effort turn
//
// Urgent requests go first, round-robin among themselves. After TURN urgent
// grants in a row with a best-effort request waiting, the next grant goes to
// the best-effort class, so best-effort work always moves. Each class keeps a
// pointer of its own, which moves only when that class's grant is taken.
`include "slh_assert.svh"

module slh_class_arb #(
    parameter int unsigned NUM_REQ = 16,
    parameter int unsigned TURN = 8,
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

  localparam int unsigned StreakWidth = $clog2(TURN + 1);

  logic [    NUM_REQ-1:0] urgent_req;
  logic [    NUM_REQ-1:0] relaxed_req;
  logic                   relaxed_turn;
  logic                   pick_relaxed;
  logic [    NUM_REQ-1:0] urgent_grant;
  logic [ IndexWidth-1:0] urgent_index;
  logic                   urgent_valid;
  logic [    NUM_REQ-1:0] relaxed_grant;
  logic [ IndexWidth-1:0] relaxed_index;
  logic                   relaxed_valid;
  logic [StreakWidth-1:0] streak_q;

  assign urgent_req   = req_i & urgent_i;
  assign relaxed_req  = req_i & ~urgent_i;
  assign relaxed_turn = (streak_q == StreakWidth'(TURN)) && (relaxed_req != '0);
  assign pick_relaxed = (urgent_req == '0) || relaxed_turn;

  slh_rr_arb #(
      .NUM_REQ(NUM_REQ)
  ) u_urgent_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (urgent_req),
      .advance_i    (advance_i && !pick_relaxed),
      .grant_o      (urgent_grant),
      .grant_index_o(urgent_index),
      .grant_valid_o(urgent_valid)
  );

  slh_rr_arb #(
      .NUM_REQ(NUM_REQ)
  ) u_relaxed_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (relaxed_req),
      .advance_i    (advance_i && pick_relaxed),
      .grant_o      (relaxed_grant),
      .grant_index_o(relaxed_index),
      .grant_valid_o(relaxed_valid)
  );

  assign grant_o       = pick_relaxed ? relaxed_grant : urgent_grant;
  assign grant_index_o = pick_relaxed ? relaxed_index : urgent_index;
  assign grant_valid_o = pick_relaxed ? relaxed_valid : urgent_valid;

  // Urgent grants in a row while best-effort work waits, cleared by its turn
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streak_q <= '0;
    end else if ((relaxed_req == '0) || (advance_i && pick_relaxed)) begin
      streak_q <= '0;
    end else begin
      streak_q <= streak_q + StreakWidth'(advance_i);
    end
  end

  // Checks
  `SLH_ASSERT_INIT(turn_nonzero, TURN > 0)
  `SLH_ASSERT(grant_onehot, $onehot0(grant_o))
  `SLH_ASSERT(grant_to_requester, (grant_o & ~req_i) == '0)
  `SLH_ASSERT(grant_when_requested, (req_i != '0) |-> grant_valid_o)
  `SLH_ASSERT(turn_goes_to_best_effort, relaxed_turn |-> (grant_o & relaxed_req) != '0)
  `SLH_ASSERT(urgent_first, !relaxed_turn && (urgent_req != '0) |-> (grant_o & urgent_req) != '0)
  `SLH_ASSERT(streak_in_range, streak_q <= StreakWidth'(TURN))
  `SLH_COVER(best_effort_turn, relaxed_turn && advance_i)

endmodule
