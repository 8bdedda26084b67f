// Admission age order over a set of entries
//
// Each pair of entries keeps one bit that says which of the two was allocated
// first. An allocation makes the new entry younger than every other entry, so
// the bits always form a strict total order, over live entries included. Only
// the pairs above the diagonal are stored and the lower half is their
// complement.
`include "slh_assert.svh"

module slh_age_matrix #(
    parameter int unsigned NUM = 16,
    localparam int unsigned IndexWidth = (NUM > 1) ? $clog2(NUM) : 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           alloc_valid_i,
    input  logic [IndexWidth-1:0]          alloc_index_i,
    input  logic [       NUM-1:0]          live_i,
    // older_o[a][b]: entry a was allocated before entry b
    output logic [       NUM-1:0][NUM-1:0] older_o
);

  // Bit [a][b] for a < b, reset to index order
  logic [NUM-1:0][NUM-1:0] upper_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upper_q <= '1;
    end else if (alloc_valid_i) begin
      for (int a = 0; a < NUM; a++) begin
        for (int b = a + 1; b < NUM; b++) begin
          if (32'(alloc_index_i) == a) begin
            upper_q[a][b] <= 1'b0;
          end else if (32'(alloc_index_i) == b) begin
            upper_q[a][b] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    older_o = '0;
    for (int a = 0; a < NUM; a++) begin
      for (int b = 0; b < NUM; b++) begin
        if (a < b) begin
          older_o[a][b] = upper_q[a][b];
        end else if (a > b) begin
          older_o[a][b] = !upper_q[b][a];
        end
      end
    end
  end

  // Live entries only feed the checks
  logic unused_live;

  assign unused_live = ^live_i;

  // Checks
`ifdef SLH_ASSERTS_ON
  logic order_broken;
  logic live_order_broken;

  always_comb begin
    order_broken = 1'b0;
    live_order_broken = 1'b0;
    for (int a = 0; a < NUM; a++) begin
      order_broken |= older_o[a][a];
      for (int b = 0; b < NUM; b++) begin
        if (a != b) begin
          order_broken |= older_o[a][b] == older_o[b][a];
        end
        for (int c = 0; c < NUM; c++) begin
          if (live_i[a] && live_i[b] && live_i[c] && older_o[a][b] && older_o[b][c]) begin
            live_order_broken |= !older_o[a][c];
          end
        end
      end
    end
  end

  `SLH_ASSERT(StrictTotalOrder, !order_broken)
  `SLH_ASSERT(TransitiveOverLive, !live_order_broken)
  `SLH_ASSERT(AllocatedEntryNotLive, alloc_valid_i |-> !live_i[alloc_index_i])
  `SLH_ASSERT(NewEntryYoungest, alloc_valid_i |=> (older_o[$past(alloc_index_i)] == '0))
  `SLH_ASSERT_KNOWN(AllocKnown, alloc_valid_i)
`endif

endmodule
