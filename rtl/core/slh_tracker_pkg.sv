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

  localparam int unsigned BestEffortTurnShift = $clog2(BestEffortTurn);

  // Figures of the latency terms, in cycles, for the snoop and CompAck
  // contracts in force and the urgent contenders of the region table
  localparam int unsigned LookupCycles = 3;
  localparam int unsigned DramReadCycles = 46;
  localparam int unsigned SlcReadCycles = 4;
  localparam int unsigned ResponseCycles = 2;
  localparam int unsigned CompAckPathCycles = 4;
  localparam int unsigned BufferReadCycles = 1;
  localparam int unsigned SnoopWriteCycles = 5;

  // Costs of one grant ahead. A lookup takes two cycles because the set
  // write-back buffer drains only in cycles without a read.
  localparam int unsigned LookupGrantCycles = 2;
  localparam int unsigned DramGrantCycles = 2;

  // The write queue frees its oldest line within a DRAM read of the same line
  // (46), the AW and the write response (40), and each later one within its
  // AW and four W beats
  localparam int unsigned RoomFirstCycles = 87;
  localparam int unsigned RoomNextCycles = 5;

  localparam int unsigned TermWidth = 14;

  typedef logic [TermWidth-1:0] term_t;

  typedef struct packed {
    term_t service;
    term_t service_write;
    term_t hold;
    term_t maint_hold;
  } class_terms_t;

  typedef struct packed {
    class_terms_t urgent;
    class_terms_t relaxed;
    term_t        back_inval;
  } term_limits_t;

  function automatic int unsigned longer(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic int unsigned snoop_round_cycles(logic [7:0] snoop_timeout);
    return 32'(snoop_timeout) + 8;
  endfunction

  // Grants ahead of an urgent request with this many other urgent requesters
  function automatic int unsigned urgent_grants(int unsigned others);
    return others + 1 + (others >> BestEffortTurnShift);
  endfunction

  // Grants ahead of a best-effort request: one of every other entry, and a
  // run of urgent grants before each of those and before its own
  function automatic int unsigned relaxed_grants(logic any_urgent);
    return any_urgent ? (BestEffortTurn + 1) * NumEntries - 1 : NumEntries - 1;
  endfunction

  function automatic int unsigned room_cycles(int unsigned lines);
    return RoomFirstCycles + RoomNextCycles * (lines - 1);
  endfunction

  // Other lines ahead on a requester's data channel: it holds at most its
  // reserved entries and the pool
  function automatic int unsigned channel_cycles(build_e build, requester_t requester);
    int unsigned entries;
    entries = unsigned'($countones(pool_entries(build))) +
        unsigned'($countones(reserved_entries(build, requester)));
    return BeatsPerLine * ((entries > 0) ? entries - 1 : 0);
  endfunction

  // Lines of room ahead in the write queue. Every other entry has at most one
  // tracker write ahead, and with the turns the victim buffer takes a line
  // between each two of them.
  function automatic int unsigned write_room_cycles();
    return room_cycles(2 * NumEntries);
  endfunction

  function automatic int unsigned victim_room_cycles(int unsigned reads_ahead);
    return room_cycles(2 * (reads_ahead + 1));
  endfunction

  // Grants ahead at the SLC port. Every victim read is urgent, so every entry
  // is an urgent contender there.
  function automatic int unsigned victim_grants();
    return urgent_grants(NumEntries - 1);
  endfunction

  function automatic class_terms_t class_terms(int unsigned channel, logic [7:0] snoop_timeout,
                                               logic [7:0] compack_timeout, int unsigned grants,
                                               int unsigned round_grants, int unsigned slc_grants);
    class_terms_t terms;
    int unsigned  buffer_wait;
    int unsigned  lookup_wait;
    int unsigned  dram_wait;
    int unsigned  round_path;
    int unsigned  dram_path;
    int unsigned  slc_path;
    int unsigned  settled;
    int unsigned  settled_write;
    int unsigned  service;
    int unsigned  service_write;
    int unsigned  victim_path;
    int unsigned  hold;
    int unsigned  maint_hold;

    buffer_wait = grants;
    lookup_wait = LookupGrantCycles * grants + 1;
    // A best-effort AR already offered cannot be taken back
    dram_wait = DramGrantCycles * (grants + 1);

    // Settled, then answered
    round_path = round_grants + snoop_round_cycles(snoop_timeout);
    dram_path = dram_wait + DramReadCycles;
    slc_path = slc_grants + SlcReadCycles;
    settled = lookup_wait + LookupCycles + longer(round_path, longer(dram_path, slc_path));
    settled_write = settled + buffer_wait + BufferReadCycles;
    service = settled + ResponseCycles + channel;
    service_write = settled_write + ResponseCycles + channel;

    // Hold paths after settling: victim read then SLC write, a write-queue
    // write, and the drop of an unused way
    victim_path = lookup_wait + LookupCycles + victim_room_cycles(victim_grants());
    hold = service_write + 32'(compack_timeout) + CompAckPathCycles;
    hold = longer(hold, longer(settled_write, victim_path) + slc_grants + SnoopWriteCycles);
    hold = longer(hold, settled_write + write_room_cycles() + SnoopWriteCycles);
    hold = longer(hold, settled_write + lookup_wait + LookupCycles + 1);
    maint_hold = longer(service, longer(settled, victim_path) + slc_grants + SnoopWriteCycles);
    maint_hold = longer(maint_hold, settled + write_room_cycles() + SnoopWriteCycles);
    maint_hold = longer(maint_hold, settled + lookup_wait + LookupCycles + 1);

    terms.service = term_t'(service);
    terms.service_write = term_t'(service_write);
    terms.hold = term_t'(hold);
    terms.maint_hold = term_t'(maint_hold);
    return terms;
  endfunction

  // Urgent contenders: reserved entries of every requester in a time-critical
  // host mask, the pool when any region is time critical, and in the hn build
  // every entry that can hold a cluster read, for its back-invalidation
  function automatic term_limits_t term_limits(
      build_e build, requester_t requester, logic [7:0] snoop_timeout, logic [7:0] compack_timeout,
      requester_mask_t urgent_hosts);
    term_limits_t limits;
    int unsigned  channel;
    entry_mask_t  own_entries;
    entry_mask_t  back_inval_entries;
    int unsigned  entries;
    int unsigned  rounds;
    int unsigned  grants;
    int unsigned  round_grants;

    own_entries = (urgent_hosts != '0) ? pool_entries(build) : '0;
    back_inval_entries = '0;
    for (int r = 0; r < NumRequesters; r++) begin
      if (urgent_hosts[r]) begin
        own_entries |= reserved_entries(build, requester_t'(r));
      end
      if ((build == BuildHn) && (r < NumClusters)) begin
        back_inval_entries |= reserved_entries(build, requester_t'(r)) | pool_entries(build);
      end
    end
    entries = unsigned'($countones(own_entries | back_inval_entries));
    rounds = unsigned'($countones(own_entries)) + unsigned'($countones(back_inval_entries));

    channel = channel_cycles(build, requester);
    grants = urgent_grants((entries > 0) ? entries - 1 : 0);
    round_grants = urgent_grants((rounds > 0) ? rounds - 1 : 0);
    limits.urgent =
        class_terms(channel, snoop_timeout, compack_timeout, grants, round_grants, victim_grants());
    limits.back_inval =
        term_t'(round_grants + snoop_round_cycles(snoop_timeout) + LookupGrantCycles * grants + 1 +
                LookupCycles + longer(victim_grants(), write_room_cycles()) + SnoopWriteCycles);

    // Best-effort requests meet urgent turns at the SLC port from every victim
    // read, and elsewhere only when some entry can be urgent
    grants = relaxed_grants(entries != 0);
    limits.relaxed =
        class_terms(channel, snoop_timeout, compack_timeout, grants, grants, relaxed_grants(1'b1));
    return limits;
  endfunction

endpackage
