// Read data of one AXI IO port
//
// A read piece reserves one of the line buffers before it is offered for
// admission, so its four beats can always be taken from the tracker. The R
// channel sends one piece at a time, each beat carrying the 16-byte chunk its
// address selects, and frees the buffer after the piece's last beat. A slot
// may send only its oldest buffered piece, which keeps beat order inside a
// burst when pieces come back from the tracker out of order.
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
    input  logic                       alloc_i,
    input  io_slot_t                   alloc_slot_i,
    output logic                       available_o,
    output logic     [BufferWidth-1:0] alloc_index_o,

    // Line beats and failures from the tracker
    input logic                          fill_valid_i,
    input logic        [BufferWidth-1:0] fill_buffer_i,
    input beat_index_t                   fill_beat_i,
    input beat_t                         fill_data_i,
    input logic                          fill_last_i,
    input logic                          fail_valid_i,
    input logic        [BufferWidth-1:0] fail_buffer_i,
    input axi_resp_e                     fail_resp_i,

    // Slots whose oldest buffered piece is complete
    output logic [IoSlots-1:0] head_ready_o,

    // Piece or refused burst to send
    input  logic                          start_valid_i,
    output logic                          start_ready_o,
    input  io_slot_t                      start_slot_i,
    input  logic         [AxiIdWidth-1:0] start_id_i,
    input  io_shape_t                     start_shape_i,
    input  page_offset_t                  start_offset_i,
    input  logic         [           7:0] start_count_i,
    input  logic                          start_fault_i,

    // Progress of the slot after a piece, and the last beat of a burst
    output logic               piece_done_o,
    output io_slot_t           piece_done_slot_o,
    output page_offset_t       piece_done_offset_o,
    output logic         [7:0] piece_done_count_o,
    output logic               burst_done_o,
    output io_slot_t           burst_done_slot_o,

    // R channel
    output logic   r_valid_o,
    input  logic   r_ready_i,
    output axi_r_t r_o
);

  `include "slh_assert.svh"

  typedef logic [BufferWidth-1:0] buffer_t;
  typedef logic [ReadBuffers-1:0] buffer_mask_t;

  // Buffers
  buffer_mask_t                                     busy_q;
  buffer_mask_t                                     full_q;
  io_slot_t     [ReadBuffers-1:0]                   owner_q;
  axi_resp_e    [ReadBuffers-1:0]                   resp_q;
  buffer_mask_t [ReadBuffers-1:0]                   older_q;
  beat_t        [ReadBuffers-1:0][BeatsPerLine-1:0] data_q;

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

  // Oldest buffer of each slot
  buffer_mask_t head;

  always_comb begin
    head = busy_q;
    for (int b = 0; b < ReadBuffers; b++) begin
      for (int c = 0; c < ReadBuffers; c++) begin
        if (busy_q[c] && older_q[b][c] && (owner_q[c] == owner_q[b])) begin
          head[b] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    head_ready_o = '0;
    for (int b = 0; b < ReadBuffers; b++) begin
      if (head[b] && full_q[b]) begin
        head_ready_o[owner_q[b]] = 1'b1;
      end
    end
  end

  buffer_t start_buffer;

  always_comb begin
    start_buffer = '0;
    for (int b = 0; b < ReadBuffers; b++) begin
      if (head[b] && (owner_q[b] == start_slot_i)) begin
        start_buffer = buffer_t'(b);
      end
    end
  end

  // Piece being sent
  logic                          active_q;
  io_slot_t                      slot_q;
  logic         [AxiIdWidth-1:0] id_q;
  io_shape_t                     shape_q;
  logic                          fault_q;
  buffer_t                       buffer_q;
  axi_resp_e                     send_resp_q;
  page_offset_t                  offset_q;
  logic         [           7:0] count_q;
  logic                          start;
  logic                          advance;
  logic                          last;
  logic                          piece_end;
  page_offset_t                  offset_next;

  assign start_ready_o = !active_q;
  assign start = start_valid_i && start_ready_o;
  assign advance = active_q && (!r_valid_o || r_ready_i);
  assign last = count_q == shape_q.len;
  assign offset_next = next_offset(offset_q, shape_q);

  // A refused burst has no pieces and goes out whole
  assign piece_end = fault_q ? last : piece_ends(offset_q, shape_q, last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      slot_q <= '0;
      id_q <= '0;
      shape_q <= '0;
      fault_q <= 1'b0;
      buffer_q <= '0;
      send_resp_q <= AxiRespOkay;
      offset_q <= '0;
      count_q <= '0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        slot_q <= start_slot_i;
        id_q <= start_id_i;
        shape_q <= start_shape_i;
        fault_q <= start_fault_i;
        buffer_q <= start_buffer;
        send_resp_q <= start_fault_i ? AxiRespSlvErr : resp_q[start_buffer];
        offset_q <= start_offset_i;
        count_q <= start_count_i;
      end else if (advance) begin
        active_q <= !piece_end;
        offset_q <= offset_next;
        count_q  <= count_q + 8'd1;
      end
    end
  end

  assign piece_done_o        = advance && piece_end && !last;
  assign piece_done_slot_o   = slot_q;
  assign piece_done_offset_o = offset_next;
  assign piece_done_count_o  = count_q + 8'd1;
  assign burst_done_o        = advance && last;
  assign burst_done_slot_o   = slot_q;

  // Buffer state
  logic free_sent;

  assign free_sent = advance && piece_end && !fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= '0;
      full_q  <= '0;
      owner_q <= '0;
      resp_q  <= '0;
      older_q <= '0;
    end else begin
      if (free_sent) begin
        busy_q[buffer_q] <= 1'b0;
      end
      if (fill_last_i) begin
        full_q[fill_buffer_i] <= 1'b1;
      end
      if (fail_valid_i) begin
        full_q[fail_buffer_i] <= 1'b1;
        resp_q[fail_buffer_i] <= worse_resp(resp_q[fail_buffer_i], fail_resp_i);
      end
      if (alloc_i) begin
        busy_q[alloc_index_o]  <= 1'b1;
        full_q[alloc_index_o]  <= 1'b0;
        owner_q[alloc_index_o] <= alloc_slot_i;
        resp_q[alloc_index_o]  <= AxiRespOkay;
        older_q[alloc_index_o] <= busy_q;
        for (int b = 0; b < ReadBuffers; b++) begin
          if (alloc_index_o != buffer_t'(b)) begin
            older_q[b][alloc_index_o] <= 1'b0;
          end
        end
      end
    end
  end

  // R register. An error beat carries zeros rather than whatever the buffer
  // last held.
  beat_t beat_data;

  assign beat_data = (!fault_q && (send_resp_q == AxiRespOkay))
                   ? data_q[buffer_q][offset_q[LineOffsetWidth-1:LaneWidth]] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_o <= 1'b0;
      r_o <= '0;
    end else if (advance) begin
      r_valid_o <= 1'b1;
      r_o.id <= id_q;
      r_o.data <= beat_data;
      r_o.resp <= send_resp_q;
      r_o.last <= last;
    end else if (r_ready_i) begin
      r_valid_o <= 1'b0;
    end
  end

  // Checks
`ifdef SLH_ASSERTS_ON
  logic start_has_head;

  always_comb begin
    start_has_head = 1'b0;
    for (int b = 0; b < ReadBuffers; b++) begin
      if (head[b] && full_q[b] && (owner_q[b] == start_slot_i)) begin
        start_has_head = 1'b1;
      end
    end
  end

`endif

  `SLH_ASSERT_INIT(buffers_fit_slots, ReadBuffers <= IoSlots)
  `SLH_ASSERT(alloc_when_available, alloc_i |-> available_o)
  `SLH_ASSERT(fill_into_busy_buffer,
              fill_valid_i |-> busy_q[fill_buffer_i] && !full_q[fill_buffer_i])
  `SLH_ASSERT(fail_into_busy_buffer,
              fail_valid_i |-> busy_q[fail_buffer_i] && !full_q[fail_buffer_i])
  `SLH_ASSERT(start_with_piece, start && !start_fault_i |-> start_has_head)
  `SLH_ASSERT(send_from_full_buffer, active_q && !fault_q |-> busy_q[buffer_q] && full_q[buffer_q])
  `SLH_ASSERT(r_held, r_valid_o && !r_ready_i |=> r_valid_o && $stable(r_o))
  `SLH_ASSERT_KNOWN(fill_valid_known, fill_valid_i)
  `SLH_ASSERT_KNOWN(fail_valid_known, fail_valid_i)
  `SLH_ASSERT_KNOWN(start_valid_known, start_valid_i)
  `SLH_ASSERT_KNOWN(r_ready_known, r_ready_i)
  `SLH_COVER(r_backpressure, r_valid_o && !r_ready_i)
  `SLH_COVER(all_buffers_busy, busy_q == '1)
  `SLH_COVER(younger_piece_first, (busy_q & full_q & ~head) != '0)
  `SLH_COVER(piece_boundary, piece_done_o)

endmodule
