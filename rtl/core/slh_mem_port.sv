// Memory port: AXI4 master to the DRAM controller
//
// Reads have one slot per tracker entry and use the entry number as ARID, so a
// read never waits for room. Writes go through one in-order queue on a single
// AWID and keep their data until the B response, so DRAM applies them in order
// and a later read of a queued line is answered from the queue. A read of a
// line still in the SLC victim buffer, or whose queued write is partial, waits
// until the line can be served, and a queued write waits for any DRAM read of
// its line that is still in flight, so DRAM never reorders the two.
module slh_mem_port
  import slh_pkg::*;
#(
    parameter int unsigned WriteDepth  = 16,
    parameter int unsigned VictimDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Reads from the tracker
    input  logic           rd_valid_i,
    input  mem_read_t      rd_i,
    output logic           rd_data_valid_o,
    output mem_read_data_t rd_data_o,

    // Writes from the tracker and from the SLC victim buffer
    input  logic            wr_valid_i,
    input  mem_write_t      wr_i,
    output logic            wr_ready_o,
    input  logic            victim_valid_i,
    input  mem_write_t      victim_i,
    output logic            victim_ready_o,
    output logic            wr_done_valid_o,
    output mem_write_done_t wr_done_o,

    // Lines in the SLC victim buffer and its read stages
    input logic       [VictimDepth+1:0] victim_line_valid_i,
    input line_addr_t [VictimDepth+1:0] victim_line_i,

    // DRAM master
    output logic     dram_aw_valid_o,
    input  logic     dram_aw_ready_i,
    output dram_ax_t dram_aw_o,
    output logic     dram_w_valid_o,
    input  logic     dram_w_ready_i,
    output axi_w_t   dram_w_o,
    input  logic     dram_b_valid_i,
    output logic     dram_b_ready_o,
    input  dram_b_t  dram_b_i,
    output logic     dram_ar_valid_o,
    input  logic     dram_ar_ready_i,
    output dram_ax_t dram_ar_o,
    input  logic     dram_r_valid_i,
    output logic     dram_r_ready_o,
    input  dram_r_t  dram_r_i,

    // Error events
    output logic       write_error_o,
    output line_addr_t write_error_line_o,
    output axi_resp_e  write_error_resp_o,
    output logic       read_error_o,
    output line_addr_t read_error_line_o,
    output axi_resp_e  read_error_resp_o
);

  `include "slh_assert.svh"

  localparam int unsigned WriteIndexWidth = $clog2(WriteDepth);
  localparam int unsigned WriteCountWidth = $clog2(WriteDepth + 1);
  localparam logic [7:0] BurstLen = 8'(BeatsPerLine - 1);
  localparam logic [2:0] BurstSize = 3'($clog2(BeatBytes));
  localparam logic [3:0] DramCache = 4'b0011;

  typedef logic [WriteIndexWidth-1:0] write_index_t;
  typedef logic [WriteCountWidth-1:0] write_count_t;

  typedef enum logic [2:0] {
    ReadIdle    = 3'd0,
    ReadCheck   = 3'd1,
    ReadAddress = 3'd2,
    ReadDram    = 3'd3,
    ReadServe   = 3'd4
  } read_state_e;

  // The DRAM side takes no response while we are in reset
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Write queue
  // ---------------------------------------------------------------------------

  logic            [WriteDepth-1:0] wq_valid_q;
  mem_write_kind_e [WriteDepth-1:0] wq_kind_q;
  entry_t          [WriteDepth-1:0] wq_entry_q;
  line_addr_t      [WriteDepth-1:0] wq_line_q;
  line_t           [WriteDepth-1:0] wq_data_q;
  line_strb_t      [WriteDepth-1:0] wq_strb_q;
  write_index_t                     wq_head_q;
  write_index_t                     wq_aw_q;
  write_index_t                     wq_w_q;
  write_index_t                     wq_tail_q;
  write_count_t                     wq_count_q;
  write_count_t                     wq_unsent_aw_q;
  write_count_t                     wq_unsent_w_q;
  beat_index_t                      w_beat_q;

  // Enqueue, tracker first, then the victim buffer. Slots held for a waiting
  // read are skipped over by stalling.
  logic            [WriteDepth-1:0] slot_held;
  logic                             push_wr;
  logic                             push_victim;
  write_count_t                     push_count;
  write_index_t                     victim_slot;

  // Victim buffer slots and read stages that hold a line
  // The slots come in as arguments, so a continuous assignment also wakes on
  // a change of the buffer and not only of the line.
  function automatic logic [VictimDepth+1:0] victim_match(
      logic [VictimDepth+1:0] slot_valid, line_addr_t [VictimDepth+1:0] slot_line,
      line_addr_t line);
    logic [VictimDepth+1:0] match;
    for (int v = 0; v < VictimDepth + 2; v++) begin
      match[v] = slot_valid[v] && (slot_line[v] == line);
    end
    return match;
  endfunction

  // A write waits while an older victim of its line is still on its way from
  // the SLC, so the two reach DRAM in age order.
  logic wr_victim_match;

  assign wr_victim_match = |victim_match(victim_line_valid_i, victim_line_i, wr_i.line);

  assign wr_ready_o = (wq_count_q != write_count_t'(WriteDepth)) && !wr_victim_match &&
      !slot_held[wq_tail_q];
  assign victim_ready_o = ((32'(wq_count_q) + 32'(wr_valid_i)) < WriteDepth) &&
      !slot_held[victim_slot];
  assign push_wr = wr_valid_i && wr_ready_o;
  assign push_victim = victim_valid_i && victim_ready_o;
  assign push_count = write_count_t'(push_wr) + write_count_t'(push_victim);
  assign victim_slot = push_wr ? wq_tail_q + write_index_t'(1) : wq_tail_q;

  // AW waits while a DRAM read of the same line is in flight
  logic [NumEntries-1:0] read_in_flight;
  line_addr_t [NumEntries-1:0] read_line_q;
  logic aw_blocked;

  always_comb begin
    aw_blocked = 1'b0;
    for (int e = 0; e < NumEntries; e++) begin
      if (read_in_flight[e] && (read_line_q[e] == wq_line_q[wq_aw_q])) begin
        aw_blocked = 1'b1;
      end
    end
  end

  assign dram_aw_valid_o = (wq_unsent_aw_q != '0) && !aw_blocked;
  assign dram_aw_o.id = DramWriteId;
  assign dram_aw_o.addr = {wq_line_q[wq_aw_q], LineOffsetWidth'(0)};
  assign dram_aw_o.len = BurstLen;
  assign dram_aw_o.size = BurstSize;
  assign dram_aw_o.burst = AxiBurstIncr;
  assign dram_aw_o.cache = DramCache;
  assign dram_aw_o.prot = '0;

  // W beats follow the AW order
  logic w_allowed;

  assign dram_w_valid_o = w_allowed;
  assign dram_w_o.data  = wq_data_q[wq_w_q][BeatWidth*w_beat_q+:BeatWidth];
  assign dram_w_o.strb  = wq_strb_q[wq_w_q][BeatBytes*w_beat_q+:BeatBytes];
  assign dram_w_o.last  = w_beat_q == beat_index_t'(BeatsPerLine - 1);

  logic aw_fire;
  logic w_fire;
  logic w_last_fire;
  logic b_fire;

  assign aw_fire = dram_aw_valid_o && dram_aw_ready_i;
  assign w_fire = dram_w_valid_o && dram_w_ready_i;
  assign w_last_fire = w_fire && dram_w_o.last;
  assign dram_b_ready_o = running_q;
  assign b_fire = dram_b_valid_i && (wq_count_q != '0);

  // W beats of a line go out only after its AW, which AXI does not require but
  // some controllers expect
  assign w_allowed = 32'(wq_unsent_w_q) > 32'(wq_unsent_aw_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_valid_q <= '0;
      wq_kind_q <= '{default: MemWriteVictim};
      wq_entry_q <= '0;
      wq_line_q <= '0;
      wq_strb_q <= '0;
      wq_head_q <= '0;
      wq_aw_q <= '0;
      wq_w_q <= '0;
      wq_tail_q <= '0;
      wq_count_q <= '0;
      wq_unsent_aw_q <= '0;
      wq_unsent_w_q <= '0;
      w_beat_q <= '0;
    end else begin
      if (push_wr) begin
        wq_valid_q[wq_tail_q] <= 1'b1;
        wq_kind_q[wq_tail_q]  <= wr_i.kind;
        wq_entry_q[wq_tail_q] <= wr_i.entry;
        wq_line_q[wq_tail_q]  <= wr_i.line;
        wq_strb_q[wq_tail_q]  <= wr_i.strb;
      end
      if (push_victim) begin
        wq_valid_q[victim_slot] <= 1'b1;
        wq_kind_q[victim_slot]  <= victim_i.kind;
        wq_entry_q[victim_slot] <= victim_i.entry;
        wq_line_q[victim_slot]  <= victim_i.line;
        wq_strb_q[victim_slot]  <= victim_i.strb;
      end
      wq_tail_q <= wq_tail_q + write_index_t'(push_count);

      if (aw_fire) begin
        wq_aw_q <= wq_aw_q + write_index_t'(1);
      end
      if (w_fire) begin
        w_beat_q <= w_beat_q + beat_index_t'(1);
        if (dram_w_o.last) begin
          wq_w_q <= wq_w_q + write_index_t'(1);
        end
      end
      if (b_fire) begin
        wq_valid_q[wq_head_q] <= 1'b0;
        wq_head_q <= wq_head_q + write_index_t'(1);
      end

      wq_count_q <= wq_count_q + push_count - write_count_t'(b_fire);
      wq_unsent_aw_q <= wq_unsent_aw_q + push_count - write_count_t'(aw_fire);
      wq_unsent_w_q <= wq_unsent_w_q + push_count - write_count_t'(w_last_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_wr) begin
      wq_data_q[wq_tail_q] <= wr_i.data;
    end
    if (push_victim) begin
      wq_data_q[victim_slot] <= victim_i.data;
    end
  end

  // Write completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_done_valid_o <= 1'b0;
      wr_done_o <= '0;
      write_error_o <= 1'b0;
      write_error_line_o <= '0;
      write_error_resp_o <= AxiRespOkay;
    end else begin
      wr_done_valid_o <= b_fire;
      wr_done_o.entry <= wq_entry_q[wq_head_q];
      wr_done_o.line <= wq_line_q[wq_head_q];
      wr_done_o.err <= (dram_b_i.resp == AxiRespOkay) ? ErrOkay : ErrData;
      wr_done_o.notify <= wq_kind_q[wq_head_q] == MemWritePersist;
      write_error_o <= b_fire && (dram_b_i.resp != AxiRespOkay);
      write_error_line_o <= wq_line_q[wq_head_q];
      write_error_resp_o <= dram_b_i.resp;
    end
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  read_state_e [NumEntries-1:0] read_state_q;
  write_index_t [NumEntries-1:0] read_slot_q;

  // One read is checked against the queues per cycle: a new arrival first, else
  // the lowest entry still waiting for its line to settle.
  logic check_valid;
  entry_t check_entry;
  line_addr_t check_line;

  always_comb begin
    check_valid = rd_valid_i;
    check_entry = rd_i.entry;
    check_line  = rd_i.line;
    if (!rd_valid_i) begin
      for (int e = NumEntries - 1; e >= 0; e--) begin
        if (read_state_q[e] == ReadCheck) begin
          check_valid = 1'b1;
          check_entry = entry_t'(e);
          check_line  = read_line_q[e];
        end
      end
    end
  end

  // Serving from the queue takes a copy, because the slot may retire meanwhile
  logic serve_active_q;
  entry_t serve_entry_q;
  beat_index_t serve_beat_q;
  line_t serve_data_q;

  // Youngest queued write of the line, and any victim still on its way
  logic wq_hit;
  write_index_t wq_hit_slot;
  logic victim_hit;

  always_comb begin
    wq_hit = 1'b0;
    wq_hit_slot = '0;
    for (int offset = 0; offset < WriteDepth; offset++) begin
      if (wq_valid_q[wq_head_q+write_index_t'(offset)] &&
          (wq_line_q[wq_head_q+write_index_t'(offset)] == check_line)) begin
        wq_hit = 1'b1;
        wq_hit_slot = wq_head_q + write_index_t'(offset);
      end
    end
  end

  assign victim_hit = |victim_match(victim_line_valid_i, victim_line_i, check_line);

  // A read that matches a full queued write is served from it. When the return
  // path is busy the read waits with its slot held, so the slot is not reused
  // even if the write's B response retires it meanwhile. Waiting reads go first.
  logic   serve_wait_valid;
  entry_t serve_wait_entry;

  always_comb begin
    slot_held = '0;
    serve_wait_valid = 1'b0;
    serve_wait_entry = '0;
    for (int e = NumEntries - 1; e >= 0; e--) begin
      if (read_state_q[e] == ReadServe) begin
        slot_held[read_slot_q[e]] = 1'b1;
        serve_wait_valid = 1'b1;
        serve_wait_entry = entry_t'(e);
      end
    end
  end

  logic check_wait;
  logic queue_match;
  logic serve_from_wait;
  logic serve_from_check;
  logic serve_start;
  entry_t serve_start_entry;
  write_index_t serve_start_slot;

  assign check_wait = victim_hit || (wq_hit && !(&wq_strb_q[wq_hit_slot]));
  assign queue_match = check_valid && !check_wait && wq_hit;
  assign serve_from_wait = !serve_active_q && serve_wait_valid;
  assign serve_from_check = !serve_active_q && !serve_wait_valid && queue_match;
  assign serve_start = serve_from_wait || serve_from_check;
  assign serve_start_entry = serve_from_wait ? serve_wait_entry : check_entry;
  assign serve_start_slot = serve_from_wait ? read_slot_q[serve_wait_entry] : wq_hit_slot;

  // A victim that reaches the queue answers every read that was waiting for
  // it, unless a younger victim of the same line is still on its way. A line
  // can be evicted again while its first victim waits, after a full-line
  // write filled it without a read.
  logic [NumEntries-1:0] push_match;
  logic [VictimDepth+1:0] push_line_match;
  logic push_youngest;

  assign push_line_match = victim_match(victim_line_valid_i, victim_line_i, victim_i.line);

  assign push_youngest   = $countones(push_line_match) <= 1;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      if (check_valid && (check_entry == entry_t'(e))) begin
        push_match[e] = check_wait && (check_line == victim_i.line);
      end else begin
        push_match[e] = (read_state_q[e] == ReadCheck) && (read_line_q[e] == victim_i.line);
      end
      push_match[e] = push_match[e] && push_victim && push_youngest && (&victim_i.strb);
    end
  end

  // AR issue, round-robin over the waiting entries, so that no read waits
  // for more than one AR of every other entry. Once offered, the AR stays on
  // that entry until it is taken, as AXI requires.
  logic   [NumEntries-1:0] ar_request;
  logic   [NumEntries-1:0] ar_grant;
  logic                    ar_pending;
  entry_t                  ar_next;
  entry_t                  ar_entry;
  logic                    ar_held_q;
  entry_t                  ar_held_entry_q;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      ar_request[e] = read_state_q[e] == ReadAddress;
    end
  end

  slh_rr_arb #(
      .NUM_REQ(NumEntries)
  ) u_ar_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (ar_request),
      .advance_i    (dram_ar_valid_o && dram_ar_ready_i),
      .grant_o      (ar_grant),
      .grant_index_o(ar_next),
      .grant_valid_o(ar_pending)
  );

  assign ar_entry = ar_held_q ? ar_held_entry_q : ar_next;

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
  assign dram_ar_o.addr = {read_line_q[ar_entry], LineOffsetWidth'(0)};
  assign dram_ar_o.len = BurstLen;
  assign dram_ar_o.size = BurstSize;
  assign dram_ar_o.burst = AxiBurstIncr;
  assign dram_ar_o.cache = DramCache;
  assign dram_ar_o.prot = '0;

  // Queue data has priority over DRAM data on the return path, holding R for at
  // most one line.
  assign dram_r_ready_o = running_q && !serve_active_q;

  logic r_fire;
  logic r_last_fire;
  entry_t r_entry;
  beat_index_t [NumEntries-1:0] r_beat_q;

  assign r_fire = dram_r_valid_i && dram_r_ready_o;
  assign r_last_fire = r_fire && dram_r_i.last;
  assign r_entry = entry_t'(dram_r_i.id);

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      read_in_flight[e] = (read_state_q[e] == ReadDram) || (read_state_q[e] == ReadAddress);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_state_q <= '{default: ReadIdle};
      read_slot_q <= '0;
      read_line_q <= '0;
      serve_active_q <= 1'b0;
      serve_entry_q <= '0;
      serve_beat_q <= '0;
    end else begin
      if (rd_valid_i) begin
        read_line_q[rd_i.entry] <= rd_i.line;
      end
      if (check_valid) begin
        read_slot_q[check_entry] <= wq_hit_slot;
        if (check_wait) begin
          read_state_q[check_entry] <= ReadCheck;
        end else if (queue_match) begin
          read_state_q[check_entry] <= serve_from_check ? ReadIdle : ReadServe;
        end else begin
          read_state_q[check_entry] <= ReadAddress;
        end
      end
      if (serve_from_wait) begin
        read_state_q[serve_wait_entry] <= ReadIdle;
      end
      for (int e = 0; e < NumEntries; e++) begin
        if (push_match[e]) begin
          read_state_q[e] <= ReadServe;
          read_slot_q[e]  <= victim_slot;
        end
      end
      if (dram_ar_valid_o && dram_ar_ready_i) begin
        read_state_q[ar_entry] <= ReadDram;
      end
      if (r_last_fire) begin
        read_state_q[r_entry] <= ReadIdle;
      end

      if (serve_start) begin
        serve_active_q <= 1'b1;
        serve_entry_q  <= serve_start_entry;
        serve_beat_q   <= '0;
      end else if (serve_active_q) begin
        serve_beat_q <= serve_beat_q + beat_index_t'(1);
        if (serve_beat_q == beat_index_t'(BeatsPerLine - 1)) begin
          serve_active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (serve_start) begin
      serve_data_q <= wq_data_q[serve_start_slot];
    end
  end

  // Read data to the tracker
  always_comb begin
    rd_data_valid_o = serve_active_q || r_fire;
    if (serve_active_q) begin
      rd_data_o.entry = serve_entry_q;
      rd_data_o.beat = serve_beat_q;
      rd_data_o.data = serve_data_q[BeatWidth*serve_beat_q+:BeatWidth];
      rd_data_o.err = ErrOkay;
      rd_data_o.from_queue = 1'b1;
    end else begin
      rd_data_o.entry = r_entry;
      rd_data_o.beat = r_beat_q[r_entry];
      rd_data_o.data = dram_r_i.data;
      rd_data_o.err = (dram_r_i.resp == AxiRespOkay) ? ErrOkay : ErrData;
      rd_data_o.from_queue = 1'b0;
    end
  end

  // DRAM beats arrive in order within a burst, so we count them per entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_beat_q <= '0;
    end else if (r_fire) begin
      r_beat_q[r_entry] <= dram_r_i.last ? '0 : r_beat_q[r_entry] + beat_index_t'(1);
    end
  end

  // Read errors, reported once per burst with the first error response
  logic      [NumEntries-1:0] r_error_q;
  axi_resp_e [NumEntries-1:0] r_error_resp_q;
  logic                       r_error_beat;
  logic                       r_error_seen;
  axi_resp_e                  r_error_resp;

  assign r_error_beat = dram_r_i.resp != AxiRespOkay;
  assign r_error_seen = r_error_q[r_entry] || r_error_beat;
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
      read_error_line_o <= read_line_q[r_entry];
      read_error_resp_o <= r_error_resp;
    end
  end

  // Checks
  `SLH_ASSERT_INIT(WriteDepthPowerOfTwo, (WriteDepth & (WriteDepth - 1)) == 0)
  `SLH_ASSERT(ReadSlotFree, rd_valid_i |-> read_state_q[rd_i.entry] == ReadIdle)
  `SLH_ASSERT(ReadDataExpected, r_fire |-> read_state_q[r_entry] == ReadDram)
  `SLH_ASSERT(ReadBurstLength,
              r_fire && dram_r_i.last |-> r_beat_q[r_entry] == beat_index_t'(BeatsPerLine - 1))
  `SLH_ASSERT(WriteResponseExpected, dram_b_valid_i |-> wq_count_q != '0)
  `SLH_ASSERT(WriteResponseId, dram_b_valid_i |-> dram_b_i.id == DramWriteId)
  `SLH_ASSERT(QueueNoOverflow, 32'(wq_count_q) + 32'(push_count) <= WriteDepth)
  `SLH_ASSERT(AwOrderKept, 32'(wq_unsent_aw_q) <= 32'(wq_count_q))
  `SLH_ASSERT(AwStable, dram_aw_valid_o && !dram_aw_ready_i |=> dram_aw_valid_o && $stable
                        (dram_aw_o))
  `SLH_ASSERT(ArStable, dram_ar_valid_o && !dram_ar_ready_i |=> dram_ar_valid_o && $stable
                        (dram_ar_o))
  `SLH_ASSERT(ArGrantRequested, (ar_grant & ~ar_request) == '0)
  `SLH_ASSERT(ArHeldStillWaiting, ar_held_q |-> ar_request[ar_held_entry_q])
  `SLH_ASSERT(WStable, dram_w_valid_o && !dram_w_ready_i |=> dram_w_valid_o && $stable(dram_w_o))

  // Writes leave in queue order: AW and W only for queued lines, W behind its
  // own AW, and B only for the oldest line, once its W burst is out
  `SLH_ASSERT(AwForQueuedLine, dram_aw_valid_o |-> wq_valid_q[wq_aw_q])
  `SLH_ASSERT(WBehindItsAw,
              dram_w_valid_o |-> wq_valid_q[wq_w_q] && (32'(wq_unsent_aw_q) < 32'(wq_unsent_w_q)))
  `SLH_ASSERT(BForOldestSentLine,
              b_fire |-> wq_valid_q[wq_head_q] && (32'(wq_unsent_w_q) < 32'(wq_count_q)))

  // A read that finds its line queued never goes to DRAM from that check
  `SLH_ASSERT(QueuedLineNotRead, check_valid && wq_hit |=> !read_in_flight[$past(check_entry)])

endmodule
