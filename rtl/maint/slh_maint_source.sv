// Line source of the maintenance engine
//
// A by-address command counts from its first line to its last. A walk reads
// the SLC tag sets one at a time through the lookup pipeline, keeps the
// matching ways of the set it holds and hands them out in way order, and asks
// for the next set once the held one is used up. An abort stops both at once.
`include "slh_assert.svh"

module slh_maint_source
  import slh_pkg::*;
  import slh_core_pkg::*;
  import slh_maint_pkg::*;
#(
    parameter  int unsigned SlcKib   = 128,
    localparam int unsigned SetWidth = $clog2(slc_sets(SlcKib))
) (
    input logic clk_i,
    input logic rst_ni,

    // Command
    input logic                         start_i,
    input logic                         abort_i,
    input maint_cmd_t                   cmd_i,
    input region_cfg_t [NumRegions-1:0] regions_i,

    // Lines in walk order
    output logic       line_valid_o,
    output line_addr_t line_o,
    input  logic       line_take_i,
    output logic       done_o,

    // SLC tag walk
    output logic                        walk_req_o,
    output logic         [SetWidth-1:0] walk_set_o,
    input  logic                        walk_ready_i,
    input  logic                        walk_valid_i,
    input  slc_tag_set_t                walk_set_i
);

  localparam logic [SetWidth-1:0] LastSet = SetWidth'(slc_sets(SlcKib) - 1);

  typedef logic [SlcWayWidth-1:0] way_t;

  // Command copy
  logic                         active_q;
  logic                         walk_q;
  logic                         region_q;
  logic                         invalidate_q;
  slc_way_mask_t                way_mask_q;
  region_addr_t                 base_q;
  region_addr_t                 limit_q;
  line_addr_t                   next_q;
  line_addr_t                   last_q;
  logic                         range_left_q;

  // Walk state
  logic          [SetWidth-1:0] set_q;
  logic                         sets_left_q;
  logic                         read_pending_q;
  slc_way_mask_t                match_q;
  line_addr_t    [ SlcWays-1:0] way_line_q;

  region_cfg_t                  region;
  slc_way_mask_t                match_d;
  way_t                         pick;
  logic                         walk_issue;
  logic                         walk_take;
  logic                         range_take;

  assign region = regions_i[cmd_i.region];

  // A walk needs the range of the region and the lines of the set
  logic unused_fields;

  assign unused_fields = ^{
    region.enable,
    region.host_mask,
    region.shareable,
    region.time_critical,
    region.way_mask,
    walk_set_i.next_victim
  };

  // Matching ways of a set as it comes back
  always_comb begin
    for (int unsigned way = 0; way < SlcWays; way++) begin
      logic [RegionAddrWidth-1:0] granule;
      logic                       wanted;
      logic                       in_scope;
      granule = walk_set_i.ways[way].line[LineAddrWidth-1-:RegionAddrWidth];
      wanted = walk_set_i.ways[way].valid && (invalidate_q || walk_set_i.ways[way].dirty);
      in_scope = region_q ? ((granule >= base_q) && (granule <= limit_q)) : way_mask_q[way];
      match_d[way] = wanted && in_scope;
    end
  end

  // Lowest matching way
  always_comb begin
    pick = '0;
    for (int way = SlcWays - 1; way >= 0; way--) begin
      if (match_q[way]) begin
        pick = way_t'(way);
      end
    end
  end

  assign walk_req_o = active_q && walk_q && sets_left_q && !read_pending_q && (match_q == '0);
  assign walk_set_o = set_q;
  assign walk_issue = walk_req_o && walk_ready_i;

  assign line_valid_o = active_q && (walk_q ? (match_q != '0) : range_left_q);
  assign line_o = walk_q ? way_line_q[pick] : next_q;
  assign walk_take = line_take_i && walk_q;
  assign range_take = line_take_i && !walk_q;

  // A read still on its way must come back before the next command may use
  // the walk
  assign done_o = !read_pending_q &&
      (!active_q || (walk_q ? (!sets_left_q && (match_q == '0)) : !range_left_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      walk_q         <= 1'b0;
      region_q       <= 1'b0;
      invalidate_q   <= 1'b0;
      way_mask_q     <= '0;
      base_q         <= '0;
      limit_q        <= '0;
      next_q         <= '0;
      last_q         <= '0;
      range_left_q   <= 1'b0;
      set_q          <= '0;
      sets_left_q    <= 1'b0;
      read_pending_q <= 1'b0;
      match_q        <= '0;
    end else begin
      if (start_i) begin
        active_q     <= 1'b1;
        walk_q       <= is_walk(cmd_i.op);
        region_q     <= walks_region(cmd_i.op);
        invalidate_q <= invalidates_slc(cmd_i.op);
        way_mask_q   <= cmd_i.way_mask;
        base_q       <= region.base;
        limit_q      <= region.limit;
        next_q       <= cmd_i.first;
        last_q       <= cmd_i.last;
        range_left_q <= !is_walk(cmd_i.op) && (cmd_i.first <= cmd_i.last);
        set_q        <= '0;
        sets_left_q  <= is_walk(cmd_i.op);
        match_q      <= '0;
      end

      // Range
      if (range_take) begin
        next_q <= next_q + 1'b1;
        if (next_q == last_q) begin
          range_left_q <= 1'b0;
        end
      end

      // Walk
      if (walk_issue) begin
        read_pending_q <= 1'b1;
        set_q <= set_q + 1'b1;
        if (set_q == LastSet) begin
          sets_left_q <= 1'b0;
        end
      end
      if (walk_valid_i) begin
        read_pending_q <= 1'b0;
        if (active_q && !abort_i) begin
          match_q <= match_d;
        end
      end
      if (walk_take) begin
        match_q[pick] <= 1'b0;
      end

      if (abort_i) begin
        active_q <= 1'b0;
        match_q  <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_valid_i) begin
      for (int unsigned way = 0; way < SlcWays; way++) begin
        way_line_q[way] <= walk_set_i.ways[way].line;
      end
    end
  end

  // Checks
  `SLH_ASSERT(take_offered_line, line_take_i |-> line_valid_o)
  `SLH_ASSERT(walk_answer_expected, walk_valid_i |-> read_pending_q)
  `SLH_ASSERT(one_read_in_flight, read_pending_q |-> !walk_issue)
  `SLH_ASSERT(start_when_idle, start_i |-> done_o)
  `SLH_ASSERT_KNOWN(line_valid_known, line_valid_o)
  `SLH_COVER(walk_waits_for_lookups, walk_req_o && !walk_ready_i)
  `SLH_COVER(several_lines_in_one_set, walk_valid_i && active_q && !$onehot0(match_d))
  `SLH_COVER(abort_during_walk_read, abort_i && read_pending_q)
  `SLH_ASSERT_KNOWN(walk_req_known, walk_req_o)

endmodule
