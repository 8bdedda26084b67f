// Error logs behind the 0xA00 register window
module slh_logs
  import slh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register window
    input  logic     reg_valid_i,
    input  reg_req_t reg_i,
    output reg_rsp_t reg_o,

    // Events
    input logic         snoop_timeout_i,
    input snoop_log_t   snoop_log_i,
    input logic         compack_miss_i,
    input compack_log_t compack_log_i,
    input logic         dram_read_error_i,
    input dram_log_t    dram_read_log_i,
    input logic         dram_write_error_i,
    input dram_log_t    dram_write_log_i
);

  `include "slh_assert.svh"

  localparam int unsigned NumLogs = 4;
  localparam int unsigned InfoLow = 4;
  localparam int unsigned InfoWidth = 10;
  localparam int unsigned LineLowBits = ApbDataWidth - LineOffsetWidth;

  typedef logic [InfoWidth-1:0] info_t;

  typedef enum logic [1:0] {
    LogSnoop     = 2'd0,
    LogCompack   = 2'd1,
    LogDramRead  = 2'd2,
    LogDramWrite = 2'd3
  } log_e;

  typedef enum logic [1:0] {
    FieldStatus = 2'd0,
    FieldLineLo = 2'd1,
    FieldLineHi = 2'd2
  } field_e;

  // Events
  logic       [NumLogs-1:0] event_valid;
  info_t      [NumLogs-1:0] event_info;
  line_addr_t [NumLogs-1:0] event_line;

  always_comb begin
    event_valid = {dram_write_error_i, dram_read_error_i, compack_miss_i, snoop_timeout_i};
    event_info = '0;
    event_info[LogSnoop][3:0] = snoop_log_i.clusters;
    event_info[LogSnoop][8:4] = snoop_log_i.id;
    event_info[LogCompack][3:0] = compack_log_i.requester;
    event_info[LogCompack][9:4] = compack_log_i.txn_id;
    event_info[LogDramRead][1:0] = dram_read_log_i.resp;
    event_info[LogDramWrite][1:0] = dram_write_log_i.resp;
    event_line = {
      dram_write_log_i.line, dram_read_log_i.line, compack_log_i.line, snoop_log_i.line
    };
  end

  // Register decode
  log_e decode_log;
  field_e decode_field;
  logic decode_valid;
  logic [NumLogs-1:0] clear;

  assign decode_log = log_e'(reg_i.offset[5:4]);
  assign decode_field = field_e'(reg_i.offset[3:2]);
  assign decode_valid = (reg_i.offset[7:6] == 2'b00) && (reg_i.offset[3:2] != 2'd3) &&
      (reg_i.offset[1:0] == 2'b00);

  always_comb begin
    clear = '0;
    if (reg_valid_i && reg_i.write && decode_valid && (decode_field == FieldStatus)) begin
      clear[decode_log] = reg_i.wdata[0] && reg_i.strb[0];
    end
  end

  // Log state
  // An event in the cycle of a clearing write is logged as the first one.
  logic       [NumLogs-1:0] valid_q;
  logic       [NumLogs-1:0] overflow_q;
  info_t      [NumLogs-1:0] info_q;
  line_addr_t [NumLogs-1:0] line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      overflow_q <= '0;
      info_q     <= '0;
      line_q     <= '0;
    end else begin
      for (int i = 0; i < NumLogs; i++) begin
        if (event_valid[i] && (!valid_q[i] || clear[i])) begin
          valid_q[i]    <= 1'b1;
          overflow_q[i] <= 1'b0;
          info_q[i]     <= event_info[i];
          line_q[i]     <= event_line[i];
        end else if (event_valid[i]) begin
          overflow_q[i] <= 1'b1;
        end else if (clear[i]) begin
          valid_q[i]    <= 1'b0;
          overflow_q[i] <= 1'b0;
        end
      end
    end
  end

  // Read word
  always_comb begin
    reg_o = '0;
    if (!decode_valid) begin
      reg_o.error = 1'b1;
    end else begin
      case (decode_field)
        FieldStatus: begin
          reg_o.rdata[0] = valid_q[decode_log];
          reg_o.rdata[1] = overflow_q[decode_log];
          reg_o.rdata[InfoLow+:InfoWidth] = info_q[decode_log];
        end
        FieldLineLo:
        reg_o.rdata[ApbDataWidth-1:LineOffsetWidth] = line_q[decode_log][LineLowBits-1:0];
        FieldLineHi:
        reg_o.rdata[LineAddrWidth-LineLowBits-1:0] =
            line_q[decode_log][LineAddrWidth-1:LineLowBits];
        default: reg_o.error = 1'b1;
      endcase
    end
  end

  // Checks
  `SLH_ASSERT_INIT(line_fits, LineAddrWidth - LineLowBits <= 8)
  `SLH_ASSERT_KNOWN(events_known, event_valid)
  `SLH_ASSERT(overflow_needs_valid, (overflow_q & ~valid_q) == '0)

  for (genvar i = 0; i < NumLogs; i++) begin : gen_log_checks
    `SLH_ASSERT(entry_kept,
                valid_q[i] && !clear[i] |=> valid_q[i] && $stable(info_q[i]) && $stable(line_q[i]))
    `SLH_ASSERT(overflow_on_second, valid_q[i] && !clear[i] && event_valid[i] |=> overflow_q[i])
  end

  `SLH_COVER(snoop_overflow, overflow_q[LogSnoop])
  `SLH_COVER(event_on_clear, (event_valid & clear) != '0)

endmodule
