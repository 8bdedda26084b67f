// Completions of clean to physical storage
//
// Each clean to physical storage leaves one record here, in the order the
// memory port took it: a persist token when nothing was dirty, or its own
// line write otherwise. A record counts the queued writes ahead of it (its
// own write included) down at every B and completes at zero, one per cycle
// in order. It fails when a B error hits a write of its line that it waits
// for, which for a line write is only its own.
`include "slh_assert.svh"

module slh_mem_persist
  import slh_pkg::*;
#(
    parameter int unsigned WriteDepth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // New record
    input logic                                  push_i,
    input logic                                  push_token_i,
    input entry_t                                push_entry_i,
    input line_addr_t                            push_line_i,
    input logic       [$clog2(WriteDepth+1)-1:0] push_ahead_i,

    // B of the oldest queued write
    input logic       b_fire_i,
    input logic       b_error_i,
    input line_addr_t b_line_i,

    output logic            done_valid_o,
    output mem_write_done_t done_o
);

  localparam int unsigned Depth = NumEntries;
  localparam int unsigned IndexWidth = $clog2(Depth);
  localparam int unsigned AheadWidth = $clog2(WriteDepth + 1);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [AheadWidth-1:0] ahead_t;

  logic       [Depth-1:0] valid_q;
  logic       [Depth-1:0] token_q;
  logic       [Depth-1:0] error_q;
  entry_t     [Depth-1:0] entry_q;
  line_addr_t [Depth-1:0] line_q;
  ahead_t     [Depth-1:0] ahead_q;
  index_t                 head_q;
  index_t                 tail_q;

  logic                   pop;

  assign pop = valid_q[head_q] && (ahead_q[head_q] == '0);

  // A B in the push cycle is not counted ahead, but a token still takes its error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      token_q <= '0;
      error_q <= '0;
      entry_q <= '0;
      line_q  <= '0;
      ahead_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      for (int r = 0; r < Depth; r++) begin
        if (b_fire_i && valid_q[r] && (ahead_q[r] != '0)) begin
          ahead_q[r] <= ahead_q[r] - ahead_t'(1);
          if (b_error_i && (line_q[r] == b_line_i) && (token_q[r] || (ahead_q[r] == ahead_t'(1)))) begin
            error_q[r] <= 1'b1;
          end
        end
      end

      if (push_i) begin
        valid_q[tail_q] <= 1'b1;
        token_q[tail_q] <= push_token_i;
        error_q[tail_q] <= push_token_i && b_fire_i && b_error_i && (b_line_i == push_line_i);
        entry_q[tail_q] <= push_entry_i;
        line_q[tail_q] <= push_line_i;
        ahead_q[tail_q] <= push_ahead_i;
        tail_q <= tail_q + index_t'(1);
      end

      if (pop) begin
        valid_q[head_q] <= 1'b0;
        head_q <= head_q + index_t'(1);
      end
    end
  end

  assign done_valid_o = pop;
  assign done_o.entry = entry_q[head_q];
  assign done_o.line  = line_q[head_q];
  assign done_o.err   = error_q[head_q] ? ErrData : ErrOkay;

  // Checks
  `SLH_ASSERT_INIT(DepthPowerOfTwo, (Depth & (Depth - 1)) == 0)
  `SLH_ASSERT(NoOverflow, push_i |-> !valid_q[tail_q])
  `SLH_ASSERT(AheadFitsQueue, push_i |-> 32'(push_ahead_i) <= WriteDepth)

  // Records complete in order, so a later one never waits for fewer writes
  `SLH_ASSERT(AheadInOrder,
              valid_q[head_q+index_t'(1)] |-> ahead_q[head_q+index_t'(1)] >= ahead_q[head_q])

endmodule
