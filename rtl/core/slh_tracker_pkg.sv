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
  localparam int unsigned CompAckPathCycles = 3;
  localparam int unsigned BufferReadCycles = 1;
  // An offered line is taken on the port buffer bus, and the entry hands the
  // line over in the cycle after the grant
  localparam int unsigned PassCycles = 2;
  localparam int unsigned SnoopWriteCycles = 5;

  // Costs of one grant ahead. The lookup arrays write back on a port of their
  // own, so the pipeline takes a lookup every cycle.
  localparam int unsigned LookupGrantCycles = 1;
  localparam int unsigned DramGrantCycles = 2;

  // The write queue never refuses a line, so a tracker write waits for its
  // grant and, while a victim of its line is still on the way from the SLC,
  // for the two read stages and four buffer slots ahead of it. A victim read
  // waits for its SLC grant and the accept cycle.
  localparam int unsigned WriteGrantCycles = 1;
  localparam int unsigned WriteVictimCycles = 6;
  localparam int unsigned VictimAcceptCycles = 1;

  localparam int unsigned TermWidth = 14;

  typedef logic [TermWidth-1:0] term_t;

  // TC_ENTRIES fields of the clusters
  typedef logic [NumClusters-1:0][1:0] tc_entries_t;

  typedef struct packed {
    term_t service;
    term_t service_write;
    term_t hold;
    term_t maint_hold;
  } class_terms_t;

  typedef struct packed {
    class_terms_t urgent;
    class_terms_t relaxed;
    term_t        urgent_back_inval;
    term_t        relaxed_back_inval;
  } term_limits_t;

  // Grants ahead of one request at each shared resource
  typedef struct packed {
    logic [15:0] entry;
    logic [15:0] buffer;
    logic [15:0] round;
    logic [15:0] slc;
    logic [15:0] read;
    logic [15:0] write;
    logic [15:0] victim;
  } grants_t;

  // Requests that one transaction makes at a resource while every contract
  // holds. Lookups: the access, an access retried behind a back-invalidation
  // and the drop of an unused way. SLC: a read, a write and the victim read of
  // its fill. A back-invalidation adds one round, one SLC lookup and one write
  // into the SLC or the write queue, and its pass to the first entry behind
  // goes on the port buffer bus with the key of the oldest waiter. While a
  // back-invalidation has a waiter's key that is ahead of its entry's own,
  // the entry's own SLC accesses, its victim read included, go with that key,
  // because they sit ahead of the dirty line's write in the entry's request.
  // A transaction that waits for the victim read of its line gives that read
  // its key. We charge two such reads to each transaction: the eviction of
  // the copy of its line that was in the SLC when the latency began, and the
  // eviction of the copy that its own fill brought in, because every other
  // copy of a line in the SLC comes from a fill by an older entry on it.
  localparam int unsigned OwnLookups = 3;
  localparam int unsigned OwnRounds = 1;
  localparam int unsigned OwnSlcAccesses = 2;
  localparam int unsigned OwnVictimReads = 1;
  localparam int unsigned InheritedVictimReads = 2;
  localparam int unsigned OwnWrites = 1;
  localparam int unsigned BackInvalLookups = 1;
  localparam int unsigned BackInvalRounds = 1;
  localparam int unsigned BackInvalSlcAccesses = 1;
  localparam int unsigned BackInvalWrites = 1;
  localparam int unsigned BackInvalPasses = 1;

  // Uses of one older transaction of the class: its own, those of the
  // back-invalidation it starts, and those of one back-invalidation whose
  // key it gives as the oldest waiter
  typedef struct packed {
    logic [7:0] entry;
    logic [7:0] buffer;
    logic [7:0] round;
    logic [7:0] slc;
    logic [7:0] read;
    logic [7:0] write;
  } uses_t;

  function automatic uses_t transaction_uses(build_e build);
    uses_t uses;
    int unsigned back_inval;
    back_inval = (build == BuildHn) ? 1 : 0;
    uses.entry = 8'(OwnLookups + 2 * back_inval * BackInvalLookups);
    uses.buffer = 8'(1 + back_inval * BackInvalPasses);
    uses.round = 8'(OwnRounds + 2 * back_inval * BackInvalRounds);
    uses.slc = 8'(OwnSlcAccesses + OwnVictimReads + InheritedVictimReads +
                  back_inval * (2 * BackInvalSlcAccesses + OwnSlcAccesses + OwnVictimReads));
    uses.read = 8'd1;
    uses.write = 8'(OwnWrites + 2 * back_inval * BackInvalWrites);
    return uses;
  endfunction

  function automatic int unsigned longer(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic int unsigned snoop_round_cycles(logic [7:0] snoop_timeout);
    return 32'(snoop_timeout) + 8;
  endfunction

  // Grants ahead of a time-critical request with this many time-critical
  // grants ahead of it, with the best-effort turns that fall between them
  function automatic int unsigned urgent_grants(int unsigned others);
    return others + 1 + (others >> BestEffortTurnShift);
  endfunction

  // Grants ahead of a best-effort request with this many best-effort grants
  // ahead of it: a run of time-critical grants before each of those and
  // before its own, where any request can be time critical
  function automatic int unsigned relaxed_grants(int unsigned others, logic any_urgent);
    return any_urgent ? (BestEffortTurn + 1) * (others + 1) - 1 : others;
  endfunction

  // Entries a requester can hold: its reserved entries and the pool
  function automatic int unsigned requester_entries(build_e build, requester_t requester);
    return unsigned'($countones(pool_entries(build))) +
        unsigned'($countones(reserved_entries(build, requester)));
  endfunction

  // Time-critical transactions a requester can hold at once. They sit only in
  // its reserved entries, and a cluster holds at most its TC_ENTRIES of them.
  function automatic int unsigned urgent_entries(
      build_e build, requester_t requester, requester_mask_t urgent_hosts, tc_entries_t tc_entries);
    int unsigned reserved;
    int unsigned limit;
    reserved = unsigned'($countones(reserved_entries(build, requester)));
    if (!urgent_hosts[requester]) begin
      return 0;
    end
    if ((build == BuildHn) && (32'(requester) < NumClusters)) begin
      limit = 32'(tc_entries[requester]);
      return (limit < reserved) ? limit : reserved;
    end
    return reserved;
  endfunction

  // Wait for the requester's data channel. An urgent line waits for a started
  // line, one line of every other urgent entry and the best-effort turns. A
  // best-effort line also waits for the urgent lines of the transactions
  // admitted meanwhile, at most one per 8-cycle slot, so its wait W satisfies
  // W <= 4 * (E + urgent + 1) + W / 2.
  function automatic int unsigned channel_cycles(int unsigned entries, int unsigned urgent,
                                                 logic urgent_line);
    if (urgent == 0) begin
      return BeatsPerLine * ((entries > 0) ? entries - 1 : 0);
    end
    if (urgent_line) begin
      return BeatsPerLine * (urgent + 1 + ((urgent - 1) >> BestEffortTurnShift));
    end
    return 2 * BeatsPerLine * (entries + urgent + 1);
  endfunction

  function automatic class_terms_t class_terms(int unsigned channel, logic [7:0] snoop_timeout,
                                               logic [7:0] compack_timeout, grants_t grants);
    class_terms_t terms;
    int unsigned  buffer_wait;
    int unsigned  lookup_wait;
    int unsigned  dram_wait;
    int unsigned  write_wait;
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

    buffer_wait = 32'(grants.buffer);
    lookup_wait = LookupGrantCycles * 32'(grants.entry) + 1;
    // A best-effort AR already offered cannot be taken back
    dram_wait = DramGrantCycles * (32'(grants.read) + 1);
    write_wait = WriteGrantCycles * 32'(grants.write) + WriteVictimCycles;

    // Settled, then answered
    round_path = 32'(grants.round) + snoop_round_cycles(snoop_timeout);
    dram_path = dram_wait + DramReadCycles;
    slc_path = 32'(grants.slc) + SlcReadCycles;
    settled = lookup_wait + LookupCycles + longer(round_path, longer(dram_path, slc_path));
    settled_write = settled + buffer_wait + BufferReadCycles;
    service = settled + ResponseCycles + channel;
    service_write = settled_write + ResponseCycles + channel;

    // Hold paths after settling: victim read then SLC write, a write-queue
    // write, the drop of an unused way, and the pass of the line to the entry
    // behind, which the buffer bus grants in the class of the offering entry
    victim_path = lookup_wait + LookupCycles + 32'(grants.victim) + VictimAcceptCycles;
    hold = service_write + 32'(compack_timeout) + CompAckPathCycles;
    hold = longer(hold, longer(settled_write, victim_path) + 32'(grants.slc) + SnoopWriteCycles);
    hold = longer(hold, settled_write + write_wait + SnoopWriteCycles);
    hold = longer(hold, settled_write + lookup_wait + LookupCycles + 1);
    hold = longer(hold, settled_write + buffer_wait + PassCycles);
    maint_hold = longer(service, longer(settled, victim_path) + 32'(grants.slc) + SnoopWriteCycles);
    maint_hold = longer(maint_hold, settled + write_wait + SnoopWriteCycles);
    maint_hold = longer(maint_hold, settled + lookup_wait + LookupCycles + 1);
    maint_hold = longer(maint_hold, settled + buffer_wait + PassCycles);

    terms.service = term_t'(service);
    terms.service_write = term_t'(service_write);
    terms.hold = term_t'(hold);
    terms.maint_hold = term_t'(maint_hold);
    return terms;
  endfunction

  // Back-invalidation, from its release to the end of its claim. Its SLC
  // write can wait one more grant for its entry's own SLC read, which goes
  // first in the entry's request. The pass of its line to the entry behind
  // runs beside the lookup.
  function automatic term_t back_inval_term(logic [7:0] snoop_timeout, int unsigned round,
                                            int unsigned entry, int unsigned buffer,
                                            int unsigned slc, int unsigned write);
    int unsigned settled;
    settled = round + snoop_round_cycles(snoop_timeout);
    return term_t'(longer(
        settled + LookupGrantCycles * entry + 1 + LookupCycles +
            longer(slc + 1, WriteGrantCycles * write + WriteVictimCycles) + SnoopWriteCycles,
        settled + buffer + PassCycles));
  endfunction

  // Grants ahead at each resource under time-critical-then-oldest order. A
  // time-critical request waits for the uses of every older time-critical
  // transaction (at most uT - 1 of them, with the back-invalidations they
  // start or give their key to and the victim reads they give their key to)
  // and the best-effort turns. A best-effort request waits for the uses of
  // every older best-effort transaction (at most one per other entry), with
  // a run of time-critical grants before each, where time-critical work can
  // exist. A best-effort victim read can take a waiter's time-critical key
  // part way through its wait, so it can meet both waits.
  function automatic term_limits_t term_limits(
      build_e build, requester_t requester, logic [7:0] snoop_timeout, logic [7:0] compack_timeout,
      requester_mask_t urgent_hosts, tc_entries_t tc_entries);
    term_limits_t limits;
    uses_t        uses;
    int unsigned  transactions;
    int unsigned  older;
    int unsigned  own_lines;
    int unsigned  channel_entries;
    logic         any_urgent;
    int unsigned  urgent_slc;
    grants_t      grants;

    transactions = 0;
    for (int r = 0; r < NumRequesters; r++) begin
      transactions += urgent_entries(build, requester_t'(r), urgent_hosts, tc_entries);
    end
    uses = transaction_uses(build);
    older = (transactions > 0) ? transactions - 1 : 0;
    any_urgent = transactions != 0;
    own_lines = urgent_entries(build, requester, urgent_hosts, tc_entries);
    channel_entries = requester_entries(build, requester);

    grants.entry = 16'(urgent_grants(older * 32'(uses.entry)));
    grants.buffer = 16'(urgent_grants(older * 32'(uses.buffer)));
    grants.round = 16'(urgent_grants(older * 32'(uses.round)));
    grants.slc = 16'(urgent_grants(older * 32'(uses.slc)));
    grants.read = 16'(urgent_grants(older * 32'(uses.read)));
    grants.write = 16'(urgent_grants(older * 32'(uses.write)));
    grants.victim = grants.slc;
    urgent_slc = 32'(grants.slc);
    limits.urgent = class_terms(channel_cycles(channel_entries, own_lines, 1'b1), snoop_timeout,
                                compack_timeout, grants);
    limits.urgent_back_inval = back_inval_term(snoop_timeout, 32'(grants.round), 32'(grants.entry),
                                               32'(grants.buffer), 32'(grants.slc),
                                               32'(grants.write));

    older = NumEntries - 1;
    grants.entry = 16'(relaxed_grants(older * 32'(uses.entry), any_urgent));
    grants.buffer = 16'(relaxed_grants(older * 32'(uses.buffer), any_urgent));
    grants.round = 16'(relaxed_grants(older * 32'(uses.round), any_urgent));
    grants.slc = 16'(relaxed_grants(older * 32'(uses.slc), any_urgent));
    grants.read = 16'(relaxed_grants(older * 32'(uses.read), any_urgent));
    grants.write = 16'(relaxed_grants(older * 32'(uses.write), any_urgent));
    grants.victim = 16'(32'(grants.slc) + (any_urgent ? urgent_slc : 0));
    limits.relaxed = class_terms(channel_cycles(channel_entries, own_lines, 1'b0), snoop_timeout,
                                 compack_timeout, grants);
    limits.relaxed_back_inval = back_inval_term(snoop_timeout, 32'(grants.round), 32'(grants.entry),
                                                32'(grants.buffer), 32'(grants.slc),
                                                32'(grants.write));
    return limits;
  endfunction

  // Whole-transaction bound
  //
  // A chain entry's paths with no grant ahead of it and with its line passed,
  // so its only source is the snoop round. Every wait at a shared resource is
  // counted once over the whole latency in the interference term instead.
  function automatic int unsigned entry_lookup_cycles();
    return LookupGrantCycles + LookupCycles;
  endfunction

  function automatic int unsigned entry_settled(logic [7:0] snoop_timeout, logic write_data);
    return entry_lookup_cycles() + longer(snoop_round_cycles(snoop_timeout), SlcReadCycles) +
        (write_data ? BufferReadCycles : 0);
  endfunction

  function automatic int unsigned entry_service(int unsigned channel, logic [7:0] snoop_timeout,
                                                logic write_data);
    return entry_settled(snoop_timeout, write_data) + ResponseCycles + channel;
  endfunction

  // Hold paths after settling: response and CompAck (not for the engine),
  // victim read then SLC write, write-queue write, drop of an unused way and
  // pass of the line
  function automatic int unsigned entry_hold(int unsigned channel, logic [7:0] snoop_timeout,
                                             logic [7:0] compack_timeout, logic engine);
    int unsigned settled;
    int unsigned victim;
    int unsigned hold;
    settled = entry_settled(snoop_timeout, !engine);
    victim = entry_lookup_cycles() + VictimAcceptCycles;
    hold = settled + ResponseCycles + channel;
    if (!engine) begin
      hold += 32'(compack_timeout) + CompAckPathCycles;
    end
    hold = longer(hold, longer(settled, victim) + SnoopWriteCycles);
    hold = longer(hold, settled + WriteVictimCycles + SnoopWriteCycles);
    hold = longer(hold, settled + entry_lookup_cycles() + 1);
    return longer(hold, settled + PassCycles);
  endfunction

  function automatic int unsigned back_inval_cycles(logic [7:0] snoop_timeout);
    return snoop_round_cycles(snoop_timeout) + entry_lookup_cycles() +
        longer(1, WriteVictimCycles) + SnoopWriteCycles;
  endfunction

  // DRAM read beyond the snoop round it overlaps. An address already offered
  // cannot be taken back, so a read waits for one grant even with nothing
  // older.
  function automatic int unsigned dram_beyond_round(logic [7:0] snoop_timeout);
    int unsigned dram;
    dram = DramGrantCycles + DramReadCycles;
    return (dram > snoop_round_cycles(
        snoop_timeout
    )) ? dram - snoop_round_cycles(
        snoop_timeout
    ) : 0;
  endfunction

  // Uses of the shared resources, weighted by the cycles of one grant: every
  // use of an older transaction off our chain (own, started and inherited
  // back-invalidation), the uses of a chain predecessor outside its hold
  // (its SLC write after the hand-over and the two back-invalidations, with
  // the pass of the one it gives its key to), and the back-invalidation of
  // our own entry
  typedef struct packed {
    logic [7:0] buffer;
    logic [7:0] lookup;
    logic [7:0] round;
    logic [7:0] slc;
    logic [7:0] read;
    logic [7:0] write;
  } cost_t;

  function automatic cost_t off_chain_cost(build_e build);
    uses_t uses;
    cost_t cost;
    uses = transaction_uses(build);
    // The port buffer bus also carries the pass to the entry behind
    cost.buffer = uses.buffer + 8'd1;
    cost.lookup = uses.entry;
    cost.round = uses.round;
    cost.slc = uses.slc;
    cost.read = 8'(DramGrantCycles) * uses.read;
    cost.write = uses.write;
    return cost;
  endfunction

  function automatic cost_t on_chain_cost(build_e build);
    cost_t cost;
    int unsigned back_inval;
    back_inval = (build == BuildHn) ? 1 : 0;
    cost.buffer = 8'(back_inval * BackInvalPasses);
    cost.lookup = 8'(2 * back_inval * BackInvalLookups);
    cost.round = 8'(2 * back_inval * BackInvalRounds);
    cost.slc = 8'(1 + back_inval * (2 * BackInvalSlcAccesses + OwnSlcAccesses + OwnVictimReads));
    cost.read = 8'd0;
    cost.write = 8'(2 * back_inval * BackInvalWrites);
    return cost;
  endfunction

  function automatic cost_t own_back_inval_cost(build_e build);
    cost_t cost;
    cost = '0;
    if (build == BuildHn) begin
      cost.lookup = 8'(BackInvalLookups);
      cost.round = 8'(BackInvalRounds);
      cost.slc = 8'(BackInvalSlcAccesses);
      cost.write = 8'(BackInvalWrites);
    end
    return cost;
  endfunction

  function automatic int unsigned cost_sum(cost_t cost);
    return 32'(cost.buffer) + 32'(cost.lookup) + 32'(cost.round) + 32'(cost.slc) +
        32'(cost.read) + 32'(cost.write);
  endfunction

  // Best-effort turns that fall among the time-critical grants at each
  // resource
  function automatic int unsigned cost_turns(cost_t cost);
    return ((32'(cost.buffer) >> BestEffortTurnShift) +
            (32'(cost.lookup) >> BestEffortTurnShift) +
            (32'(cost.round) >> BestEffortTurnShift) +
            (32'(cost.slc) >> BestEffortTurnShift) +
            ((32'(cost.read) / DramGrantCycles) >> BestEffortTurnShift) * DramGrantCycles +
            (32'(cost.write) >> BestEffortTurnShift));
  endfunction

  function automatic cost_t cost_scaled(cost_t cost, int unsigned count);
    cost_t scaled;
    scaled.buffer = 8'(32'(cost.buffer) * count);
    scaled.lookup = 8'(32'(cost.lookup) * count);
    scaled.round = 8'(32'(cost.round) * count);
    scaled.slc = 8'(32'(cost.slc) * count);
    scaled.read = 8'(32'(cost.read) * count);
    scaled.write = 8'(32'(cost.write) * count);
    return scaled;
  endfunction

  function automatic cost_t cost_added(cost_t a, cost_t b);
    cost_t sum;
    sum.buffer = a.buffer + b.buffer;
    sum.lookup = a.lookup + b.lookup;
    sum.round = a.round + b.round;
    sum.slc = a.slc + b.slc;
    sum.read = a.read + b.read;
    sum.write = a.write + b.write;
    return sum;
  endfunction

  // Requests on the critical path of one chain entry, weighted by the cycles
  // of a grant, where a best-effort turn can already be due: the port buffer
  // read, the lookup, the DRAM address, the victim read and SLC write after
  // settling or the pass, and the victim read of another entry that it may
  // wait for before release. A back-invalidation adds its round, its lookup
  // and its write, and the lookup it sends back one more.
  localparam int unsigned EntryTurnCycles = 1 + 1 + DramGrantCycles + 2 + 1;
  localparam int unsigned BackInvalTurnCycles = 3 + 1;

  // Before release an entry can wait for the victim read of another entry on
  // its line: the claim lasts to the read's grant, and the entry is released
  // in the next cycle
  localparam int unsigned VictimClaimCycles = 2;

  // What a transaction saw ahead of it on its chain
  typedef struct packed {
    logic [3:0] peers;
    logic [3:0] engine;
    logic [3:0] dropping;
    logic       back_inval;
    logic [3:0] older;
  } seen_t;

  function automatic logic drops_line(op_e op);
    return (op == OpMakeUnique) || (op == OpMakeInvalid);
  endfunction

  // Bound from the first cycle of the admitting slot to the last response
  // beat, for what the transaction saw: the entries ahead of it by kind, a
  // back-invalidation ahead, and the older transactions of its class live at
  // its admission. Each line read from the SLC or DRAM is counted once: by
  // the first entry that needs it, and again behind every entry that dropped
  // snoop data. A back-invalidation passes the line it took or its round
  // data, and it has neither only where no read of our window is ahead of it
  // or right behind a dropper.
  localparam int unsigned AdmissionCycles = 2;

  function automatic term_t transaction_bound(
      build_e build, requester_t requester, logic urgent, logic write_data,
      logic [7:0] snoop_timeout, logic [7:0] compack_timeout, requester_mask_t urgent_hosts,
      tc_entries_t tc_entries, seen_t seen);
    cost_t       interference;
    int unsigned own_channel;
    int unsigned longest;
    int unsigned chain;
    int unsigned off_chain;
    int unsigned reads;
    int unsigned base;
    int unsigned turns;

    longest = 0;
    for (int r = 0; r < NumRequesters; r++) begin
      if (!urgent || (urgent_entries(build, requester_t'(r), urgent_hosts, tc_entries) != 0)) begin
        longest = longer(
            longest,
            channel_cycles(
                requester_entries(
                    build, requester_t'(r)
                ),
                urgent_entries(
                    build, requester_t'(r), urgent_hosts, tc_entries
                ),
                urgent)
        );
      end
    end
    own_channel = channel_cycles(
        requester_entries(
            build, requester
        ),
        urgent_entries(
            build, requester, urgent_hosts, tc_entries
        ),
        urgent
    );

    chain = 32'(seen.peers) + 32'(seen.engine);
    off_chain = (32'(seen.older) > chain) ? 32'(seen.older) - chain : 0;
    // Every extra read needs a dropper ahead of it and a reader behind it,
    // which is a peer that drops nothing or ourselves
    reads = 1 + 32'(seen.dropping);
    if (reads > 32'(seen.peers) - 32'(seen.dropping) + 1) begin
      reads = 32'(seen.peers) - 32'(seen.dropping) + 1;
    end

    // Chain with every wait at zero
    base = AdmissionCycles + 32'(seen.peers) * entry_hold(
        longest, snoop_timeout, compack_timeout, 1'b0
    ) + 32'(seen.engine) * entry_hold(
        channel_cycles(
            requester_entries(
                build, requester_t'(MaintRequester)
            ),
            urgent_entries(
                build, requester_t'(MaintRequester), urgent_hosts, tc_entries
            ),
            urgent
        ),
        snoop_timeout,
        compack_timeout,
        1'b1
    ) + reads * dram_beyond_round(
        snoop_timeout
    ) + (chain + 1 + 32'(seen.back_inval)) * VictimClaimCycles;
    if (seen.back_inval) begin
      base += back_inval_cycles(snoop_timeout) + entry_lookup_cycles();
    end
    if (32'(requester) == MaintRequester) begin
      base += entry_hold(own_channel, snoop_timeout, compack_timeout, 1'b1);
    end else begin
      base += entry_service(own_channel, snoop_timeout, write_data);
    end

    // Interference
    interference = cost_added(
        cost_scaled(
            off_chain_cost(build), off_chain
        ),
        cost_added(
            cost_scaled(on_chain_cost(build), chain), own_back_inval_cost(build))
    );
    turns = (chain + 1) * EntryTurnCycles + (seen.back_inval ? BackInvalTurnCycles : 0);
    if (urgent) begin
      base += cost_sum(interference) + turns + cost_turns(interference);
    end else begin
      // A run of time-critical grants before every best-effort grant ahead of
      // ours and before each of our own
      base += (BestEffortTurn + 1) * cost_sum(interference) + BestEffortTurn * turns;
    end
    return term_t'(base);
  endfunction

endpackage
