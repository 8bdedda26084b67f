// Reset synchronizer with asynchronous assertion and synchronous release
`include "slh_assert.svh"

module slh_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [STAGES-1:0] sync_d;
  logic [STAGES-1:0] sync_q;

  assign sync_d = {sync_q[STAGES-2:0], 1'b1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= sync_d;
    end
  end

  assign rst_no = sync_q[STAGES-1];

  // Checks
  `SLH_ASSERT_INIT(stages_at_least_two, STAGES >= 2)
  `SLH_ASSERT(release_after_stages, rst_no |-> $past(rst_ni, STAGES - 1))
  `SLH_ASSERT_KNOWN(output_known, rst_no)

endmodule
