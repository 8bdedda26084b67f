// Memory port reads
//
// Every tracker entry has one read slot and uses its number as ARID. A read
// is checked once against the write queue and the SLC victim path: a queued
// line is returned whole from the queue, a line still in the victim path is
// returned as soon as its victim reaches the queue, and anything else goes to
// DRAM. A line that enters the queue also answers the reads of it that have
// not offered their AR yet, so no AR ever follows a queued write of its line.
// Queue returns have their own path into the tracker, so DRAM R is never held.
// AR issue, the return path and the victim check serve time-critical reads
// first and the oldest admission first within a class. A return reads its
// slot from the queue's SRAM when the port grants it.
`include "slh_assert.svh"

module slh_mem_reads
  import slh_pkg::*;
#(
    parameter int unsigned WriteDepth  = 16,
    parameter int unsigned VictimDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic running_i,

    // Reads from the tracker
    input  logic           rd_valid_i,
    input  mem_read_t      rd_i,
    output logic           rd_data_valid_o,
    output mem_read_data_t rd_data_o,

    // Return of a queued line, one slot read per cycle
    output logic                            serve_valid_o,
    input  logic                            serve_ready_i,
    output entry_t                          serve_entry_o,
    output logic   [$clog2(WriteDepth)-1:0] serve_slot_o,

    // Admission order of the tracker entries, [a][b] when a came first
    input logic [NumEntries-1:0][NumEntries-1:0] entry_older_i,

    // Write queue tags
    input logic       [        WriteDepth-1:0] wq_valid_i,
    input line_addr_t [        WriteDepth-1:0] wq_line_i,
    input logic       [$clog2(WriteDepth)-1:0] wq_head_i,

    // Victim path: lines on their way, and the one entering the queue
    input logic       [       VictimDepth+1:0] victim_line_valid_i,
    input line_addr_t [       VictimDepth+1:0] victim_line_i,
    input logic                                victim_push_i,
    input line_addr_t                          victim_push_line_i,
    input logic       [$clog2(WriteDepth)-1:0] victim_push_slot_i,

    // Tracker line entering the queue
    input logic                                write_push_i,
    input line_addr_t                          write_push_line_i,
    input logic       [$clog2(WriteDepth)-1:0] write_push_slot_i,

    // Queue slots held for a waiting return
    output logic [WriteDepth-1:0] slot_held_o,

    // DRAM read channels
    output logic     dram_ar_valid_o,
    input  logic     dram_ar_ready_i,
    output dram_ax_t dram_ar_o,
    input  logic     dram_r_valid_i,
    output logic     dram_r_ready_o,
    input  dram_r_t  dram_r_i,

    output logic       read_error_o,
    output line_addr_t read_error_line_o,
    output axi_resp_e  read_error_resp_o,

    // Reads past the DRAM read limit, for the latency term checks
    output logic [NumEntries-1:0] read_late_o
);

  localparam int unsigned WriteIndexWidth = $clog2(WriteDepth);
  localparam logic [7:0] BurstLen = 8'(BeatsPerLine - 1);
  localparam logic [2:0] BurstSize = 3'($clog2(BeatBytes));
  localparam logic [3:0] DramCache = 4'b0011;

  typedef logic [WriteIndexWidth-1:0] write_index_t;

  typedef enum logic [2:0] {
    ReadIdle    = 3'd0,
    ReadVictim  = 3'd1,
    ReadAddress = 3'd2,
    ReadDram    = 3'd3,
    ReadServe   = 3'd4
  } read_state_e;

  read_state_e  [NumEntries-1:0] state_q;
  write_index_t [NumEntries-1:0] slot_q;
  line_addr_t   [NumEntries-1:0] line_q;
  logic         [NumEntries-1:0] urgent_q;

  function automatic logic [VictimDepth+1:0] victim_match(logic [VictimDepth+1:0] slot_valid,
                                                          line_addr_t [VictimDepth+1:0] slot_line,
                                                          line_addr_t line);
    logic [VictimDepth+1:0] match;
    for (int v = 0; v < VictimDepth + 2; v++) begin
      match[v] = slot_valid[v] && (slot_line[v] == line);
    end
    return match;
  endfunction

  // The queue comes in as arguments, so an assertion samples it with the line
  function automatic logic queued(logic [WriteDepth-1:0] slot_valid,
                                  line_addr_t [WriteDepth-1:0] slot_line, line_addr_t line);
    logic found;
    found = 1'b0;
    for (int slot = 0; slot < WriteDepth; slot++) begin
      found = found || (slot_valid[slot] && (slot_line[slot] == line));
    end
    return found;
  endfunction

  // Every entry is an age of its own in the admission order, for the class
  // arbiters below
  logic [NumEntries-1:0][NumEntries-1:0] entry_age;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      entry_age[e] = '0;
      entry_age[e][e] = 1'b1;
    end
  end

  // One check per cycle: a new read, else a read still waiting for its
  // victim, time-critical first and oldest first within a class
  logic   [NumEntries-1:0] victim_waiting;
  logic   [NumEntries-1:0] victim_grant;
  logic                    victim_valid;
  entry_t                  victim_entry;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      victim_waiting[e] = state_q[e] == ReadVictim;
    end
  end

  slh_class_arb #(
      .NUM_REQ (NumEntries),
      .NUM_AGES(NumEntries),
      .TURN    (BestEffortTurn)
  ) u_victim_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (victim_waiting),
      .urgent_i     (urgent_q),
      .age_i        (entry_age),
      .older_i      (entry_older_i),
      .advance_i    (victim_valid && !rd_valid_i),
      .grant_o      (victim_grant),
      .grant_index_o(victim_entry),
      .grant_valid_o(victim_valid)
  );

  logic       check_valid;
  entry_t     check_entry;
  line_addr_t check_line;

  assign check_valid = rd_valid_i || victim_valid;
  assign check_entry = rd_valid_i ? rd_i.entry : victim_entry;
  assign check_line  = rd_valid_i ? rd_i.line : line_q[victim_entry];

  // Youngest queued write of the line. Every slot is compared once, the
  // matches are turned so that the head sits at bit 0, and the highest one
  // wins. Reading the queue from the head once per offset would grow with the
  // square of the depth.
  logic                            wq_hit;
  write_index_t                    wq_hit_slot;
  logic                            victim_hit;
  logic         [  WriteDepth-1:0] slot_match;
  logic         [2*WriteDepth-1:0] match_twice;
  write_index_t                    youngest_offset;

  always_comb begin
    for (int slot = 0; slot < WriteDepth; slot++) begin
      slot_match[slot] = wq_valid_i[slot] && (wq_line_i[slot] == check_line);
    end
  end

  assign match_twice = {slot_match, slot_match} >> wq_head_i;
  assign wq_hit = slot_match != '0;

  always_comb begin
    youngest_offset = '0;
    for (int offset = 0; offset < WriteDepth; offset++) begin
      if (match_twice[offset]) begin
        youngest_offset = write_index_t'(offset);
      end
    end
  end

  always_comb begin
    wq_hit_slot = '0;
    if (wq_hit) begin
      wq_hit_slot = wq_head_i + youngest_offset;
    end
  end

  // A victim on its way is younger than every queued write of its line,
  // because a write of a line waits while a victim of it is in the path
  assign victim_hit = |victim_match(
      victim_line_valid_i, victim_line_i, check_line
  ) || (victim_push_i && (victim_push_line_i == check_line));

  // Reads waiting for the return path, time-critical first and oldest first
  // within a class. Reads whose line has had its B go ahead of the others,
  // because their slot is free and the queue tail stops at it until the read
  // is served.
  logic   [NumEntries-1:0] serve_waiting;
  logic   [NumEntries-1:0] serve_freed;
  logic   [NumEntries-1:0] serve_contenders;
  logic   [NumEntries-1:0] serve_grant;
  logic                    serve_wait_valid;
  entry_t                  serve_wait_entry;
  logic                    serve_advance;

  always_comb begin
    slot_held_o = '0;
    for (int e = 0; e < NumEntries; e++) begin
      serve_waiting[e] = state_q[e] == ReadServe;
      serve_freed[e]   = serve_waiting[e] && !wq_valid_i[slot_q[e]];
      if (serve_waiting[e]) begin
        slot_held_o[slot_q[e]] = 1'b1;
      end
    end
  end

  assign serve_contenders = (serve_freed != '0) ? serve_freed : serve_waiting;

  slh_class_arb #(
      .NUM_REQ (NumEntries),
      .NUM_AGES(NumEntries),
      .TURN    (BestEffortTurn)
  ) u_serve_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (serve_contenders),
      .urgent_i     (urgent_q),
      .age_i        (entry_age),
      .older_i      (entry_older_i),
      .advance_i    (serve_advance),
      .grant_o      (serve_grant),
      .grant_index_o(serve_wait_entry),
      .grant_valid_o(serve_wait_valid)
  );

  // A tracker line entering the queue in the check cycle is the youngest
  logic         check_takes_write;
  logic         queue_match;
  logic         serve_from_check;
  write_index_t serve_slot;
  entry_t       serve_entry;

  assign check_takes_write = check_valid && !victim_hit && write_push_i &&
      (write_push_line_i == check_line);
  assign queue_match = check_valid && !victim_hit && !check_takes_write && wq_hit;
  assign serve_from_check = queue_match && !serve_wait_valid && serve_ready_i;
  assign serve_entry = serve_wait_valid ? serve_wait_entry : check_entry;
  assign serve_slot = serve_wait_valid ? slot_q[serve_wait_entry] : wq_hit_slot;

  // A victim entering the queue answers the reads waiting for it, unless a
  // younger victim of the same line is still in the path. A line can be
  // evicted again while its first victim waits, after a full-line write
  // filled it without a read. A line entering the queue also answers a read
  // of it that has not offered its AR. Such a read lost its line to a later
  // transaction, so its data is dropped anyway, and answering it here keeps
  // DRAM from seeing the read after the write.
  logic [VictimDepth+1:0] push_line_match;
  logic                   push_youngest;
  logic [ NumEntries-1:0] ar_offered;
  logic [ NumEntries-1:0] take_victim;
  logic [ NumEntries-1:0] wait_victim;
  logic [ NumEntries-1:0] take_write;
  logic [ NumEntries-1:0] not_offered;

  assign push_line_match = victim_match(victim_line_valid_i, victim_line_i, victim_push_line_i);
  assign push_youngest   = $countones(push_line_match) <= 1;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      not_offered[e] = (state_q[e] == ReadAddress) && !ar_offered[e];
      if (check_valid && (check_entry == entry_t'(e))) begin
        take_victim[e] = victim_hit && (check_line == victim_push_line_i);
        wait_victim[e] = 1'b0;
        take_write[e]  = check_takes_write;
      end else begin
        take_victim[e] = ((state_q[e] == ReadVictim) || not_offered[e]) &&
            (line_q[e] == victim_push_line_i);
        wait_victim[e] = not_offered[e] && (line_q[e] == victim_push_line_i);
        take_write[e] = not_offered[e] && (line_q[e] == write_push_line_i);
      end
      take_victim[e] = take_victim[e] && victim_push_i && push_youngest;
      wait_victim[e] = wait_victim[e] && victim_push_i && !push_youngest;
      take_write[e]  = take_write[e] && write_push_i;
    end
  end

  // AR issue, time-critical reads first and the oldest admission first within
  // a class, with the best-effort turn. An offered AR stays on its entry until
  // it is taken, as AXI requires.
  logic   [NumEntries-1:0] ar_request;
  logic   [NumEntries-1:0] ar_grant;
  logic                    ar_pending;
  entry_t                  ar_next;
  entry_t                  ar_entry;
  logic                    ar_fire;
  logic                    ar_held_q;
  entry_t                  ar_held_entry_q;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      ar_request[e] = state_q[e] == ReadAddress;
    end
  end

  slh_class_arb #(
      .NUM_REQ (NumEntries),
      .NUM_AGES(NumEntries),
      .TURN    (BestEffortTurn)
  ) u_ar_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ar_request),
      .urgent_i     (urgent_q),
      .age_i        (entry_age),
      .older_i      (entry_older_i),
      .advance_i    (ar_fire && !ar_held_q),
      .grant_o      (ar_grant),
      .grant_index_o(ar_next),
      .grant_valid_o(ar_pending)
  );

  assign ar_entry = ar_held_q ? ar_held_entry_q : ar_next;
  assign ar_fire  = dram_ar_valid_o && dram_ar_ready_i;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      ar_offered[e] = dram_ar_valid_o && (ar_entry == entry_t'(e));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
      ar_held_entry_q <= '0;
    end else begin
      ar_held_q <= dram_ar_valid_o && !dram_ar_ready_i;
      ar_held_entry_q <= ar_entry;
    end
  end

  assign dram_ar_valid_o = ar_pending;
  assign dram_ar_o.id = ar_entry;
  assign dram_ar_o.addr = {line_q[ar_entry], LineOffsetWidth'(0)};
  assign dram_ar_o.len = BurstLen;
  assign dram_ar_o.size = BurstSize;
  assign dram_ar_o.burst = AxiBurstIncr;
  assign dram_ar_o.cache = DramCache;
  assign dram_ar_o.prot = '0;

  // DRAM read data
  logic   r_fire;
  logic   r_last_fire;
  entry_t r_entry;

  assign dram_r_ready_o = running_i;
  assign r_fire = dram_r_valid_i && dram_r_ready_o;
  assign r_last_fire = r_fire && dram_r_i.last;
  assign r_entry = entry_t'(dram_r_i.id);

  // Read state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= '{default: ReadIdle};
      slot_q   <= '0;
      line_q   <= '0;
      urgent_q <= '0;
    end else begin
      if (rd_valid_i) begin
        line_q[rd_i.entry]   <= rd_i.line;
        urgent_q[rd_i.entry] <= rd_i.time_critical;
      end

      if (check_valid) begin
        slot_q[check_entry] <= wq_hit_slot;
        if (victim_hit) begin
          state_q[check_entry] <= ReadVictim;
        end else if (check_takes_write) begin
          state_q[check_entry] <= ReadServe;
        end else if (queue_match) begin
          state_q[check_entry] <= serve_from_check ? ReadIdle : ReadServe;
        end else begin
          state_q[check_entry] <= ReadAddress;
        end
      end

      if (serve_wait_valid && serve_ready_i) begin
        state_q[serve_wait_entry] <= ReadIdle;
      end

      for (int e = 0; e < NumEntries; e++) begin
        if (take_write[e]) begin
          state_q[e] <= ReadServe;
          slot_q[e]  <= write_push_slot_i;
        end
        if (take_victim[e]) begin
          state_q[e] <= ReadServe;
          slot_q[e]  <= victim_push_slot_i;
        end
        if (wait_victim[e]) begin
          state_q[e] <= ReadVictim;
        end
      end

      if (ar_fire) begin
        state_q[ar_entry] <= ReadDram;
      end

      if (r_last_fire) begin
        state_q[r_entry] <= ReadIdle;
      end
    end
  end

  // Queue return, one whole line per cycle
  logic serve;

  assign serve = (serve_wait_valid || queue_match) && serve_ready_i;
  assign serve_advance = serve_wait_valid && serve_ready_i;
  assign serve_valid_o = serve_wait_valid || queue_match;
  assign serve_entry_o = serve_entry;
  assign serve_slot_o = serve_slot;

  // DRAM beats arrive in order within a burst, so we count them per entry
  beat_index_t [NumEntries-1:0] r_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_beat_q <= '0;
    end else if (r_fire) begin
      r_beat_q[r_entry] <= dram_r_i.last ? '0 : r_beat_q[r_entry] + beat_index_t'(1);
    end
  end

  assign rd_data_valid_o = r_fire;
  assign rd_data_o.entry = r_entry;
  assign rd_data_o.beat  = r_beat_q[r_entry];
  assign rd_data_o.data  = dram_r_i.data;
  assign rd_data_o.err   = (dram_r_i.resp == AxiRespOkay) ? ErrOkay : ErrData;

  // Read errors, reported once per burst with the first error response
  logic      [NumEntries-1:0] r_error_q;
  axi_resp_e [NumEntries-1:0] r_error_resp_q;
  logic                       r_error_seen;
  axi_resp_e                  r_error_resp;

  assign r_error_seen = r_error_q[r_entry] || (dram_r_i.resp != AxiRespOkay);
  assign r_error_resp = r_error_q[r_entry] ? r_error_resp_q[r_entry] : dram_r_i.resp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_error_q <= '0;
      r_error_resp_q <= '{default: AxiRespOkay};
      read_error_o <= 1'b0;
      read_error_line_o <= '0;
      read_error_resp_o <= AxiRespOkay;
    end else begin
      if (r_fire) begin
        r_error_q[r_entry] <= r_error_seen && !dram_r_i.last;
        r_error_resp_q[r_entry] <= r_error_resp;
      end
      read_error_o <= r_last_fire && r_error_seen;
      read_error_line_o <= line_q[r_entry];
      read_error_resp_o <= r_error_resp;
    end
  end

  // Reads past the DRAM limit
  // Only the term checks read this, so only simulation builds count.
`ifdef SLH_ASSERTS_ON
  localparam int unsigned LateCount = DramReadLimit + 1;

  typedef logic [$clog2(LateCount+1)-1:0] late_count_t;

  late_count_t [NumEntries-1:0] late_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_count_q <= '0;
    end else begin
      for (int e = 0; e < NumEntries; e++) begin
        if (!ar_offered[e] && (state_q[e] != ReadDram)) begin
          late_count_q[e] <= '0;
        end else if (late_count_q[e] != late_count_t'(LateCount)) begin
          late_count_q[e] <= late_count_q[e] + late_count_t'(1);
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      read_late_o[e] = (state_q[e] == ReadDram) && (late_count_q[e] == late_count_t'(LateCount));
    end
  end
`else
  assign read_late_o = '0;
`endif

  // Checks
  `SLH_ASSERT(ReadSlotFree, rd_valid_i |-> state_q[rd_i.entry] == ReadIdle)
  `SLH_ASSERT(ReadDataExpected, r_fire |-> state_q[r_entry] == ReadDram)
  `SLH_ASSERT(ReadBurstLength,
              r_fire && dram_r_i.last |-> r_beat_q[r_entry] == beat_index_t'(BeatsPerLine - 1))
  `SLH_ASSERT(ArStable, dram_ar_valid_o && !dram_ar_ready_i |=> dram_ar_valid_o && $stable
                        (dram_ar_o))
  `SLH_ASSERT(ArGrantRequested, (ar_grant & ~ar_request) == '0)
  `SLH_ASSERT(ArHeldStillWaiting, ar_held_q |-> ar_request[ar_held_entry_q])
  `SLH_ASSERT(VictimGrantWaiting, (victim_grant & ~victim_waiting) == '0)
  `SLH_ASSERT(ServeGrantWaiting, (serve_grant & ~serve_waiting) == '0)
  `SLH_ASSERT(ServedSlotQueued, serve |-> wq_valid_i[serve_slot] || slot_held_o[serve_slot])
  `SLH_ASSERT(ServeHeldUntilReady, serve_valid_o && !serve_ready_i |=> serve_valid_o)
  `SLH_ASSERT(QueuedLineNotRead, check_valid && wq_hit |=> !ar_request[$past(check_entry)])
  `SLH_ASSERT(NoArAfterQueuedWrite, dram_ar_valid_o && !ar_held_q |-> !queued(
                                    wq_valid_i, wq_line_i, line_q[ar_entry]))
  `SLH_COVER(ReturnWaitsForPath, check_valid && queue_match && serve_wait_valid)
  `SLH_COVER(ReturnsOfBothClassesWait,
             (serve_waiting & urgent_q) != '0 && (serve_waiting & ~urgent_q) != '0)

  // A later admission is never served ahead of an older waiting read of its
  // class, at the return path and at the victim check
`ifdef SLH_ASSERTS_ON
  logic serve_passed;
  logic victim_passed;

  always_comb begin
    serve_passed  = 1'b0;
    victim_passed = 1'b0;
    for (int y = 0; y < NumEntries; y++) begin
      serve_passed |= serve_wait_valid && serve_waiting[y] &&
          (serve_freed[y] == serve_freed[serve_wait_entry]) &&
          (urgent_q[y] == urgent_q[serve_wait_entry]) && entry_older_i[y][serve_wait_entry];
      victim_passed |= victim_valid && victim_waiting[y] &&
          (urgent_q[y] == urgent_q[victim_entry]) && entry_older_i[y][victim_entry];
    end
  end

  `SLH_ASSERT(ServeOldestOfClass, !serve_passed)
  `SLH_ASSERT(ServeFreedFirst,
              serve_wait_valid && (serve_freed != '0) |-> serve_freed[serve_wait_entry])
  `SLH_ASSERT(VictimCheckOldestOfClass, !victim_passed)
`endif
  `SLH_COVER(ReadWaitsForVictim, check_valid && victim_hit)

endmodule
