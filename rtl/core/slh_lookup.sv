// Shared lookup pipeline for the snoop filter and the SLC tags
//
// Every lookup reads its filter set and SLC tag set in stage 0, registers the
// RAM outputs in stage 1, and in stage 2 runs the class table, picks victims
// and writes both sets back. Both arrays read on one RAM port and write on the
// other, so a lookup can enter every cycle. The response leaves one cycle
// later, in order, so latency is fixed. A write that has not reached the RAM
// yet is forwarded to any later lookup of the same set.
`include "slh_assert.svh"

module slh_lookup
  import slh_pkg::*;
  import slh_core_pkg::*;
#(
    parameter build_e      Build         = BuildHn,
    parameter int unsigned SlcKib        = 128,
    parameter int unsigned FilterEntries = 4096
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests from the tracker. Ready is low only during the init walk.
    input  logic        req_valid_i,
    input  lookup_req_t req_i,
    output logic        req_ready_o,

    // Responses, three cycles after acceptance
    output logic        rsp_valid_o,
    output lookup_rsp_t rsp_o,

    // SLC ways pinned by tracker entries
    input logic       [NumEntries-1:0] pin_valid_i,
    input line_addr_t [NumEntries-1:0] pin_line_i,
    input slc_way_t   [NumEntries-1:0] pin_way_i,

    // SLC ways pinned for back-invalidation data after a SlcDirty hit
    input logic       [NumEntries-1:0] bi_pin_valid_i,
    input line_addr_t [NumEntries-1:0] bi_pin_line_i,
    input slc_way_t   [NumEntries-1:0] bi_pin_way_i,

    // Entries waiting in a same-line chain, with their lines
    input logic       [NumEntries-1:0] waiting_i,
    input line_addr_t [NumEntries-1:0] entry_line_i,

    input slc_way_mask_t locked_ways_i,

    // SLC tag walk. A set is read in a cycle that accepts no request, and
    // comes back two cycles later.
    input  logic                                        walk_req_i,
    input  logic         [$clog2(slc_sets(SlcKib))-1:0] walk_set_i,
    output logic                                        walk_ready_o,
    output logic                                        walk_valid_o,
    output slc_tag_set_t                                walk_set_o,

    output logic init_done_o
);

  localparam int unsigned FilterSetWidth = $clog2(filter_sets(FilterEntries));
  localparam int unsigned SlcSetWidth = $clog2(slc_sets(SlcKib));

  // A response's victims and pin reach the tracker's own compares two cycles
  // after rsp_valid_o at the latest, so we cover that gap ourselves.
  localparam int unsigned RecentDepth = 4;

  typedef struct packed {
    logic       valid;
    logic       filter_victim;
    line_addr_t filter_victim_line;
    logic       slc_dirty_victim;
    line_addr_t slc_victim_line;
    logic       slc_pin;
    line_addr_t slc_pin_line;
    slc_way_t   slc_pin_way;
    logic       victim_pin;
    slc_way_t   victim_pin_way;
  } recent_t;

  // Stage registers
  logic                          stage1_valid_q;
  lookup_req_t                   stage1_req_q;
  logic                          stage2_valid_q;
  lookup_req_t                   stage2_req_q;
  logic                          rsp_valid_q;
  lookup_rsp_t                   rsp_q;
  lookup_rsp_t                   rsp_d;
  recent_t     [RecentDepth-1:0] recent_q;
  recent_t                       recent_d;

  logic                          accept;
  logic                          filter_init_done;
  logic                          slc_init_done;

  assign init_done_o = filter_init_done && slc_init_done;
  assign req_ready_o = init_done_o;
  assign accept      = req_valid_i && req_ready_o;

  // Tag walk
  logic walk_accept;
  logic walk_stage1_q;
  logic walk_stage2_q;

  assign walk_ready_o = init_done_o && !accept;
  assign walk_accept  = walk_req_i && walk_ready_o;
  assign walk_valid_o = walk_stage2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_stage1_q <= 1'b0;
      walk_stage2_q <= 1'b0;
    end else begin
      walk_stage1_q <= walk_accept;
      walk_stage2_q <= walk_stage1_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
      rsp_valid_q    <= 1'b0;
      recent_q       <= '0;
    end else begin
      stage1_valid_q <= accept;
      stage2_valid_q <= stage1_valid_q;
      rsp_valid_q    <= stage2_valid_q;
      recent_q       <= {recent_q[RecentDepth-2:0], recent_d};
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      stage1_req_q <= req_i;
    end
    if (stage1_valid_q) begin
      stage2_req_q <= stage1_req_q;
    end
    if (stage2_valid_q) begin
      rsp_q <= rsp_d;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

  // Arrays
  filter_set_t   filter_set;
  filter_set_t   filter_new;
  logic          filter_write;
  filter_set_t   filter_leave;
  logic          filter_victim_found;
  filter_way_t   filter_victim_way;
  slc_tag_set_t  slc_set;
  slc_tag_set_t  slc_new;
  logic          slc_write;
  slc_tag_set_t  slc_leave;
  slc_way_mask_t slc_pinned;
  slc_way_mask_t slc_allowed;
  slc_way_mask_t recent_pinned;
  logic          slc_fill_found;
  slc_way_t      slc_fill_way;
  line_addr_t    line;

  assign line = stage2_req_q.line;

  if (Build == BuildHn) begin : gen_filter
    slh_filter #(
        .FilterEntries(FilterEntries)
    ) u_filter (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .init_done_o   (filter_init_done),
        .read_i        (accept),
        .read_set_i    (req_i.line[FilterSetWidth-1:0]),
        .set_o         (filter_set),
        .write_i       (filter_write),
        .write_set_i   (line[FilterSetWidth-1:0]),
        .write_data_i  (filter_leave),
        .waiting_i     (waiting_i),
        .entry_line_i  (entry_line_i),
        .victim_found_o(filter_victim_found),
        .victim_way_o  (filter_victim_way)
    );
  end else begin : gen_no_filter
    logic unused_waiting;

    assign unused_waiting      = ^{waiting_i, entry_line_i, filter_leave, filter_write};
    assign filter_init_done    = 1'b1;
    assign filter_set          = '0;
    assign filter_victim_found = 1'b1;
    assign filter_victim_way   = '0;

    `SLH_ASSERT(pool_has_no_snoops, !(rsp_valid_o && rsp_o.snoop_valid))
  end

  // Filter victim in the SLC
  logic          [FilterWays-1:0][SlcWays-1:0] filter_line_in_slc;
  logic                                        filter_allocate;
  slc_way_mask_t                               victim_slc_ways;
  logic                                        victim_slc_hit;
  slc_way_t                                    victim_slc_way;

  slh_slc_tags #(
      .SlcKib(SlcKib),
      .Pins  (2 * NumEntries)
  ) u_slc_tags (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (slc_init_done),
      .read_i         (accept || walk_accept),
      .read_set_i     (accept ? req_i.line[SlcSetWidth-1:0] : walk_set_i),
      .set_o          (slc_set),
      .write_i        (slc_write),
      .write_set_i    (line[SlcSetWidth-1:0]),
      .write_data_i   (slc_leave),
      .pin_valid_i    ({bi_pin_valid_i, pin_valid_i}),
      .pin_line_i     ({bi_pin_line_i, pin_line_i}),
      .pin_way_i      ({bi_pin_way_i, pin_way_i}),
      .recent_pinned_i(recent_pinned),
      .victim_rows_i  (filter_line_in_slc),
      .evicting_i     (filter_allocate),
      .victim_way_i   (filter_victim_way),
      .way_mask_i     (stage2_req_q.way_mask),
      .time_critical_i(stage2_req_q.time_critical),
      .locked_ways_i  (locked_ways_i),
      .pinned_o       (slc_pinned),
      .allowed_o      (slc_allowed),
      .fill_found_o   (slc_fill_found),
      .fill_way_o     (slc_fill_way)
  );

  // The walk reads its set in stage 2 like a lookup, with the same forwarding
  assign walk_set_o = slc_set;

  // Compare
  logic          [FilterWays-1:0] filter_match;
  logic                           filter_hit;
  filter_way_t                    filter_hit_way;
  cluster_mask_t                  hit_presence;
  logic                           hit_owner_valid;
  cluster_t                       hit_owner;
  logic          [   SlcWays-1:0] slc_match;
  logic                           slc_hit;
  slc_way_t                       slc_hit_way;

  always_comb begin
    filter_hit_way = '0;
    for (int way = FilterWays - 1; way >= 0; way--) begin
      filter_match[way] = filter_set.ways[way].valid && (filter_set.ways[way].line == line);
      if (filter_match[way]) begin
        filter_hit_way = filter_way_t'(way);
      end
    end
    slc_hit_way = '0;
    for (int way = SlcWays - 1; way >= 0; way--) begin
      slc_match[way] = slc_set.ways[way].valid && (slc_set.ways[way].line == line);
      if (slc_match[way]) begin
        slc_hit_way = slc_way_t'(way);
      end
    end
  end

  assign filter_hit      = filter_match != '0;
  assign hit_presence    = filter_set.ways[filter_hit_way].presence;
  assign hit_owner_valid = filter_set.ways[filter_hit_way].owner_valid;
  assign hit_owner       = filter_set.ways[filter_hit_way].owner;
  assign slc_hit         = slc_match != '0;

  // Recent victims and pins
  logic retry;

  always_comb begin
    retry         = 1'b0;
    recent_pinned = '0;
    for (int unsigned index = 0; index < RecentDepth; index++) begin
      if (recent_q[index].valid) begin
        if ((recent_q[index].filter_victim && (recent_q[index].filter_victim_line == line))
            || (recent_q[index].slc_dirty_victim && (recent_q[index].slc_victim_line == line))) begin
          retry = 1'b1;
        end
        if (recent_q[index].slc_pin
            && (recent_q[index].slc_pin_line[SlcSetWidth-1:0] == line[SlcSetWidth-1:0])) begin
          recent_pinned[recent_q[index].slc_pin_way] = 1'b1;
        end
        if (recent_q[index].victim_pin
            && (recent_q[index].slc_pin_line[SlcSetWidth-1:0] == line[SlcSetWidth-1:0])) begin
          recent_pinned[recent_q[index].victim_pin_way] = 1'b1;
        end
      end
    end
    if ((stage2_req_q.kind == LookupSlcDrop) || (stage2_req_q.kind == LookupSlcClean)) begin
      retry = 1'b0;
    end
  end

  // Class table
  logic          filter_used;
  coh_decision_t decision;

  slh_coh_table #(
      .Build(Build)
  ) u_coh_table (
      .op_i                (stage2_req_q.op),
      .requester_i         (stage2_req_q.requester),
      .shareable_i         (stage2_req_q.shareable),
      .full_line_i         (stage2_req_q.full_line),
      .superseded_i        (stage2_req_q.superseded),
      .filter_hit_i        (filter_hit),
      .filter_presence_i   (hit_presence),
      .filter_owner_valid_i(hit_owner_valid),
      .filter_owner_i      (hit_owner),
      .filter_used_o       (filter_used),
      .decision_o          (decision)
  );

  // Filter update
  logic          filter_consulted;
  logic          filter_update;
  logic          back_inval;
  cluster_mask_t new_presence;
  logic          new_owner_valid;
  cluster_t      new_owner;
  filter_way_t   filter_way;

  always_comb begin
    filter_consulted = 1'b0;
    filter_update    = 1'b0;
    filter_allocate  = 1'b0;
    new_presence     = decision.presence;
    new_owner_valid  = decision.owner_valid;
    new_owner        = decision.owner;

    unique case (stage2_req_q.kind)
      LookupAccess: begin
        filter_consulted = filter_used;
        filter_update    = decision.filter_write && (filter_hit || decision.filter_allocate);
        filter_allocate  = decision.filter_allocate;
      end
      LookupFilterRewrite: begin
        filter_consulted = Build == BuildHn;
        new_presence     = stage2_req_q.rewrite_presence;
        new_owner_valid  = stage2_req_q.rewrite_owner_valid;
        new_owner        = stage2_req_q.rewrite_owner;
        filter_allocate  = filter_consulted && !filter_hit && (new_presence != '0);
        filter_update    = filter_consulted && (filter_hit || filter_allocate);
      end
      default: ;
    endcase

    filter_way = filter_hit ? filter_hit_way : filter_victim_way;
    back_inval = filter_allocate && filter_set.ways[filter_victim_way].valid;

    filter_new = filter_set;
    if (filter_update) begin
      filter_new.ways[filter_way].valid       = new_presence != '0;
      filter_new.ways[filter_way].line        = line;
      filter_new.ways[filter_way].presence    = new_presence;
      filter_new.ways[filter_way].owner_valid = new_owner_valid && (new_presence != '0);
      filter_new.ways[filter_way].owner       = new_owner_valid ? new_owner : '0;
      if (back_inval) begin
        filter_new.next_victim = filter_victim_way + 1'b1;
      end
    end
  end

  // SLC way of the filter victim. Every filter line is compared with every SLC
  // tag while the victim is still being chosen, and the victim only selects a
  // row, so the compare stays off the victim choice. The fill choice in the
  // tag store does the same. A filter set lies inside one SLC set, so the tag
  // bits above the SLC set index decide.
  always_comb begin
    for (int unsigned filter_index = 0; filter_index < FilterWays; filter_index++) begin
      for (int unsigned slc_index = 0; slc_index < SlcWays; slc_index++) begin
        filter_line_in_slc[filter_index][slc_index] = filter_set.ways[filter_index].valid
            && slc_set.ways[slc_index].valid
            && (filter_set.ways[filter_index].line[LineAddrWidth-1:SlcSetWidth]
                == slc_set.ways[slc_index].line[LineAddrWidth-1:SlcSetWidth]);
      end
    end
  end

  assign victim_slc_ways = filter_line_in_slc[filter_victim_way];
  assign victim_slc_hit  = back_inval && (victim_slc_ways != '0);

  always_comb begin
    victim_slc_way = '0;
    for (int way = SlcWays - 1; way >= 0; way--) begin
      if (victim_slc_ways[way]) begin
        victim_slc_way = slc_way_t'(way);
      end
    end
  end

  // A retried lookup leaves its sets as they were
  assign filter_write = stage2_valid_q && !retry && filter_update;
  assign filter_leave = retry ? filter_set : filter_new;

  // SLC update
  slc_plan_e slc_plan;
  logic      slc_fill;
  logic      slc_pin;
  logic      slc_victim;
  logic      slc_touch;
  logic      dram_read;
  slc_way_t  slc_way;

  logic      named_drop;
  logic      named_dirty;
  logic      owner_snooped;

  assign named_drop = (stage2_req_q.kind == LookupSlcDrop) ||
      ((stage2_req_q.kind == LookupFilterRewrite) && stage2_req_q.rewrite_drop);
  assign named_dirty = (stage2_req_q.kind == LookupFilterRewrite) && stage2_req_q.rewrite_dirty;

  // A read whose round snoops the owner fills with the owner's line, and one
  // that holds a passed line fills with that line. DRAM may lack either, so
  // such a fill is allocated dirty.
  assign owner_snooped = filter_hit && hit_owner_valid && decision.snoop_targets[hit_owner];

  always_comb begin
    slc_plan = SlcPlanNone;
    unique case (stage2_req_q.kind)
      LookupAccess: slc_plan = decision.slc_plan;
      LookupSlcDrop: slc_plan = SlcPlanInvalidate;
      LookupFilterRewrite:
      slc_plan = stage2_req_q.rewrite_drop ? SlcPlanInvalidate :
          stage2_req_q.rewrite_dirty ? SlcPlanSnoopData : SlcPlanNone;
      LookupSlcClean: slc_plan = SlcPlanClean;
      LookupSlcDirty: slc_plan = SlcPlanSnoopData;
      default: ;
    endcase

    // The way-addressed kinds name their way, the others look the line up
    if (named_drop || named_dirty || (stage2_req_q.kind == LookupSlcClean)) begin
      slc_way  = stage2_req_q.slc_way;
      slc_fill = 1'b0;
    end else begin
      slc_way = slc_hit ? slc_hit_way : slc_fill_way;
      slc_fill = !slc_hit && slc_fill_found && (stage2_req_q.kind == LookupAccess)
          && ((slc_plan == SlcPlanRead) || (slc_plan == SlcPlanWrite)
              || (slc_plan == SlcPlanSnoopData));
    end

    slc_pin = ((stage2_req_q.kind == LookupAccess) || (stage2_req_q.kind == LookupSlcDirty))
        && ((slc_hit && (slc_plan != SlcPlanNone)) || slc_fill);
    slc_victim = slc_fill && slc_set.ways[slc_fill_way].valid;
    // A partial write that finds no way still reads its line, because the
    // write queue takes whole lines only
    dram_read  = (stage2_req_q.kind == LookupAccess) && decision.data_needed && !slc_hit
        && ((slc_plan == SlcPlanRead) || (slc_plan == SlcPlanWrite) || slc_fill);
    slc_touch = slc_fill || named_drop || named_dirty
        || (stage2_req_q.kind == LookupSlcClean)
        || (slc_hit && (slc_plan != SlcPlanNone) && (slc_plan != SlcPlanRead));

    slc_new = slc_set;
    unique case (slc_plan)
      SlcPlanWrite, SlcPlanSnoopData: begin
        if (slc_hit || named_dirty) begin
          slc_new.ways[slc_way].dirty = 1'b1;
        end
      end
      SlcPlanClean: begin
        if (slc_hit || (stage2_req_q.kind == LookupSlcClean)) begin
          slc_new.ways[slc_way].dirty = 1'b0;
        end
      end
      SlcPlanInvalidate: begin
        if (slc_hit || named_drop) begin
          slc_new.ways[slc_way].valid = 1'b0;
          slc_new.ways[slc_way].dirty = 1'b0;
        end
      end
      default: ;
    endcase

    if (slc_fill) begin
      slc_new.ways[slc_way].valid = 1'b1;
      slc_new.ways[slc_way].dirty = (slc_plan != SlcPlanRead) || owner_snooped ||
          stage2_req_q.passed_line;
      slc_new.ways[slc_way].line  = line;
      if (slc_victim) begin
        slc_new.next_victim = slc_way + 1'b1;
      end
    end
  end

  assign slc_write = stage2_valid_q && !retry && slc_touch;
  // A walk in stage 2 hands its set on untouched, because a lookup right
  // behind it takes the stage-2 image of the same set
  assign slc_leave = (retry || walk_stage2_q) ? slc_set : slc_new;

  // Response
  always_comb begin
    rsp_d       = '0;
    rsp_d.kind  = stage2_req_q.kind;
    rsp_d.entry = stage2_req_q.entry;
    rsp_d.line  = line;
    rsp_d.retry = retry;

    if (!retry) begin
      rsp_d.filter_used        = filter_consulted;
      rsp_d.filter_hit         = filter_consulted && filter_hit;
      rsp_d.filter_presence    = rsp_d.filter_hit ? hit_presence : '0;
      rsp_d.filter_owner_valid = rsp_d.filter_hit && hit_owner_valid;
      rsp_d.filter_owner       = rsp_d.filter_owner_valid ? hit_owner : '0;

      if (stage2_req_q.kind == LookupAccess) begin
        rsp_d.requester_lost     = decision.requester_lost;
        rsp_d.grant_valid        = decision.grant_valid;
        rsp_d.grant_state        = decision.grant_state;
        rsp_d.snoop_valid        = decision.snoop_valid;
        rsp_d.snoop_opcode       = decision.snoop_opcode;
        rsp_d.snoop_targets      = decision.snoop_targets;
        rsp_d.snoop_dirty_to_slc = decision.snoop_dirty_to_slc;
      end

      rsp_d.back_inval_valid   = back_inval;
      rsp_d.back_inval_line    = back_inval ? filter_set.ways[filter_victim_way].line : '0;
      rsp_d.back_inval_targets = back_inval ? filter_set.ways[filter_victim_way].presence : '0;
      rsp_d.back_inval_slc_hit = victim_slc_hit;
      rsp_d.back_inval_slc_way = victim_slc_hit ? victim_slc_way : '0;

      rsp_d.slc_hit            = slc_hit;
      rsp_d.slc_dirty          = slc_hit && slc_set.ways[slc_hit_way].dirty;
      rsp_d.slc_fill           = slc_fill;
      rsp_d.slc_way            = slc_way;
      rsp_d.slc_pin            = slc_pin;
      rsp_d.slc_victim_valid   = slc_victim;
      rsp_d.slc_victim_line    = slc_victim ? slc_set.ways[slc_way].line : '0;
      rsp_d.slc_victim_dirty   = slc_victim && slc_set.ways[slc_way].dirty;
      rsp_d.dram_read          = dram_read;
    end
  end

  always_comb begin
    recent_d                    = '0;
    recent_d.valid              = stage2_valid_q && !retry;
    recent_d.filter_victim      = rsp_d.back_inval_valid;
    recent_d.filter_victim_line = rsp_d.back_inval_line;
    recent_d.slc_dirty_victim   = rsp_d.slc_victim_dirty;
    recent_d.slc_victim_line    = rsp_d.slc_victim_line;
    recent_d.slc_pin            = rsp_d.slc_pin;
    recent_d.slc_pin_line       = line;
    recent_d.slc_pin_way        = slc_way;
    recent_d.victim_pin         = rsp_d.back_inval_slc_hit;
    recent_d.victim_pin_way     = rsp_d.back_inval_slc_way;
  end

  // Checks
`ifdef SLH_ASSERTS_ON
  function automatic logic filter_lines_unique(filter_entry_t [FilterWays-1:0] ways);
    for (int unsigned first = 0; first < FilterWays; first++) begin
      for (int unsigned second = first + 1; second < FilterWays; second++) begin
        if (ways[first].valid && ways[second].valid
            && (ways[first].line == ways[second].line)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic slc_lines_unique(slc_tag_t [SlcWays-1:0] ways);
    for (int unsigned first = 0; first < SlcWays; first++) begin
      for (int unsigned second = first + 1; second < SlcWays; second++) begin
        if (ways[first].valid && ways[second].valid
            && (ways[first].line == ways[second].line)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic slc_way_mask_t slc_ways_holding(slc_tag_t [SlcWays-1:0] ways,
                                                     line_addr_t held_line);
    slc_way_mask_t holding;
    for (int unsigned way = 0; way < SlcWays; way++) begin
      holding[way] = ways[way].valid && (ways[way].line == held_line);
    end
    return holding;
  endfunction

  function automatic logic filter_owners_present(filter_entry_t [FilterWays-1:0] ways);
    for (int unsigned way = 0; way < FilterWays; way++) begin
      if (ways[way].valid && ways[way].owner_valid && !ways[way].presence[ways[way].owner]) begin
        return 1'b0;
      end
      if (ways[way].valid && (ways[way].presence == '0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction


  logic check_fill;
  logic check_best_effort_fill;
  logic check_clean;
  logic check_drop;
  logic slc_named_line;
  logic rsp_named_way;

  assign check_fill             = stage2_valid_q && slc_fill;
  assign check_best_effort_fill = check_fill && !stage2_req_q.time_critical;
  assign check_clean            = stage2_valid_q && (stage2_req_q.kind == LookupSlcClean);
  assign check_drop             = stage2_valid_q && !retry && (named_drop || named_dirty);
  assign slc_named_line         = slc_set.ways[slc_way].line == line;
  assign rsp_named_way          = (rsp_o.kind == LookupSlcDrop) || (rsp_o.kind == LookupSlcClean);

  // Read fills, and whether their round snoops the owner
  logic check_read_fill;
  logic rsp_owner_snooped;

  assign check_read_fill   = check_fill && !retry && (slc_plan == SlcPlanRead);
  assign rsp_owner_snooped = rsp_d.filter_owner_valid && rsp_d.snoop_targets[rsp_d.filter_owner];

  // SLC ways holding the filter victim line, by a plain compare of whole lines
  logic          check_back_inval;
  slc_way_mask_t victim_held;
  slc_way_mask_t victim_way_named;

  assign check_back_inval = stage2_valid_q && !retry && back_inval;
  assign victim_held      = slc_ways_holding(slc_set.ways, filter_set.ways[filter_victim_way].line);
  assign victim_way_named = victim_slc_hit ? slc_way_mask_t'(1) << victim_slc_way : '0;

`endif

  `SLH_ASSERT_INIT(recent_depth, RecentDepth >= 2)
  `SLH_ASSERT_INIT(filter_set_inside_slc_set, (Build != BuildHn) || (FilterSetWidth >= SlcSetWidth))
  `SLH_ASSERT(ready_after_init, req_ready_o |-> init_done_o)
  `SLH_ASSERT(one_read_per_cycle, !(accept && walk_accept))
  `SLH_ASSERT(walk_apart_from_lookups, !(walk_stage2_q && stage2_valid_q))
  `SLH_ASSERT(init_stays_done, init_done_o |=> init_done_o)
  `SLH_ASSERT(filter_write_unique, filter_write |-> filter_lines_unique(filter_new.ways))
  `SLH_ASSERT(filter_write_owner_present, filter_write |-> filter_owners_present(filter_new.ways))
  `SLH_ASSERT(slc_write_unique, slc_write |-> slc_lines_unique(slc_new.ways))
  `SLH_ASSERT(filter_victim_exists, (stage2_valid_q && filter_allocate) |-> filter_victim_found)
  `SLH_ASSERT(filter_allocates_on_miss, (stage2_valid_q && filter_allocate) |-> !filter_hit)
  `SLH_ASSERT(slc_fill_not_pinned, check_fill |-> !slc_pinned[slc_way])
  `SLH_ASSERT(slc_fill_in_region, check_fill |-> stage2_req_q.way_mask[slc_way])
  `SLH_ASSERT(slc_fill_allowed, check_fill |-> slc_allowed[slc_way])
  `SLH_ASSERT(slc_locked_not_best_effort_victim, check_best_effort_fill |-> !locked_ways_i[slc_way])
  `SLH_ASSERT(read_fill_dirty_when_newer,
              check_read_fill |-> slc_new.ways[slc_way].dirty ==
                  (rsp_owner_snooped || stage2_req_q.passed_line))
  `SLH_COVER(read_fill_dirty, check_read_fill && slc_new.ways[slc_way].dirty)
  `SLH_ASSERT(slc_fill_spares_filter_victim, (check_fill && back_inval) |-> !victim_held[slc_way])
  `SLH_ASSERT(filter_victim_slc_way_found, check_back_inval |-> victim_held == victim_way_named)
  `SLH_ASSERT(slc_cleaned_way_holds_line,
              check_clean |-> slc_set.ways[slc_way].valid && slc_named_line)
  `SLH_ASSERT(slc_dropped_way_holds_line,
              check_drop |-> !slc_set.ways[slc_way].valid || slc_named_line)
  `SLH_ASSERT(no_retry_for_named_way, (rsp_valid_o && rsp_o.retry) |-> !rsp_named_way)
  `SLH_ASSERT(snoop_targets_known, (rsp_valid_o && rsp_o.snoop_valid) |-> rsp_o.snoop_targets != '0)
  `SLH_ASSERT_KNOWN(rsp_valid_known, rsp_valid_o)
  `SLH_ASSERT_KNOWN(rsp_known, rsp_valid_o ? rsp_o : '0)
  `SLH_ASSERT_KNOWN(req_valid_known, req_valid_i)
  `SLH_ASSERT_KNOWN(req_known, req_valid_i ? req_i : '0)

endmodule
