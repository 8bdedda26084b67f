// Snoop filter array and its victim choice
//
// Each row holds one set of eight entries plus the set's replacement pointer.
// Only the tag bits are stored, and the lines are rebuilt from the set index
// on the way out. A victim is the first invalid way, else the next way from
// the pointer whose line has no entry waiting for it in the tracker.
`include "slh_assert.svh"

module slh_filter
  import slh_pkg::*;
  import slh_core_pkg::*;
#(
    parameter int unsigned FilterEntries = 4096,
    localparam int unsigned Sets = filter_sets(FilterEntries),
    localparam int unsigned SetWidth = $clog2(Sets)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic init_done_o,

    // Stage 0
    input logic                read_i,
    input logic [SetWidth-1:0] read_set_i,

    // Stage 2
    output filter_set_t                set_o,
    input  logic                       write_i,
    input  logic        [SetWidth-1:0] write_set_i,
    input  filter_set_t                write_data_i,

    // Victim choice on set_o
    input  logic        [NumEntries-1:0] waiting_i,
    input  line_addr_t  [NumEntries-1:0] entry_line_i,
    output logic                         victim_found_o,
    output filter_way_t                  victim_way_o
);

  localparam int unsigned TagWidth = LineAddrWidth - SetWidth;
  localparam int unsigned OwnerWidth = $bits(cluster_t);
  localparam int unsigned WayWidth = 1 + TagWidth + NumClusters + 1 + OwnerWidth;
  localparam int unsigned RowWidth = FilterWays * WayWidth + FilterWayWidth;

  typedef struct packed {
    logic                valid;
    logic [TagWidth-1:0] tag;
    cluster_mask_t       presence;
    logic                owner_valid;
    cluster_t            owner;
  } stored_entry_t;

  typedef struct packed {
    stored_entry_t [FilterWays-1:0] ways;
    filter_way_t                    next_victim;
  } stored_set_t;

  stored_set_t                read_row;
  stored_set_t                write_row;
  logic        [SetWidth-1:0] read_row_set;
  logic        [RowWidth-1:0] read_row_bits;

  // Row packing
  always_comb begin
    write_row.next_victim = write_data_i.next_victim;
    for (int unsigned way = 0; way < FilterWays; way++) begin
      write_row.ways[way].valid       = write_data_i.ways[way].valid;
      write_row.ways[way].tag         = write_data_i.ways[way].line[LineAddrWidth-1:SetWidth];
      write_row.ways[way].presence    = write_data_i.ways[way].presence;
      write_row.ways[way].owner_valid = write_data_i.ways[way].owner_valid;
      write_row.ways[way].owner       = write_data_i.ways[way].owner;
    end
  end

  assign read_row = stored_set_t'(read_row_bits);

  always_comb begin
    set_o.next_victim = read_row.next_victim;
    for (int unsigned way = 0; way < FilterWays; way++) begin
      set_o.ways[way].valid       = read_row.ways[way].valid;
      set_o.ways[way].line        = {read_row.ways[way].tag, read_row_set};
      set_o.ways[way].presence    = read_row.ways[way].presence;
      set_o.ways[way].owner_valid = read_row.ways[way].owner_valid;
      set_o.ways[way].owner       = read_row.ways[way].owner;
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

  // Ways whose line has a waiting entry
  logic [FilterWays-1:0] way_waiting;
  logic [FilterWays-1:0] way_invalid;

  always_comb begin
    for (int unsigned way = 0; way < FilterWays; way++) begin
      way_invalid[way] = !set_o.ways[way].valid;
      way_waiting[way] = 1'b0;
      for (int unsigned entry = 0; entry < NumEntries; entry++) begin
        if (waiting_i[entry] && (entry_line_i[entry] == set_o.ways[way].line)) begin
          way_waiting[way] = 1'b1;
        end
      end
    end
  end

  // Victim choice
  always_comb begin
    filter_way_t way;
    victim_found_o = 1'b0;
    victim_way_o   = set_o.next_victim;

    for (int step = FilterWays - 1; step >= 0; step--) begin
      way = set_o.next_victim + filter_way_t'(step);
      if (!way_waiting[way]) begin
        victim_found_o = 1'b1;
        victim_way_o   = way;
      end
    end

    for (int way_index = FilterWays - 1; way_index >= 0; way_index--) begin
      if (way_invalid[way_index]) begin
        victim_found_o = 1'b1;
        victim_way_o   = filter_way_t'(way_index);
      end
    end
  end

  // Checks
  `SLH_ASSERT_INIT(filter_size,
                   (FilterEntries == FilterEntriesFull) || (FilterEntries == FilterEntriesSmall))

endmodule
