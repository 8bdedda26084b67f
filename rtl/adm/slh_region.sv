// Region lookup of every requester's head, ahead of eligibility
//
// We compare the head request of each requester against the 16 programmed
// regions in every cycle and register the result, so the scheduler knows the
// class of each head when the slot starts. The lowest enabled region whose
// range holds the line wins. A miss, or a requester outside the host mask, is
// passed on with hit or host_ok low, and the tracker answers it with an error.
module slh_region
  import slh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     [NumRequesters-1:0] head_valid_i,
    input adm_req_t [NumRequesters-1:0] head_req_i,
    input logic     [NumRequesters-1:0] head_pop_i,

    input region_cfg_t [NumRegions-1:0] regions_i,

    output logic         [NumRequesters-1:0] head_known_o,
    output region_attr_t [NumRequesters-1:0] head_region_o
);

  `include "slh_assert.svh"

  localparam int unsigned GranuleShift = RegionGranuleWidth - LineOffsetWidth;

  function automatic region_attr_t lookup(line_addr_t line, region_cfg_t [NumRegions-1:0] regions,
                                          requester_mask_t requester_bit);
    region_addr_t granule;
    region_attr_t attr;
    granule = region_addr_t'(line >> GranuleShift);
    attr    = '0;
    for (int i = NumRegions - 1; i >= 0; i--) begin
      if (regions[i].enable && (granule >= regions[i].base) && (granule <= regions[i].limit)) begin
        attr.hit           = 1'b1;
        attr.host_ok       = (regions[i].host_mask & requester_bit) != '0;
        attr.index         = region_index_t'(i);
        attr.shareable     = regions[i].shareable;
        attr.time_critical = regions[i].time_critical;
        attr.way_mask      = regions[i].way_mask;
      end
    end
    return attr;
  endfunction

  // Range compare per head
  region_attr_t [NumRequesters-1:0] head_attr;

  always_comb begin
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      head_attr[r] = lookup(head_req_i[r].line, regions_i, requester_mask_t'(1) << r);
    end
  end

  // Result register
  // A popped head is replaced in the next cycle, so its result is never
  // marked known for the head that follows.
  logic         [NumRequesters-1:0] known_q;
  region_attr_t [NumRequesters-1:0] attr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
    end else begin
      known_q <= head_valid_i & ~head_pop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      if (head_valid_i[r]) begin
        attr_q[r] <= head_attr[r];
      end
    end
  end

  assign head_known_o  = known_q;
  assign head_region_o = attr_q;

  // Checks
  `SLH_ASSERT_KNOWN(head_valid_known, head_valid_i)
  `SLH_ASSERT_KNOWN(head_pop_known, head_pop_i)
  `SLH_ASSERT(pop_only_known, (head_pop_i & ~known_q) == '0)
  `SLH_ASSERT(known_follows_valid, (known_q & ~head_valid_i) == '0)

  for (genvar r = 0; r < NumRequesters; r++) begin : gen_head_checks
    `SLH_ASSERT_KNOWN(line_known, head_valid_i[r] ? head_req_i[r].line : '0)
    `SLH_ASSERT(host_only_on_hit, known_q[r] && head_region_o[r].host_ok |-> head_region_o[r].hit)
  end

endmodule
