// Coherence decision of one access, from its class and the filter entry
//
// The table gives the snoop round, the grant where it is known at lookup, the
// filter entry after the transaction and the SLC work. Accesses to private
// regions, non-snoopable accesses and every access of the pool build leave
// the filter alone and never snoop.
`include "slh_assert.svh"

module slh_coh_table
  import slh_pkg::*;
  import slh_core_pkg::*;
#(
    parameter build_e Build = BuildHn
) (
    input op_e           op_i,
    input requester_t    requester_i,
    input logic          shareable_i,
    input logic          full_line_i,
    input logic          superseded_i,
    input logic          filter_hit_i,
    input cluster_mask_t filter_presence_i,
    input logic          filter_owner_valid_i,
    input cluster_t      filter_owner_i,

    output logic          filter_used_o,
    output coh_decision_t decision_o
);

  logic          snoopable_class;
  logic          filter_used;
  cluster_mask_t requester_mask;
  cluster_mask_t presence;
  cluster_mask_t owner_mask;
  cluster_mask_t others;
  cluster_mask_t other_owner;
  logic          requester_present;
  logic          requester_owner;

  always_comb begin
    unique case (op_i)
      OpReadShared, OpReadUnique, OpCleanUnique, OpMakeUnique, OpWriteBackFull,
      OpWriteCleanFull, OpEvict, OpCleanShared, OpCleanInvalid, OpMakeInvalid,
      OpCleanOuter, OpCleanPhysical, OpIoRead, OpIoWrite:
      snoopable_class = 1'b1;
      default: snoopable_class = 1'b0;
    endcase
  end

  assign filter_used   = (Build == BuildHn) && shareable_i && snoopable_class;
  assign filter_used_o = filter_used;

  // Views of the entry
  always_comb begin
    requester_mask = '0;
    if (32'(requester_i) < NumClusters) begin
      requester_mask[requester_i[$bits(cluster_t)-1:0]] = 1'b1;
    end
  end

  assign presence = (filter_used && filter_hit_i) ? filter_presence_i : '0;
  assign owner_mask        = (filter_used && filter_hit_i && filter_owner_valid_i)
                           ? cluster_mask_t'(1) << filter_owner_i : '0;
  assign others = presence & ~requester_mask;
  assign other_owner = owner_mask & ~requester_mask;
  assign requester_present = (presence & requester_mask) != '0;
  assign requester_owner = (owner_mask & requester_mask) != '0;

  always_comb begin
    decision_o              = '0;
    decision_o.grant_state  = StateI;
    decision_o.snoop_opcode = SnpShared;
    decision_o.presence     = presence;
    decision_o.owner_valid  = owner_mask != '0;
    decision_o.owner        = filter_owner_i;
    decision_o.slc_plan     = SlcPlanNone;

    unique case (op_i)
      OpReadShared: begin
        decision_o.data_needed = 1'b1;
        decision_o.slc_plan    = SlcPlanRead;
        decision_o.grant_valid = 1'b1;
        decision_o.grant_state = StateUC;
        if (filter_used) begin
          decision_o.snoop_valid     = other_owner != '0;
          decision_o.snoop_opcode    = SnpShared;
          decision_o.snoop_targets   = other_owner;
          decision_o.filter_write    = 1'b1;
          decision_o.filter_allocate = !filter_hit_i;
          decision_o.presence        = presence | requester_mask;
          if (others != '0) begin
            decision_o.grant_state = StateSC;
          end else begin
            decision_o.owner_valid = 1'b1;
            decision_o.owner       = requester_i[$bits(cluster_t)-1:0];
          end
        end
      end

      OpReadUnique, OpCleanUnique, OpMakeUnique: begin
        if (filter_used) begin
          decision_o.snoop_valid     = others != '0;
          decision_o.snoop_targets   = others;
          decision_o.filter_write    = 1'b1;
          decision_o.filter_allocate = !filter_hit_i;
          decision_o.presence        = requester_mask;
          decision_o.owner_valid     = 1'b1;
          decision_o.owner           = requester_i[$bits(cluster_t)-1:0];
        end
        decision_o.requester_lost = filter_used && (op_i == OpCleanUnique) && !requester_present;

        if ((op_i == OpReadUnique) || decision_o.requester_lost) begin
          decision_o.snoop_opcode = SnpUnique;
          decision_o.data_needed  = 1'b1;
          decision_o.slc_plan     = SlcPlanRead;
          decision_o.grant_valid  = others == '0;
          decision_o.grant_state  = StateUC;
        end else begin
          // A CleanUnique outside the filter grants UD, because we cannot tell
          // SD from SC there, and a clean line held as UD only costs a write.
          decision_o.snoop_opcode       = SnpCleanInvalid;
          decision_o.snoop_dirty_to_slc = other_owner != '0;
          decision_o.slc_plan           = (other_owner != '0) ? SlcPlanSnoopData : SlcPlanNone;
          decision_o.grant_valid        = 1'b1;
          if (op_i == OpMakeUnique) begin
            decision_o.grant_state = StateUCE;
          end else if (requester_owner || !filter_used) begin
            decision_o.grant_state = StateUD;
          end else begin
            decision_o.grant_state = StateUC;
          end
        end
      end

      OpWriteBackFull, OpEvict: begin
        decision_o.grant_valid = 1'b1;
        decision_o.grant_state = StateI;
        if (!superseded_i) begin
          decision_o.slc_plan = (op_i == OpWriteBackFull) ? SlcPlanWrite : SlcPlanNone;
          if (filter_used && filter_hit_i) begin
            decision_o.filter_write = 1'b1;
            decision_o.presence     = presence & ~requester_mask;
            decision_o.owner_valid  = (owner_mask != '0) && !requester_owner;
          end
        end
      end

      OpWriteCleanFull: begin
        decision_o.grant_valid = 1'b1;
        if (superseded_i) begin
          decision_o.grant_state = StateI;
        end else begin
          decision_o.slc_plan = SlcPlanWrite;
          if (filter_used && !requester_present) begin
            // A back-invalidation took the copy after the line left the port
            decision_o.grant_state = StateI;
          end else begin
            decision_o.grant_state = (others != '0) ? StateSC : StateUC;
          end
        end
      end

      OpCleanShared, OpCleanOuter, OpCleanPhysical: begin
        decision_o.slc_plan = (op_i == OpCleanPhysical) ? SlcPlanClean
                            : (other_owner != '0) ? SlcPlanSnoopData : SlcPlanNone;
        if (filter_used) begin
          decision_o.snoop_valid        = other_owner != '0;
          decision_o.snoop_opcode       = SnpCleanInvalid;
          decision_o.snoop_targets      = other_owner;
          decision_o.snoop_dirty_to_slc = other_owner != '0;
          decision_o.filter_write       = filter_hit_i;
          decision_o.presence           = presence & ~other_owner;
          decision_o.owner_valid        = 1'b0;
        end
      end

      OpCleanInvalid, OpMakeInvalid: begin
        if (filter_used) begin
          decision_o.snoop_valid   = others != '0;
          decision_o.snoop_opcode  = SnpCleanInvalid;
          decision_o.snoop_targets = others;
          decision_o.filter_write  = filter_hit_i;
          decision_o.presence      = '0;
          decision_o.owner_valid   = 1'b0;
          if (op_i == OpCleanInvalid) begin
            decision_o.snoop_dirty_to_slc = other_owner != '0;
            decision_o.slc_plan = (other_owner != '0) ? SlcPlanSnoopData : SlcPlanNone;
          end
        end
      end

      OpIoRead, OpNsRead: begin
        decision_o.data_needed = 1'b1;
        decision_o.slc_plan    = SlcPlanRead;
        if (filter_used) begin
          decision_o.snoop_valid   = owner_mask != '0;
          decision_o.snoop_opcode  = SnpShared;
          decision_o.snoop_targets = owner_mask;
        end
      end

      // Dirty snoop data of a full write is dropped, and that of a partial one
      // is merged under the strobes.
      OpIoWrite, OpNsWrite: begin
        decision_o.data_needed = !full_line_i;
        decision_o.slc_plan    = SlcPlanWrite;
        if (filter_used) begin
          decision_o.snoop_valid        = presence != '0;
          decision_o.snoop_opcode       = SnpCleanInvalid;
          decision_o.snoop_targets      = presence;
          decision_o.snoop_dirty_to_slc = !full_line_i && (owner_mask != '0);
          decision_o.filter_write       = filter_hit_i;
          decision_o.presence           = '0;
          decision_o.owner_valid        = 1'b0;
        end
      end

      OpSlcClean: decision_o.slc_plan = SlcPlanClean;

      OpSlcCleanInval: decision_o.slc_plan = SlcPlanInvalidate;

      default: ;
    endcase

    if (!decision_o.owner_valid) begin
      decision_o.owner = '0;
    end
  end

  // Checks
  `SLH_ASSERT_INIT(cluster_bits_fit, $bits(cluster_t) <= RequesterIdWidth)

endmodule
