// Burst splitter and offer order of one AXI IO port
//
// Every read burst keeps its own split position, so all outstanding reads can
// be cut into line pieces side by side. Pieces are offered in the order they
// became ready, kept as an age matrix over the 16 slots and the four write
// buffers. A burst goes to the back after each piece, so a long burst lets
// every other burst offer one piece between two of its own.
module slh_io_split
  import slh_pkg::*;
  import slh_io_pkg::*;
#(
    parameter int unsigned WriteBufferWidth = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Accepted AR that needs pieces
    input logic     push_i,
    input io_slot_t push_slot_i,

    // Slot table lookup of the read that starts
    output io_slot_t  start_slot_o,
    input  io_burst_t start_burst_i,

    // Older reads of the same ID, per slot
    input logic [IoSlots-1:0][IoSlots-1:0] older_i,

    // Oldest complete write piece, and every complete one
    input logic                            write_valid_i,
    input io_slot_t                        write_slot_i,
    input logic     [WriteBufferWidth-1:0] write_buffer_i,
    input logic     [  IoWriteBuffers-1:0] write_complete_i,
    input io_slot_t [  IoWriteBuffers-1:0] write_complete_slot_i,

    // Slot table lookup of the burst whose turn it is
    output io_slot_t   pick_slot_o,
    input  page_addr_t pick_page_i,
    input  io_shape_t  pick_shape_i,
    input  logic       pick_snoop_i,

    // Burst whose turn it is
    output logic       pick_valid_o,
    output logic       pick_write_o,
    output line_addr_t read_line_o,
    output logic       read_snoop_o,
    input  logic       take_i
);

  `include "slh_assert.svh"

  // Read slots first, so that reads win ties against write pieces
  localparam int unsigned Contenders = IoSlots + IoWriteBuffers;

  typedef logic [IoSlots-1:0] slot_mask_t;
  typedef logic [Contenders-1:0] contender_mask_t;

  // Start one cycle after the AR, once the slot table holds the burst
  logic     start_q;
  io_slot_t start_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      start_slot_q <= '0;
    end else begin
      start_q <= push_i;
      start_slot_q <= push_slot_i;
    end
  end

  assign start_slot_o = start_slot_q;

  // Split positions
  slot_mask_t                           splitting_q;
  page_offset_t    [       IoSlots-1:0] offset_q;
  beat_count_t     [       IoSlots-1:0] remaining_q;

  // Contenders
  slot_mask_t                           read_request;
  logic            [IoWriteBuffers-1:0] write_head;
  contender_mask_t                      ready;
  contender_mask_t                      request;
  contender_mask_t                      grant;
  contender_mask_t                      touch;
  contender_mask_t [    Contenders-1:0] before_q;
  io_slot_t                             pick;
  logic                                 pick_valid;
  logic                                 take_read;

  always_comb begin
    for (int s = 0; s < IoSlots; s++) begin
      read_request[s] = splitting_q[s] && ((older_i[s] & splitting_q) == '0);
    end
    write_head = '0;
    write_head[write_buffer_i] = write_valid_i;
    ready = {write_complete_i, read_request};
    request = {write_head, read_request};
  end

  // Oldest ready contender
  always_comb begin
    for (int c = 0; c < Contenders; c++) begin
      grant[c] = request[c];
      for (int o = 0; o < Contenders; o++) begin
        if ((o != c) && request[o] && before_q[o][c]) begin
          grant[c] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    pick = write_slot_i;
    for (int s = IoSlots - 1; s >= 0; s--) begin
      if (grant[s]) begin
        pick = io_slot_t'(s);
      end
    end
  end

  assign pick_valid = request != '0;
  assign pick_write_o = grant[Contenders-1:IoSlots] != '0;
  assign take_read = take_i && !pick_write_o;

  // A contender without a ready piece keeps moving to the back, so it
  // queues from the cycle its piece becomes ready. One that offered a piece
  // goes to the back again, and so do the complete pieces of the same write
  // burst. Complete pieces of younger writes keep their age.
  always_comb begin
    touch = ~ready;
    if (take_i) begin
      touch = touch | grant;
    end
    for (int b = 0; b < IoWriteBuffers; b++) begin
      if (take_i && pick_write_o && (write_complete_slot_i[b] == write_slot_i)) begin
        touch[IoSlots+b] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < Contenders; c++) begin
        for (int o = 0; o < Contenders; o++) begin
          before_q[c][o] <= c < o;
        end
      end
    end else begin
      for (int c = 0; c < Contenders; c++) begin
        for (int o = 0; o < Contenders; o++) begin
          if (touch[c] && touch[o]) begin
            before_q[c][o] <= c < o;
          end else if (touch[c]) begin
            before_q[c][o] <= 1'b0;
          end else if (touch[o]) begin
            before_q[c][o] <= 1'b1;
          end
        end
      end
    end
  end

  // Piece of the picked read
  page_offset_t pick_offset;
  beat_count_t  pick_remaining;
  beat_count_t  line_beats;
  logic         pick_last;

  assign pick_offset = offset_q[pick];
  assign pick_remaining = remaining_q[pick];
  assign line_beats = beats_to_line_end(pick_offset[LineOffsetWidth-1:0], pick_shape_i.size);
  assign pick_last = one_line_burst(pick_shape_i) || (pick_remaining <= line_beats);

  assign pick_slot_o = pick;
  assign pick_valid_o = pick_valid;
  assign read_line_o = {pick_page_i, pick_offset[PageOffsetWidth-1:LineOffsetWidth]};
  assign read_snoop_o = pick_snoop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      splitting_q <= '0;
      offset_q <= '0;
      remaining_q <= '0;
    end else begin
      if (take_read && pick_last) begin
        splitting_q[pick] <= 1'b0;
      end else if (take_read) begin
        offset_q[pick] <= {
          next_line(pick_offset[PageOffsetWidth-1:LineOffsetWidth], pick_shape_i),
          {LineOffsetWidth{1'b0}}
        };
        remaining_q[pick] <= pick_remaining - line_beats;
      end

      if (start_q) begin
        splitting_q[start_slot_q] <= 1'b1;
        offset_q[start_slot_q] <= start_burst_i.offset;
        remaining_q[start_slot_q] <= beat_count_t'(start_burst_i.shape.len) + beat_count_t'(1);
      end
    end
  end

  // Checks
`ifdef SLH_ASSERTS_ON
  logic younger_ahead;
  logic empty_split;
  logic several_reads;

  always_comb begin
    younger_ahead = 1'b0;
    empty_split   = 1'b0;
    for (int s = 0; s < IoSlots; s++) begin
      if (read_request[s] && ((older_i[s] & read_request) != '0)) begin
        younger_ahead = 1'b1;
      end
      if (splitting_q[s] && (remaining_q[s] == '0)) begin
        empty_split = 1'b1;
      end
    end
  end

  assign several_reads = !$onehot0(read_request);

  // Pieces that other bursts offer while a read waits with a ready piece
  logic [IoSlots-1:0][IoSlotWidth:0] passed_q;
  logic                              passed_twice;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int s = 0; s < IoSlots; s++) begin
        if (touch[s]) begin
          passed_q[s] <= '0;
        end else if (take_i) begin
          passed_q[s] <= passed_q[s] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    passed_twice = 1'b0;
    for (int s = 0; s < IoSlots; s++) begin
      if (32'(passed_q[s]) > IoSlots - 1) begin
        passed_twice = 1'b1;
      end
    end
  end

`endif

  `SLH_ASSERT(start_on_idle_slot, start_q |-> !splitting_q[start_slot_q])
  `SLH_ASSERT(write_not_splitting, write_valid_i |-> !splitting_q[write_slot_i])
  `SLH_ASSERT(take_only_valid, take_i |-> pick_valid_o)
  `SLH_ASSERT(one_grant, pick_valid_o |-> $onehot(grant))
  `SLH_ASSERT(beats_left, !empty_split)
  `SLH_ASSERT(one_burst_per_id, !younger_ahead)
  `SLH_ASSERT(one_piece_per_other_burst, !passed_twice)
  `SLH_ASSERT(turn_kept, pick_valid_o && !take_i |=> pick_valid_o && $stable(pick_slot_o)
                         && $stable(pick_write_o))
  `SLH_ASSERT_KNOWN(push_known, push_i)
  `SLH_ASSERT_KNOWN(take_known, take_i)
  `SLH_COVER(reads_interleaved, several_reads && take_read)
  `SLH_COVER(read_and_write_contend, take_i && write_valid_i && (read_request != '0))
  `SLH_COVER(same_id_read_waits, (splitting_q & ~read_request) != '0)
  `SLH_COVER(wrap_across_lines, take_read && !pick_last && (pick_shape_i.burst == AxiBurstWrap))
  `SLH_COVER(long_burst_split, take_read && !pick_last && (pick_remaining > 9'd128))

endmodule
