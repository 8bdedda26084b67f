// Proof wrapper of the memory port
//
// The tracker, the victim buffer and DRAM are free inputs, held only to what
// each promises. Every write carries a tag in its data (its queue slot and a
// count of the writes that slot has taken), so each W burst names the write
// it carries, and a small reference queue follows each write from its push
// to its B. Lines are narrowed to LineBits bits.
module slh_mem_port_formal
  import slh_pkg::*;
#(
    parameter int unsigned WriteDepth  = 2,
    parameter int unsigned VictimDepth = 1,
    parameter int unsigned UsedEntries = 2,
    parameter int unsigned LineBits    = 1
) (
    input logic clk_i,

    // Tracker
    input logic                           rd_valid_i,
    input logic [$clog2(UsedEntries)-1:0] rd_entry_i,
    input logic [           LineBits-1:0] rd_line_i,
    input logic                           rd_urgent_i,
    input logic                           wr_valid_i,
    input logic [           LineBits-1:0] wr_line_i,
    input logic                           wr_persist_i,
    input logic                           wr_token_i,
    input logic                           victim_valid_i,
    input logic [           LineBits-1:0] victim_write_line_i,

    // Victim buffer
    input logic [VictimDepth+1:0]               buffer_line_valid_i,
    input logic [VictimDepth+1:0][LineBits-1:0] buffer_line_i,

    // DRAM
    input logic                                dram_aw_ready_i,
    input logic                                dram_w_ready_i,
    input logic                                dram_b_valid_i,
    input logic                                dram_b_id_i,
    input axi_resp_e                           dram_b_resp_i,
    input logic                                dram_ar_ready_i,
    input logic                                dram_r_valid_i,
    input logic      [$clog2(UsedEntries)-1:0] dram_r_id_i,
    input axi_resp_e                           dram_r_resp_i,
    input logic                                dram_r_last_i
);

  localparam int unsigned SlotBits = $clog2(WriteDepth);
  localparam int unsigned GenBits = 2;
  localparam int unsigned TagBits = GenBits + SlotBits;
  localparam int unsigned EntryBits = $clog2(UsedEntries);
  localparam int unsigned NumWriteIds = 2;
  localparam int unsigned WriteCountBits = $clog2(WriteDepth + 1);

  // At most WriteDepth writes are live and one clean to physical storage is
  // open, so neither the in-flight lists nor the persist records ever fill
  // and the port behaves as at its full sizes
  localparam int unsigned InflightDepth = WriteDepth;
  localparam int unsigned PersistDepth = 2;

  // AW runs at most two lines ahead of the W burst that starts next
  localparam int unsigned AwAhead = 2;

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [GenBits-1:0] gen_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [LineBits-1:0] narrow_line_t;
  typedef logic [WriteDepth-1:0] slot_mask_t;

  // Reset in the first cycle only. The proof script simulates that cycle and
  // starts the proof from the state it leaves.
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // Reference queue. A write is live from its push to its B, or until it is
  // dropped. Slots are numbered in push order, the tracker's line first.
  slot_mask_t                                     live_q;
  slot_mask_t                                     lane_q;
  slot_mask_t                                     promoted_q;
  slot_mask_t                                     droppable_q;
  slot_mask_t                                     sent_q;
  slot_mask_t                                     done_q;
  slot_mask_t                                     id_q;
  narrow_line_t [ WriteDepth-1:0]                 line_q;
  gen_t         [ WriteDepth-1:0]                 gen_q;
  logic         [ WriteDepth-1:0][WriteDepth-1:0] older_q;
  slot_t                                          tail_q;

  // Inputs to the port
  logic                                           wr_ready;
  logic                                           victim_ready;
  mem_read_t                                      rd;
  mem_write_t                                     wr;
  mem_write_t                                     victim;
  line_addr_t   [VictimDepth+1:0]                 victim_line;
  dram_b_t                                        dram_b;
  dram_r_t                                        dram_r;

  // A token is a persist with no strobes and takes no slot
  function automatic mem_write_t make_write(narrow_line_t line, logic persist, logic token,
                                            tag_t tag);
    mem_write_t write;
    write = '0;
    write.kind = persist ? MemWritePersist : MemWriteNoAlloc;
    write.line = line_addr_t'(line);
    write.strb = token ? '0 : '1;
    for (int b = 0; b < BeatsPerLine; b++) begin
      write.data[BeatWidth*b+:8] = 8'({tag, 2'(b)});
    end
    return write;
  endfunction

  logic  wr_taken;
  logic  wr_is_token;
  logic  push_wr;
  logic  push_victim;
  slot_t victim_slot;
  tag_t  wr_tag;
  tag_t  victim_tag;

  assign wr_is_token = wr_persist_i && wr_token_i;
  assign wr_taken = wr_valid_i && wr_ready;
  assign push_wr = wr_taken && !wr_is_token;
  assign push_victim = victim_valid_i && victim_ready;
  assign victim_slot = tail_q + slot_t'(push_wr);
  assign wr_tag = {gen_q[tail_q] + gen_t'(1), tail_q};
  assign victim_tag = {gen_q[victim_slot] + gen_t'(1), victim_slot};

  always_comb begin
    rd = '{
        entry: entry_t'(rd_entry_i),
        line: line_addr_t'(rd_line_i),
        time_critical: rd_urgent_i
    };
    wr = make_write(wr_line_i, wr_persist_i, wr_token_i, wr_tag);
    victim = make_write(victim_write_line_i, 1'b0, 1'b0, victim_tag);
    for (int v = 0; v < VictimDepth + 2; v++) begin
      victim_line[v] = line_addr_t'(buffer_line_i[v]);
    end
    dram_b = '{id: dram_b_id_i ? DramPersistId : DramWriteId, resp: dram_b_resp_i};
    dram_r = '{id: DramIdWidth'(dram_r_id_i), data: '0, resp: dram_r_resp_i, last: dram_r_last_i};
  end

  // Port
  logic                                             rd_data_valid;
  mem_read_data_t                                   rd_data;
  logic                                             queue_line_valid;
  mem_queue_line_t                                  queue_line;
  logic                                             wr_done_valid;
  mem_write_done_t                                  wr_done;
  logic                                             dram_aw_valid;
  dram_ax_t                                         dram_aw;
  logic                                             dram_w_valid;
  axi_w_t                                           dram_w;
  logic                                             dram_b_ready;
  logic                                             dram_ar_valid;
  dram_ax_t                                         dram_ar;
  logic                                             dram_r_ready;

  // Reads come in admission order here
  logic            [NumEntries-1:0][NumEntries-1:0] entry_older;

  slh_age_matrix #(
      .NUM(NumEntries)
  ) u_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .alloc_valid_i(rd_valid_i),
      .alloc_index_i(rd.entry),
      .live_i       ('0),
      .older_o      (entry_older)
  );

  slh_mem_port #(
      .WriteDepth   (WriteDepth),
      .VictimDepth  (VictimDepth),
      .InflightDepth(InflightDepth),
      .PersistDepth (PersistDepth)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .rd_valid_i         (rd_valid_i),
      .rd_i               (rd),
      .entry_older_i      (entry_older),
      .rd_data_valid_o    (rd_data_valid),
      .rd_data_o          (rd_data),
      .queue_line_valid_o (queue_line_valid),
      .queue_line_o       (queue_line),
      .wr_valid_i         (wr_valid_i),
      .wr_i               (wr),
      .wr_ready_o         (wr_ready),
      .victim_valid_i     (victim_valid_i),
      .victim_i           (victim),
      .victim_ready_o     (victim_ready),
      .wr_done_valid_o    (wr_done_valid),
      .wr_done_o          (wr_done),
      .victim_line_valid_i(buffer_line_valid_i),
      .victim_line_i      (victim_line),
      .dram_aw_valid_o    (dram_aw_valid),
      .dram_aw_ready_i    (dram_aw_ready_i),
      .dram_aw_o          (dram_aw),
      .dram_w_valid_o     (dram_w_valid),
      .dram_w_ready_i     (dram_w_ready_i),
      .dram_w_o           (dram_w),
      .dram_b_valid_i     (dram_b_valid_i),
      .dram_b_ready_o     (dram_b_ready),
      .dram_b_i           (dram_b),
      .dram_ar_valid_o    (dram_ar_valid),
      .dram_ar_ready_i    (dram_ar_ready_i),
      .dram_ar_o          (dram_ar),
      .dram_r_valid_i     (dram_r_valid_i),
      .dram_r_ready_o     (dram_r_ready),
      .dram_r_i           (dram_r),
      .write_error_o      (),
      .write_error_line_o (),
      .write_error_resp_o (),
      .read_error_o       (),
      .read_error_line_o  (),
      .read_error_resp_o  ()
  );

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = dram_aw_valid && dram_aw_ready_i;
  assign w_fire  = dram_w_valid && dram_w_ready_i;
  assign b_fire  = dram_b_valid_i && dram_b_ready;
  assign ar_fire = dram_ar_valid && dram_ar_ready_i;
  assign r_fire  = dram_r_valid_i && dram_r_ready;

  // AWs whose W burst has not started, in AW order
  narrow_line_t [AwAhead-1:0] aw_line_q;
  logic         [AwAhead-1:0] aw_id_q;
  logic                       aw_head_q;
  logic         [        1:0] aw_count_q;
  narrow_line_t               aw_line;
  logic                       aw_id;

  assign aw_line = dram_aw.addr[LineOffsetWidth+:LineBits];
  assign aw_id   = dram_aw.id == DramPersistId;

  // The W burst in progress. Its first beat names the write and takes the
  // oldest AW waiting.
  beat_index_t  w_beat_q;
  tag_t         w_tag_q;
  logic         w_first;
  tag_t         w_tag;
  slot_t        w_slot;
  logic         pair;
  narrow_line_t w_line;
  logic         w_id;

  assign w_first = dram_w_valid && (w_beat_q == '0);
  assign w_tag = dram_w.data[2+:TagBits];
  assign w_slot = w_tag[SlotBits-1:0];
  assign pair = w_fire && (w_beat_q == '0);
  assign w_line = aw_line_q[aw_head_q];
  assign w_id = aw_id_q[aw_head_q];

  // Writes at DRAM per write ID, in AW order, so a B names its write
  slot_t      [NumWriteIds-1:0][WriteDepth-1:0] b_slot_q;
  slot_t      [NumWriteIds-1:0]                 b_head_q;
  logic       [NumWriteIds-1:0][    SlotBits:0] b_count_q;
  slot_t                                        b_slot;
  logic                                         b_error;
  slot_mask_t                                   b_mask;

  assign b_slot  = b_slot_q[dram_b_id_i][b_head_q[dram_b_id_i]];
  assign b_error = dram_b_resp_i != AxiRespOkay;
  assign b_mask  = b_fire ? slot_mask_t'(1) << b_slot : '0;

  // A write that a later persist write or token may have dropped is taken as
  // dropped once a later write of its line starts its W burst, because a
  // dropped write is never sent and a sent one goes first.
  slot_mask_t kill;
  slot_mask_t freed;

  always_comb begin
    kill = '0;
    for (int k = 0; k < WriteDepth; k++) begin
      if (pair && live_q[k] && !sent_q[k] && droppable_q[k] && (line_q[k] == line_q[w_slot]) &&
          older_q[k][w_slot]) begin
        kill[k] = 1'b1;
      end
    end
  end

  assign freed = b_mask | kill;

  // Youngest live write of a line, not freed in this cycle
  function automatic logic [SlotBits:0] youngest(
      slot_mask_t live, narrow_line_t [WriteDepth-1:0] lines,
      logic [WriteDepth-1:0][WriteDepth-1:0] older, narrow_line_t line);
    logic [SlotBits:0] pick;
    pick = '0;
    for (int k = 0; k < WriteDepth; k++) begin
      logic newest;
      newest = live[k] && (lines[k] == line);
      for (int j = 0; j < WriteDepth; j++) begin
        if (live[j] && (lines[j] == line) && older[k][j]) begin
          newest = 1'b0;
        end
      end
      if (newest) begin
        pick = {1'b1, slot_t'(k)};
      end
    end
    return pick;
  endfunction

  // The open clean to physical storage and the write whose B it waits for
  logic                      persist_open_q;
  logic                      persist_token_q;
  narrow_line_t              persist_line_q;
  logic                      persist_wait_q;
  slot_t                     persist_slot_q;
  logic                      persist_error_q;
  logic                      persist_push;
  logic         [SlotBits:0] token_target;

  assign persist_push = wr_taken && wr_persist_i;
  assign token_target = youngest(live_q & ~freed, line_q, older_q, wr_line_i);

  // Reference queue updates
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      live_q <= '0;
      lane_q <= '0;
      promoted_q <= '0;
      droppable_q <= '0;
      sent_q <= '0;
      done_q <= '0;
      id_q <= '0;
      line_q <= '0;
      gen_q <= '0;
      older_q <= '0;
      tail_q <= '0;
      aw_line_q <= '0;
      aw_id_q <= '0;
      aw_head_q <= '0;
      aw_count_q <= '0;
      w_beat_q <= '0;
      w_tag_q <= '0;
      b_slot_q <= '0;
      b_head_q <= '0;
      b_count_q <= '0;
    end else begin
      live_q <= live_q & ~freed;

      // A persist write may drop the older unsent writes of its line, and a
      // token those older than the write it waits for, which it may promote
      if (persist_push && !wr_is_token) begin
        for (int k = 0; k < WriteDepth; k++) begin
          if (live_q[k] && !sent_q[k] && !lane_q[k] && (line_q[k] == wr_line_i)) begin
            droppable_q[k] <= 1'b1;
          end
        end
      end
      if (persist_push && wr_is_token && token_target[SlotBits]) begin
        promoted_q[token_target[SlotBits-1:0]] <= 1'b1;
        for (int k = 0; k < WriteDepth; k++) begin
          if (live_q[k] && !sent_q[k] && !lane_q[k] && (line_q[k] == wr_line_i) &&
              (slot_t'(k) != token_target[SlotBits-1:0])) begin
            droppable_q[k] <= 1'b1;
          end
        end
      end

      // Pushes
      if (push_wr) begin
        live_q[tail_q] <= 1'b1;
        lane_q[tail_q] <= wr_persist_i;
        promoted_q[tail_q] <= 1'b0;
        droppable_q[tail_q] <= 1'b0;
        sent_q[tail_q] <= 1'b0;
        done_q[tail_q] <= 1'b0;
        line_q[tail_q] <= wr_line_i;
        gen_q[tail_q] <= wr_tag[TagBits-1:SlotBits];
        for (int j = 0; j < WriteDepth; j++) begin
          older_q[j][tail_q] <= slot_t'(j) != tail_q;
          older_q[tail_q][j] <= 1'b0;
        end
      end
      if (push_victim) begin
        live_q[victim_slot] <= 1'b1;
        lane_q[victim_slot] <= 1'b0;
        promoted_q[victim_slot] <= 1'b0;
        droppable_q[victim_slot] <= 1'b0;
        sent_q[victim_slot] <= 1'b0;
        done_q[victim_slot] <= 1'b0;
        line_q[victim_slot] <= victim_write_line_i;
        gen_q[victim_slot] <= victim_tag[TagBits-1:SlotBits];
        for (int j = 0; j < WriteDepth; j++) begin
          older_q[j][victim_slot] <= slot_t'(j) != victim_slot;
          older_q[victim_slot][j] <= 1'b0;
        end
      end
      tail_q <= tail_q + slot_t'(push_wr) + slot_t'(push_victim);

      // AW, W and B
      if (w_fire) begin
        w_beat_q <= w_beat_q + beat_index_t'(1);
        if (w_beat_q == beat_index_t'(BeatsPerLine - 1)) begin
          done_q[w_tag_q[SlotBits-1:0]] <= 1'b1;
        end
      end
      if (pair) begin
        w_tag_q <= w_tag;
        sent_q[w_slot] <= 1'b1;
        id_q[w_slot] <= w_id;
        b_slot_q[w_id][b_head_q[w_id]+slot_t'(b_count_q[w_id])] <= w_slot;
        aw_head_q <= !aw_head_q;
      end
      if (aw_fire) begin
        aw_line_q[aw_head_q^aw_count_q[0]] <= aw_line;
        aw_id_q[aw_head_q^aw_count_q[0]]   <= aw_id;
      end
      aw_count_q <= aw_count_q + 2'(aw_fire) - 2'(pair);
      for (int id = 0; id < NumWriteIds; id++) begin
        b_count_q[id] <= b_count_q[id] + (SlotBits + 1)'(pair && (w_id == 1'(id))) -
            (SlotBits + 1)'(b_fire && (dram_b_id_i == 1'(id)));
        if (b_fire && (dram_b_id_i == 1'(id))) begin
          b_head_q[id] <= b_head_q[id] + slot_t'(1);
        end
      end
    end
  end

  // Reads: busy from the tracker's request to its fourth data beat, at DRAM
  // from the AR to the last R beat. A read also remembers the writes of its
  // line that were live when it arrived, until each has its B or is dropped.
  logic       [UsedEntries-1:0]               rd_busy_q;
  logic       [UsedEntries-1:0][         2:0] rd_beats_q;
  logic       [UsedEntries-1:0][LineBits-1:0] rd_line_q;
  logic       [UsedEntries-1:0]               at_dram_q;
  logic       [UsedEntries-1:0][         2:0] r_beats_q;
  slot_mask_t [UsedEntries-1:0]               guard_q;
  logic       [UsedEntries-1:0]               waited_q;
  logic       [UsedEntries-1:0]               arrived_hit_q;

  slot_mask_t                                 guard_hit;

  always_comb begin
    for (int k = 0; k < WriteDepth; k++) begin
      guard_hit[k] = live_q[k] && !freed[k] && (line_q[k] == rd_line_i);
    end
  end

  // The free victim path can drop a line without a push, so a read that met
  // the path is not held to the queue
  logic buffer_hit;

  always_comb begin
    buffer_hit = 1'b0;
    for (int v = 0; v < VictimDepth + 2; v++) begin
      buffer_hit = buffer_hit || (buffer_line_valid_i[v] && (buffer_line_i[v] == rd_line_i));
    end
  end

  // The offered victim is the head of the victim buffer, so its line is
  // also in the path that holds back tracker writes of the line
  logic victim_in_path;

  always_comb begin
    victim_in_path = 1'b0;
    for (int v = 0; v < VictimDepth + 2; v++) begin
      victim_in_path = victim_in_path ||
          (buffer_line_valid_i[v] && (buffer_line_i[v] == victim_write_line_i));
    end
  end

  // Handshake history for the stability checks
  logic     aw_wait_q;
  logic     w_wait_q;
  logic     ar_wait_q;
  dram_ax_t aw_last_q;
  axi_w_t   w_last_q;
  dram_ax_t ar_last_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      rd_busy_q <= '0;
      rd_beats_q <= '0;
      at_dram_q <= '0;
      r_beats_q <= '0;
      guard_q <= '0;
      waited_q <= '0;
      arrived_hit_q <= '0;
      aw_wait_q <= 1'b0;
      w_wait_q <= 1'b0;
      ar_wait_q <= 1'b0;
      persist_open_q <= 1'b0;
      persist_token_q <= 1'b0;
      persist_line_q <= '0;
      persist_wait_q <= 1'b0;
      persist_slot_q <= '0;
      persist_error_q <= 1'b0;
    end else begin
      // A token fails on a B error of any write of its line while it waits,
      // a persist write only on its own
      if (persist_open_q && persist_wait_q && b_fire) begin
        if (b_slot == persist_slot_q) begin
          persist_wait_q <= 1'b0;
        end
        if (b_error && (line_q[b_slot] == persist_line_q) &&
            (persist_token_q || (b_slot == persist_slot_q))) begin
          persist_error_q <= 1'b1;
        end
      end
      if (wr_done_valid) begin
        persist_open_q <= 1'b0;
      end
      if (persist_push) begin
        persist_open_q  <= 1'b1;
        persist_token_q <= wr_is_token;
        persist_line_q  <= wr_line_i;
        persist_wait_q  <= wr_is_token ? token_target[SlotBits] : 1'b1;
        persist_slot_q  <= wr_is_token ? token_target[SlotBits-1:0] : tail_q;
        persist_error_q <= wr_is_token && b_fire && b_error && (line_q[b_slot] == wr_line_i);
      end

      for (int e = 0; e < UsedEntries; e++) begin
        guard_q[e] <= guard_q[e] & ~freed;
        if ((guard_q[e] != '0) && ((guard_q[e] & ~freed) == '0)) begin
          waited_q[e] <= 1'b1;
        end
        if (rd_data_valid && (rd_data.entry == entry_t'(e))) begin
          rd_beats_q[e] <= rd_beats_q[e] + 3'd1;
          if (rd_beats_q[e] == 3'(BeatsPerLine - 1)) begin
            rd_busy_q[e] <= 1'b0;
          end
        end
        if (queue_line_valid && (queue_line.entry == entry_t'(e))) begin
          rd_busy_q[e] <= 1'b0;
        end
        if (rd_valid_i && (rd_entry_i == EntryBits'(e))) begin
          rd_busy_q[e] <= 1'b1;
          rd_beats_q[e] <= '0;
          rd_line_q[e] <= rd_line_i;
          guard_q[e] <= guard_hit;
          arrived_hit_q[e] <= (guard_hit != '0) && !buffer_hit;
          waited_q[e] <= 1'b0;
        end
        if (ar_fire && (dram_ar.id == DramIdWidth'(e))) begin
          at_dram_q[e] <= 1'b1;
          r_beats_q[e] <= '0;
        end
        if (r_fire && (dram_r_id_i == EntryBits'(e))) begin
          r_beats_q[e] <= r_beats_q[e] + 3'd1;
          if (dram_r_last_i) begin
            at_dram_q[e] <= 1'b0;
          end
        end
      end

      aw_wait_q <= dram_aw_valid && !dram_aw_ready_i;
      w_wait_q  <= dram_w_valid && !dram_w_ready_i;
      ar_wait_q <= dram_ar_valid && !dram_ar_ready_i;
      aw_last_q <= dram_aw;
      w_last_q  <= dram_w;
      ar_last_q <= dram_ar;
    end
  end

  // Tracker and DRAM promises. DRAM answers the writes of one ID in AW order,
  // each only after its last W beat, and may answer the two IDs in any order.
  always_comb begin
    if (rst_n) begin
      if (rd_valid_i) begin
        assume (!rd_busy_q[rd_entry_i]);
      end
      if (wr_valid_i && wr_persist_i) begin
        assume (!persist_open_q);
      end
      if (victim_valid_i) begin
        assume (victim_in_path);
      end
      if (dram_b_valid_i) begin
        assume (b_count_q[dram_b_id_i] != '0);
        assume (done_q[b_slot]);
      end
      if (dram_r_valid_i) begin
        assume (at_dram_q[dram_r_id_i]);
        assume (dram_r_last_i == (r_beats_q[dram_r_id_i] == 3'(BeatsPerLine - 1)));
      end
    end
  end

  // State of the port that the invariants below compare with the reference
  function automatic logic carries_tag(line_t data, tag_t tag);
    logic match;
    match = 1'b1;
    for (int b = 0; b < BeatsPerLine; b++) begin
      match = match && (data[BeatWidth*b+:8] == 8'({tag, 2'(b)}));
    end
    return match;
  endfunction

  // Read states of slh_mem_reads, whose enum a hierarchical name cannot reach
  localparam logic [2:0] ReadIdle = 3'd0;
  localparam logic [2:0] ReadVictim = 3'd1;
  localparam logic [2:0] ReadAddress = 3'd2;
  localparam logic [2:0] ReadDram = 3'd3;
  localparam logic [2:0] ReadServe = 3'd4;

  line_t [WriteDepth-1:0] slot_data;

  for (genvar k = 0; k < WriteDepth; k++) begin : gen_slot_data
    assign slot_data[k] = dut.gen_bank[k%2].u_ram.gen_registers.mem_q[k/2];
  end

  logic        [        1:0] buffer_valid;
  tag_t        [        1:0] buffer_tag;
  logic        [        1:0] aw_pending;
  int unsigned               aw_pending_on[NumWriteIds];
  logic        [AwAhead-1:0] aw_rank;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      buffer_valid[i] = (i == 32'(dut.buffer_head_q)) ? (dut.buffer_count_q != '0) :
          (dut.buffer_count_q == 2'd2);
      buffer_tag[i] = {gen_q[dut.buffer_slot_q[i]], dut.buffer_slot_q[i]};
      aw_pending[i] = dut.buffer_aw_q[i] && !((i == 32'(dut.buffer_head_q)) && (w_beat_q != '0));
    end
    for (int id = 0; id < NumWriteIds; id++) begin
      aw_pending_on[id] = 0;
      for (int i = 0; i < 2; i++) begin
        if (aw_pending[i] && (dut.buffer_lane_q[i] == 1'(id))) begin
          aw_pending_on[id] += 1;
        end
      end
    end
    aw_rank = '0;
    if (aw_pending[aw_head_q] && aw_pending[!aw_head_q] &&
        (aw_id_q[aw_head_q] == aw_id_q[!aw_head_q])) begin
      aw_rank[1] = 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // A write is taken only into a slot whose last write is done with or
      // was dropped
      if (push_wr) begin
        assert (!live_q[tail_q] || (droppable_q[tail_q] && !sent_q[tail_q]));
      end
      if (push_victim) begin
        assert (!live_q[victim_slot] || (droppable_q[victim_slot] && !sent_q[victim_slot]));
      end

      // AW names a queued line on one of the two write IDs, at most two
      // lines ahead of W, and is first offered only while no write of its
      // line is in flight on the other ID
      if (dram_aw_valid) begin
        assert ((dram_aw.id == DramWriteId) || (dram_aw.id == DramPersistId));
        assert (dram_aw.addr[AddrWidth-1:LineOffsetWidth] == line_addr_t'(aw_line));
        assert ((aw_count_q < 2'(AwAhead)) || pair);
      end
      if (dram_aw_valid && !aw_wait_q) begin
        for (int a = 0; a < AwAhead; a++) begin
          if (2'(a) < aw_count_q) begin
            assert ((aw_line_q[aw_head_q^1'(a)] != aw_line) || (aw_id_q[aw_head_q^1'(a)] == aw_id));
          end
        end
        for (int k = 0; k < WriteDepth; k++) begin
          if (live_q[k] && sent_q[k]) begin
            assert ((line_q[k] != aw_line) || (id_q[k] == aw_id));
          end
        end
      end

      // W carries each live write once, behind its own AW and on the write ID
      // it was taken for, every strobe set
      if (w_first) begin
        assert (aw_count_q != '0);
      end
      if (dram_w_valid) begin
        assert (dram_w.strb == '1);
        assert (dram_w.last == (w_beat_q == beat_index_t'(BeatsPerLine - 1)));
        assert (dram_w.data[1:0] == w_beat_q);
        assert (dram_w.data[7:2+TagBits] == '0);
        if (w_beat_q != '0) begin
          assert (w_tag == w_tag_q);
        end
      end
      if (w_first) begin
        assert (live_q[w_slot] && (gen_q[w_slot] == w_tag[TagBits-1:SlotBits]));
        assert (!sent_q[w_slot]);
        assert (line_q[w_slot] == w_line);
        if (lane_q[w_slot]) begin
          assert (w_id);
        end
        if (!lane_q[w_slot] && !promoted_q[w_slot]) begin
          assert (!w_id);
        end

        // Per line, W bursts follow the queue order, and only a write that
        // may have been dropped is passed
        for (int k = 0; k < WriteDepth; k++) begin
          if (live_q[k] && (line_q[k] == line_q[w_slot]) && (slot_t'(k) != w_slot)) begin
            if (older_q[k][w_slot] && !sent_q[k]) begin
              assert (droppable_q[k]);
            end
            if (older_q[w_slot][k]) begin
              assert (!sent_q[k]);
            end
          end
        end
      end

      // B names a write that DRAM holds on its ID
      if (b_fire) begin
        assert (live_q[b_slot] && sent_q[b_slot] && (id_q[b_slot] == dram_b_id_i));
      end

      // A clean to physical storage completes exactly in the cycle after the
      // B it waits for, with the error of a failed write of its line, and the
      // write it waits for is never dropped
      assert (wr_done_valid == (persist_open_q && !persist_wait_q));
      if (wr_done_valid) begin
        assert (wr_done.line == line_addr_t'(persist_line_q));
        assert ((wr_done.err != ErrOkay) == persist_error_q);
      end
      if (persist_open_q && persist_wait_q) begin
        assert (live_q[persist_slot_q] && !kill[persist_slot_q]);
      end

      // Valid and payload hold until the handshake
      if (aw_wait_q) begin
        assert (dram_aw_valid && (dram_aw == aw_last_q));
      end
      // Of the W data we compare the bits that carry the tag. The other bits
      // take the same path and would only add state to the proof.
      if (w_wait_q) begin
        assert (dram_w_valid && (dram_w.data[7:0] == w_last_q.data[7:0]) &&
                (dram_w.strb == w_last_q.strb) && (dram_w.last == w_last_q.last));
      end
      if (ar_wait_q) begin
        assert (dram_ar_valid && (dram_ar == ar_last_q));
      end

      // A read never goes to DRAM while a write of its line that was live
      // when it arrived is still live
      if (dram_ar_valid) begin
        assert (dram_ar.id < DramIdWidth'(UsedEntries));
        if (dram_ar.id < DramIdWidth'(UsedEntries)) begin
          assert (rd_busy_q[dram_ar.id] && !at_dram_q[dram_ar.id]);
          assert (dram_ar.addr[AddrWidth-1:LineOffsetWidth] == line_addr_t'(rd_line_q[dram_ar.id]));
          assert (guard_q[dram_ar.id] == '0);
        end
      end

      // An AR is first offered only while no write of its line is live, so
      // DRAM never sees a read after a write of its line. A write may pass a
      // read already offered, whose data the tracker drops.
      if (dram_ar_valid && !ar_wait_q) begin
        for (int k = 0; k < WriteDepth; k++) begin
          if (live_q[k]) begin
            assert (dram_ar.addr[AddrWidth-1:LineOffsetWidth] != line_addr_t'(line_q[k]));
          end
        end
      end

      // The assertions from here to the cover points are invariants that tie
      // the port's state to the reference. The engine proves them with the
      // properties, and the properties are inductive only with them.

      // Queue slots against the reference
      assert (tail_q == dut.wq_tail_q);
      assert (w_beat_q == dut.w_beat_q);
      for (int k = 0; k < WriteDepth; k++) begin
        if (dut.wq_valid_q[k]) begin
          assert (live_q[k] && (dut.wq_line_q[k] == line_addr_t'(line_q[k])));
        end
        if (live_q[k] && !dut.wq_valid_q[k]) begin
          assert (droppable_q[k] && !sent_q[k]);
        end
        // With two slots the W buffer takes every write as it is pushed, so
        // the port drops none and frees a slot exactly when the reference does
        if (WriteDepth == 2) begin
          assert (live_q[k] == dut.wq_valid_q[k]);
        end
        if (live_q[k]) begin
          assert (carries_tag(slot_data[k], {gen_q[k], slot_t'(k)}));
        end
        if (live_q[k] && sent_q[k]) begin
          assert (dut.wq_valid_q[k] && dut.wq_issued_q[k] && (id_q[k] == dut.wq_lane_q[k]));
        end
        if (live_q[k] && dut.wq_issued_q[k] && !sent_q[k]) begin
          assert ((buffer_valid[0] && (dut.buffer_slot_q[0] == slot_t'(k))) ||
                  (buffer_valid[1] && (dut.buffer_slot_q[1] == slot_t'(k))));
        end
        if (live_q[k] && sent_q[k] && !done_q[k]) begin
          assert ((w_beat_q != '0) && (dut.buffer_slot_q[dut.buffer_head_q] == slot_t'(k)));
        end
      end

      // Reference order and flags
      for (int k = 0; k < WriteDepth; k++) begin
        assert (!older_q[k][k]);
        if (live_q[k] && done_q[k]) begin
          assert (sent_q[k]);
        end
        for (int j = 0; j < WriteDepth; j++) begin
          if ((j != k) && dut.wq_valid_q[j] && dut.wq_valid_q[k]) begin
            assert (older_q[j][k] == (slot_t'(slot_t'(j) - dut.wq_head_q) <
                                      slot_t'(slot_t'(k) - dut.wq_head_q)));
            if (older_q[j][k] && (line_q[j] == line_q[k]) && dut.wq_issued_q[k]) begin
              assert (dut.wq_issued_q[j]);
            end
          end
        end
      end

      // Queue window and slot flags
      assert ((dut.wq_count_q <= WriteCountBits'(WriteDepth)) &&
              (dut.wq_tail_q == dut.wq_head_q + slot_t'(dut.wq_count_q)));
      for (int k = 0; k < WriteDepth; k++) begin
        if (dut.wq_valid_q[k]) begin
          assert (32'(slot_t'(slot_t'(k) - dut.wq_head_q)) < 32'(dut.wq_count_q));
          if (lane_q[k]) begin
            assert (dut.wq_lane_q[k]);
          end
          if (dut.wq_lane_q[k]) begin
            assert (lane_q[k] || promoted_q[k]);
          end
        end
        assert (!dut.wq_lane_q[k] || dut.wq_valid_q[k]);
        assert (!dut.wq_issued_q[k] || dut.wq_valid_q[k]);
        if (dut.wq_valid_q[k] && dut.wq_wait_q[k]) begin
          assert (dut.wq_valid_q[dut.wq_wait_slot_q[k]] && !dut.wq_issued_q[k] &&
                  older_q[dut.wq_wait_slot_q[k]][k] &&
                  (line_q[dut.wq_wait_slot_q[k]] == line_q[k]));
        end
      end

      // W buffer against the reference
      assert (dut.buffer_count_q <= 2'd2);
      assert (aw_head_q == (dut.buffer_head_q ^ (w_beat_q != '0)));
      assert (aw_count_q == 2'(aw_pending[0]) + 2'(aw_pending[1]));
      if (dut.buffer_aw_q[!dut.buffer_head_q]) begin
        assert (dut.buffer_aw_q[dut.buffer_head_q]);
      end
      if (buffer_valid == 2'b11) begin
        assert (dut.buffer_slot_q[0] != dut.buffer_slot_q[1]);
      end
      if (w_beat_q != '0) begin
        assert (buffer_valid[dut.buffer_head_q] && dut.buffer_aw_q[dut.buffer_head_q]);
        assert (w_tag_q == buffer_tag[dut.buffer_head_q]);
        assert (!done_q[dut.buffer_slot_q[dut.buffer_head_q]]);
      end
      for (int i = 0; i < 2; i++) begin
        if (dut.buffer_aw_q[i]) begin
          assert (buffer_valid[i]);
        end
        if (buffer_valid[i]) begin
          assert (live_q[buffer_tag[i][SlotBits-1:0]] && dut.wq_valid_q[dut.buffer_slot_q[i]] &&
                  dut.wq_issued_q[dut.buffer_slot_q[i]]);
          assert (sent_q[dut.buffer_slot_q[i]] == ((i == 32'(dut.buffer_head_q)) && (w_beat_q != '0)));
          assert (dut.buffer_lane_q[i] == dut.wq_lane_q[dut.buffer_slot_q[i]]);
          if (!(dut.fetch_pending_q && (dut.fetch_index_q == 1'(i)))) begin
            assert (carries_tag(dut.buffer_q[i], buffer_tag[i]));
          end
        end
        if (aw_pending[i]) begin
          assert ((aw_line_q[i] == line_q[dut.buffer_slot_q[i]]) &&
                  (aw_id_q[i] == dut.buffer_lane_q[i]));
        end
      end
      if (dut.fetch_pending_q) begin
        assert (buffer_valid[dut.fetch_index_q]);
        assert (dut.fetch_bank_q == dut.buffer_slot_q[dut.fetch_index_q][0]);
        assert (carries_tag(dut.bank_read_data[dut.fetch_bank_q], buffer_tag[dut.fetch_index_q]));
      end

      // Writes at DRAM against the reference
      assert ($countones(live_q & sent_q) == 32'(b_count_q[0]) + 32'(b_count_q[1]));
      assert (32'(b_count_q[0]) + 32'(b_count_q[1]) + aw_pending_on[0] + aw_pending_on[1] <=
              WriteDepth);
      for (int id = 0; id < NumWriteIds; id++) begin
        assert (dut.inflight_head_q[id] == b_head_q[id]);
        assert (32'(dut.inflight_count_q[id]) == 32'(b_count_q[id]) + aw_pending_on[id]);
        for (int j = 0; j < WriteDepth; j++) begin
          if (j < 32'(b_count_q[id])) begin
            assert (dut.inflight_slot_q[id][b_head_q[id]+slot_t'(j)] ==
                    b_slot_q[id][b_head_q[id]+slot_t'(j)]);
            for (int i = 0; i < j; i++) begin
              assert (b_slot_q[id][b_head_q[id]+slot_t'(i)] != b_slot_q[id][b_head_q[id]+slot_t'(j)]);
            end
            assert (live_q[b_slot_q[id][b_head_q[id]+slot_t'(j)]] &&
                    sent_q[b_slot_q[id][b_head_q[id]+slot_t'(j)]] &&
                    (id_q[b_slot_q[id][b_head_q[id]+slot_t'(j)]] == 1'(id)));
          end
        end
      end
      for (int a = 0; a < AwAhead; a++) begin
        if (aw_pending[aw_head_q^1'(a)]) begin
          assert (dut.inflight_slot_q[aw_id_q[aw_head_q^1'(a)]][
                  b_head_q[aw_id_q[aw_head_q^1'(a)]] + slot_t'(b_count_q[aw_id_q[aw_head_q^1'(a)]]) +
                  slot_t'(aw_rank[a])] == dut.buffer_slot_q[aw_head_q^1'(a)]);
        end
      end

      // Reads against the reference
      for (int e = 0; e < NumEntries; e++) begin
        if (e >= UsedEntries) begin
          assert (dut.u_reads.state_q[e] == ReadIdle);
        end
      end
      for (int e = 0; e < UsedEntries; e++) begin
        assert (at_dram_q[e] == (dut.u_reads.state_q[e] == ReadDram));
        assert (rd_busy_q[e] == ((dut.u_reads.state_q[e] != ReadIdle) ||
                                 (dut.serve_pending_q && (dut.serve_pending_entry_q == entry_t'(e))) ||
                                 (queue_line_valid && (queue_line.entry == entry_t'(e)))));
        if (rd_busy_q[e]) begin
          assert (dut.u_reads.line_q[e] == line_addr_t'(rd_line_q[e]));
        end
        if (rd_busy_q[e] && !at_dram_q[e]) begin
          assert (rd_beats_q[e] == '0);
        end
        if (!at_dram_q[e]) begin
          assert (dut.u_reads.r_beat_q[e] == '0);
        end
        if (at_dram_q[e]) begin
          assert ((rd_beats_q[e] == r_beats_q[e]) && (r_beats_q[e] < 3'(BeatsPerLine)) &&
                  (dut.u_reads.r_beat_q[e] == beat_index_t'(r_beats_q[e])));
        end
        assert (dut.u_reads.state_q[e] <= ReadServe);
        for (int k = 0; k < WriteDepth; k++) begin
          if (rd_busy_q[e] && guard_q[e][k]) begin
            assert (live_q[k] && (line_q[k] == rd_line_q[e]));
          end
        end
        if ((dut.u_reads.state_q[e] == ReadAddress) || at_dram_q[e]) begin
          assert (guard_q[e] == '0);
        end
        if ((dut.u_reads.state_q[e] == ReadAddress) &&
            !(ar_wait_q && (dut.u_reads.ar_held_entry_q == entry_t'(e)))) begin
          for (int k = 0; k < WriteDepth; k++) begin
            assert (!live_q[k] || (line_q[k] != rd_line_q[e]));
          end
        end
        if ((dut.u_reads.state_q[e] == ReadVictim) || (dut.u_reads.state_q[e] == ReadAddress) ||
            at_dram_q[e]) begin
          assert (!arrived_hit_q[e]);
        end
      end

      // Read return path and held AR
      if (dut.serve_pending_q) begin
        assert (dut.serve_pending_entry_q < entry_t'(UsedEntries));
      end
      assert (dut.u_reads.ar_held_q == ar_wait_q);
      if (ar_wait_q) begin
        assert ((dut.u_reads.ar_held_entry_q < entry_t'(UsedEntries)) &&
                (dut.u_reads.state_q[dut.u_reads.ar_held_entry_q] == ReadAddress) &&
                (ar_last_q.id == DramIdWidth'(dut.u_reads.ar_held_entry_q)));
      end

      // Persist records against the reference
      for (int r = 0; r < PersistDepth; r++) begin
        assert (dut.u_persist.valid_q[r] == (persist_open_q && (r == 32'(dut.u_persist.head_q))));
      end
      assert (dut.u_persist.tail_q == (dut.u_persist.head_q + 1'(persist_open_q)));
      if (persist_open_q) begin
        assert ((dut.u_persist.wait_q[dut.u_persist.head_q] == persist_wait_q) &&
                (dut.u_persist.token_q[dut.u_persist.head_q] == persist_token_q) &&
                (dut.u_persist.error_q[dut.u_persist.head_q] == persist_error_q) &&
                (dut.u_persist.line_q[dut.u_persist.head_q] == line_addr_t'(persist_line_q)));
        if (persist_wait_q) begin
          assert (dut.u_persist.wait_slot_q[dut.u_persist.head_q] == persist_slot_q);
        end
      end

      // The proof is not vacuous: reads are served from the queue, a read
      // that waited for a write goes to DRAM after its B, W stalls while an
      // older write completes, a persist write goes out on its own ID, and
      // the two write IDs complete out of order
      cover (queue_line_valid);
      cover (queue_line_valid && (queue_line.entry < entry_t'(UsedEntries)) &&
             !arrived_hit_q[queue_line.entry]);
      cover (wr_done_valid && persist_token_q && (wr_done.err != ErrOkay));
      cover (wr_done_valid && !persist_token_q);
      cover (ar_fire && (dram_ar.id < DramIdWidth'(UsedEntries)) && waited_q[dram_ar.id]);
      cover (w_wait_q && b_fire);
      cover (pair && w_id);
      cover (b_fire && dram_b_id_i && (b_count_q[0] != '0));

      // Read data goes only to a read in progress, four beats at most, and a
      // queue line only to a read that never went to DRAM
      if (rd_data_valid) begin
        assert (rd_data.entry < entry_t'(UsedEntries));
        if (rd_data.entry < entry_t'(UsedEntries)) begin
          assert (rd_busy_q[rd_data.entry] && !arrived_hit_q[rd_data.entry]);
        end
      end
      if (queue_line_valid) begin
        assert (queue_line.entry < entry_t'(UsedEntries));
        if (queue_line.entry < entry_t'(UsedEntries)) begin
          assert (rd_busy_q[queue_line.entry] && !at_dram_q[queue_line.entry]);
          assert (rd_beats_q[queue_line.entry] == '0);
        end
      end
    end
  end

endmodule
