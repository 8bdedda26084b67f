// Maintenance engine commands and sizes
package slh_maint_pkg;

  import slh_pkg::*;

  typedef enum logic [2:0] {
    MaintCleanPoc          = 3'd0,
    MaintCleanPhysical     = 3'd1,
    MaintCleanInvalid      = 3'd2,
    MaintInvalidate        = 3'd3,
    MaintSlcCleanRegion    = 3'd4,
    MaintSlcCleanInvRegion = 3'd5,
    MaintSlcCleanWays      = 3'd6,
    MaintSlcCleanInvWays   = 3'd7
  } maint_op_e;

  // Command as programmed in the window
  typedef struct packed {
    maint_op_e     op;
    region_index_t region;
    slc_way_mask_t way_mask;
    line_addr_t    first;
    line_addr_t    last;
  } maint_cmd_t;

  function automatic logic is_walk(maint_op_e op);
    return op >= MaintSlcCleanRegion;
  endfunction

  function automatic logic walks_region(maint_op_e op);
    return (op == MaintSlcCleanRegion) || (op == MaintSlcCleanInvRegion);
  endfunction

  // SLC clean queues dirty lines only, clean and invalidate every valid one
  function automatic logic invalidates_slc(maint_op_e op);
    return (op == MaintSlcCleanInvRegion) || (op == MaintSlcCleanInvWays);
  endfunction

  function automatic op_e line_op(maint_op_e op);
    unique case (op)
      MaintCleanPoc: return OpCleanShared;
      MaintCleanPhysical: return OpCleanPhysical;
      MaintCleanInvalid: return OpCleanInvalid;
      MaintInvalidate: return OpMakeInvalid;
      MaintSlcCleanRegion, MaintSlcCleanWays: return OpSlcClean;
      default: return OpSlcCleanInval;
    endcase
  endfunction

  // One row for every tracker entry the engine can hold, and one for the
  // head it offers
  function automatic int unsigned maint_rows(build_e build);
    entry_mask_t usable;
    int unsigned rows;
    usable = reserved_entries(build, requester_t'(MaintRequester)) | pool_entries(build);
    rows   = 1;
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      rows += 32'(usable[entry]);
    end
    return rows;
  endfunction

endpackage
