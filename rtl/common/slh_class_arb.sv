// Time-critical-first, oldest-first arbiter with a best-effort turn
//
// Time-critical requests go first, and within the chosen class the request
// with the oldest age wins, the lower index among requests of one age. Each
// request names its age as one bit of an age order that the caller keeps.
// After TURN time-critical grants in a row with a best-effort request waiting,
// the next grant goes to the oldest best-effort request, and a turn that is
// due stays due until its grant is taken.
`include "slh_assert.svh"

module slh_class_arb #(
    parameter int unsigned NUM_REQ = 16,
    parameter int unsigned NUM_AGES = 16,
    parameter int unsigned TURN = 8,
    localparam int unsigned IndexWidth = (NUM_REQ > 1) ? $clog2(NUM_REQ) : 1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic [   NUM_REQ-1:0]               req_i,
    input  logic [   NUM_REQ-1:0]               urgent_i,
    // One-hot age of each request, and older_i[a][b] when age a is older
    input  logic [   NUM_REQ-1:0][NUM_AGES-1:0] age_i,
    input  logic [  NUM_AGES-1:0][NUM_AGES-1:0] older_i,
    input  logic                                advance_i,
    output logic [   NUM_REQ-1:0]               grant_o,
    output logic [IndexWidth-1:0]               grant_index_o,
    output logic                                grant_valid_o
);

  localparam int unsigned StreakWidth = $clog2(TURN + 1);

  logic [    NUM_REQ-1:0] urgent_req;
  logic [    NUM_REQ-1:0] relaxed_req;
  logic                   relaxed_turn;
  logic                   pick_relaxed;
  logic [    NUM_REQ-1:0] class_req;
  logic [   NUM_AGES-1:0] present;
  logic [   NUM_AGES-1:0] oldest;
  logic [    NUM_REQ-1:0] oldest_req;
  logic [ IndexWidth-1:0] winner_index;
  logic [StreakWidth-1:0] streak_q;

  assign urgent_req   = req_i & urgent_i;
  assign relaxed_req  = req_i & ~urgent_i;
  assign relaxed_turn = (streak_q == StreakWidth'(TURN)) && (relaxed_req != '0);
  assign pick_relaxed = (urgent_req == '0) || relaxed_turn;
  assign class_req    = pick_relaxed ? relaxed_req : urgent_req;

  // Ages asked for in the chosen class, and the one no other is older than
  always_comb begin
    present = '0;
    for (int r = 0; r < NUM_REQ; r++) begin
      if (class_req[r]) begin
        present |= age_i[r];
      end
    end
    for (int a = 0; a < NUM_AGES; a++) begin
      oldest[a] = present[a];
      for (int b = 0; b < NUM_AGES; b++) begin
        if (present[b] && older_i[b][a]) begin
          oldest[a] = 1'b0;
        end
      end
    end
    for (int r = 0; r < NUM_REQ; r++) begin
      oldest_req[r] = class_req[r] && ((age_i[r] & oldest) != '0);
    end
  end

  // Lowest index among the oldest
  always_comb begin
    winner_index = '0;
    for (int r = NUM_REQ - 1; r >= 0; r--) begin
      if (oldest_req[r]) begin
        winner_index = IndexWidth'(r);
      end
    end
  end

  always_comb begin
    grant_o = '0;
    if (oldest_req != '0) begin
      grant_o[winner_index] = 1'b1;
    end
  end

  assign grant_index_o = winner_index;
  assign grant_valid_o = oldest_req != '0;

  // Time-critical grants in a row while best-effort work waits, cleared by
  // its turn
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streak_q <= '0;
    end else if ((relaxed_req == '0) || (advance_i && pick_relaxed)) begin
      streak_q <= '0;
    end else begin
      streak_q <= streak_q + StreakWidth'(advance_i);
    end
  end

  // Checks: no request of the chosen class is ahead of the winner
`ifdef SLH_ASSERTS_ON
  logic [NUM_AGES-1:0] winner_age;
  logic [NUM_AGES-1:0] older_than_winner;
  logic                age_missing;
  logic                passed_older;

  assign winner_age = age_i[winner_index];

  always_comb begin
    for (int a = 0; a < NUM_AGES; a++) begin
      older_than_winner[a] = (older_i[a] & winner_age) != '0;
    end
    age_missing  = 1'b0;
    passed_older = 1'b0;
    for (int r = 0; r < NUM_REQ; r++) begin
      age_missing |= req_i[r] && !$onehot(age_i[r]);
      if (grant_valid_o && class_req[r] && (r != 32'(winner_index))) begin
        passed_older |= (age_i[r] & older_than_winner) != '0;
        passed_older |= ((age_i[r] & winner_age) != '0) && (r < 32'(winner_index));
      end
    end
  end

  `SLH_ASSERT(oldest_of_class_wins, !passed_older)
  `SLH_ASSERT(one_age_per_request, !age_missing)
`endif

  `SLH_ASSERT_INIT(turn_nonzero, TURN > 0)
  `SLH_ASSERT(grant_onehot, $onehot0(grant_o))
  `SLH_ASSERT(grant_to_requester, (grant_o & ~req_i) == '0)
  `SLH_ASSERT(grant_when_requested, (req_i != '0) |-> grant_valid_o)
  `SLH_ASSERT(index_matches_grant, grant_valid_o |-> grant_o[grant_index_o])
  `SLH_ASSERT(turn_goes_to_best_effort, relaxed_turn |-> (grant_o & relaxed_req) != '0)
  `SLH_ASSERT(urgent_first, !relaxed_turn && (urgent_req != '0) |-> (grant_o & urgent_req) != '0)
  `SLH_ASSERT(streak_in_range, streak_q <= StreakWidth'(TURN))
  `SLH_COVER(best_effort_turn, relaxed_turn && advance_i)

endmodule
