// Write-back line buffers and snoop crossings of one cluster port
//
// We keep the data of each WriteBackFull and WriteCleanFull in a line buffer
// until the tracker reads it, and check every snoop response without data
// against these buffers by the line of its snoop. A crossing is answered in
// place with the buffered line as snoop data once its first beat is in, while
// the cluster's own snoop data waits in a short queue so transfers stay whole.
// A crossing supersedes its write-back only while its round is in time, so a
// timed-out round never takes the only copy of a dirty line with it.
module slh_cluster_wb
  import slh_pkg::*;
#(
    parameter int unsigned LineBuffers = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // New write-back from the request channel
    input  logic       alloc_valid_i,
    input  txn_id_t    alloc_txn_id_i,
    input  line_addr_t alloc_line_i,
    output buf_index_t alloc_index_o,

    // Buffer state for admission and credits
    output logic [LineBuffers-1:0] in_use_o,
    output logic [LineBuffers-1:0] complete_o,

    // Cluster data and snoop responses, registered at the pins
    input logic         dat_valid_i,
    input cluster_dat_t dat_i,
    input logic         rsp_valid_i,
    input cluster_rsp_t rsp_i,

    // Snoops passed to the cluster, and rounds this cluster missed
    input logic           snp_valid_i,
    input home_snp_t      snp_i,
    input snoop_id_mask_t timeout_ids_i,

    // Tracker reads and write-back responses
    input  logic       buf_read_i,
    input  buf_index_t buf_index_i,
    output line_t      buf_data_o,
    output logic       buf_superseded_o,
    input  logic       release_valid_i,
    input  txn_id_t    release_txn_id_i,

    // Snoop engine
    output logic         srsp_valid_o,
    output cluster_rsp_t srsp_o,
    output logic         sdat_valid_o,
    output cluster_dat_t sdat_o
);

  `include "slh_assert.svh"

  localparam int unsigned BeatCountWidth = BeatIndexWidth + 1;
  localparam int unsigned DeferDepth = BeatsPerLine;

  localparam int unsigned BufferWidth = (LineBuffers > 1) ? $clog2(LineBuffers) : 1;

  typedef logic [BeatCountWidth-1:0] beat_count_t;
  typedef logic [BufferWidth-1:0] buffer_t;

  localparam beat_count_t FullLine = beat_count_t'(BeatsPerLine);

  // Line buffers
  logic         [LineBuffers-1:0]                   in_use_q;
  logic         [LineBuffers-1:0]                   consumed_q;
  logic         [LineBuffers-1:0]                   superseded_q;
  txn_id_t      [LineBuffers-1:0]                   txn_id_q;
  line_addr_t   [LineBuffers-1:0]                   line_q;
  beat_count_t  [LineBuffers-1:0]                   beats_q;
  beat_t        [LineBuffers-1:0][BeatsPerLine-1:0] data_q;

  // Held snoop responses, one per buffer
  logic         [LineBuffers-1:0]                   hold_q;
  snoop_id_t    [LineBuffers-1:0]                   hold_id_q;
  cache_state_e [LineBuffers-1:0]                   hold_state_q;
  logic         [LineBuffers-1:0]                   hold_dirty_q;

  // Invalidating crossings whose round may still time out
  logic         [LineBuffers-1:0]                   crossed_q;

  // Lines of the snoops sent to the cluster
  line_addr_t                                       snoop_line_q  [NumSnoopIds];
  snp_opcode_e                                      snoop_opcode_q[NumSnoopIds];

  // Identifiers whose last round to this cluster timed out
  logic         [NumSnoopIds-1:0]                   timed_out_q;

  // Allocation
  logic         [LineBuffers-1:0]                   live;
  buffer_t                                          alloc_buffer;
  buffer_t                                          read_buffer;

  always_comb begin
    alloc_buffer = '0;
    for (int b = LineBuffers - 1; b >= 0; b--) begin
      if (!in_use_q[b]) begin
        alloc_buffer = buffer_t'(b);
      end
    end
  end

  assign alloc_index_o = buf_index_t'(alloc_buffer);
  assign read_buffer   = buffer_t'(buf_index_i);

  always_comb begin
    for (int b = 0; b < LineBuffers; b++) begin
      live[b] = in_use_q[b] && !consumed_q[b] && !superseded_q[b];
      complete_o[b] = beats_q[b] == FullLine;
    end
  end

  assign in_use_o = in_use_q;

  // Write beats
  logic                   write_beat;
  logic [LineBuffers-1:0] write_target;

  assign write_beat = dat_valid_i && (dat_i.kind == ClusterDatWrite);

  always_comb begin
    for (int b = 0; b < LineBuffers; b++) begin
      write_target[b] = write_beat && in_use_q[b] && (beats_q[b] != FullLine)
                      && (txn_id_q[b] == dat_i.id);
    end
    if (write_beat && alloc_valid_i && (alloc_txn_id_i == dat_i.id) && (write_target == '0)) begin
      write_target[alloc_buffer] = 1'b1;
    end
  end

  // Order of write beats, for the checks
  logic alloc_line_clash;
  beat_index_t expected_beat;

  always_comb begin
    alloc_line_clash = 1'b0;
    expected_beat = '0;
    for (int b = 0; b < LineBuffers; b++) begin
      if (live[b] && (line_q[b] == alloc_line_i)) begin
        alloc_line_clash = 1'b1;
      end
      if (write_target[b] && in_use_q[b]) begin
        expected_beat = beat_index_t'(beats_q[b]);
      end
    end
  end

  // Crossing check
  //
  // An answer to a round that has already timed out passes unchanged, and the
  // engine drops it. Its write-back stays live and writes the line itself.
  snoop_id_t                    rsp_snoop_id;
  line_addr_t                   rsp_line;
  logic                         rsp_invalidating;
  logic                         rsp_snoop;
  logic                         rsp_late;
  logic       [LineBuffers-1:0] cross_match;
  logic       [LineBuffers-1:0] cross_capture;
  logic                         crossing;
  logic                         forward_rsp;

  assign rsp_snoop_id = rsp_i.id[SnoopIdWidth-1:0];
  assign rsp_line = snoop_line_q[rsp_snoop_id];
  assign rsp_invalidating = snoop_opcode_q[rsp_snoop_id] != SnpShared;
  assign rsp_snoop = rsp_valid_i && (rsp_i.kind == ClusterRspSnoop);
  assign rsp_late = timed_out_q[rsp_snoop_id] || timeout_ids_i[rsp_snoop_id];

  always_comb begin
    for (int b = 0; b < LineBuffers; b++) begin
      cross_match[b] = live[b] && (line_q[b] == rsp_line);
    end
    if (alloc_valid_i && (alloc_line_i == rsp_line)) begin
      cross_match[alloc_buffer] = 1'b1;
    end
  end

  assign crossing = rsp_snoop && !rsp_i.data && !rsp_late && (cross_match != '0);
  assign cross_capture = crossing ? cross_match : '0;
  assign forward_rsp = rsp_snoop && !crossing;

  // Replay of a buffered line as snoop data
  logic                                    replay_q;
  buffer_t                                 replay_buf_q;
  snoop_id_t                               replay_id_q;
  beat_count_t                             replay_beat_q;
  logic         [         LineBuffers-1:0] release_ready;
  logic         [         LineBuffers-1:0] cross_ready;
  logic                                    channel_free;
  logic                                    release_held;
  logic                                    release_now;
  logic                                    release_valid;
  buffer_t                                 held_buf;
  buffer_t                                 cross_buf;
  buffer_t                                 release_buf;
  snoop_id_t                               release_id;
  cache_state_e                            release_state;
  logic                                    release_dirty;
  logic                                    replay_active;
  buffer_t                                 replay_buf;
  snoop_id_t                               replay_id;
  beat_count_t                             replay_beat;
  logic                                    replay_emit;
  logic                                    replay_last;

  // Cluster snoop data that arrives during a replay is deferred
  logic                                    snoop_beat;
  logic                                    transfer_open_q;
  logic                                    defer_push;
  logic                                    defer_ready;
  logic                                    defer_valid;
  logic                                    defer_pop;
  cluster_dat_t                            defer_head;
  logic         [$clog2(DeferDepth+1)-1:0] defer_count;

  assign snoop_beat = dat_valid_i && (dat_i.kind == ClusterDatSnoop);

  always_comb begin
    for (int b = 0; b < LineBuffers; b++) begin
      release_ready[b] = hold_q[b] && (beats_q[b] != '0);
      cross_ready[b]   = cross_match[b] && live[b] && (beats_q[b] != '0);
    end
  end

  always_comb begin
    held_buf  = '0;
    cross_buf = '0;
    for (int b = LineBuffers - 1; b >= 0; b--) begin
      if (release_ready[b]) begin
        held_buf = buffer_t'(b);
      end
      if (cross_match[b]) begin
        cross_buf = buffer_t'(b);
      end
    end
  end

  // A replay starts only between transfers of the cluster and in a cycle with
  // no snoop response to pass on, so the converted response has the channel.
  // A crossing whose first beat is already buffered goes out in the cycle it
  // is found, in place of the answer, so the port adds no cycle to it.
  assign channel_free = !replay_q && !defer_valid && !snoop_beat && !transfer_open_q;
  assign release_held = (release_ready != '0) && !forward_rsp && channel_free;
  assign release_now = crossing && ((cross_match & cross_ready) != '0) && !release_held && channel_free;
  assign release_valid = release_held || release_now;

  always_comb begin
    if (release_held) begin
      release_buf   = held_buf;
      release_id    = hold_id_q[held_buf];
      release_state = hold_state_q[held_buf];
      release_dirty = hold_dirty_q[held_buf];
    end else begin
      release_buf   = cross_buf;
      release_id    = rsp_snoop_id;
      release_state = rsp_i.state;
      release_dirty = rsp_invalidating;
    end
  end

  assign replay_active = replay_q || release_valid;
  assign replay_buf = replay_q ? replay_buf_q : release_buf;
  assign replay_id = replay_q ? replay_id_q : release_id;
  assign replay_beat = replay_q ? replay_beat_q : '0;
  assign replay_emit = replay_active && (beats_q[replay_buf] > replay_beat);
  assign replay_last = replay_emit && (replay_beat == FullLine - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_q <= 1'b0;
      replay_buf_q <= '0;
      replay_id_q <= '0;
      replay_beat_q <= '0;
    end else begin
      if (release_valid) begin
        replay_buf_q <= release_buf;
        replay_id_q  <= release_id;
      end
      if (replay_last) begin
        replay_q <= 1'b0;
        replay_beat_q <= '0;
      end else if (replay_emit) begin
        replay_q <= 1'b1;
        replay_beat_q <= replay_beat + 1'b1;
      end
    end
  end

  // Deferred snoop data
  assign defer_push = snoop_beat && (replay_active || defer_valid);
  assign defer_pop  = defer_valid && !replay_active;

  slh_fifo #(
      .DEPTH             (DeferDepth),
      .payload_t         (cluster_dat_t),
      .INPUT_STABLE_CHECK(1'b0)
  ) u_defer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (defer_push),
      .in_ready_o (defer_ready),
      .in_data_i  (dat_i),
      .out_valid_o(defer_valid),
      .out_ready_i(defer_pop),
      .out_data_o (defer_head),
      .count_o    (defer_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transfer_open_q <= 1'b0;
    end else if (snoop_beat) begin
      transfer_open_q <= dat_i.beat != beat_index_t'(BeatsPerLine - 1);
    end
  end

  // Outputs to the snoop engine
  always_comb begin
    srsp_valid_o = forward_rsp;
    srsp_o = rsp_i;
    if (release_valid) begin
      srsp_valid_o = 1'b1;
      srsp_o.kind = ClusterRspSnoop;
      srsp_o.id = txn_id_t'(release_id);
      srsp_o.state = release_state;
      srsp_o.data = 1'b1;
      srsp_o.pass_dirty = release_dirty;
    end
  end

  always_comb begin
    sdat_valid_o = 1'b0;
    sdat_o = dat_i;
    if (replay_active) begin
      sdat_valid_o = replay_emit;
      sdat_o.kind = ClusterDatSnoop;
      sdat_o.id = txn_id_t'(replay_id);
      sdat_o.beat = beat_index_t'(replay_beat);
      sdat_o.data = data_q[replay_buf][beat_index_t'(replay_beat)];
    end else if (defer_valid) begin
      sdat_valid_o = 1'b1;
      sdat_o = defer_head;
    end else begin
      sdat_valid_o = snoop_beat;
    end
  end

  // Buffer control
  logic [LineBuffers-1:0] read_hit;
  logic [LineBuffers-1:0] release_hit;
  logic [LineBuffers-1:0] free;
  logic [LineBuffers-1:0] revoke;

  // A timeout of the crossing's round, after its answer came in, means the
  // replayed line was dropped, so the write-back must write it after all
  always_comb begin
    for (int b = 0; b < LineBuffers; b++) begin
      revoke[b] = crossed_q[b] && timeout_ids_i[hold_id_q[b]];
    end
  end

  always_comb begin
    for (int b = 0; b < LineBuffers; b++) begin
      read_hit[b] = buf_read_i && (buf_index_i == buf_index_t'(b));
      release_hit[b] = release_valid_i && in_use_q[b] && !consumed_q[b]
                     && (txn_id_q[b] == release_txn_id_i);
      free[b] = in_use_q[b] && consumed_q[b] && !hold_q[b]
              && !(replay_q && (replay_buf_q == buffer_t'(b)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= '0;
      consumed_q <= '0;
      superseded_q <= '0;
      txn_id_q <= '0;
      line_q <= '0;
      beats_q <= '0;
      hold_q <= '0;
      hold_id_q <= '0;
      hold_state_q <= {LineBuffers{StateI}};
      hold_dirty_q <= '0;
      crossed_q <= '0;
    end else begin
      for (int b = 0; b < LineBuffers; b++) begin
        if (free[b]) begin
          in_use_q[b] <= 1'b0;
        end
        if (read_hit[b] || release_hit[b]) begin
          consumed_q[b] <= 1'b1;
        end
        if (write_target[b]) begin
          beats_q[b] <= beats_q[b] + 1'b1;
        end
        if (cross_capture[b]) begin
          hold_q[b] <= !release_now;
          hold_id_q[b] <= rsp_snoop_id;
          hold_state_q[b] <= rsp_i.state;
          hold_dirty_q[b] <= rsp_invalidating;
          if (rsp_invalidating) begin
            superseded_q[b] <= 1'b1;
            crossed_q[b] <= 1'b1;
          end
        end
        if (release_valid && (release_buf == buffer_t'(b))) begin
          hold_q[b] <= 1'b0;
        end
        if (revoke[b]) begin
          superseded_q[b] <= 1'b0;
          crossed_q[b] <= 1'b0;
        end

        // A new snoop with the same identifier means the crossing's round is over
        if (snp_valid_i && (snp_i.id == hold_id_q[b]) && !cross_capture[b]) begin
          crossed_q[b] <= 1'b0;
        end
      end

      if (alloc_valid_i) begin
        in_use_q[alloc_buffer] <= 1'b1;
        consumed_q[alloc_buffer] <= 1'b0;
        superseded_q[alloc_buffer] <= cross_capture[alloc_buffer] && rsp_invalidating;
        crossed_q[alloc_buffer] <= cross_capture[alloc_buffer] && rsp_invalidating;
        txn_id_q[alloc_buffer] <= alloc_txn_id_i;
        line_q[alloc_buffer] <= alloc_line_i;
        beats_q[alloc_buffer] <= beat_count_t'(write_target[alloc_buffer]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < LineBuffers; b++) begin
      if (write_target[b]) begin
        data_q[b][dat_i.beat] <= dat_i.data;
      end
    end
  end

  // Snoop lines by identifier
  always_ff @(posedge clk_i) begin
    if (snp_valid_i) begin
      snoop_line_q[snp_i.id]   <= snp_i.line;
      snoop_opcode_q[snp_i.id] <= snp_i.opcode;
    end
  end

  // A quarantined pair gets no new snoop until its late answer is in, so the
  // mark lasts at least as long as the quarantine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timed_out_q <= '0;
    end else begin
      for (int i = 0; i < NumSnoopIds; i++) begin
        if (timeout_ids_i[i]) begin
          timed_out_q[i] <= 1'b1;
        end else if (snp_valid_i && (snp_i.id == snoop_id_t'(i))) begin
          timed_out_q[i] <= 1'b0;
        end
      end
    end
  end

  // Line to the tracker, one cycle after the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_superseded_o <= 1'b0;
    end else if (buf_read_i) begin
      buf_superseded_o <= (superseded_q[read_buffer] && !revoke[read_buffer])
                        || (cross_capture[read_buffer] && rsp_invalidating);
    end
  end

  always_ff @(posedge clk_i) begin
    if (buf_read_i) begin
      buf_data_o <= data_q[read_buffer];
    end
  end

  // Checks
  `SLH_ASSERT_INIT(buffers_fit_index, LineBuffers <= 2 ** BufIndexWidth)
  `SLH_ASSERT(alloc_has_room, alloc_valid_i |-> !in_use_q[alloc_buffer])
  `SLH_ASSERT(write_beat_has_buffer, write_beat |-> $onehot(write_target))
  `SLH_ASSERT(write_beat_in_order, write_beat |-> dat_i.beat == expected_beat)
  `SLH_ASSERT(
      read_of_complete_buffer,
      buf_read_i |-> in_use_q[read_buffer] && !consumed_q[read_buffer] && (beats_q[read_buffer] == FullLine))
  `SLH_ASSERT(one_live_writeback_per_line, alloc_valid_i |-> !alloc_line_clash)
  `SLH_ASSERT(one_crossing_per_buffer, crossing |-> $onehot(cross_match)
                                       && ((cross_match & hold_q) == '0))
  `SLH_ASSERT(defer_never_full, defer_push |-> defer_ready)
  `SLH_ASSERT(defer_holds_less_than_line, 32'(defer_count) < DeferDepth)
  `SLH_ASSERT(read_index_in_range, buf_read_i |-> 32'(buf_index_i) < LineBuffers)
  `SLH_ASSERT(replay_buffer_held, replay_q |-> in_use_q[replay_buf_q])
  `SLH_ASSERT(one_sdat_source, !(replay_emit && defer_pop))
  `SLH_ASSERT(release_in_place_on_match,
              release_now |-> cross_match[release_buf] && !hold_q[release_buf])
  `SLH_ASSERT(late_answer_not_crossed, rsp_snoop && rsp_late |-> !crossing)
  `SLH_ASSERT(crossing_supersedes, (crossed_q & ~superseded_q) == '0)
  `SLH_ASSERT(timeout_before_read, (revoke & consumed_q) == '0)
  `SLH_ASSERT(no_timeout_while_capturing, (revoke & cross_capture) == '0)
  `SLH_ASSERT(timeout_not_with_snoop, snp_valid_i |-> !timeout_ids_i[snp_i.id])
  `SLH_ASSERT_KNOWN(alloc_valid_known, alloc_valid_i)
  `SLH_ASSERT_KNOWN(read_known, buf_read_i)
  `SLH_COVER(crossing_invalidating, crossing && rsp_invalidating)
  `SLH_COVER(crossing_shared, crossing && !rsp_invalidating)
  `SLH_COVER(crossing_while_arriving, crossing && ((cross_match & complete_o) == '0))
  `SLH_COVER(replay_deferred_data, defer_push)
  `SLH_COVER(late_answer_meets_writeback,
             rsp_snoop && rsp_late && !rsp_i.data && (cross_match != '0))
  `SLH_COVER(crossing_revoked, revoke != '0)
  `SLH_COVER(crossing_in_place, release_now)
  `SLH_COVER(crossing_held, crossing && !release_now)

endmodule
