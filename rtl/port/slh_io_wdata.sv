// Write data of one AXI IO port
//
// Writes take their W beats in AW order. The beats of each line piece are
// merged with their strobes into a line buffer that the first beat of the
// piece allocates, so a later beat overrides an earlier one on the same byte.
// A piece whose last beat is in waits in a queue for admission, and its
// buffer is freed when the tracker reads it or answers the piece with an
// error. A burst that was refused at AW still has its beats taken and dropped.
module slh_io_wdata
  import slh_pkg::*;
  import slh_io_pkg::*;
#(
    parameter  int unsigned WriteBuffers = IoWriteBuffers,
    parameter  int unsigned PieceWidth   = 3,
    localparam int unsigned BufferWidth  = (WriteBuffers > 1) ? $clog2(WriteBuffers) : 1,
    localparam int unsigned QueueWidth   = $clog2(WriteBuffers + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Accepted AW, in order
    input logic      aw_push_i,
    input io_slot_t  aw_slot_i,
    input io_burst_t aw_burst_i,
    input logic      aw_fault_i,

    // W channel
    input  logic   w_valid_i,
    output logic   w_ready_o,
    input  axi_w_t w_i,

    // Refused burst whose beats are all in
    output logic     fault_done_o,
    output io_slot_t fault_slot_o,

    // Oldest complete piece, and its merged strobes
    output logic                            piece_valid_o,
    output io_slot_t                        piece_slot_o,
    output line_in_page_t                   piece_line_o,
    output logic          [BufferWidth-1:0] piece_buffer_o,
    output line_strb_t                      piece_strb_o,
    output logic                            piece_last_o,
    input  logic                            piece_take_i,
    input  logic          [ PieceWidth-1:0] piece_take_id_i,

    // Buffers that hold a complete piece not yet offered, and their bursts
    output logic     [WriteBuffers-1:0] complete_o,
    output io_slot_t [WriteBuffers-1:0] complete_slot_o,

    // Tracker reads, and error answers that free a buffer unread
    input  logic                        buf_read_i,
    input  buf_index_t                  buf_index_i,
    output line_t                       buf_data_o,
    output line_strb_t                  buf_strb_o,
    input  logic                        release_valid_i,
    input  logic       [PieceWidth-1:0] release_piece_i
);

  `include "slh_assert.svh"

  typedef logic [BufferWidth-1:0] buffer_t;
  typedef logic [PieceWidth-1:0] piece_t;

  typedef struct packed {
    io_slot_t  slot;
    io_burst_t burst;
    logic      fault;
  } pending_t;

  typedef struct packed {
    io_slot_t      slot;
    line_in_page_t line;
    buffer_t       buffer;
    logic          last;
  } piece_entry_t;

  // Writes waiting for their beats
  pending_t                         pending_in;
  logic                             pending_ready;
  logic                             pending_valid;
  logic                             pending_pop;
  pending_t                         pending_head;
  logic     [$clog2(IoSlots+1)-1:0] pending_count;

  assign pending_in = '{slot: aw_slot_i, burst: aw_burst_i, fault: aw_fault_i};

  slh_fifo #(
      .DEPTH             (IoSlots),
      .payload_t         (pending_t),
      .INPUT_STABLE_CHECK(1'b0)
  ) u_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_push_i),
      .in_ready_o (pending_ready),
      .in_data_i  (pending_in),
      .out_valid_o(pending_valid),
      .out_ready_i(pending_pop),
      .out_data_o (pending_head),
      .count_o    (pending_count)
  );

  // Buffers
  logic       [WriteBuffers-1:0]                   busy_q;
  logic       [WriteBuffers-1:0]                   offered_q;
  piece_t     [WriteBuffers-1:0]                   owner_q;
  io_slot_t   [WriteBuffers-1:0]                   burst_q;
  line_strb_t [WriteBuffers-1:0]                   strb_q;
  beat_t      [WriteBuffers-1:0][BeatsPerLine-1:0] data_q;
  logic                                            buffer_free;
  buffer_t                                         free_buffer;
  buffer_t                                         read_buffer;

  always_comb begin
    buffer_free = 1'b0;
    free_buffer = '0;
    for (int b = WriteBuffers - 1; b >= 0; b--) begin
      if (!busy_q[b]) begin
        buffer_free = 1'b1;
        free_buffer = buffer_t'(b);
      end
    end
  end

  assign read_buffer = buffer_t'(buf_index_i);

  // Burst being received
  logic               current_q;
  io_slot_t           slot_q;
  io_shape_t          shape_q;
  logic               fault_q;
  page_offset_t       offset_q;
  logic         [7:0] count_q;
  logic               open_q;
  buffer_t            buffer_q;
  logic               beat;
  logic               last_beat;
  logic               piece_end;
  logic               allocate;
  logic               merge;
  buffer_t            beat_buffer;
  logic               load;

  // A beat that starts a piece needs a free buffer
  assign w_ready_o = current_q && (fault_q || open_q || buffer_free);
  assign beat = w_valid_i && w_ready_o;
  assign last_beat = beat && (count_q == shape_q.len);
  assign piece_end = beat && piece_ends(offset_q, shape_q, count_q == shape_q.len);
  assign merge = beat && !fault_q;
  assign allocate = merge && !open_q;
  assign beat_buffer = open_q ? buffer_q : free_buffer;

  // The next write is loaded as the last beat of the current one is taken
  assign load = pending_valid && (!current_q || last_beat);
  assign pending_pop = load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= 1'b0;
      slot_q <= '0;
      shape_q <= '0;
      fault_q <= 1'b0;
      offset_q <= '0;
      count_q <= '0;
      open_q <= 1'b0;
      buffer_q <= '0;
    end else begin
      if (merge) begin
        open_q   <= !piece_end;
        buffer_q <= beat_buffer;
      end
      if (load) begin
        current_q <= 1'b1;
        slot_q <= pending_head.slot;
        shape_q <= pending_head.burst.shape;
        fault_q <= pending_head.fault;
        offset_q <= pending_head.burst.offset;
        count_q <= '0;
      end else if (last_beat) begin
        current_q <= 1'b0;
      end else if (beat) begin
        offset_q <= next_offset(offset_q, shape_q);
        count_q  <= count_q + 8'd1;
      end
    end
  end

  assign fault_done_o = last_beat && fault_q;
  assign fault_slot_o = slot_q;

  // Complete pieces, in W order. Each holds a buffer, so the queue never
  // overflows.
  piece_entry_t                  piece_in;
  piece_entry_t                  piece_head;
  logic                          piece_room;
  logic         [QueueWidth-1:0] piece_count;

  assign piece_in = '{
          slot: slot_q,
          line: offset_q[PageOffsetWidth-1:LineOffsetWidth],
          buffer: beat_buffer,
          last: last_beat
      };

  slh_fifo #(
      .DEPTH             (WriteBuffers),
      .payload_t         (piece_entry_t),
      .INPUT_STABLE_CHECK(1'b0)
  ) u_pieces (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (piece_end && !fault_q),
      .in_ready_o (piece_room),
      .in_data_i  (piece_in),
      .out_valid_o(piece_valid_o),
      .out_ready_i(piece_take_i),
      .out_data_o (piece_head),
      .count_o    (piece_count)
  );

  always_comb begin
    for (int b = 0; b < WriteBuffers; b++) begin
      complete_o[b] = busy_q[b] && !offered_q[b] && !(open_q && (buffer_q == buffer_t'(b)));
    end
  end

  assign complete_slot_o = burst_q;
  assign piece_slot_o = piece_head.slot;
  assign piece_line_o = piece_head.line;
  assign piece_buffer_o = piece_head.buffer;
  assign piece_strb_o = strb_q[piece_head.buffer];
  assign piece_last_o = piece_head.last;

  // Merge
  logic       [BeatIndexWidth-1:0] chunk;
  beat_strb_t                      beat_strb;
  line_strb_t                      beat_line_strb;

  assign chunk = offset_q[LineOffsetWidth-1:LaneWidth];
  assign beat_strb = w_i.strb & lane_mask(offset_q[LaneWidth-1:0], shape_q.size);

  always_comb begin
    beat_line_strb = '0;
    beat_line_strb[chunk*BeatBytes+:BeatBytes] = beat_strb;
  end

  logic [WriteBuffers-1:0] read_hit;
  logic [WriteBuffers-1:0] release_hit;

  always_comb begin
    for (int b = 0; b < WriteBuffers; b++) begin
      read_hit[b] = buf_read_i && (read_buffer == buffer_t'(b));
      release_hit[b] = release_valid_i && busy_q[b] && offered_q[b] &&
          (owner_q[b] == release_piece_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      offered_q <= '0;
      owner_q   <= '0;
      burst_q   <= '0;
      strb_q    <= '0;
    end else begin
      for (int b = 0; b < WriteBuffers; b++) begin
        if (read_hit[b] || release_hit[b]) begin
          busy_q[b] <= 1'b0;
        end
      end
      if (piece_take_i) begin
        offered_q[piece_head.buffer] <= 1'b1;
        owner_q[piece_head.buffer]   <= piece_take_id_i;
      end
      if (allocate) begin
        busy_q[beat_buffer]    <= 1'b1;
        offered_q[beat_buffer] <= 1'b0;
        burst_q[beat_buffer]   <= slot_q;
        strb_q[beat_buffer]    <= beat_line_strb;
      end else if (merge) begin
        strb_q[beat_buffer] <= strb_q[beat_buffer] | beat_line_strb;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge) begin
      for (int lane = 0; lane < BeatBytes; lane++) begin
        if (beat_strb[lane]) begin
          data_q[beat_buffer][chunk][lane*8+:8] <= w_i.data[lane*8+:8];
        end
      end
    end
  end

  // Line to the tracker, one cycle after the read. We register the index of
  // the buffer and not its line, which saves a line of registers. The buffer
  // is free from that cycle on, but a new piece writes it at the end of the
  // cycle at the earliest, after the tracker has taken the line.
  buffer_t out_buffer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_buffer_q <= '0;
    end else if (buf_read_i) begin
      out_buffer_q <= read_buffer;
    end
  end

  assign buf_data_o = data_q[out_buffer_q];
  assign buf_strb_o = strb_q[out_buffer_q];

  // Checks
`ifdef SLH_ASSERTS_ON
  logic [WriteBuffers-1:0] head_buffer;
  logic                    head_buffer_busy;

  always_comb begin
    head_buffer = '0;
    head_buffer[piece_head.buffer] = 1'b1;
  end
  assign head_buffer_busy = (head_buffer & busy_q & ~offered_q) != '0;

  line_t      read_line;
  line_strb_t read_strb;

  assign read_line = data_q[read_buffer];
  assign read_strb = strb_q[read_buffer];
`endif

  `SLH_ASSERT_INIT(buffers_fit_index, WriteBuffers <= 2 ** BufIndexWidth)
  `SLH_ASSERT(pending_has_room, aw_push_i |-> pending_ready)
  `SLH_ASSERT(pieces_have_room, piece_end && !fault_q |-> piece_room)
  `SLH_ASSERT(wlast_matches_len, beat |-> w_i.last == (count_q == shape_q.len))
  `SLH_ASSERT(read_index_in_range, buf_read_i |-> 32'(buf_index_i) < WriteBuffers)
  `SLH_ASSERT(read_of_offered_buffer, buf_read_i |-> busy_q[read_buffer] && offered_q[read_buffer])
  `SLH_ASSERT(read_not_open, buf_read_i |-> !(open_q && (buffer_q == read_buffer)))
  `SLH_ASSERT(line_kept_for_tracker, buf_read_i |=> buf_data_o === $past(read_line))
  `SLH_ASSERT(strobes_kept_for_tracker, buf_read_i |=> buf_strb_o == $past(read_strb))
  `SLH_ASSERT(allocate_free_buffer, allocate |-> !busy_q[beat_buffer])
  `SLH_ASSERT(merge_into_busy_buffer, merge && open_q |-> busy_q[buffer_q])
  `SLH_ASSERT(take_only_valid, piece_take_i |-> piece_valid_o)
  `SLH_ASSERT(queued_piece_holds_buffer, piece_valid_o |-> head_buffer_busy)
  `SLH_ASSERT(head_is_complete, piece_valid_o |-> (complete_o & head_buffer) != '0)
  `SLH_ASSERT(head_burst_matches, piece_valid_o |-> burst_q[piece_head.buffer] == piece_head.slot)
  `SLH_ASSERT(queue_counts_complete, 32'(piece_count) == $countones(complete_o))
  `SLH_ASSERT(open_only_in_burst, open_q |-> current_q && !fault_q)
  `SLH_ASSERT_KNOWN(w_valid_known, w_valid_i)
  `SLH_ASSERT_KNOWN(read_known, buf_read_i)
  `SLH_ASSERT_KNOWN(release_known, release_valid_i)
  `SLH_COVER(beats_behind_addresses, pending_count > 1)
  `SLH_COVER(write_back_to_back, last_beat && load)
  `SLH_COVER(faulty_write_beats, beat && fault_q)
  `SLH_COVER(waiting_for_buffer, current_q && !fault_q && !open_q && !buffer_free && w_valid_i)
  `SLH_COVER(pieces_queued, piece_count == QueueWidth'(WriteBuffers))
  `SLH_COVER(released_unread, |release_hit)

endmodule
