// Read data of one AXI IO port
//
// A read reserves one of the line buffers before it is offered for admission,
// so the four beats of its line can always be taken from the tracker. Once the
// port picks it for the R channel, we send its whole burst from the buffer
// without interleaving, each beat carrying the 16-byte chunk its address
// selects, and then free the buffer.
module slh_io_rdata
  import slh_pkg::*;
  import slh_io_pkg::*;
#(
    parameter  int unsigned ReadBuffers = IoReadBuffers,
    localparam int unsigned BufferWidth = (ReadBuffers > 1) ? $clog2(ReadBuffers) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Reservation
    input  logic                   alloc_i,
    output logic                   available_o,
    output logic [BufferWidth-1:0] alloc_index_o,

    // Line beats from the tracker
    input logic                          fill_valid_i,
    input logic        [BufferWidth-1:0] fill_buffer_i,
    input beat_index_t                   fill_beat_i,
    input beat_t                         fill_data_i,

    // Burst to send
    input  logic                        start_valid_i,
    output logic                        start_ready_o,
    input  io_slot_t                    start_slot_i,
    input  logic      [ AxiIdWidth-1:0] start_id_i,
    input  io_burst_t                   start_burst_i,
    input  logic                        start_has_buffer_i,
    input  logic      [BufferWidth-1:0] start_buffer_i,
    input  axi_resp_e                   start_resp_i,

    // Last beat handed to the R register
    output logic     done_valid_o,
    output io_slot_t done_slot_o,

    // R channel
    output logic   r_valid_o,
    input  logic   r_ready_i,
    output axi_r_t r_o
);

  `include "slh_assert.svh"

  typedef logic [BufferWidth-1:0] buffer_t;

  // Buffers
  logic  [ReadBuffers-1:0]                   busy_q;
  beat_t [ReadBuffers-1:0][BeatsPerLine-1:0] data_q;

  always_comb begin
    available_o   = 1'b0;
    alloc_index_o = '0;
    for (int b = ReadBuffers - 1; b >= 0; b--) begin
      if (!busy_q[b]) begin
        available_o   = 1'b1;
        alloc_index_o = buffer_t'(b);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_valid_i) begin
      data_q[fill_buffer_i][fill_beat_i] <= fill_data_i;
    end
  end

  // Burst being sent
  logic                          active_q;
  io_slot_t                      slot_q;
  logic         [AxiIdWidth-1:0] id_q;
  io_shape_t                     shape_q;
  logic                          has_buffer_q;
  buffer_t                       buffer_q;
  axi_resp_e                     resp_q;
  line_offset_t                  offset_q;
  logic         [           7:0] count_q;
  logic                          advance;
  logic                          last;

  assign start_ready_o = !active_q;
  assign advance = active_q && (!r_valid_o || r_ready_i);
  assign last = count_q == shape_q.len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      slot_q <= '0;
      id_q <= '0;
      shape_q <= '0;
      has_buffer_q <= 1'b0;
      buffer_q <= '0;
      resp_q <= AxiRespOkay;
      offset_q <= '0;
      count_q <= '0;
    end else begin
      if (start_valid_i && start_ready_o) begin
        active_q <= 1'b1;
        slot_q <= start_slot_i;
        id_q <= start_id_i;
        shape_q <= start_burst_i.shape;
        has_buffer_q <= start_has_buffer_i;
        buffer_q <= start_buffer_i;
        resp_q <= start_resp_i;
        offset_q <= start_burst_i.offset;
        count_q <= '0;
      end else if (advance) begin
        active_q <= !last;
        offset_q <= next_offset(offset_q, shape_q);
        count_q  <= count_q + 8'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      if (advance && last && has_buffer_q) begin
        busy_q[buffer_q] <= 1'b0;
      end
      if (alloc_i) begin
        busy_q[alloc_index_o] <= 1'b1;
      end
    end
  end

  assign done_valid_o = advance && last;
  assign done_slot_o  = slot_q;

  // R register
  beat_t beat_data;

  // An error read carries zeros rather than whatever the buffer last held.
  assign beat_data = (has_buffer_q && (resp_q == AxiRespOkay))
                   ? data_q[buffer_q][offset_q[LineOffsetWidth-1:LaneWidth]] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_o <= 1'b0;
      r_o <= '0;
    end else if (advance) begin
      r_valid_o <= 1'b1;
      r_o.id <= id_q;
      r_o.data <= beat_data;
      r_o.resp <= resp_q;
      r_o.last <= last;
    end else if (r_ready_i) begin
      r_valid_o <= 1'b0;
    end
  end

  // Checks
  `SLH_ASSERT_INIT(buffers_fit_slots, ReadBuffers <= IoSlots)
  `SLH_ASSERT(alloc_when_available, alloc_i |-> available_o)
  `SLH_ASSERT(fill_into_busy_buffer, fill_valid_i |-> busy_q[fill_buffer_i])
  `SLH_ASSERT(start_buffer_busy, start_valid_i && start_has_buffer_i |-> busy_q[start_buffer_i])
  `SLH_ASSERT(send_from_busy_buffer, active_q && has_buffer_q |-> busy_q[buffer_q])
  `SLH_ASSERT(r_held, r_valid_o && !r_ready_i |=> r_valid_o && $stable(r_o))
  `SLH_ASSERT_KNOWN(fill_valid_known, fill_valid_i)
  `SLH_ASSERT_KNOWN(start_valid_known, start_valid_i)
  `SLH_ASSERT_KNOWN(r_ready_known, r_ready_i)
  `SLH_COVER(r_backpressure, r_valid_o && !r_ready_i)
  `SLH_COVER(all_buffers_busy, busy_q == '1)

endmodule
