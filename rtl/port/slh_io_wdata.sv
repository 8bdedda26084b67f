// Write data of one AXI IO port
//
// Writes take their W beats in AW order. Each write that will go to the
// tracker gets a line buffer before its first beat, and every beat is merged
// into the buffer with its strobes at the 16-byte chunk its address selects, so
// a later beat overrides an earlier one on the same byte. A write that was
// refused at AW still has its beats taken, but they are dropped.
module slh_io_wdata
  import slh_pkg::*;
  import slh_io_pkg::*;
#(
    parameter int unsigned WriteBuffers = IoWriteBuffers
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

    // A write whose beats are all in
    output logic       done_valid_o,
    output io_slot_t   done_slot_o,
    output buf_index_t done_buffer_o,
    output logic       done_fault_o,

    // Merged strobes, for the admission request
    output line_strb_t [WriteBuffers-1:0] strb_o,

    // Tracker reads, and responses that end a write
    input  logic       buf_read_i,
    input  buf_index_t buf_index_i,
    output line_t      buf_data_o,
    output line_strb_t buf_strb_o,
    input  logic       release_valid_i,
    input  io_slot_t   release_slot_i
);

  `include "slh_assert.svh"

  localparam int unsigned BufferWidth = (WriteBuffers > 1) ? $clog2(WriteBuffers) : 1;

  typedef logic [BufferWidth-1:0] buffer_t;

  typedef struct packed {
    io_slot_t  slot;
    io_burst_t burst;
    logic      fault;
  } pending_t;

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
  io_slot_t   [WriteBuffers-1:0]                   owner_q;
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

  // Write being received
  logic               current_q;
  io_slot_t           current_slot_q;
  io_shape_t          shape_q;
  logic               current_fault_q;
  buffer_t            current_buffer_q;
  line_offset_t       offset_q;
  logic         [7:0] count_q;
  logic               beat;
  logic               last_beat;
  logic               load;

  assign w_ready_o = current_q;
  assign beat = w_valid_i && w_ready_o;
  assign last_beat = beat && (count_q == shape_q.len);

  // The next write is loaded as the last beat of the current one is taken
  assign load = pending_valid && (!current_q || last_beat) && (pending_head.fault || buffer_free);
  assign pending_pop = load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= 1'b0;
      current_slot_q <= '0;
      shape_q <= '0;
      current_fault_q <= 1'b0;
      current_buffer_q <= '0;
      offset_q <= '0;
      count_q <= '0;
    end else begin
      if (load) begin
        current_q <= 1'b1;
        current_slot_q <= pending_head.slot;
        shape_q <= pending_head.burst.shape;
        current_fault_q <= pending_head.fault;
        current_buffer_q <= free_buffer;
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

  assign done_valid_o  = last_beat;
  assign done_slot_o   = current_slot_q;
  assign done_buffer_o = buf_index_t'(current_buffer_q);
  assign done_fault_o  = current_fault_q;

  // Merge
  logic                            merge;
  logic       [BeatIndexWidth-1:0] chunk;
  beat_strb_t                      beat_strb;

  assign merge = beat && !current_fault_q;
  assign chunk = offset_q[LineOffsetWidth-1:LaneWidth];
  assign beat_strb = w_i.strb & lane_mask(offset_q[LaneWidth-1:0], shape_q.size);

  logic [WriteBuffers-1:0] read_hit;
  logic [WriteBuffers-1:0] release_hit;
  logic                    allocate;

  assign allocate = load && !pending_head.fault;

  always_comb begin
    for (int b = 0; b < WriteBuffers; b++) begin
      read_hit[b] = buf_read_i && (read_buffer == buffer_t'(b));
      release_hit[b] = release_valid_i && busy_q[b] && (owner_q[b] == release_slot_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= '0;
      owner_q <= '0;
      strb_q  <= '0;
    end else begin
      for (int b = 0; b < WriteBuffers; b++) begin
        if (read_hit[b] || release_hit[b]) begin
          busy_q[b] <= 1'b0;
        end
      end
      if (merge) begin
        strb_q[current_buffer_q][chunk*BeatBytes+:BeatBytes] <=
            strb_q[current_buffer_q][chunk*BeatBytes+:BeatBytes] | beat_strb;
      end
      if (allocate) begin
        busy_q[free_buffer]  <= 1'b1;
        owner_q[free_buffer] <= pending_head.slot;
        strb_q[free_buffer]  <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge) begin
      for (int lane = 0; lane < BeatBytes; lane++) begin
        if (beat_strb[lane]) begin
          data_q[current_buffer_q][chunk][lane*8+:8] <= w_i.data[lane*8+:8];
        end
      end
    end
  end

  assign strb_o = strb_q;

  // Line to the tracker, one cycle after the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_strb_o <= '0;
    end else if (buf_read_i) begin
      buf_strb_o <= strb_q[read_buffer];
    end
  end

  always_ff @(posedge clk_i) begin
    if (buf_read_i) begin
      buf_data_o <= data_q[read_buffer];
    end
  end

  // Checks
  `SLH_ASSERT_INIT(buffers_fit_index, WriteBuffers <= 2 ** BufIndexWidth)
  `SLH_ASSERT(pending_has_room, aw_push_i |-> pending_ready)
  `SLH_ASSERT(wlast_matches_len, beat |-> w_i.last == (count_q == shape_q.len))
  `SLH_ASSERT(read_index_in_range, buf_read_i |-> 32'(buf_index_i) < WriteBuffers)
  `SLH_ASSERT(read_of_busy_buffer, buf_read_i |-> busy_q[read_buffer])
  `SLH_ASSERT(read_not_current,
              buf_read_i |-> !(current_q && !current_fault_q && (current_buffer_q == read_buffer)))
  `SLH_ASSERT(allocate_free_buffer, allocate |-> !busy_q[free_buffer])
  `SLH_ASSERT(merge_into_busy_buffer, merge |-> busy_q[current_buffer_q])
  `SLH_ASSERT_KNOWN(w_valid_known, w_valid_i)
  `SLH_ASSERT_KNOWN(read_known, buf_read_i)
  `SLH_COVER(beats_behind_addresses, pending_count > 1)
  `SLH_COVER(write_back_to_back, last_beat && load)
  `SLH_COVER(faulty_write_beats, beat && current_fault_q)

endmodule
