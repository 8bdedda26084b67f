// Synchronous FIFO with valid/ready on both sides
//
// Entries sit in registers, and the read side is driven straight from the
// oldest one, so a pushed entry can be popped one cycle later. The input is
// ready only while the FIFO has room, which keeps out_ready_i off the path to
// in_ready_o.
`include "slh_assert.svh"

module slh_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    parameter type payload_t = logic [WIDTH-1:0],
    parameter bit INPUT_STABLE_CHECK = 1'b1,
    localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      in_valid_i,
    output logic                      in_ready_o,
    input  payload_t                  in_data_i,
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output payload_t                  out_data_o,
    output logic     [CountWidth-1:0] count_o
);

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  payload_t                  storage_q   [DEPTH];
  logic     [  PtrWidth-1:0] write_ptr_d;
  logic     [  PtrWidth-1:0] write_ptr_q;
  logic     [  PtrWidth-1:0] read_ptr_d;
  logic     [  PtrWidth-1:0] read_ptr_q;
  logic     [CountWidth-1:0] count_d;
  logic     [CountWidth-1:0] count_q;
  logic                      push;
  logic                      pop;

  assign in_ready_o  = count_q != FullCount;
  assign out_valid_o = count_q != '0;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // Pointers and occupancy
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d  = read_ptr_q;
    count_d     = count_q;

    if (push) begin
      write_ptr_d = (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
    end

    if (pop) begin
      read_ptr_d = (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
    end

    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q  <= read_ptr_d;
      count_q     <= count_d;
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= in_data_i;
    end
  end

  assign out_data_o = storage_q[read_ptr_q];
  assign count_o    = count_q;

  // Checks
  `SLH_ASSERT_INIT(depth_nonzero, DEPTH > 0)
  `SLH_ASSERT(no_push_when_full, push |-> count_q < FullCount)
  `SLH_ASSERT(no_pop_when_empty, pop |-> count_q != '0)
  `SLH_ASSERT(count_in_range, 32'(count_q) <= DEPTH)
  `SLH_ASSERT(output_held, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  `SLH_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `SLH_ASSERT_KNOWN(out_ready_known, out_ready_i)

  if (INPUT_STABLE_CHECK) begin : gen_input_check
    `SLH_ASSERT(input_held, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i))
  end

endmodule
