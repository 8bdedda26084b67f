// Types and burst arithmetic of the AXI IO ports
package slh_io_pkg;

  import slh_pkg::*;

  // Outstanding transactions, reads and writes together
  localparam int unsigned IoSlots = 16;
  localparam int unsigned IoSlotWidth = $clog2(IoSlots);

  // Line buffers per port
  localparam int unsigned IoReadBuffers = 4;
  localparam int unsigned IoWriteBuffers = 4;

  // Byte lanes of one beat
  localparam int unsigned LaneWidth = $clog2(BeatBytes);

  // Largest AxSIZE the 128-bit bus carries
  localparam logic [2:0] AxiMaxSize = 3'(LaneWidth);

  typedef logic [IoSlotWidth-1:0] io_slot_t;
  typedef logic [LineOffsetWidth-1:0] line_offset_t;

  // A burst within one line: where it starts, and its shape
  typedef struct packed {
    logic [2:0] size;
    logic [7:0] len;
    axi_burst_e burst;
  } io_shape_t;

  typedef struct packed {
    line_offset_t offset;
    io_shape_t    shape;
  } io_burst_t;

  function automatic io_burst_t burst_of(line_offset_t offset, logic [7:0] len, logic [2:0] size,
                                         axi_burst_e burst);
    io_burst_t value;
    value.offset      = offset;
    value.shape.size  = size;
    value.shape.len   = len;
    value.shape.burst = burst;
    return value;
  endfunction

  // Bytes of the whole burst, up to 256 beats of 16 bytes
  function automatic logic [12:0] burst_bytes(logic [7:0] len, logic [2:0] size);
    return (13'(len) + 13'd1) << size;
  endfunction

  function automatic line_offset_t align_offset(line_offset_t offset, logic [2:0] size);
    return offset & ~line_offset_t'((7'd1 << size) - 7'd1);
  endfunction

  // A burst is single-line when every byte it addresses lies in its line. An
  // AxSIZE wider than the bus, an illegal WRAP length and the reserved burst
  // type are treated as not single-line, so they get the same error.
  function automatic logic single_line(io_burst_t value);
    io_shape_t        shape;
    logic      [12:0] total;
    logic             fits;
    shape = value.shape;
    total = burst_bytes(shape.len, shape.size);
    case (shape.burst)
      AxiBurstFixed: fits = 1'b1;
      AxiBurstIncr: fits = (13'(align_offset(value.offset, shape.size)) + total) <= 13'(LineBytes);
      AxiBurstWrap:
      fits = ((shape.len == 8'd1) || (shape.len == 8'd3) || (shape.len == 8'd7)
              || (shape.len == 8'd15)) && (total <= 13'(LineBytes));
      default: fits = 1'b0;
    endcase
    return fits && (shape.size <= AxiMaxSize);
  endfunction

  // Offset of the beat after the one at offset
  function automatic line_offset_t next_offset(line_offset_t offset, io_shape_t shape);
    line_offset_t aligned;
    line_offset_t step;
    line_offset_t wrap_mask;
    aligned   = align_offset(offset, shape.size);
    step      = line_offset_t'(7'd1 << shape.size);
    wrap_mask = line_offset_t'(burst_bytes(shape.len, shape.size) - 13'd1);
    case (shape.burst)
      AxiBurstIncr: return aligned + step;
      AxiBurstWrap: return (aligned & ~wrap_mask) | ((aligned + step) & wrap_mask);
      default:      return offset;
    endcase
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

  function automatic axi_resp_e axi_resp_of(resp_err_e err);
    case (err)
      ErrOkay:   return AxiRespOkay;
      ErrDecode: return AxiRespDecErr;
      default:   return AxiRespSlvErr;
    endcase
  endfunction

endpackage
