// SLC tag array, way pinning and fill victim choice
//
// One row holds the eight tags of a set and the set's replacement pointer. A
// way is pinned while a tracker entry still reads or writes it, and so is the
// way of the line that the lookup evicts from the filter. A pinned way is never
// chosen for a fill. Fills pick the first invalid allowed way, else the next
// allowed way from the pointer, and give up when none is left.
`include "slh_assert.svh"

module slh_slc_tags
  import slh_pkg::*;
  import slh_core_pkg::*;
#(
    parameter  int unsigned SlcKib   = 128,
    parameter  int unsigned Pins     = NumEntries,
    localparam int unsigned Sets     = slc_sets(SlcKib),
    localparam int unsigned SetWidth = $clog2(Sets)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic init_done_o,

    // Stage 0
    input logic                read_i,
    input logic [SetWidth-1:0] read_set_i,

    // Stage 2
    output slc_tag_set_t                set_o,
    input  logic                        write_i,
    input  logic         [SetWidth-1:0] write_set_i,
    input  slc_tag_set_t                write_data_i,

    // Pins held by the tracker, and pins of responses it has not taken in yet
    input logic          [Pins-1:0] pin_valid_i,
    input line_addr_t    [Pins-1:0] pin_line_i,
    input slc_way_t      [Pins-1:0] pin_way_i,
    input slc_way_mask_t            recent_pinned_i,

    // SLC ways holding the line of each filter way, and the filter way this
    // lookup evicts, whose SLC way is kept for the back-invalidation
    input slc_way_mask_t [FilterWays-1:0] victim_rows_i,
    input logic                           evicting_i,
    input filter_way_t                    victim_way_i,

    // Fill choice on set_o
    input  slc_way_mask_t way_mask_i,
    input  logic          time_critical_i,
    input  slc_way_mask_t locked_ways_i,
    output slc_way_mask_t pinned_o,
    output slc_way_mask_t allowed_o,
    output logic          fill_found_o,
    output slc_way_t      fill_way_o
);

  localparam int unsigned TagWidth = LineAddrWidth - SetWidth;
  localparam int unsigned WayWidth = 2 + TagWidth;
  localparam int unsigned RowWidth = SlcWays * WayWidth + SlcWayWidth;

  typedef struct packed {
    logic                valid;
    logic                dirty;
    logic [TagWidth-1:0] tag;
  } stored_tag_t;

  typedef struct packed {
    stored_tag_t [SlcWays-1:0] ways;
    slc_way_t                  next_victim;
  } stored_set_t;

  stored_set_t                read_row;
  stored_set_t                write_row;
  logic        [SetWidth-1:0] read_row_set;
  logic        [RowWidth-1:0] read_row_bits;

  // Row packing
  always_comb begin
    write_row.next_victim = write_data_i.next_victim;
    for (int unsigned way = 0; way < SlcWays; way++) begin
      write_row.ways[way].valid = write_data_i.ways[way].valid;
      write_row.ways[way].dirty = write_data_i.ways[way].dirty;
      write_row.ways[way].tag   = write_data_i.ways[way].line[LineAddrWidth-1:SetWidth];
    end
  end

  assign read_row = stored_set_t'(read_row_bits);

  always_comb begin
    set_o.next_victim = read_row.next_victim;
    for (int unsigned way = 0; way < SlcWays; way++) begin
      set_o.ways[way].valid = read_row.ways[way].valid;
      set_o.ways[way].dirty = read_row.ways[way].dirty;
      set_o.ways[way].line  = {read_row.ways[way].tag, read_row_set};
    end
  end

  slh_lookup_store #(
      .Sets (Sets),
      .Width(RowWidth)
  ) u_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_done_o (init_done_o),
      .read_i      (read_i),
      .read_set_i  (read_set_i),
      .data_o      (read_row_bits),
      .data_set_o  (read_row_set),
      .write_i     (write_i),
      .write_set_i (write_set_i),
      .write_data_i(RowWidth'(write_row))
  );

  // Pinned ways of this set. We take the tracker's pins in stage 1, a cycle
  // early, to keep its inputs off the fill choice. A pin it adds late is
  // still in recent_pinned_i then, and a pin it drops is only held a cycle
  // longer.
  logic          [SetWidth-1:0] stage1_set_q;
  slc_way_mask_t                tracker_pinned_d;
  slc_way_mask_t                tracker_pinned_q;

  always_comb begin
    tracker_pinned_d = '0;
    for (int unsigned pin = 0; pin < Pins; pin++) begin
      if (pin_valid_i[pin] && (pin_line_i[pin][SetWidth-1:0] == stage1_set_q)) begin
        tracker_pinned_d[pin_way_i[pin]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_set_q     <= '0;
      tracker_pinned_q <= '0;
    end else begin
      stage1_set_q     <= read_set_i;
      tracker_pinned_q <= tracker_pinned_d;
    end
  end

  typedef struct packed {
    logic     found;
    slc_way_t way;
  } fill_choice_t;

  // First invalid allowed way, else the first allowed way from the pointer
  function automatic fill_choice_t choose_fill(slc_way_mask_t allowed, slc_tag_set_t tags);
    fill_choice_t choice;
    slc_way_t     way;
    choice.found = 1'b0;
    choice.way   = tags.next_victim;
    for (int step = SlcWays - 1; step >= 0; step--) begin
      way = tags.next_victim + slc_way_t'(step);
      if (allowed[way]) begin
        choice.found = 1'b1;
        choice.way   = way;
      end
    end
    for (int way_index = SlcWays - 1; way_index >= 0; way_index--) begin
      if (allowed[way_index] && !tags.ways[way_index].valid) begin
        choice.found = 1'b1;
        choice.way   = slc_way_t'(way_index);
      end
    end
    return choice;
  endfunction

  slc_way_mask_t                  usable;
  slc_way_mask_t                  victim_pinned;
  fill_choice_t                   choice_keep_all;
  fill_choice_t  [FilterWays-1:0] choice_evicting;
  fill_choice_t                   fill_choice;

  assign victim_pinned = evicting_i ? victim_rows_i[victim_way_i] : '0;
  assign pinned_o = tracker_pinned_q | recent_pinned_i | victim_pinned;

  // Best-effort fills leave the locked ways alone
  assign usable = way_mask_i & ~(tracker_pinned_q | recent_pinned_i)
      & (time_critical_i ? '1 : ~locked_ways_i);
  assign allowed_o = usable & ~victim_pinned;

  // Fill choice. The filter victim is known late, so we choose a way for
  // every filter way it could be and let the victim pick one.
  always_comb begin
    choice_keep_all = choose_fill(usable, set_o);
    for (int unsigned way = 0; way < FilterWays; way++) begin
      choice_evicting[way] = choose_fill(usable & ~victim_rows_i[way], set_o);
    end
  end

  assign fill_choice  = evicting_i ? choice_evicting[victim_way_i] : choice_keep_all;
  assign fill_found_o = fill_choice.found;
  assign fill_way_o   = fill_choice.way;

  // Checks
  `SLH_ASSERT_INIT(slc_size, (SlcKib == SlcKibFull) || (SlcKib == SlcKibSmall))
endmodule
