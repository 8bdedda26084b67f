// Types and burst arithmetic of the AXI IO ports
package slh_io_pkg;

  import slh_pkg::*;

  // Outstanding bursts, reads and writes together
  localparam int unsigned IoSlots = 16;
  localparam int unsigned IoSlotWidth = $clog2(IoSlots);

  // Line buffers per port. Four read buffers match the four tracker entries
  // a port can hold in the hn build. A pool port can hold eight, and we let
  // only four of them carry reads to save the registers. Write buffers are
  // freed as soon as the tracker reads them, so four keep W streaming.
  localparam int unsigned IoReadBuffers = 4;
  localparam int unsigned IoWriteBuffers = 4;

  // Byte lanes of one beat
  localparam int unsigned LaneWidth = $clog2(BeatBytes);

  // Bursts stay inside one 4 KiB page
  localparam int unsigned PageOffsetWidth = 12;
  localparam int unsigned PageBytes = 2 ** PageOffsetWidth;
  localparam int unsigned PageAddrWidth = AddrWidth - PageOffsetWidth;
  localparam int unsigned LineInPageWidth = PageOffsetWidth - LineOffsetWidth;

  // Beats of a burst, 1 to 256
  localparam int unsigned BeatCountWidth = 9;

  // Largest AxSIZE the 128-bit bus carries, and the longest FIXED burst
  localparam logic [2:0] AxiMaxSize = 3'(LaneWidth);
  localparam logic [7:0] AxiMaxFixedLen = 8'd15;

  // Piece table entries: one per tracker entry the port can hold (its own and
  // the pool) and one for the piece on offer
  function automatic int unsigned io_pieces(build_e build);
    entry_mask_t pool;
    int unsigned count;
    pool  = pool_entries(build);
    count = 2;
    for (int e = 0; e < NumEntries; e++) begin
      count += 32'(pool[e]);
    end
    return count;
  endfunction

  typedef logic [IoSlotWidth-1:0] io_slot_t;
  typedef logic [LineOffsetWidth-1:0] line_offset_t;
  typedef logic [PageOffsetWidth-1:0] page_offset_t;
  typedef logic [PageAddrWidth-1:0] page_addr_t;
  typedef logic [LineInPageWidth-1:0] line_in_page_t;
  typedef logic [BeatCountWidth-1:0] beat_count_t;

  typedef struct packed {
    logic [2:0] size;
    logic [7:0] len;
    axi_burst_e burst;
  } io_shape_t;

  // Where a burst stands in its page, and its shape
  typedef struct packed {
    page_offset_t offset;
    io_shape_t    shape;
  } io_burst_t;

  function automatic io_burst_t burst_of(page_offset_t offset, logic [7:0] len, logic [2:0] size,
                                         axi_burst_e burst);
    io_burst_t value;
    value.offset      = offset;
    value.shape.size  = size;
    value.shape.len   = len;
    value.shape.burst = burst;
    return value;
  endfunction

  // Bytes of the whole burst, up to 256 beats of 16 bytes
  function automatic logic [PageOffsetWidth:0] burst_bytes(logic [7:0] len, logic [2:0] size);
    return (13'(len) + 13'd1) << size;
  endfunction

  function automatic page_offset_t align_offset(page_offset_t offset, logic [2:0] size);
    return offset & ~page_offset_t'((13'd1 << size) - 13'd1);
  endfunction

  // Bursts that AXI4 forbids: a size wider than the bus, the reserved burst
  // type, a WRAP of another length or unaligned, a FIXED of more than 16
  // beats, and an INCR that runs past its 4 KiB page
  function automatic logic burst_legal(io_burst_t value);
    io_shape_t shape;
    logic      fits;
    shape = value.shape;
    case (shape.burst)
      AxiBurstFixed: fits = shape.len <= AxiMaxFixedLen;
      AxiBurstIncr:
      fits = ({1'b0, align_offset(value.offset, shape.size)} +
              burst_bytes(shape.len, shape.size)) <= 13'(PageBytes);
      AxiBurstWrap:
      fits = ((shape.len == 8'd1) || (shape.len == 8'd3) || (shape.len == 8'd7)
              || (shape.len == 8'd15)) && (align_offset(value.offset, shape.size) == value.offset);
      default: fits = 1'b0;
    endcase
    return fits && (shape.size <= AxiMaxSize);
  endfunction

  // Offset of the beat after the one at offset
  function automatic page_offset_t next_offset(page_offset_t offset, io_shape_t shape);
    page_offset_t aligned;
    page_offset_t step;
    page_offset_t wrap_mask;
    aligned   = align_offset(offset, shape.size);
    step      = page_offset_t'(13'd1 << shape.size);
    wrap_mask = page_offset_t'(burst_bytes(shape.len, shape.size) - 13'd1);
    case (shape.burst)
      AxiBurstIncr: return aligned + step;
      AxiBurstWrap: return (aligned & ~wrap_mask) | ((aligned + step) & wrap_mask);
      default:      return offset;
    endcase
  endfunction

  // A piece ends at the last beat of its burst, or where the next beat
  // leaves the line
  function automatic logic piece_ends(page_offset_t offset, io_shape_t shape, logic last);
    page_offset_t moved;
    moved = next_offset(offset, shape) ^ offset;
    return last || (moved >= page_offset_t'(LineBytes));
  endfunction

  // FIXED bursts and WRAP bursts of up to one line stay in one line
  function automatic logic one_line_burst(io_shape_t shape);
    return (shape.burst == AxiBurstFixed) ||
        ((shape.burst == AxiBurstWrap) && (burst_bytes(shape.len, shape.size) <= 13'(LineBytes)));
  endfunction

  // Beats from a line offset to the end of the line
  function automatic beat_count_t beats_to_line_end(line_offset_t offset, logic [2:0] size);
    line_offset_t aligned;
    beat_count_t  bytes;
    aligned = offset & ~line_offset_t'((7'd1 << size) - 7'd1);
    bytes   = beat_count_t'(LineBytes) - beat_count_t'(aligned);
    return bytes >> size;
  endfunction

  // Next line a burst visits. A WRAP over several lines goes back to the
  // first line of its wrap boundary.
  function automatic line_in_page_t next_line(line_in_page_t line, io_shape_t shape);
    line_in_page_t wrap_mask;
    line_in_page_t next;
    wrap_mask = line_in_page_t'((burst_bytes(shape.len, shape.size) - 13'd1) >> LineOffsetWidth);
    next      = line + line_in_page_t'(1);
    if (shape.burst == AxiBurstWrap) begin
      next = (line & ~wrap_mask) | (next & wrap_mask);
    end
    return next;
  endfunction

  // Byte lanes a beat may use. The first beat of an unaligned
  // burst starts at its own address.
  function automatic beat_strb_t lane_mask(logic [LaneWidth-1:0] first_lane, logic [2:0] size);
    logic [BeatBytes:0] width_mask;
    logic [LaneWidth-1:0] aligned_lane;
    beat_strb_t upper;
    beat_strb_t lower;
    aligned_lane = first_lane & ~LaneWidth'((7'd1 << size) - 7'd1);
    width_mask   = (17'd1 << (17'd1 << size)) - 17'd1;
    upper        = beat_strb_t'(width_mask << aligned_lane);
    lower        = beat_strb_t'({BeatBytes{1'b1}} << first_lane);
    return upper & lower;
  endfunction

  // The encodings order the responses, so OR keeps the worst: DECERR over
  // SLVERR over OKAY.
  function automatic axi_resp_e worse_resp(axi_resp_e left, axi_resp_e right);
    logic [1:0] bits;
    bits = left | right;
    return axi_resp_e'(bits);
  endfunction

  function automatic axi_resp_e axi_resp_of(resp_err_e err);
    case (err)
      ErrOkay:   return AxiRespOkay;
      ErrDecode: return AxiRespDecErr;
      default:   return AxiRespSlvErr;
    endcase
  endfunction

endpackage
