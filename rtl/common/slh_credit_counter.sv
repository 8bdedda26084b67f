// Credit counter with one-credit up and down pulses
`include "slh_assert.svh"

module slh_credit_counter #(
    parameter int unsigned MAX_CREDITS = 4,
    parameter int unsigned RESET_CREDITS = MAX_CREDITS,
    localparam int unsigned CountWidth = $clog2(MAX_CREDITS + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  up_i,
    input  logic                  down_i,
    output logic [CountWidth-1:0] count_o,
    output logic                  available_o,
    output logic                  full_o
);

  localparam logic [CountWidth-1:0] MaxCount = CountWidth'(MAX_CREDITS);
  localparam logic [CountWidth-1:0] ResetCount = CountWidth'(RESET_CREDITS);

  logic [CountWidth-1:0] count_d;
  logic [CountWidth-1:0] count_q;

  always_comb begin
    count_d = count_q;
    if (up_i && !down_i) begin
      count_d = count_q + 1'b1;
    end else if (down_i && !up_i) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= ResetCount;
    end else begin
      count_q <= count_d;
    end
  end

  assign count_o     = count_q;
  assign available_o = count_q != '0;
  assign full_o      = count_q == MaxCount;

  // Checks
  `SLH_ASSERT_INIT(credits_nonzero, MAX_CREDITS > 0)
  `SLH_ASSERT_INIT(reset_in_range, RESET_CREDITS <= MAX_CREDITS)
  `SLH_ASSERT(no_underflow, down_i && !up_i |-> count_q != '0)
  `SLH_ASSERT(no_overflow, up_i && !down_i |-> count_q != MaxCount)
  `SLH_ASSERT(count_in_range, 32'(count_q) <= MAX_CREDITS)
  `SLH_ASSERT_KNOWN(up_known, up_i)
  `SLH_ASSERT_KNOWN(down_known, down_i)

endmodule
