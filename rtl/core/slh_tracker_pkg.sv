// Transaction classes and line masks used inside the tracker
package slh_tracker_pkg;

  import slh_pkg::*;

  function automatic logic is_read(op_e op, logic lost);
    return (op == OpReadShared) || (op == OpReadUnique) || (op == OpIoRead) ||
        (op == OpNsRead) || ((op == OpCleanUnique) && lost);
  endfunction

  function automatic logic is_io_write(op_e op);
    return (op == OpIoWrite) || (op == OpNsWrite);
  endfunction

  function automatic logic is_write_back(op_e op);
    return (op == OpWriteBackFull) || (op == OpWriteCleanFull);
  endfunction

  function automatic logic is_slc_clean(op_e op);
    return (op == OpSlcClean) || (op == OpSlcCleanInval);
  endfunction

  // Reads the SLC line when it is dirty there, to copy it to DRAM
  function automatic logic reads_slc(op_e op, logic lost, logic slc_dirty);
    return is_read(op, lost) || (((op == OpCleanPhysical) || is_slc_clean(op)) && slc_dirty);
  endfunction

  function automatic logic takes_buffer(op_e op);
    return is_io_write(op) || is_write_back(op);
  endfunction

  // Only clusters acknowledge, and only these four classes
  function automatic logic takes_compack(build_e build, op_e op, requester_t requester);
    return (build == BuildHn) && (32'(requester) < NumClusters) &&
        ((op == OpReadShared) || (op == OpReadUnique) || (op == OpCleanUnique) ||
         (op == OpMakeUnique));
  endfunction

  function automatic line_t byte_mask(line_strb_t strb);
    line_t mask;
    for (int b = 0; b < LineBytes; b++) begin
      mask[8*b+:8] = {8{strb[b]}};
    end
    return mask;
  endfunction

  function automatic line_t beat_mask(logic [BeatsPerLine-1:0] beats);
    line_t mask;
    for (int b = 0; b < BeatsPerLine; b++) begin
      mask[BeatWidth*b+:BeatWidth] = {BeatWidth{beats[b]}};
    end
    return mask;
  endfunction

endpackage
