// Two-port RAM, ports A and B each reading or writing, one cycle of read latency
//
// Read data of a port comes straight from the array and is held until that
// port's next read, so users register it before any logic. With SLH_IHP_SRAM
// defined, arrays over 4,096 bits are tiled from the kit's two-port macros and
// smaller ones stay in registers. The 64-word macros have no bit mask, so they
// are used only when WRITE_MASK is 0. A read and a write of the same word in
// one cycle give an unknown read value. Nothing is reset.
`include "slh_assert.svh"

module slh_ram_2p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter bit WRITE_MASK = 1'b1,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                 a_req_i,
    input  logic                 a_we_i,
    input  logic [AddrWidth-1:0] a_addr_i,
    input  logic [    WIDTH-1:0] a_wdata_i,
    input  logic [    WIDTH-1:0] a_wmask_i,
    output logic [    WIDTH-1:0] a_rdata_o,

    input  logic                 b_req_i,
    input  logic                 b_we_i,
    input  logic [AddrWidth-1:0] b_addr_i,
    input  logic [    WIDTH-1:0] b_wdata_i,
    input  logic [    WIDTH-1:0] b_wmask_i,
    output logic [    WIDTH-1:0] b_rdata_o
);

`ifdef SLH_IHP_SRAM
  localparam int unsigned MaxRegisterBits = 4096;
  localparam bit UseMacros = DEPTH * WIDTH > MaxRegisterBits;

  // Two-port macros of the kit, all 32 bits wide. The areas are in um^2 and
  // include a 10 um halo on each side.
  localparam int unsigned NumShapes = 4;
  localparam int unsigned MacroWidth = 32;

  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0: return 64;
      1: return 256;
      2: return 512;
      default: return 1024;
    endcase
  endfunction

  function automatic longint unsigned shape_area(int unsigned shape);
    case (shape)
      0: return 68575;
      1: return 113463;
      2: return 169155;
      default: return 285984;
    endcase
  endfunction

  function automatic int unsigned best_shape(int unsigned depth, bit masked);
    longint unsigned best_area;
    longint unsigned area;
    int unsigned     best;
    best      = NumShapes - 1;
    best_area = '1;
    for (int unsigned shape = 0; shape < NumShapes; shape++) begin
      area = shape_area(shape) * ((depth + shape_depth(shape) - 1) / shape_depth(shape));
      if ((area < best_area) && !(masked && (shape == 0))) begin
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
    localparam int unsigned Shape = best_shape(DEPTH, WRITE_MASK);
    localparam int unsigned MacroDepth = shape_depth(Shape);
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Cols * MacroWidth;

    typedef logic [RowWidth-1:0] row_t;
    typedef logic [PaddedWidth-1:0] padded_t;

    padded_t                      a_wdata_padded;
    padded_t                      a_wmask_padded;
    padded_t                      b_wdata_padded;
    padded_t                      b_wmask_padded;
    logic    [MacroAddrWidth-1:0] a_macro_addr;
    logic    [MacroAddrWidth-1:0] b_macro_addr;
    row_t                         a_row;
    row_t                         b_row;
    row_t                         a_read_row_q;
    row_t                         b_read_row_q;
    padded_t                      a_row_rdata    [2**RowWidth];
    padded_t                      b_row_rdata    [2**RowWidth];

    assign a_wdata_padded = PaddedWidth'(a_wdata_i);
    assign a_wmask_padded = PaddedWidth'(a_wmask_i);
    assign b_wdata_padded = PaddedWidth'(b_wdata_i);
    assign b_wmask_padded = PaddedWidth'(b_wmask_i);
    assign a_macro_addr   = MacroAddrWidth'(a_addr_i);
    assign b_macro_addr   = MacroAddrWidth'(b_addr_i);
    assign a_row          = RowWidth'(a_addr_i >> MacroAddrWidth);
    assign b_row          = RowWidth'(b_addr_i >> MacroAddrWidth);

    // Row of each port's last read, to pick its macros' outputs
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        a_read_row_q <= '0;
        b_read_row_q <= '0;
      end else begin
        if (a_req_i && !a_we_i) begin
          a_read_row_q <= a_row;
        end
        if (b_req_i && !b_we_i) begin
          b_read_row_q <= b_row;
        end
      end
    end

    assign a_rdata_o = WIDTH'(a_row_rdata[a_read_row_q]);
    assign b_rdata_o = WIDTH'(b_row_rdata[b_read_row_q]);

    for (genvar row = Rows; row < 2 ** RowWidth; row++) begin : gen_row_pad
      assign a_row_rdata[row] = '0;
      assign b_row_rdata[row] = '0;
    end

    // Tiles
    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic a_enable;
      logic b_enable;

      assign a_enable = a_req_i && (a_row == RowWidth'(row));
      assign b_enable = b_req_i && (b_row == RowWidth'(row));

      for (genvar col = 0; col < Cols; col++) begin : gen_col
        if (Shape == 0) begin : gen_64x32
          RM_IHPSG13_2P_64x32_c2 u_macro (
              .A_CLK (clk_i),
              .A_MEN (a_enable),
              .A_WEN (a_we_i),
              .A_REN (!a_we_i),
              .A_ADDR(a_macro_addr),
              .A_DIN (a_wdata_padded[col*MacroWidth+:MacroWidth]),
              .A_DLY (1'b1),
              .A_DOUT(a_row_rdata[row][col*MacroWidth+:MacroWidth]),
              .B_CLK (clk_i),
              .B_MEN (b_enable),
              .B_WEN (b_we_i),
              .B_REN (!b_we_i),
              .B_ADDR(b_macro_addr),
              .B_DIN (b_wdata_padded[col*MacroWidth+:MacroWidth]),
              .B_DLY (1'b1),
              .B_DOUT(b_row_rdata[row][col*MacroWidth+:MacroWidth])
          );
        end else if (Shape == 1) begin : gen_256x32
          RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
              .A_CLK      (clk_i),
              .A_MEN      (a_enable),
              .A_WEN      (a_we_i),
              .A_REN      (!a_we_i),
              .A_ADDR     (a_macro_addr),
              .A_DIN      (a_wdata_padded[col*MacroWidth+:MacroWidth]),
              .A_DLY      (1'b1),
              .A_DOUT     (a_row_rdata[row][col*MacroWidth+:MacroWidth]),
              .A_BM       (a_wmask_padded[col*MacroWidth+:MacroWidth]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk_i),
              .B_MEN      (b_enable),
              .B_WEN      (b_we_i),
              .B_REN      (!b_we_i),
              .B_ADDR     (b_macro_addr),
              .B_DIN      (b_wdata_padded[col*MacroWidth+:MacroWidth]),
              .B_DLY      (1'b1),
              .B_DOUT     (b_row_rdata[row][col*MacroWidth+:MacroWidth]),
              .B_BM       (b_wmask_padded[col*MacroWidth+:MacroWidth]),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else if (Shape == 2) begin : gen_512x32
          RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
              .A_CLK      (clk_i),
              .A_MEN      (a_enable),
              .A_WEN      (a_we_i),
              .A_REN      (!a_we_i),
              .A_ADDR     (a_macro_addr),
              .A_DIN      (a_wdata_padded[col*MacroWidth+:MacroWidth]),
              .A_DLY      (1'b1),
              .A_DOUT     (a_row_rdata[row][col*MacroWidth+:MacroWidth]),
              .A_BM       (a_wmask_padded[col*MacroWidth+:MacroWidth]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk_i),
              .B_MEN      (b_enable),
              .B_WEN      (b_we_i),
              .B_REN      (!b_we_i),
              .B_ADDR     (b_macro_addr),
              .B_DIN      (b_wdata_padded[col*MacroWidth+:MacroWidth]),
              .B_DLY      (1'b1),
              .B_DOUT     (b_row_rdata[row][col*MacroWidth+:MacroWidth]),
              .B_BM       (b_wmask_padded[col*MacroWidth+:MacroWidth]),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else begin : gen_1024x32
          RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
              .A_CLK      (clk_i),
              .A_MEN      (a_enable),
              .A_WEN      (a_we_i),
              .A_REN      (!a_we_i),
              .A_ADDR     (a_macro_addr),
              .A_DIN      (a_wdata_padded[col*MacroWidth+:MacroWidth]),
              .A_DLY      (1'b1),
              .A_DOUT     (a_row_rdata[row][col*MacroWidth+:MacroWidth]),
              .A_BM       (a_wmask_padded[col*MacroWidth+:MacroWidth]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (clk_i),
              .B_MEN      (b_enable),
              .B_WEN      (b_we_i),
              .B_REN      (!b_we_i),
              .B_ADDR     (b_macro_addr),
              .B_DIN      (b_wdata_padded[col*MacroWidth+:MacroWidth]),
              .B_DLY      (1'b1),
              .B_DOUT     (b_row_rdata[row][col*MacroWidth+:MacroWidth]),
              .B_BM       (b_wmask_padded[col*MacroWidth+:MacroWidth]),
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
      end
    end

    // The 64-word macros write every bit
    logic unused_masks;

    assign unused_masks = ^{a_wmask_padded, b_wmask_padded};
`endif
  end else begin : gen_registers
    logic [WIDTH-1:0] mem_q     [DEPTH];
    logic [WIDTH-1:0] a_rdata_q;
    logic [WIDTH-1:0] b_rdata_q;

    always_ff @(posedge clk_i) begin
      if (a_req_i && a_we_i) begin
        mem_q[a_addr_i] <= (mem_q[a_addr_i] & ~a_wmask_i) | (a_wdata_i & a_wmask_i);
      end
      if (b_req_i && b_we_i) begin
        mem_q[b_addr_i] <= (mem_q[b_addr_i] & ~b_wmask_i) | (b_wdata_i & b_wmask_i);
      end
    end

    always_ff @(posedge clk_i) begin
      if (a_req_i && !a_we_i) begin
        a_rdata_q <= mem_q[a_addr_i];
      end
      if (b_req_i && !b_we_i) begin
        b_rdata_q <= mem_q[b_addr_i];
      end
    end

    assign a_rdata_o = a_rdata_q;
    assign b_rdata_o = b_rdata_q;
  end

  // Checks
  `SLH_ASSERT_INIT(size_nonzero, DEPTH > 0 && WIDTH > 0)
  `SLH_ASSERT(a_addr_in_range, a_req_i |-> 32'(a_addr_i) < DEPTH)
  `SLH_ASSERT(b_addr_in_range, b_req_i |-> 32'(b_addr_i) < DEPTH)
  `SLH_ASSERT(no_write_collision, a_req_i && b_req_i && a_we_i && b_we_i |-> a_addr_i != b_addr_i)
  if (!WRITE_MASK) begin : gen_whole_writes
    `SLH_ASSERT(a_write_whole, a_req_i && a_we_i |-> a_wmask_i == '1)
    `SLH_ASSERT(b_write_whole, b_req_i && b_we_i |-> b_wmask_i == '1)
  end
  `SLH_ASSERT_KNOWN(req_known, {a_req_i, b_req_i})
  `SLH_ASSERT_KNOWN(access_known, {a_req_i ? {a_we_i, a_addr_i} : '0,
                                   b_req_i ? {b_we_i, b_addr_i} : '0})

endmodule
