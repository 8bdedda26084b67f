// Two-port RAM with one read port, one write port with a bit mask, and one
// cycle of read latency
//
// The kit's two-port macros do not resolve a collision, so a read must never
// address the row that the write port writes in the same cycle. Read data is
// held until the next read and must be registered before any logic. With
// SLH_IHP_SRAM defined, arrays over 4,096 bits are tiled from the kit's
// macros, reading on port A and writing on port B. WHOLE_WORDS (every write
// sets every mask bit) also admits the unmasked 64-word macros. Nothing is
// reset.
`include "slh_assert.svh"

module slh_ram_2p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter bit WHOLE_WORDS = 1'b0,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 read_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    WIDTH-1:0] rdata_o,

    input logic                 write_i,
    input logic [AddrWidth-1:0] write_addr_i,
    input logic [    WIDTH-1:0] wdata_i,
    input logic [    WIDTH-1:0] wmask_i
);

`ifdef SLH_IHP_SRAM
  localparam int unsigned MaxRegisterBits = 4096;
  localparam bit UseMacros = DEPTH * WIDTH > MaxRegisterBits;

  // Two-port macros of the kit. Shapes 0 and 1 have no bit mask. The areas
  // are in um^2 and include a 10 um halo on each side, as in slh_ram_sp.
  localparam int unsigned NumShapes = 10;

  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0, 1: return 64;
      2, 3, 4: return 256;
      5, 6, 7: return 512;
      default: return 1024;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0: return 22;
      2, 5: return 8;
      3, 6, 8: return 16;
      default: return 32;
    endcase
  endfunction

  function automatic longint unsigned shape_area(int unsigned shape);
    case (shape)
      0: return 51802;
      1: return 68575;
      2: return 46857;
      3: return 69059;
      4: return 113463;
      5: return 67416;
      6: return 101329;
      7: return 169155;
      8: return 171313;
      default: return 285985;
    endcase
  endfunction

  function automatic int unsigned best_shape(int unsigned depth, int unsigned width);
    longint unsigned best_area;
    longint unsigned area;
    int unsigned     best;
    best      = NumShapes - 1;
    best_area = '1;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      area = shape_area(shape) * ((depth + shape_depth(shape) - 1) / shape_depth(shape)) *
          ((width + shape_width(shape) - 1) / shape_width(shape));
      if ((WHOLE_WORDS || shape > 1) && area < best_area) begin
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
    logic [MacroAddrWidth-1:0] read_macro_addr;
    logic [MacroAddrWidth-1:0] write_macro_addr;
    logic [      RowWidth-1:0] read_row;
    logic [      RowWidth-1:0] write_row;
    logic [      RowWidth-1:0] read_row_d;
    logic [      RowWidth-1:0] read_row_q;
    logic [   PaddedWidth-1:0] row_rdata        [2**RowWidth];

    assign wdata_padded     = PaddedWidth'(wdata_i);
    assign wmask_padded     = PaddedWidth'(wmask_i);
    assign read_macro_addr  = MacroAddrWidth'(read_addr_i);
    assign write_macro_addr = MacroAddrWidth'(write_addr_i);
    assign read_row         = RowWidth'(read_addr_i >> MacroAddrWidth);
    assign write_row        = RowWidth'(write_addr_i >> MacroAddrWidth);

    // Row of the last read, to pick its macros' outputs
    assign read_row_d       = read_i ? read_row : read_row_q;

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
      logic read_enable;
      logic write_enable;

      assign read_enable  = read_i && (read_row == RowWidth'(row));
      assign write_enable = write_i && (write_row == RowWidth'(row));

      for (genvar col = 0; col < Cols; col++) begin : gen_col
        case (Shape)
          0: begin : gen_64x22
            RM_IHPSG13_2P_64x22_c2 u_macro (
                .A_CLK (clk_i),
                .A_MEN (read_enable),
                .A_WEN (1'b0),
                .A_REN (1'b1),
                .A_ADDR(read_macro_addr),
                .A_DIN ('0),
                .A_DLY (1'b1),
                .A_DOUT(row_rdata[row][col*MacroWidth+:MacroWidth]),
                .B_CLK (clk_i),
                .B_MEN (write_enable),
                .B_WEN (1'b1),
                .B_REN (1'b0),
                .B_ADDR(write_macro_addr),
                .B_DIN (wdata_padded[col*MacroWidth+:MacroWidth]),
                .B_DLY (1'b1),
                .B_DOUT()
            );
          end
          1: begin : gen_64x32
            RM_IHPSG13_2P_64x32_c2 u_macro (
                .A_CLK (clk_i),
                .A_MEN (read_enable),
                .A_WEN (1'b0),
                .A_REN (1'b1),
                .A_ADDR(read_macro_addr),
                .A_DIN ('0),
                .A_DLY (1'b1),
                .A_DOUT(row_rdata[row][col*MacroWidth+:MacroWidth]),
                .B_CLK (clk_i),
                .B_MEN (write_enable),
                .B_WEN (1'b1),
                .B_REN (1'b0),
                .B_ADDR(write_macro_addr),
                .B_DIN (wdata_padded[col*MacroWidth+:MacroWidth]),
                .B_DLY (1'b1),
                .B_DOUT()
            );
          end
          2: begin : gen_256x8
            RM_IHPSG13_2P_256x8_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (read_enable),
                .A_WEN      (1'b0),
                .A_REN      (1'b1),
                .A_ADDR     (read_macro_addr),
                .A_DIN      ('0),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       ('0),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk_i),
                .B_MEN      (write_enable),
                .B_WEN      (1'b1),
                .B_REN      (1'b0),
                .B_ADDR     (write_macro_addr),
                .B_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .B_DLY      (1'b1),
                .B_DOUT     (),
                .B_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          3: begin : gen_256x16
            RM_IHPSG13_2P_256x16_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (read_enable),
                .A_WEN      (1'b0),
                .A_REN      (1'b1),
                .A_ADDR     (read_macro_addr),
                .A_DIN      ('0),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       ('0),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk_i),
                .B_MEN      (write_enable),
                .B_WEN      (1'b1),
                .B_REN      (1'b0),
                .B_ADDR     (write_macro_addr),
                .B_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .B_DLY      (1'b1),
                .B_DOUT     (),
                .B_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          4: begin : gen_256x32
            RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (read_enable),
                .A_WEN      (1'b0),
                .A_REN      (1'b1),
                .A_ADDR     (read_macro_addr),
                .A_DIN      ('0),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       ('0),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk_i),
                .B_MEN      (write_enable),
                .B_WEN      (1'b1),
                .B_REN      (1'b0),
                .B_ADDR     (write_macro_addr),
                .B_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .B_DLY      (1'b1),
                .B_DOUT     (),
                .B_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          5: begin : gen_512x8
            RM_IHPSG13_2P_512x8_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (read_enable),
                .A_WEN      (1'b0),
                .A_REN      (1'b1),
                .A_ADDR     (read_macro_addr),
                .A_DIN      ('0),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       ('0),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk_i),
                .B_MEN      (write_enable),
                .B_WEN      (1'b1),
                .B_REN      (1'b0),
                .B_ADDR     (write_macro_addr),
                .B_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .B_DLY      (1'b1),
                .B_DOUT     (),
                .B_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          6: begin : gen_512x16
            RM_IHPSG13_2P_512x16_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (read_enable),
                .A_WEN      (1'b0),
                .A_REN      (1'b1),
                .A_ADDR     (read_macro_addr),
                .A_DIN      ('0),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       ('0),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk_i),
                .B_MEN      (write_enable),
                .B_WEN      (1'b1),
                .B_REN      (1'b0),
                .B_ADDR     (write_macro_addr),
                .B_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .B_DLY      (1'b1),
                .B_DOUT     (),
                .B_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          7: begin : gen_512x32
            RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (read_enable),
                .A_WEN      (1'b0),
                .A_REN      (1'b1),
                .A_ADDR     (read_macro_addr),
                .A_DIN      ('0),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       ('0),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk_i),
                .B_MEN      (write_enable),
                .B_WEN      (1'b1),
                .B_REN      (1'b0),
                .B_ADDR     (write_macro_addr),
                .B_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .B_DLY      (1'b1),
                .B_DOUT     (),
                .B_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          8: begin : gen_1024x16
            RM_IHPSG13_2P_1024x16_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (read_enable),
                .A_WEN      (1'b0),
                .A_REN      (1'b1),
                .A_ADDR     (read_macro_addr),
                .A_DIN      ('0),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       ('0),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk_i),
                .B_MEN      (write_enable),
                .B_WEN      (1'b1),
                .B_REN      (1'b0),
                .B_ADDR     (write_macro_addr),
                .B_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .B_DLY      (1'b1),
                .B_DOUT     (),
                .B_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
            );
          end
          default:
          begin : gen_1024x32
            RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
                .A_CLK      (clk_i),
                .A_MEN      (read_enable),
                .A_WEN      (1'b0),
                .A_REN      (1'b1),
                .A_ADDR     (read_macro_addr),
                .A_DIN      ('0),
                .A_DLY      (1'b1),
                .A_DOUT     (row_rdata[row][col*MacroWidth+:MacroWidth]),
                .A_BM       ('0),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR('0),
                .A_BIST_DIN ('0),
                .A_BIST_BM  ('0),
                .B_CLK      (clk_i),
                .B_MEN      (write_enable),
                .B_WEN      (1'b1),
                .B_REN      (1'b0),
                .B_ADDR     (write_macro_addr),
                .B_DIN      (wdata_padded[col*MacroWidth+:MacroWidth]),
                .B_DLY      (1'b1),
                .B_DOUT     (),
                .B_BM       (wmask_padded[col*MacroWidth+:MacroWidth]),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR('0),
                .B_BIST_DIN ('0),
                .B_BIST_BM  ('0)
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
      if (write_i) begin
        mem_q[write_addr_i] <= (mem_q[write_addr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        rdata_q <= mem_q[read_addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // Checks
  if (WHOLE_WORDS) begin : gen_whole_words
    `SLH_ASSERT(whole_words, write_i |-> (wmask_i == '1))
  end

  `SLH_ASSERT_INIT(size_nonzero, DEPTH > 0 && WIDTH > 0)
  `SLH_ASSERT(read_addr_in_range, read_i |-> 32'(read_addr_i) < DEPTH)
  `SLH_ASSERT(write_addr_in_range, write_i |-> 32'(write_addr_i) < DEPTH)
  `SLH_ASSERT(no_read_of_written_row, (read_i && write_i) |-> (read_addr_i != write_addr_i))
  `SLH_ASSERT_KNOWN(read_known, read_i)
  `SLH_ASSERT_KNOWN(write_known, write_i)
  `SLH_ASSERT_KNOWN(read_addr_known, read_i ? read_addr_i : '0)
  `SLH_ASSERT_KNOWN(write_addr_known, write_i ? write_addr_i : '0)

endmodule
