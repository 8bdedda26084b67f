// Register window of the maintenance engine
`include "slh_assert.svh"

module slh_maint_regs
  import slh_pkg::*;
  import slh_maint_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB window, one cycle per access
    input  logic     reg_valid_i,
    input  reg_req_t reg_i,
    output reg_rsp_t reg_o,

    // Command
    output maint_cmd_t cmd_o,
    output logic       start_o,
    output logic       abort_o,
    output logic       busy_o,

    // Progress from the engine
    input logic       end_i,
    input logic       line_done_i,
    input logic       line_failed_i,
    input line_addr_t fail_line_i,
    input resp_err_e  fail_cause_i,

    // Interrupt events
    output logic done_o,
    output logic error_o
);

  typedef logic [RegWindowOffsetWidth-1:0] offset_t;
  typedef logic [ApbDataWidth-1:0] word_t;

  localparam offset_t OffsetOp = 8'h00;
  localparam offset_t OffsetStartLo = 8'h04;
  localparam offset_t OffsetStartHi = 8'h08;
  localparam offset_t OffsetEndLo = 8'h0C;
  localparam offset_t OffsetEndHi = 8'h10;
  localparam offset_t OffsetCmd = 8'h14;
  localparam offset_t OffsetStatus = 8'h18;
  localparam offset_t OffsetLines = 8'h1C;
  localparam offset_t OffsetErrors = 8'h20;
  localparam offset_t OffsetErrorLo = 8'h24;
  localparam offset_t OffsetErrorHi = 8'h28;

  localparam int unsigned LoBits = ApbDataWidth - LineOffsetWidth;
  localparam int unsigned HiBits = LineAddrWidth - LoBits;

  // Write data under the byte strobes
  word_t write_mask;
  word_t write_word;
  logic  write;

  always_comb begin
    for (int b = 0; b < ApbDataWidth / 8; b++) begin
      write_mask[8*b+:8] = {8{reg_i.strb[b]}};
    end
  end

  assign write = reg_valid_i && reg_i.write;
  assign write_word = (reg_o.rdata & ~write_mask) | (reg_i.wdata & write_mask);

  // Command registers
  maint_cmd_t cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else if (write) begin
      unique case (reg_i.offset)
        OffsetOp: begin
          cmd_q.op       <= maint_op_e'(write_word[2:0]);
          cmd_q.region   <= write_word[11:8];
          cmd_q.way_mask <= write_word[23:16];
        end
        OffsetStartLo: cmd_q.first[LoBits-1:0] <= write_word[31:6];
        OffsetStartHi: cmd_q.first[LineAddrWidth-1:LoBits] <= write_word[HiBits-1:0];
        OffsetEndLo: cmd_q.last[LoBits-1:0] <= write_word[31:6];
        OffsetEndHi: cmd_q.last[LineAddrWidth-1:LoBits] <= write_word[HiBits-1:0];
        default: ;
      endcase
    end
  end

  assign cmd_o = cmd_q;

  // Start and abort
  logic command_write;
  logic start_bit;
  logic abort_bit;

  assign command_write = write && (reg_i.offset == OffsetCmd) && reg_i.strb[0];
  assign start_bit = command_write && reg_i.wdata[0];
  assign abort_bit = command_write && reg_i.wdata[1];

  // Status, counters and the first error
  logic       busy_q;
  logic       done_q;
  logic       aborted_q;
  logic       refused_q;
  logic       error_q;
  word_t      lines_q;
  word_t      errors_q;
  line_addr_t fail_line_q;
  resp_err_e  fail_cause_q;

  assign start_o = start_bit && !busy_q;
  assign abort_o = abort_bit && busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      done_q       <= 1'b0;
      aborted_q    <= 1'b0;
      refused_q    <= 1'b0;
      error_q      <= 1'b0;
      lines_q      <= '0;
      errors_q     <= '0;
      fail_line_q  <= '0;
      fail_cause_q <= ErrOkay;
    end else if (start_o) begin
      busy_q       <= 1'b1;
      done_q       <= 1'b0;
      aborted_q    <= 1'b0;
      refused_q    <= 1'b0;
      error_q      <= 1'b0;
      lines_q      <= '0;
      errors_q     <= '0;
      fail_line_q  <= '0;
      fail_cause_q <= ErrOkay;
    end else begin
      if (start_bit) begin
        refused_q <= 1'b1;
      end
      if (abort_o) begin
        aborted_q <= 1'b1;
      end
      if (end_i) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end

      if (line_done_i && (lines_q != '1)) begin
        lines_q <= lines_q + 1'b1;
      end
      if (line_failed_i) begin
        error_q <= 1'b1;
        if (errors_q != '1) begin
          errors_q <= errors_q + 1'b1;
        end
        if (!error_q) begin
          fail_line_q  <= fail_line_i;
          fail_cause_q <= fail_cause_i;
        end
      end
    end
  end

  assign busy_o  = busy_q;
  assign done_o  = end_i;
  assign error_o = line_failed_i;

  // Read side
  always_comb begin
    reg_o = '0;
    unique case (reg_i.offset)
      OffsetOp: reg_o.rdata = {8'd0, cmd_q.way_mask, 4'd0, cmd_q.region, 5'd0, cmd_q.op};
      OffsetStartLo: reg_o.rdata = {cmd_q.first[LoBits-1:0], 6'd0};
      OffsetStartHi: reg_o.rdata = 32'(cmd_q.first[LineAddrWidth-1:LoBits]);
      OffsetEndLo: reg_o.rdata = {cmd_q.last[LoBits-1:0], 6'd0};
      OffsetEndHi: reg_o.rdata = 32'(cmd_q.last[LineAddrWidth-1:LoBits]);
      OffsetCmd: reg_o.rdata = '0;
      OffsetStatus: reg_o.rdata = {27'd0, error_q, refused_q, aborted_q, done_q, busy_q};
      OffsetLines: reg_o.rdata = lines_q;
      OffsetErrors: reg_o.rdata = errors_q;
      OffsetErrorLo: reg_o.rdata = {fail_line_q[LoBits-1:0], 4'd0, fail_cause_q};
      OffsetErrorHi: reg_o.rdata = 32'(fail_line_q[LineAddrWidth-1:LoBits]);
      default: reg_o.error = 1'b1;
    endcase
  end

  // Checks
  `SLH_ASSERT(end_only_when_busy, end_i |-> busy_q)
  `SLH_ASSERT(lines_only_when_busy, line_done_i |-> busy_q)
  `SLH_ASSERT(failure_is_a_line, line_failed_i |-> line_done_i)
  `SLH_ASSERT(failure_has_cause, line_failed_i |-> fail_cause_i != ErrOkay)
  `SLH_ASSERT_KNOWN(window_known, reg_valid_i)

endmodule
