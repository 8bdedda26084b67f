// Admission side of one AXI IO port
//
// The piece whose burst has the turn goes into the one offer register once
// its line, a piece table entry and, for a read, a read buffer allow. Every
// piece gets an entry in the piece table from its offer to its response, and the
// entry number is the transaction tag that the tracker sees. A piece whose
// line matches a live entry waits, so the port has at most one piece per line
// in the tracker. Tracker answers are decoded here back to slots and buffers.
module slh_io_offer
  import slh_pkg::*;
  import slh_io_pkg::*;
#(
    parameter  int unsigned Pieces           = 5,
    parameter  int unsigned ReadBufferWidth  = 2,
    parameter  int unsigned WriteBufferWidth = 2,
    localparam int unsigned PieceWidth       = (Pieces > 1) ? $clog2(Pieces) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Read piece whose burst has the turn
    input logic                             read_valid_i,
    input io_slot_t                         read_slot_i,
    input line_addr_t                       read_line_i,
    input logic                             read_snoop_i,
    input logic                             read_buffer_available_i,
    input logic       [ReadBufferWidth-1:0] read_buffer_i,

    // Write piece whose burst has the turn
    input logic                              write_valid_i,
    input io_slot_t                          write_slot_i,
    input line_addr_t                        write_line_i,
    input logic                              write_snoop_i,
    input logic       [WriteBufferWidth-1:0] write_buffer_i,
    input line_strb_t                        write_strb_i,

    // Piece taken into the offer register
    output logic                  take_read_o,
    output logic                  take_write_o,
    output logic [PieceWidth-1:0] take_piece_o,

    // Admission
    output logic     adm_valid_o,
    output adm_req_t adm_req_o,
    input  logic     adm_pop_i,

    // Tracker answers
    input logic      port_rsp_valid_i,
    input home_rsp_t port_rsp_i,
    input logic      port_dat_valid_i,
    input home_dat_t port_dat_i,

    // Write piece answered
    output logic                       write_done_o,
    output io_slot_t                   write_done_slot_o,
    output logic      [PieceWidth-1:0] write_done_piece_o,
    output axi_resp_e                  write_done_resp_o,

    // Read piece data and end
    output logic                              fill_valid_o,
    output logic        [ReadBufferWidth-1:0] fill_buffer_o,
    output beat_index_t                       fill_beat_o,
    output beat_t                             fill_data_o,
    output logic                              fill_last_o,
    output logic                              read_fail_o,
    output logic        [ReadBufferWidth-1:0] read_fail_buffer_o,
    output axi_resp_e                         read_fail_resp_o
);

  `include "slh_assert.svh"

  localparam int unsigned TagPadWidth = TxnIdWidth - PieceWidth;

  typedef logic [PieceWidth-1:0] piece_t;

  typedef struct packed {
    logic                       write;
    io_slot_t                   slot;
    line_addr_t                 line;
    logic [ReadBufferWidth-1:0] read_buffer;
  } piece_entry_t;

  // Piece table
  logic         [Pieces-1:0] live_q;
  piece_entry_t [Pieces-1:0] table_q;
  logic                      entry_free;
  piece_t                    free_entry;

  always_comb begin
    entry_free = 1'b0;
    free_entry = '0;
    for (int e = Pieces - 1; e >= 0; e--) begin
      if (!live_q[e]) begin
        entry_free = 1'b1;
        free_entry = piece_t'(e);
      end
    end
  end

  // Same-line hold
  logic read_line_busy;
  logic write_line_busy;

  always_comb begin
    read_line_busy  = 1'b0;
    write_line_busy = 1'b0;
    for (int e = 0; e < Pieces; e++) begin
      if (live_q[e] && (table_q[e].line == read_line_i)) begin
        read_line_busy = 1'b1;
      end
      if (live_q[e] && (table_q[e].line == write_line_i)) begin
        write_line_busy = 1'b1;
      end
    end
  end

  // Offer register
  logic     read_ok;
  logic     write_ok;
  logic     offer_valid_q;
  adm_req_t offer_q;
  adm_req_t take_req;

  assign read_ok = read_valid_i && !read_line_busy && read_buffer_available_i && entry_free;
  assign write_ok = write_valid_i && !write_line_busy && entry_free;
  assign take_read_o = !offer_valid_q && read_ok;
  assign take_write_o = !offer_valid_q && write_ok;
  assign take_piece_o = free_entry;

  always_comb begin
    take_req.txn_id = {{TagPadWidth{1'b0}}, free_entry};
    if (take_read_o) begin
      take_req.op = read_snoop_i ? OpIoRead : OpNsRead;
      take_req.line = read_line_i;
      take_req.strb = '0;
      take_req.buf_index = '0;
    end else begin
      take_req.op = write_snoop_i ? OpIoWrite : OpNsWrite;
      take_req.line = write_line_i;
      take_req.strb = write_strb_i;
      take_req.buf_index = buf_index_t'(write_buffer_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      offer_q <= '0;
    end else begin
      if (adm_pop_i) begin
        offer_valid_q <= 1'b0;
      end
      if (take_read_o || take_write_o) begin
        offer_valid_q <= 1'b1;
        offer_q <= take_req;
      end
    end
  end

  assign adm_valid_o = offer_valid_q;
  assign adm_req_o   = offer_q;

  // Tracker answers
  piece_t       rsp_piece;
  piece_t       dat_piece;
  piece_entry_t rsp_entry;
  piece_entry_t dat_entry;
  logic         dat_last;

  assign rsp_piece = piece_t'(port_rsp_i.txn_id);
  assign dat_piece = piece_t'(port_dat_i.txn_id);
  assign dat_last  = port_dat_valid_i && (port_dat_i.beat == beat_index_t'(BeatsPerLine - 1));

  // The table need not have a power-of-two size, so tags are decoded
  always_comb begin
    rsp_entry = '0;
    dat_entry = '0;
    for (int e = 0; e < Pieces; e++) begin
      if (rsp_piece == piece_t'(e)) begin
        rsp_entry = table_q[e];
      end
      if (dat_piece == piece_t'(e)) begin
        dat_entry = table_q[e];
      end
    end
  end

  assign write_done_o = port_rsp_valid_i && rsp_entry.write;
  assign write_done_slot_o = rsp_entry.slot;
  assign write_done_piece_o = rsp_piece;
  assign write_done_resp_o = axi_resp_of(port_rsp_i.err);

  assign fill_valid_o = port_dat_valid_i;
  assign fill_buffer_o = dat_entry.read_buffer;
  assign fill_beat_o = port_dat_i.beat;
  assign fill_data_o = port_dat_i.data;
  assign fill_last_o = dat_last;

  // A read that fails ends with a response and no data. Data beats never
  // carry an error.
  assign read_fail_o = port_rsp_valid_i && !rsp_entry.write;
  assign read_fail_buffer_o = rsp_entry.read_buffer;
  assign read_fail_resp_o = axi_resp_of(port_rsp_i.err);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q  <= '0;
      table_q <= '0;
    end else begin
      if (port_rsp_valid_i) begin
        live_q[rsp_piece] <= 1'b0;
      end
      if (dat_last) begin
        live_q[dat_piece] <= 1'b0;
      end
      if (take_read_o || take_write_o) begin
        live_q[free_entry] <= 1'b1;
        table_q[free_entry] <= '{
            write: take_write_o,
            slot: take_read_o ? read_slot_i : write_slot_i,
            line: take_req.line,
            read_buffer: read_buffer_i
        };
      end
    end
  end

  // Cache states in answers mean nothing to an IO requester
  logic unused_state;
  logic unused_fields;

  assign unused_state  = ^{port_rsp_i.state, port_dat_i.state};
  assign unused_fields = ^{rsp_entry.line, dat_entry.line, dat_entry.slot, dat_entry.write};

  // Checks
`ifdef SLH_ASSERTS_ON
  logic [TagPadWidth-1:0] rsp_tag_pad;
  logic [TagPadWidth-1:0] dat_tag_pad;
  logic                   line_clash;

  assign rsp_tag_pad = port_rsp_i.txn_id[TxnIdWidth-1:PieceWidth];
  assign dat_tag_pad = port_dat_i.txn_id[TxnIdWidth-1:PieceWidth];

  always_comb begin
    line_clash = 1'b0;
    for (int e = 0; e < Pieces; e++) begin
      for (int f = e + 1; f < Pieces; f++) begin
        if (live_q[e] && live_q[f] && (table_q[e].line == table_q[f].line)) begin
          line_clash = 1'b1;
        end
      end
    end
  end

`endif

  `SLH_ASSERT_INIT(pieces_fit_tag, PieceWidth <= TxnIdWidth)
  `SLH_ASSERT(one_direction, !(read_valid_i && write_valid_i))
  `SLH_ASSERT(offer_held, adm_valid_o && !adm_pop_i |=> adm_valid_o && $stable(adm_req_o))
  `SLH_ASSERT(pop_only_offered, adm_pop_i |-> adm_valid_o)
  `SLH_ASSERT(offer_is_live, adm_valid_o |-> live_q[offer_q.txn_id[PieceWidth-1:0]])
  `SLH_ASSERT(one_piece_per_line, !line_clash)
  `SLH_ASSERT(rsp_for_live, port_rsp_valid_i |-> (rsp_tag_pad == '0) && live_q[rsp_piece])
  `SLH_ASSERT(dat_for_live_read,
              port_dat_valid_i |-> (dat_tag_pad == '0) && live_q[dat_piece] && !dat_entry.write)
  `SLH_ASSERT(dat_without_error, port_dat_valid_i |-> port_dat_i.err == ErrOkay)
  `SLH_ASSERT(
      read_offer_without_strobes,
      adm_valid_o && ((adm_req_o.op == OpIoRead) || (adm_req_o.op == OpNsRead)) |-> adm_req_o.strb == '0)
  `SLH_ASSERT(one_answer_per_piece, !(port_rsp_valid_i && dat_last && (rsp_piece == dat_piece)))
  `SLH_ASSERT_KNOWN(pop_known, adm_pop_i)
  `SLH_ASSERT_KNOWN(rsp_valid_known, port_rsp_valid_i)
  `SLH_ASSERT_KNOWN(dat_valid_known, port_dat_valid_i)
  `SLH_COVER(line_held_back, read_valid_i && read_line_busy)
  `SLH_COVER(write_line_held_back, write_valid_i && write_line_busy)
  `SLH_COVER(all_pieces_live, live_q == '1)
  `SLH_COVER(read_waits_for_buffer, read_valid_i && !read_buffer_available_i && !offer_valid_q)

endmodule
