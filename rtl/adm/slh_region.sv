// Region lookup stage between the scheduler and the tracker
//
// Each admitted record is compared against the 16 programmed regions in one
// registered stage. The lowest enabled region whose range holds the line wins
// and lends its attributes. A miss, or a requester outside the host mask, is
// still passed on with hit or host_ok low, and the tracker answers it with an
// error and no side effect.
module slh_region
  import slh_pkg::*;
  import slh_adm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic   sched_valid_i,
    input sched_t sched_i,

    input region_cfg_t [NumRegions-1:0] regions_i,

    output logic adm_valid_o,
    output adm_t adm_o
);

  `include "slh_assert.svh"

  localparam int unsigned GranuleShift = RegionGranuleWidth - LineOffsetWidth;

  // Range compare
  region_addr_t                     granule;
  logic            [NumRegions-1:0] match;
  requester_mask_t                  requester_bit;

  assign granule = region_addr_t'(sched_i.req.line >> GranuleShift);

  always_comb begin
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      requester_bit[r] = sched_i.requester == requester_t'(r);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumRegions; i++) begin
      match[i] = regions_i[i].enable
               && (granule >= regions_i[i].base)
               && (granule <= regions_i[i].limit);
    end
  end

  // Lowest index wins
  region_attr_t attr;

  always_comb begin
    attr = '0;
    for (int i = NumRegions - 1; i >= 0; i--) begin
      if (match[i]) begin
        attr.hit           = 1'b1;
        attr.host_ok       = (regions_i[i].host_mask & requester_bit) != '0;
        attr.index         = region_index_t'(i);
        attr.shareable     = regions_i[i].shareable;
        attr.time_critical = regions_i[i].time_critical;
        attr.way_mask      = regions_i[i].way_mask;
      end
    end
  end

  // Output register
  logic adm_valid_q;
  adm_t adm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_valid_q <= 1'b0;
    end else begin
      adm_valid_q <= sched_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sched_valid_i) begin
      adm_q.entry          <= sched_i.entry;
      adm_q.requester      <= sched_i.requester;
      adm_q.req            <= sched_i.req;
      adm_q.region         <= attr;
      adm_q.eligible_stamp <= sched_i.eligible_stamp;
      adm_q.reclaimed      <= sched_i.reclaimed;
    end
  end

  assign adm_valid_o = adm_valid_q;
  assign adm_o       = adm_q;

  // Checks
  `SLH_ASSERT_KNOWN(sched_valid_known, sched_valid_i)
  `SLH_ASSERT_KNOWN(record_known, sched_valid_i ? sched_i : '0)
  `SLH_ASSERT(requester_exists, sched_valid_i |-> 32'(sched_i.requester) < NumRequesters)
  `SLH_ASSERT(host_only_on_hit, adm_valid_o && adm_o.region.host_ok |-> adm_o.region.hit)

endmodule
