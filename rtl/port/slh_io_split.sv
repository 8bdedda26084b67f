// Read burst splitter of one AXI IO port
//
// Accepted reads wait here in AR order, and two engines cut them into line
// pieces. The second engine takes the next read only when its ID differs from
// the one in the first, so a short read of another ID is not held behind all
// pieces of a long one, while reads of one ID still go in AR order. The
// engines offer their pieces in turn, and each steps a whole line per piece,
// so a narrow burst is split as fast as a wide one.
module slh_io_split
  import slh_pkg::*;
  import slh_io_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Accepted AR that needs pieces
    input logic     push_i,
    input io_slot_t push_slot_i,

    // Slot table lookup of the oldest waiting read
    output io_slot_t                    head_slot_o,
    input  logic       [AxiIdWidth-1:0] head_id_i,
    input  page_addr_t                  head_page_i,
    input  io_burst_t                   head_burst_i,
    input  logic                        head_snoop_i,

    // Piece on offer
    output logic       piece_valid_o,
    output io_slot_t   piece_slot_o,
    output line_addr_t piece_line_o,
    output logic       piece_snoop_o,
    input  logic       piece_take_i
);

  `include "slh_assert.svh"

  localparam int unsigned Engines = 2;

  typedef struct packed {
    io_slot_t              slot;
    logic [AxiIdWidth-1:0] id;
    page_addr_t            page;
    page_offset_t          offset;
    io_shape_t             shape;
    logic                  snoop;
    beat_count_t           remaining;
  } engine_t;

  // Reads in AR order
  logic                         queue_ready;
  logic                         queue_valid;
  logic                         queue_pop;
  logic [$clog2(IoSlots+1)-1:0] queue_count;

  slh_fifo #(
      .DEPTH             (IoSlots),
      .payload_t         (io_slot_t),
      .INPUT_STABLE_CHECK(1'b0)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_i),
      .in_ready_o (queue_ready),
      .in_data_i  (push_slot_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (head_slot_o),
      .count_o    (queue_count)
  );

  // Engines
  logic        [Engines-1:0] active_q;
  engine_t     [Engines-1:0] engine_q;
  logic                      select_q;
  logic        [Engines-1:0] last;
  beat_count_t [Engines-1:0] line_beats;
  logic                      shown;
  logic        [Engines-1:0] taken;
  logic        [Engines-1:0] free;
  logic        [Engines-1:0] load;

  always_comb begin
    for (int e = 0; e < Engines; e++) begin
      line_beats[e] =
          beats_to_line_end(engine_q[e].offset[LineOffsetWidth-1:0], engine_q[e].shape.size);
      last[e] = one_line_burst(engine_q[e].shape) || (engine_q[e].remaining <= line_beats[e]);
    end
  end

  // The selected engine shows its piece, or the other one when it is idle
  assign shown = active_q[select_q] ? select_q : !select_q;

  always_comb begin
    taken = '0;
    taken[shown] = piece_take_i;
    for (int e = 0; e < Engines; e++) begin
      free[e] = !active_q[e] || (taken[e] && last[e]);
    end
  end

  // A read goes to a free engine unless the other engine holds its ID. The
  // first engine has the first pick.
  always_comb begin
    load = '0;
    if (queue_valid) begin
      if (free[0] && (!active_q[1] || (engine_q[1].id != head_id_i))) begin
        load[0] = 1'b1;
      end else if (free[1] && (!active_q[0] || (engine_q[0].id != head_id_i))) begin
        load[1] = 1'b1;
      end
    end
  end

  assign queue_pop = load != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      engine_q <= '0;
      select_q <= 1'b0;
    end else begin
      for (int e = 0; e < Engines; e++) begin
        if (load[e]) begin
          active_q[e] <= 1'b1;
          engine_q[e] <= '{
              slot: head_slot_o,
              id: head_id_i,
              page: head_page_i,
              offset: head_burst_i.offset,
              shape: head_burst_i.shape,
              snoop: head_snoop_i,
              remaining: beat_count_t'(head_burst_i.shape.len) + beat_count_t'(1)
          };
        end else if (taken[e] && last[e]) begin
          active_q[e] <= 1'b0;
        end else if (taken[e]) begin
          engine_q[e].offset <= {
            next_line(engine_q[e].offset[PageOffsetWidth-1:LineOffsetWidth], engine_q[e].shape),
            {LineOffsetWidth{1'b0}}
          };
          engine_q[e].remaining <= engine_q[e].remaining - line_beats[e];
        end
      end

      // Turns change after every piece, and in every cycle in which the shown
      // piece is not taken, so a piece held back does not block the other
      if (active_q[!shown] || piece_take_i) begin
        select_q <= !shown;
      end
    end
  end

  assign piece_valid_o = active_q[shown];
  assign piece_slot_o = engine_q[shown].slot;
  assign piece_line_o = {
    engine_q[shown].page, engine_q[shown].offset[PageOffsetWidth-1:LineOffsetWidth]
  };
  assign piece_snoop_o = engine_q[shown].snoop;

  // Checks
  `SLH_ASSERT(queue_has_room, push_i |-> queue_ready)
  `SLH_ASSERT(take_only_valid, piece_take_i |-> piece_valid_o)
  `SLH_ASSERT(
      beats_left,
      !((active_q[0] && (engine_q[0].remaining == '0)) || (active_q[1] && (engine_q[1].remaining == '0))))
  `SLH_ASSERT(engines_hold_other_ids, &active_q |-> engine_q[0].id != engine_q[1].id)
  `SLH_ASSERT_KNOWN(push_known, push_i)
  `SLH_ASSERT_KNOWN(take_known, piece_take_i)
  `SLH_COVER(many_waiting, queue_count > 1)
  `SLH_COVER(both_engines_split, &active_q)
  `SLH_COVER(same_id_waits_for_engine,
             queue_valid && (active_q == 2'b01) && !free[0] && (engine_q[0].id == head_id_i))
  `SLH_COVER(wrap_across_lines,
             piece_take_i && !last[shown] && (engine_q[shown].shape.burst == AxiBurstWrap))
  `SLH_COVER(long_burst_split, piece_take_i && !last[shown] && (engine_q[shown].remaining > 9'd128))

endmodule
