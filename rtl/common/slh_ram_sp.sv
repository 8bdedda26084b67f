// Single-port RAM with a bit write mask and one cycle of read latency
//
// Read data comes straight from the array and is held until the next read, so
// users register it again before any logic (the kit's macros take about 7.3 ns
// to read). With SLH_IHP_SRAM defined, arrays over 4,096 bits are tiled from
// the kit's single-port macros and smaller ones stay in registers. Nothing is
// reset, so users clear the contents they rely on.
`include "slh_assert.svh"

module slh_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    input  logic [    WIDTH-1:0] wmask_i,
    output logic [    WIDTH-1:0] rdata_o
);

`ifdef SLH_IHP_SRAM
  localparam int unsigned MaxRegisterBits = 4096;
  localparam bit UseMacros = DEPTH * WIDTH > MaxRegisterBits;

  // Masked single-port macros of the kit. The areas are in um^2 and include a
  // 10 um halo on each side, which steers the choice away from many small macros.
  localparam int unsigned NumShapes = 17;

  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0: return 64;
      1, 2, 3, 4, 5: return 256;
      6, 7, 8, 9: return 512;
      10, 11, 12, 13: return 1024;
      14: return 2048;
      default: return 4096;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      1, 6, 10, 15: return 8;
      2, 7, 11, 16: return 16;
      3, 8, 12: return 32;
      4: return 48;
      default: return 64;
    endcase
  endfunction

  function automatic longint unsigned shape_area(int unsigned shape);
    case (shape)
      0: return 67866;
      1: return 24165;
      2: return 35639;
      3: return 60597;
      4: return 85555;
      5: return 111646;
      6: return 33482;
      7: return 54272;
      8: return 92279;
      9: return 170019;
      10: return 59486;
      11: return 91539;
      12: return 155645;
      13: return 286765;
      14: return 520257;
      15: return 163915;
      default: return 278707;
    endcase
  endfunction

  function automatic int unsigned best_shape(int unsigned depth, int unsigned width);
    longint unsigned best_area;
    longint unsigned area;
    int unsigned     best;
    best      = 0;
    best_area = '1;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      area = shape_area(shape) * ((depth + shape_depth(shape) - 1) / shape_depth(shape)) *
          ((width + shape_width(shape) - 1) / shape_width(shape));
      if (area < best_area) begin
        best      = shape;
        best_area = area;
      end
    end
    return best;
  endfunction
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : gen_macros
`ifdef SLH_IHP_SRAM
    localparam int unsigned Shape = best_shape(DEPTH, WIDTH);
    localparam int unsigned MacroDepth = shape_depth(Shape);
    localparam int unsigned MacroWidth = shape_width(Shape);
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Cols * MacroWidth;

    logic [   PaddedWidth-1:0] wdata_padded;
    logic [   PaddedWidth-1:0] wmask_padded;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [      RowWidth-1:0] addr_row;
    logic [      RowWidth-1:0] read_row_d;
    logic [      RowWidth-1:0] read_row_q;
    logic [   PaddedWidth-1:0] row_rdata    [2**RowWidth];

    assign wdata_padded = PaddedWidth'(wdata_i);
    assign wmask_padded = PaddedWidth'(wmask_i);
    assign macro_addr   = MacroAddrWidth'(addr_i);
    assign addr_row     = RowWidth'(addr_i >> MacroAddrWidth);

    // Row of the last read, to pick its macros' outputs
    assign read_row_d   = (req_i && !we_i) ? addr_row : read_row_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else begin
        read_row_q <= read_row_d;
      end
    end

    assign rdata_o = WIDTH'(row_rdata[read_row_q]);

    // Rows past the last macro read as zero, so the mux has no open inputs
    for (genvar row = Rows; row < 2 ** RowWidth; row++) begin : gen_row_pad
      assign row_rdata[row] = '0;
    end

    // Tiles
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic macro_enable;

      assign macro_enable = req_i && (addr_row == RowWidth'(row));

      for (genvar col = 0; col < Cols; col++) begin : gen_col
        case (Shape)
          0: begin : gen_64x64
            RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (macro_enable),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          1: begin : gen_256x8
            RM_IHPSG13_1P_256x8_c3_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (macro_enable),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          2: begin : gen_256x16
            RM_IHPSG13_1P_256x16_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (macro_enable),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          3: begin : gen_256x32
            RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (macro_enable),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          4: begin : gen_256x48
            RM_IHPSG13_1P_256x48_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (macro_enable),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          5: begin : gen_256x64
            RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (macro_enable),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          6: begin : gen_512x8
            RM_IHPSG13_1P_512x8_c3_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (macro_enable),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          7: begin : gen_512x16
            RM_IHPSG13_1P_512x16_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (macro_enable),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          8: begin : gen_512x32
            RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (macro_enable),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          9: begin : gen_512x64
            RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (macro_enable),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          10: begin : gen_1024x8
            RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (macro_enable),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          11: begin : gen_1024x16
            RM_IHPSG13_1P_1024x16_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (macro_enable),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          12: begin : gen_1024x32
            RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (macro_enable),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          13: begin : gen_1024x64
            RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (macro_enable),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          14: begin : gen_2048x64
            RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (macro_enable),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          15: begin : gen_4096x8
            RM_IHPSG13_1P_4096x8_c3_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (macro_enable),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
          default:
          begin : gen_4096x16
            RM_IHPSG13_1P_4096x16_c3_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (macro_enable),
                .A_WEN      (we_i),
                .A_REN      (!we_i),
                .A_ADDR     (macro_addr),
                .A_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0)
            );
          end
        endcase
      end
    end
`endif
  end else begin : gen_registers
    logic [WIDTH-1:0] mem_q   [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= (mem_q[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // Checks
  `SLH_ASSERT_INIT(size_nonzero, DEPTH > 0 && WIDTH > 0)
  `SLH_ASSERT(addr_in_range, req_i |-> 32'(addr_i) < DEPTH)
  `SLH_ASSERT_KNOWN(req_known, req_i)
  `SLH_ASSERT_KNOWN(access_known, req_i ? {we_i, addr_i} : '0)

endmodule
