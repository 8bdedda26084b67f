// Completions of clean to physical storage
//
// Each clean to physical storage leaves one record here, in the order the
// memory port took it, and the record waits for the B of one queue slot: its
// own persist write, the write its token handed the line to, or the youngest
// write of its line already at DRAM. A record with nothing to wait for
// completes in the next cycle. Records complete in order, one per cycle.
`include "slh_assert.svh"

module slh_mem_persist
  import slh_pkg::*;
#(
    parameter int unsigned WriteDepth = 16,
    parameter int unsigned Depth      = NumEntries
) (
    input logic clk_i,
    input logic rst_ni,

    // New record
    input logic                                push_i,
    input logic                                push_token_i,
    input entry_t                              push_entry_i,
    input line_addr_t                          push_line_i,
    input logic                                push_wait_i,
    input logic       [$clog2(WriteDepth)-1:0] push_wait_slot_i,

    // B of a queue slot
    input logic                                b_fire_i,
    input logic                                b_error_i,
    input logic       [$clog2(WriteDepth)-1:0] b_slot_i,
    input line_addr_t                          b_line_i,

    output logic            done_valid_o,
    output mem_write_done_t done_o
);

  localparam int unsigned IndexWidth = $clog2(Depth);
  localparam int unsigned SlotWidth = $clog2(WriteDepth);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [SlotWidth-1:0] slot_t;

  logic       [Depth-1:0] valid_q;
  logic       [Depth-1:0] token_q;
  logic       [Depth-1:0] error_q;
  logic       [Depth-1:0] wait_q;
  slot_t      [Depth-1:0] wait_slot_q;
  entry_t     [Depth-1:0] entry_q;
  line_addr_t [Depth-1:0] line_q;
  index_t                 head_q;
  index_t                 tail_q;

  logic                   pop;

  assign pop = valid_q[head_q] && !wait_q[head_q];

  // A token fails on a B error of any write of its line it waits behind, a
  // persist write only on its own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      token_q <= '0;
      error_q <= '0;
      wait_q <= '0;
      wait_slot_q <= '0;
      entry_q <= '0;
      line_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      for (int r = 0; r < Depth; r++) begin
        if (valid_q[r] && wait_q[r]) begin
          if (b_fire_i && (wait_slot_q[r] == b_slot_i)) begin
            wait_q[r] <= 1'b0;
          end
          if (b_fire_i && b_error_i && (line_q[r] == b_line_i) &&
              (token_q[r] || (wait_slot_q[r] == b_slot_i))) begin
            error_q[r] <= 1'b1;
          end
        end
      end

      if (push_i) begin
        valid_q[tail_q] <= 1'b1;
        token_q[tail_q] <= push_token_i;
        error_q[tail_q] <= push_token_i && b_fire_i && b_error_i && (b_line_i == push_line_i);
        wait_q[tail_q] <= push_wait_i;
        wait_slot_q[tail_q] <= push_wait_slot_i;
        entry_q[tail_q] <= push_entry_i;
        line_q[tail_q] <= push_line_i;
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
  `SLH_ASSERT(PushNotWaitingOnB, push_i && push_wait_i && b_fire_i |-> push_wait_slot_i != b_slot_i)

endmodule
