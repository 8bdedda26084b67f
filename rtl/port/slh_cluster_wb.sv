// Write-back line buffers and snoop crossings of one cluster port
//
// We keep the data of each WriteBackFull and WriteCleanFull in a line buffer
// until the tracker reads it. Every snoop passed to the cluster has its line
// recorded by snoop identifier, so a snoop response without data can be
// checked against the live write-backs. A crossing is held until the first beat
// is buffered and then replayed as snoop data from the buffer, while the
// cluster's own snoop data waits in a short queue so transfers stay whole.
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

    // Snoops passed to the cluster
    input logic      snp_valid_i,
    input home_snp_t snp_i,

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

  localparam int unsigned NumSnoopIds = 2 ** SnoopIdWidth;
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

  // Lines of the snoops sent to the cluster
  line_addr_t                                       snoop_line_q  [NumSnoopIds];
  snp_opcode_e                                      snoop_opcode_q[NumSnoopIds];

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
  snoop_id_t                    rsp_snoop_id;
  line_addr_t                   rsp_line;
  logic                         rsp_invalidating;
  logic                         rsp_snoop;
  logic       [LineBuffers-1:0] cross_match;
  logic       [LineBuffers-1:0] cross_capture;
  logic                         crossing;
  logic                         forward_rsp;

  assign rsp_snoop_id = rsp_i.id[SnoopIdWidth-1:0];
  assign rsp_line = snoop_line_q[rsp_snoop_id];
  assign rsp_invalidating = snoop_opcode_q[rsp_snoop_id] != SnpShared;
  assign rsp_snoop = rsp_valid_i && (rsp_i.kind == ClusterRspSnoop);

  always_comb begin
    for (int b = 0; b < LineBuffers; b++) begin
      cross_match[b] = live[b] && (line_q[b] == rsp_line);
    end
    if (alloc_valid_i && (alloc_line_i == rsp_line)) begin
      cross_match[alloc_buffer] = 1'b1;
    end
  end

  assign crossing = rsp_snoop && !rsp_i.data && (cross_match != '0);
  assign cross_capture = crossing ? cross_match : '0;
  assign forward_rsp = rsp_snoop && !crossing;

  // Replay of a buffered line as snoop data
  logic                                    replay_q;
  buffer_t                                 replay_buf_q;
  snoop_id_t                               replay_id_q;
  beat_count_t                             replay_beat_q;
  logic         [         LineBuffers-1:0] release_ready;
  logic                                    release_valid;
  buffer_t                                 release_buf;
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
    end
  end

  always_comb begin
    release_buf = '0;
    for (int b = LineBuffers - 1; b >= 0; b--) begin
      if (release_ready[b]) begin
        release_buf = buffer_t'(b);
      end
    end
  end

  // A replay starts only between transfers of the cluster and in a cycle with
  // no snoop response to pass on, so the converted response has the channel.
  assign release_valid = (release_ready != '0) && !replay_q && !forward_rsp && !defer_valid
                       && !snoop_beat && !transfer_open_q;

  assign replay_active = replay_q || release_valid;
  assign replay_buf = replay_q ? replay_buf_q : release_buf;
  assign replay_id = replay_q ? replay_id_q : hold_id_q[release_buf];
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
        replay_id_q  <= hold_id_q[release_buf];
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
      srsp_o.id = txn_id_t'(hold_id_q[release_buf]);
      srsp_o.state = hold_state_q[release_buf];
      srsp_o.data = 1'b1;
      srsp_o.pass_dirty = hold_dirty_q[release_buf];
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
          hold_q[b] <= 1'b1;
          hold_id_q[b] <= rsp_snoop_id;
          hold_state_q[b] <= rsp_i.state;
          hold_dirty_q[b] <= rsp_invalidating;
          if (rsp_invalidating) begin
            superseded_q[b] <= 1'b1;
          end
        end
        if (release_valid && (release_buf == buffer_t'(b))) begin
          hold_q[b] <= 1'b0;
        end
      end

      if (alloc_valid_i) begin
        in_use_q[alloc_buffer] <= 1'b1;
        consumed_q[alloc_buffer] <= 1'b0;
        superseded_q[alloc_buffer] <= cross_capture[alloc_buffer] && rsp_invalidating;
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

  // Line to the tracker, one cycle after the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_superseded_o <= 1'b0;
    end else if (buf_read_i) begin
      buf_superseded_o <= superseded_q[read_buffer] || (cross_capture[read_buffer] && rsp_invalidating);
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
  `SLH_ASSERT_KNOWN(alloc_valid_known, alloc_valid_i)
  `SLH_ASSERT_KNOWN(read_known, buf_read_i)
  `SLH_COVER(crossing_invalidating, crossing && rsp_invalidating)
  `SLH_COVER(crossing_shared, crossing && !rsp_invalidating)
  `SLH_COVER(crossing_while_arriving, crossing && ((cross_match & complete_o) == '0))
  `SLH_COVER(replay_deferred_data, defer_push)

endmodule
