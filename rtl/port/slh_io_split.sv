// Read burst splitter of one AXI IO port
//
// Accepted reads wait here in AR order, and the oldest is cut into line
// pieces one at a time. We step a whole line per piece instead of a beat, so
// a narrow burst is split as fast as a wide one. The piece on offer sits in
// registers, and the next one follows in the cycle after it is taken.
module slh_io_split
  import slh_pkg::*;
  import slh_io_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Accepted AR that needs pieces
    input logic     push_i,
    input io_slot_t push_slot_i,

    // Slot table lookup of the oldest waiting read
    output io_slot_t   head_slot_o,
    input  page_addr_t head_page_i,
    input  io_burst_t  head_burst_i,
    input  logic       head_snoop_i,

    // Piece on offer
    output logic       piece_valid_o,
    output io_slot_t   piece_slot_o,
    output line_addr_t piece_line_o,
    output logic       piece_snoop_o,
    input  logic       piece_take_i
);

  `include "slh_assert.svh"

  // Reads in AR order
  logic                         queue_ready;
  logic                         queue_valid;
  logic                         queue_pop;
  logic [$clog2(IoSlots+1)-1:0] queue_count;

  slh_fifo #(
      .DEPTH             (IoSlots),
      .payload_t         (io_slot_t),
      .INPUT_STABLE_CHECK(1'b0)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_i),
      .in_ready_o (queue_ready),
      .in_data_i  (push_slot_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (head_slot_o),
      .count_o    (queue_count)
  );

  // Burst being split
  logic         active_q;
  io_slot_t     slot_q;
  page_addr_t   page_q;
  page_offset_t offset_q;
  io_shape_t    shape_q;
  logic         snoop_q;
  beat_count_t  remaining_q;
  beat_count_t  line_beats;
  logic         last;
  logic         load;

  assign line_beats = beats_to_line_end(offset_q[LineOffsetWidth-1:0], shape_q.size);
  assign last = one_line_burst(shape_q) || (remaining_q <= line_beats);
  assign load = queue_valid && (!active_q || (piece_take_i && last));
  assign queue_pop = load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      slot_q <= '0;
      page_q <= '0;
      offset_q <= '0;
      shape_q <= '0;
      snoop_q <= 1'b0;
      remaining_q <= '0;
    end else begin
      if (load) begin
        active_q <= 1'b1;
        slot_q <= head_slot_o;
        page_q <= head_page_i;
        offset_q <= head_burst_i.offset;
        shape_q <= head_burst_i.shape;
        snoop_q <= head_snoop_i;
        remaining_q <= beat_count_t'(head_burst_i.shape.len) + beat_count_t'(1);
      end else if (piece_take_i && last) begin
        active_q <= 1'b0;
      end else if (piece_take_i) begin
        offset_q <= {
          next_line(offset_q[PageOffsetWidth-1:LineOffsetWidth], shape_q), {LineOffsetWidth{1'b0}}
        };
        remaining_q <= remaining_q - line_beats;
      end
    end
  end

  assign piece_valid_o = active_q;
  assign piece_slot_o  = slot_q;
  assign piece_line_o  = {page_q, offset_q[PageOffsetWidth-1:LineOffsetWidth]};
  assign piece_snoop_o = snoop_q;

  // Checks
  `SLH_ASSERT(queue_has_room, push_i |-> queue_ready)
  `SLH_ASSERT(take_only_valid, piece_take_i |-> piece_valid_o)
  `SLH_ASSERT(beats_left, active_q |-> remaining_q != '0)
  `SLH_ASSERT(piece_held, piece_valid_o && !piece_take_i |=> piece_valid_o && $stable(piece_line_o))
  `SLH_ASSERT_KNOWN(push_known, push_i)
  `SLH_ASSERT_KNOWN(take_known, piece_take_i)
  `SLH_COVER(many_waiting, queue_count > 1)
  `SLH_COVER(wrap_across_lines, piece_take_i && !last && (shape_q.burst == AxiBurstWrap))
  `SLH_COVER(long_burst_split, piece_take_i && !last && (remaining_q > 9'd128))

endmodule
