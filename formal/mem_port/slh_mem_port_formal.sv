// Proof wrapper of the memory port
//
// The tracker, the victim buffer and DRAM are free inputs, held only to what
// each promises: a read goes to an entry whose last read has returned, one
// clean to physical storage is open at a time, DRAM answers only bursts it was
// sent, four beats each, and B comes only after the AW and the last W beat of
// its write. Lines are narrowed to LineBits bits, and every write carries its
// queue sequence number in its data so that order can be checked beat by beat.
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
    input axi_resp_e                           dram_b_resp_i,
    input logic                                dram_ar_ready_i,
    input logic                                dram_r_valid_i,
    input logic      [$clog2(UsedEntries)-1:0] dram_r_id_i,
    input axi_resp_e                           dram_r_resp_i,
    input logic                                dram_r_last_i
);

  localparam int unsigned SeqWidth = $clog2(WriteDepth) + 2;
  localparam int unsigned EntryBits = $clog2(UsedEntries);

  typedef logic [SeqWidth-1:0] seq_t;

  // Reset in the first cycle only. The proof script simulates that cycle and
  // starts the proof from the state it leaves.
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // Write sequence numbers: pushes, AWs, completed W bursts and Bs so far
  seq_t                         push_q;
  seq_t                         aw_q;
  seq_t                         w_q;
  seq_t                         b_q;

  // Inputs to the port
  logic                         wr_ready;
  logic                         victim_ready;
  mem_read_t                    rd;
  mem_write_t                   wr;
  mem_write_t                   victim;
  line_addr_t [VictimDepth+1:0] victim_line;
  dram_b_t                      dram_b;
  dram_r_t                      dram_r;
  logic                         push_wr;

  // A token is a persist with no strobes and takes no sequence number
  function automatic mem_write_t make_write(logic [LineBits-1:0] line, logic persist, logic token,
                                            seq_t seq);
    mem_write_t write;
    write = '0;
    write.kind = persist ? MemWritePersist : MemWriteNoAlloc;
    write.line = line_addr_t'(line);
    write.strb = token ? '0 : '1;
    for (int b = 0; b < BeatsPerLine; b++) begin
      write.data[BeatWidth*b+:8] = {seq, 2'(b)};
    end
    return write;
  endfunction

  logic wr_taken;
  logic wr_is_token;

  assign wr_is_token = wr_persist_i && wr_token_i;
  assign wr_taken = wr_valid_i && wr_ready;
  assign push_wr = wr_taken && !wr_is_token;

  always_comb begin
    rd = '{
        entry: entry_t'(rd_entry_i),
        line: line_addr_t'(rd_line_i),
        time_critical: rd_urgent_i
    };
    wr = make_write(wr_line_i, wr_persist_i, wr_token_i, push_q);
    victim = make_write(victim_write_line_i, 1'b0, 1'b0, push_q + seq_t'(push_wr));
    for (int v = 0; v < VictimDepth + 2; v++) begin
      victim_line[v] = line_addr_t'(buffer_line_i[v]);
    end
    dram_b = '{id: DramWriteId, resp: dram_b_resp_i};
    dram_r = '{id: 4'(dram_r_id_i), data: '0, resp: dram_r_resp_i, last: dram_r_last_i};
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
      .WriteDepth (WriteDepth),
      .VictimDepth(VictimDepth)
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

  // Reference write queue, indexed by sequence number
  logic        [WriteDepth-1:0][LineBits-1:0] ref_line_q;
  beat_index_t                                w_beat_q;

  logic                                       aw_fire;
  logic                                       w_fire;
  logic                                       b_fire;
  logic                                       ar_fire;
  logic                                       r_fire;
  logic                                       push_victim;

  assign push_victim = victim_valid_i && victim_ready;
  assign aw_fire = dram_aw_valid && dram_aw_ready_i;
  assign w_fire = dram_w_valid && dram_w_ready_i;
  assign b_fire = dram_b_valid_i && dram_b_ready;
  assign ar_fire = dram_ar_valid && dram_ar_ready_i;
  assign r_fire = dram_r_valid_i && dram_r_ready;

  function automatic logic queued(seq_t seq, seq_t head, seq_t tail);
    return seq_t'(seq - head) < seq_t'(tail - head);
  endfunction

  function automatic int unsigned slot(seq_t seq);
    return 32'(seq) % WriteDepth;
  endfunction

  // Reads: busy from the tracker's request to its fourth data beat, at DRAM
  // from the AR to the last R beat. A read also remembers the youngest write
  // of its line that was queued when it arrived, until that write's B.
  logic [UsedEntries-1:0]               rd_busy_q;
  logic [UsedEntries-1:0][         2:0] rd_beats_q;
  logic [UsedEntries-1:0][LineBits-1:0] rd_line_q;
  logic [UsedEntries-1:0]               at_dram_q;
  logic [UsedEntries-1:0][         2:0] r_beats_q;
  logic [UsedEntries-1:0]               guarded_q;
  seq_t [UsedEntries-1:0]               guard_q;
  logic [UsedEntries-1:0]               waited_q;
  logic [UsedEntries-1:0]               arrived_hit_q;

  logic                                 guard_hit;
  seq_t                                 guard_seq;

  always_comb begin
    guard_hit = 1'b0;
    guard_seq = '0;
    for (int k = 0; k < WriteDepth; k++) begin
      seq_t seq;
      seq = b_q + seq_t'(k);
      if (queued(seq, b_q, push_q) && (ref_line_q[slot(seq)] == rd_line_i)) begin
        guard_hit = 1'b1;
        guard_seq = seq;
      end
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

  // Handshake history for the stability checks
  logic                    aw_wait_q;
  logic                    w_wait_q;
  logic                    ar_wait_q;
  dram_ax_t                aw_last_q;
  axi_w_t                  w_last_q;
  dram_ax_t                ar_last_q;

  // The open clean to physical storage: the sequence number it waits up to,
  // and whether a write it waits for failed on its line
  logic                    persist_open_q;
  logic                    persist_token_q;
  seq_t                    persist_target_q;
  logic     [LineBits-1:0] persist_line_q;
  logic                    persist_error_q;
  logic                    b_error;
  logic     [LineBits-1:0] b_line;

  assign b_error = dram_b_resp_i != AxiRespOkay;
  assign b_line  = ref_line_q[slot(b_q)];

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      push_q <= '0;
      aw_q <= '0;
      w_q <= '0;
      b_q <= '0;
      w_beat_q <= '0;
      rd_busy_q <= '0;
      rd_beats_q <= '0;
      at_dram_q <= '0;
      r_beats_q <= '0;
      guarded_q <= '0;
      waited_q <= '0;
      arrived_hit_q <= '0;
      aw_wait_q <= 1'b0;
      w_wait_q <= 1'b0;
      ar_wait_q <= 1'b0;
      persist_open_q <= 1'b0;
      persist_token_q <= 1'b0;
      persist_target_q <= '0;
      persist_line_q <= '0;
      persist_error_q <= 1'b0;
    end else begin
      if (push_wr) begin
        ref_line_q[slot(push_q)] <= wr_line_i;
      end
      if (push_victim) begin
        ref_line_q[slot(push_q+seq_t'(push_wr))] <= victim_write_line_i;
      end

      if (b_fire && b_error && persist_open_q && (b_line == persist_line_q) &&
          (persist_token_q || (b_q == persist_target_q - seq_t'(1)))) begin
        persist_error_q <= 1'b1;
      end
      if (wr_done_valid) begin
        persist_open_q <= 1'b0;
      end
      if (wr_taken && wr_persist_i) begin
        persist_open_q   <= 1'b1;
        persist_token_q  <= wr_is_token;
        persist_target_q <= push_q + seq_t'(push_wr);
        persist_line_q   <= wr_line_i;
        persist_error_q  <= wr_is_token && b_fire && b_error && (b_line == wr_line_i);
      end
      push_q <= push_q + seq_t'(push_wr) + seq_t'(push_victim);
      if (aw_fire) begin
        aw_q <= aw_q + seq_t'(1);
      end
      if (w_fire) begin
        w_beat_q <= w_beat_q + beat_index_t'(1);
        if (dram_w.last) begin
          w_q <= w_q + seq_t'(1);
        end
      end
      if (b_fire) begin
        b_q <= b_q + seq_t'(1);
      end

      for (int e = 0; e < UsedEntries; e++) begin
        if (b_fire && (guard_q[e] == b_q) && guarded_q[e]) begin
          guarded_q[e] <= 1'b0;
          waited_q[e]  <= 1'b1;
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
          guarded_q[e] <= guard_hit && !(b_fire && (guard_seq == b_q));
          arrived_hit_q[e] <= guard_hit && !buffer_hit;
          waited_q[e] <= 1'b0;
          guard_q[e] <= guard_seq;
        end
        if (ar_fire && (dram_ar.id == 4'(e))) begin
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

  // Tracker and DRAM promises
  always_comb begin
    if (rst_n) begin
      if (rd_valid_i) begin
        assume (!rd_busy_q[rd_entry_i]);
      end
      if (wr_valid_i && wr_persist_i) begin
        assume (!persist_open_q);
      end
      if (dram_b_valid_i) begin
        assume (aw_q != b_q);
        assume (w_q != b_q);
      end
      if (dram_r_valid_i) begin
        assume (at_dram_q[dram_r_id_i]);
        assume (dram_r_last_i == (r_beats_q[dram_r_id_i] == 3'(BeatsPerLine - 1)));
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // AW, W and B follow the queue order, each write exactly once
      assert (queued(aw_q, b_q, push_q) || (aw_q == push_q));
      assert (queued(w_q, b_q, push_q) || (w_q == push_q));
      if (dram_aw_valid) begin
        assert (aw_q != push_q);
        assert (dram_aw.addr[AddrWidth-1:LineOffsetWidth] == line_addr_t'(ref_line_q[slot(aw_q)]));
        assert (dram_aw.id == DramWriteId);
      end
      if (dram_w_valid) begin
        assert (w_q != aw_q);
        assert (dram_w.data[7:0] == {w_q, w_beat_q});
        assert (dram_w.strb == '1);
        assert (dram_w.last == (w_beat_q == beat_index_t'(BeatsPerLine - 1)));
      end
      // A clean to physical storage completes exactly in the cycle after the
      // last B it waits for, with the error of a failed write of its line
      assert (wr_done_valid == (persist_open_q && (b_q == persist_target_q)));
      if (wr_done_valid) begin
        assert (wr_done.line == line_addr_t'(persist_line_q));
        assert ((wr_done.err != ErrOkay) == persist_error_q);
      end

      // Valid and payload hold until the handshake
      if (aw_wait_q) begin
        assert (dram_aw_valid && (dram_aw == aw_last_q));
      end
      // Of the W data we compare the bits that carry the sequence number. The
      // other bits take the same path and would only add state to the proof.
      if (w_wait_q) begin
        assert (dram_w_valid && (dram_w.data[7:0] == w_last_q.data[7:0]) &&
                (dram_w.strb == w_last_q.strb) && (dram_w.last == w_last_q.last));
      end
      if (ar_wait_q) begin
        assert (dram_ar_valid && (dram_ar == ar_last_q));
      end

      // A read never goes to DRAM while a write of its line that was queued
      // when it arrived is still queued
      if (dram_ar_valid) begin
        assert (dram_ar.id < 4'(UsedEntries));
        if (dram_ar.id < 4'(UsedEntries)) begin
          assert (rd_busy_q[dram_ar.id] && !at_dram_q[dram_ar.id]);
          assert (dram_ar.addr[AddrWidth-1:LineOffsetWidth] == line_addr_t'(rd_line_q[dram_ar.id]));
          assert (!guarded_q[dram_ar.id]);
        end
      end

      // An AR is first offered only while no write of its line is queued, so
      // DRAM never sees a read after a write of its line. A write may pass a
      // read already offered, whose data the tracker drops.
      if (dram_ar_valid && !ar_wait_q) begin
        for (int k = 0; k < WriteDepth; k++) begin
          seq_t seq;
          seq = b_q + seq_t'(k);
          if (queued(seq, b_q, push_q)) begin
            assert (dram_ar.addr[AddrWidth-1:LineOffsetWidth] !=
                    line_addr_t'(ref_line_q[slot(seq)]));
          end
        end
      end

      // The proof is not vacuous: reads are served from the queue, a read
      // that waited for a write goes to DRAM after its B, and W stalls while
      // an older write completes
      cover (queue_line_valid);
      cover (queue_line_valid && (queue_line.entry < entry_t'(UsedEntries)) &&
             !arrived_hit_q[queue_line.entry]);
      cover (wr_done_valid && persist_token_q && (wr_done.err != ErrOkay));
      cover (ar_fire && (dram_ar.id < 4'(UsedEntries)) && waited_q[dram_ar.id]);
      cover (w_wait_q && b_fire);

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
