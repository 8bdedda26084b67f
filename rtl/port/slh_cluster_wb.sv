// Write-back line buffers and snoop crossings of one cluster port
//
// We keep the data of each WriteBackFull and WriteCleanFull in a line buffer
// until the tracker reads it, and check every snoop response without data
// against these buffers by the line of its snoop. A crossing is answered in
// place, in the cycle of the plain answer, and each buffer replays its line on
// a snoop data lane of its own as the beats come in, so the cluster's own
// snoop data and other crossings never hold it up. A crossing supersedes its
// write-back only while its round is in time, so a timed-out round never takes
// the only copy of a dirty line with it.
module slh_cluster_wb
  import slh_pkg::*;
#(
    parameter int unsigned LineBuffers = ClusterWbBuffers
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

    // Snoop engine: the cluster's own snoop data on lane 0, and the replay of
    // buffer b on lane b + 1
    output logic                         srsp_valid_o,
    output cluster_rsp_t                 srsp_o,
    output logic         [LineBuffers:0] sdat_valid_o,
    output cluster_dat_t [LineBuffers:0] sdat_o
);

  `include "slh_assert.svh"

  localparam int unsigned BeatCountWidth = BeatIndexWidth + 1;

  localparam int unsigned BufferWidth = (LineBuffers > 1) ? $clog2(LineBuffers) : 1;

  typedef logic [BeatCountWidth-1:0] beat_count_t;
  typedef logic [BufferWidth-1:0] buffer_t;

  localparam beat_count_t FullLine = beat_count_t'(BeatsPerLine);

  // Line buffers
  logic        [LineBuffers-1:0]                   in_use_q;
  logic        [LineBuffers-1:0]                   consumed_q;
  logic        [LineBuffers-1:0]                   superseded_q;
  txn_id_t     [LineBuffers-1:0]                   txn_id_q;
  line_addr_t  [LineBuffers-1:0]                   line_q;
  beat_count_t [LineBuffers-1:0]                   beats_q;
  beat_t       [LineBuffers-1:0][BeatsPerLine-1:0] data_q;

  // Replays in progress, one per buffer, and the round each one answers
  logic        [LineBuffers-1:0]                   replay_q;
  snoop_id_t   [LineBuffers-1:0]                   replay_id_q;
  beat_count_t [LineBuffers-1:0]                   replay_beat_q;

  // Invalidating crossings whose round may still time out
  logic        [LineBuffers-1:0]                   crossed_q;

  // Lines of the snoops sent to the cluster
  line_addr_t                                      snoop_line_q  [NumSnoopIds];
  snp_opcode_e                                     snoop_opcode_q[NumSnoopIds];

  // Identifiers whose last round to this cluster timed out
  logic        [NumSnoopIds-1:0]                   timed_out_q;

  // Allocation
  logic        [LineBuffers-1:0]                   live;
  buffer_t                                         alloc_buffer;
  buffer_t                                         read_buffer;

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

  // Replays. A buffer sends beat k once it holds it, from the cycle of the
  // crossing on, so a beat still on its way follows one cycle after it lands.
  logic [LineBuffers-1:0] replay_active;
  logic [LineBuffers-1:0] replay_emit;
  logic [LineBuffers-1:0] replay_last;
  beat_count_t [LineBuffers-1:0] replay_beat;
  snoop_id_t [LineBuffers-1:0] replay_id;

  always_comb begin
    for (int b = 0; b < LineBuffers; b++) begin
      replay_active[b] = replay_q[b] || cross_capture[b];
      replay_beat[b] = replay_q[b] ? replay_beat_q[b] : '0;
      replay_id[b] = replay_q[b] ? replay_id_q[b] : rsp_snoop_id;
      replay_emit[b] = replay_active[b] && in_use_q[b] && (beats_q[b] > replay_beat[b]);
      replay_last[b] = replay_emit[b] && (replay_beat[b] == FullLine - 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_q <= '0;
      replay_id_q <= '0;
      replay_beat_q <= '0;
    end else begin
      for (int b = 0; b < LineBuffers; b++) begin
        if (cross_capture[b]) begin
          replay_id_q[b] <= rsp_snoop_id;
        end
        if (replay_last[b]) begin
          replay_q[b] <= 1'b0;
          replay_beat_q[b] <= '0;
        end else if (replay_active[b]) begin
          replay_q[b] <= 1'b1;
          replay_beat_q[b] <= replay_beat[b] + beat_count_t'(replay_emit[b]);
        end
      end
    end
  end

  // Outputs to the snoop engine. A crossing turns the cluster's answer into
  // one with data in the same cycle.
  always_comb begin
    srsp_valid_o = rsp_snoop;
    srsp_o = rsp_i;
    if (crossing) begin
      srsp_o.data = 1'b1;
      srsp_o.pass_dirty = rsp_invalidating;
    end
  end

  always_comb begin
    sdat_valid_o[0] = dat_valid_i && (dat_i.kind == ClusterDatSnoop);
    sdat_o[0] = dat_i;
    for (int b = 0; b < LineBuffers; b++) begin
      sdat_valid_o[b+1] = replay_emit[b];
      sdat_o[b+1] = '0;
      sdat_o[b+1].kind = ClusterDatSnoop;
      sdat_o[b+1].id = txn_id_t'(replay_id[b]);
      sdat_o[b+1].beat = beat_index_t'(replay_beat[b]);
      sdat_o[b+1].data = data_q[b][beat_index_t'(replay_beat[b])];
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
      revoke[b] = crossed_q[b] && timeout_ids_i[replay_id_q[b]];
    end
  end

  always_comb begin
    for (int b = 0; b < LineBuffers; b++) begin
      read_hit[b] = buf_read_i && (buf_index_i == buf_index_t'(b));
      release_hit[b] = release_valid_i && in_use_q[b] && !consumed_q[b]
                     && (txn_id_q[b] == release_txn_id_i);
      free[b] = in_use_q[b] && consumed_q[b] && !replay_q[b];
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
        if (cross_capture[b] && rsp_invalidating) begin
          superseded_q[b] <= 1'b1;
          crossed_q[b] <= 1'b1;
        end
        if (revoke[b]) begin
          superseded_q[b] <= 1'b0;
          crossed_q[b] <= 1'b0;
        end

        // A new snoop with the same identifier means the crossing's round is over
        if (snp_valid_i && (snp_i.id == replay_id_q[b]) && !cross_capture[b]) begin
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

  // The line is driven from its buffer in the next cycle instead of from a
  // copy. The read frees the buffer, but nothing writes it before the end
  // of that next cycle, so the tracker still takes the whole line.
  buffer_t read_buffer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_buffer_q <= '0;
    end else if (buf_read_i) begin
      read_buffer_q <= read_buffer;
    end
  end

  assign buf_data_o = data_q[read_buffer_q];

  // Checks
  `SLH_ASSERT_INIT(buffers_fit_index, LineBuffers <= 2 ** BufIndexWidth)
  `SLH_ASSERT_INIT(lanes_match_package, LineBuffers == ClusterWbBuffers)
  `SLH_ASSERT(alloc_has_room, alloc_valid_i |-> !in_use_q[alloc_buffer])
  `SLH_ASSERT(write_beat_has_buffer, write_beat |-> $onehot(write_target))
  `SLH_ASSERT(write_beat_in_order, write_beat |-> dat_i.beat == expected_beat)
  `SLH_ASSERT(
      read_of_complete_buffer,
      buf_read_i |-> in_use_q[read_buffer] && !consumed_q[read_buffer] && (beats_q[read_buffer] == FullLine))
  `SLH_ASSERT(one_live_writeback_per_line, alloc_valid_i |-> !alloc_line_clash)
  `SLH_ASSERT(one_crossing_per_buffer, crossing |-> $onehot(cross_match)
                                       && ((cross_match & replay_q) == '0))
  `SLH_ASSERT(read_index_in_range, buf_read_i |-> 32'(buf_index_i) < LineBuffers)
  `SLH_ASSERT(read_line_not_written, buf_read_i |-> !write_target[read_buffer])
  `SLH_ASSERT(late_answer_not_crossed, rsp_snoop && rsp_late |-> !crossing)
  `SLH_ASSERT(crossing_supersedes, (crossed_q & ~superseded_q) == '0)
  `SLH_ASSERT(timeout_before_read, (revoke & consumed_q) == '0)
  `SLH_ASSERT(no_timeout_while_capturing, (revoke & cross_capture) == '0)
  `SLH_ASSERT(timeout_not_with_snoop, snp_valid_i |-> !timeout_ids_i[snp_i.id])
  `SLH_ASSERT_KNOWN(alloc_valid_known, alloc_valid_i)
  `SLH_ASSERT_KNOWN(read_known, buf_read_i)

  // A crossing in time is answered in its own cycle, and its replay sends a
  // beat in every cycle after the beat is buffered, whatever the other lanes do
  for (genvar b = 0; b < LineBuffers; b++) begin : gen_replay_checks
    `SLH_ASSERT(crossing_answered_in_place,
                cross_capture[b] |-> srsp_valid_o && srsp_o.data && (srsp_o.id == rsp_i.id))
    `SLH_ASSERT(replay_keeps_pace,
                replay_q[b] && (beats_q[b] > replay_beat_q[b]) |-> sdat_valid_o[b+1])
    `SLH_ASSERT(replay_buffer_held, replay_q[b] |-> in_use_q[b])
  end

  `SLH_COVER(crossing_invalidating, crossing && rsp_invalidating)
  `SLH_COVER(crossing_shared, crossing && !rsp_invalidating)
  `SLH_COVER(crossing_while_arriving, crossing && ((cross_match & complete_o) == '0))
  `SLH_COVER(late_answer_meets_writeback,
             rsp_snoop && rsp_late && !rsp_i.data && (cross_match != '0))
  `SLH_COVER(crossing_revoked, revoke != '0)
`ifdef SLH_ASSERTS_ON
  logic own_transfer_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_transfer_open_q <= 1'b0;
    end else if (sdat_valid_o[0]) begin
      own_transfer_open_q <= dat_i.beat != beat_index_t'(BeatsPerLine - 1);
    end
  end

  `SLH_COVER(crossing_beside_own_data, crossing && (own_transfer_open_q || sdat_valid_o[0]))
`endif
  `SLH_COVER(crossing_beside_replay, crossing && ((replay_q & ~cross_match) != '0))

endmodule
