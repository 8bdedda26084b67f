// Snoop engine
//
// The engine runs up to two snoop rounds per tracker entry, its own and its
// back-invalidation, named by the 5-bit snoop identifier {entry, back_inval}.
// A round is multicast to its target clusters, one response per cluster is
// collected, and owner data is passed to the tracker beat by beat on the lane it
// came in on, three per cluster. A per-round timer enforces the snoop contract,
// and at expiry the late clusters are quarantined for that identifier until
// their answer arrives. Every round reports to its own entry in the cycle after
// it finishes, so rounds that finish together never wait for each other.
module slh_snoop
  import slh_pkg::*;
#(
    // Cycles the port adapter adds after the pins: one input register, and
    // three for the beats a crossing replays behind its converted answer, so
    // a crossing answered on the contract's last cycle is still in time.
    parameter int unsigned PortDelay = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Rounds from the tracker
    input logic       round_valid_i,
    input snp_round_t round_i,

    // Owner data to the tracker, and the end of each entry's own and
    // back-invalidation rounds
    output logic      [NumSnoopLanes-1:0] data_valid_o,
    output snp_data_t [NumSnoopLanes-1:0] data_o,
    output logic      [   NumEntries-1:0] own_done_valid_o,
    output snp_done_t [   NumEntries-1:0] own_done_o,
    output logic      [   NumEntries-1:0] bi_done_valid_o,
    output snp_done_t [   NumEntries-1:0] bi_done_o,

    // Cluster side, through the port adapters
    output logic         [  NumClusters-1:0] snp_valid_o,
    output home_snp_t    [  NumClusters-1:0] snp_o,
    input  logic         [  NumClusters-1:0] srsp_valid_i,
    input  cluster_rsp_t [  NumClusters-1:0] srsp_i,
    // Snoop data lanes, ClusterSnoopLanes per cluster in cluster order
    input  logic         [NumSnoopLanes-1:0] sdat_valid_i,
    input  cluster_dat_t [NumSnoopLanes-1:0] sdat_i,

    // Snoop contract in cycles
    input logic [7:0] timeout_i,

    // Rounds each cluster missed, for its write-back crossings
    output snoop_id_mask_t [NumClusters-1:0] timeout_ids_o,

    // Events for the logs and monitors, one timeout per cycle
    output logic                            timeout_valid_o,
    output cluster_mask_t                   timeout_clusters_o,
    output snoop_id_t                       timeout_id_o,
    output line_addr_t                      timeout_line_o,
    output logic          [NumClusters-1:0] late_valid_o,
    output snoop_id_t     [NumClusters-1:0] late_id_o
);

  `include "slh_assert.svh"

  localparam int unsigned NumRounds = NumSnoopIds;
  localparam int unsigned BeatCountWidth = BeatIndexWidth + 1;

  typedef logic [BeatCountWidth-1:0] beat_count_t;

  localparam beat_count_t FullLine = beat_count_t'(BeatsPerLine);

  // Round state
  logic          [    NumRounds-1:0]                active_q;
  logic          [    NumRounds-1:0]                reported_q;
  line_addr_t    [    NumRounds-1:0]                line_q;
  cluster_mask_t [    NumRounds-1:0]                pending_q;
  cluster_mask_t [    NumRounds-1:0]                answered_q;
  cluster_mask_t [    NumRounds-1:0]                kept_q;
  cluster_mask_t [    NumRounds-1:0]                timed_out_q;
  logic          [    NumRounds-1:0]                data_expected_q;
  logic          [    NumRounds-1:0]                pass_dirty_q;
  cluster_mask_t [    NumRounds-1:0]                data_source_q;
  beat_count_t   [    NumRounds-1:0]                beats_q;
  logic          [    NumRounds-1:0][          8:0] timer_q;

  // Quarantine per cluster and identifier, with what is still owed by the late cluster
  logic          [  NumClusters-1:0][NumRounds-1:0] quarantine_q;
  logic          [  NumClusters-1:0][NumRounds-1:0] late_rsp_seen_q;
  logic          [  NumClusters-1:0][NumRounds-1:0] late_data_q;
  beat_count_t   [  NumClusters-1:0][NumRounds-1:0] late_beats_q;

  // Decode of this cycle's arrivals
  logic          [  NumClusters-1:0]                rsp_snoop;
  logic          [NumSnoopLanes-1:0]                dat_snoop;
  logic          [NumSnoopLanes-1:0]                dat_counted;
  snoop_id_t     [  NumClusters-1:0]                rsp_id;
  snoop_id_t     [NumSnoopLanes-1:0]                dat_id;

  always_comb begin
    for (int c = 0; c < NumClusters; c++) begin
      rsp_snoop[c] = srsp_valid_i[c] && (srsp_i[c].kind == ClusterRspSnoop);
      rsp_id[c] = srsp_i[c].id[SnoopIdWidth-1:0];
      for (int k = 0; k < ClusterSnoopLanes; k++) begin
        dat_snoop[c*ClusterSnoopLanes+k] = sdat_valid_i[c*ClusterSnoopLanes+k] &&
            (sdat_i[c*ClusterSnoopLanes+k].kind == ClusterDatSnoop);
        dat_id[c*ClusterSnoopLanes+k] = sdat_i[c*ClusterSnoopLanes+k].id[SnoopIdWidth-1:0];
        dat_counted[c*ClusterSnoopLanes+k] = dat_snoop[c*ClusterSnoopLanes+k] &&
            !quarantine_q[c][dat_id[c*ClusterSnoopLanes+k]] &&
            active_q[dat_id[c*ClusterSnoopLanes+k]] && !reported_q[dat_id[c*ClusterSnoopLanes+k]];
      end
    end
  end

  // New round
  snoop_id_t new_id;
  cluster_mask_t new_quarantined;

  always_comb begin
    new_id = {round_i.entry, round_i.back_inval};
    for (int c = 0; c < NumClusters; c++) begin
      new_quarantined[c] = quarantine_q[c][new_id];
    end
  end

  // Completion of a round: every target answered and all data in, or the timer expired
  logic [8:0] expiry;
  logic [NumRounds-1:0] complete;
  logic [NumRounds-1:0] expired;
  logic [NumRounds-1:0] finish;

  // The contract runs from the cycle the cluster sees the snoop to the cycle it answers
  assign expiry = {1'b0, timeout_i} + 9'(PortDelay) + 9'd1;

  always_comb begin
    for (int r = 0; r < NumRounds; r++) begin
      complete[r] = (pending_q[r] == '0) && (!data_expected_q[r] || (beats_q[r] == FullLine));
      expired[r]  = !complete[r] && (timer_q[r] >= expiry);
      finish[r]   = active_q[r] && !reported_q[r] && (complete[r] || expired[r]);
    end
  end

  // Clusters that missed the contract in each finishing round, and answers
  // or beats that arrive in that very cycle
  cluster_mask_t [NumRounds-1:0] late;
  snp_done_t [NumRounds-1:0] result;
  logic [NumClusters-1:0][NumRounds-1:0] finish_rsp;
  logic [NumClusters-1:0][NumRounds-1:0] finish_dat;
  logic [NumSnoopLanes-1:0] finish_lane;

  always_comb begin
    for (int r = 0; r < NumRounds; r++) begin
      late[r] = pending_q[r];
      if (data_expected_q[r] && (beats_q[r] != FullLine)) begin
        late[r] = late[r] | data_source_q[r];
      end
      result[r].answered = answered_q[r] & ~late[r];
      result[r].kept_copy = kept_q[r] & ~late[r];
      result[r].timed_out = timed_out_q[r] | late[r];
      result[r].data = data_expected_q[r] && (beats_q[r] == FullLine);
      result[r].pass_dirty = pass_dirty_q[r] && (beats_q[r] == FullLine);
      for (int c = 0; c < NumClusters; c++) begin
        finish_rsp[c][r] = finish[r] && rsp_snoop[c] && (rsp_id[c] == snoop_id_t'(r));
        finish_dat[c][r] = 1'b0;
        for (int k = 0; k < ClusterSnoopLanes; k++) begin
          finish_dat[c][r] |= finish[r] && dat_snoop[c*ClusterSnoopLanes+k] &&
              (dat_id[c*ClusterSnoopLanes+k] == snoop_id_t'(r));
        end
      end
    end
    for (int l = 0; l < NumSnoopLanes; l++) begin
      finish_lane[l] = dat_snoop[l] && finish[dat_id[l]];
    end
  end

  // Round table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      reported_q <= '0;
      line_q <= '0;
      pending_q <= '0;
      answered_q <= '0;
      kept_q <= '0;
      timed_out_q <= '0;
      data_expected_q <= '0;
      pass_dirty_q <= '0;
      data_source_q <= '0;
      beats_q <= '0;
      timer_q <= '0;
    end else begin
      // Timers run while a round is open
      for (int r = 0; r < NumRounds; r++) begin
        if (active_q[r] && !reported_q[r] && (timer_q[r] != 9'h1ff)) begin
          timer_q[r] <= timer_q[r] + 9'd1;
        end
      end

      // Responses and data in time
      for (int c = 0; c < NumClusters; c++) begin
        if (rsp_snoop[c] && !quarantine_q[c][rsp_id[c]] && active_q[rsp_id[c]] &&
            pending_q[rsp_id[c]][c]) begin
          pending_q[rsp_id[c]][c] <= 1'b0;
          answered_q[rsp_id[c]][c] <= 1'b1;
          kept_q[rsp_id[c]][c] <= (srsp_i[c].state != StateI);
          if (srsp_i[c].data) begin
            data_expected_q[rsp_id[c]] <= 1'b1;
            pass_dirty_q[rsp_id[c]] <= srsp_i[c].pass_dirty;
            data_source_q[rsp_id[c]][c] <= 1'b1;
          end
        end
        for (int k = 0; k < ClusterSnoopLanes; k++) begin
          if (dat_counted[c*ClusterSnoopLanes+k]) begin
            beats_q[dat_id[c*ClusterSnoopLanes+k]] <= beats_q[dat_id[c*ClusterSnoopLanes+k]] +
                beat_count_t'(1);
            data_source_q[dat_id[c*ClusterSnoopLanes+k]][c] <= 1'b1;
          end
        end
      end

      // Report and close
      for (int r = 0; r < NumRounds; r++) begin
        if (finish[r]) begin
          reported_q[r]  <= 1'b1;
          timed_out_q[r] <= timed_out_q[r] | late[r];
        end
        if (reported_q[r]) begin
          active_q[r]   <= 1'b0;
          reported_q[r] <= 1'b0;
        end
      end

      // Open a new round
      if (round_valid_i) begin
        active_q[new_id] <= 1'b1;
        reported_q[new_id] <= 1'b0;
        line_q[new_id] <= round_i.line;
        pending_q[new_id] <= round_i.targets & ~new_quarantined;
        answered_q[new_id] <= '0;
        kept_q[new_id] <= '0;
        timed_out_q[new_id] <= round_i.targets & new_quarantined;
        data_expected_q[new_id] <= 1'b0;
        pass_dirty_q[new_id] <= 1'b0;
        data_source_q[new_id] <= '0;
        beats_q[new_id] <= '0;
        timer_q[new_id] <= '0;
      end
    end
  end

  // Quarantine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quarantine_q <= '0;
      late_rsp_seen_q <= '0;
      late_data_q <= '0;
      late_beats_q <= '0;
    end else begin
      for (int c = 0; c < NumClusters; c++) begin
        // Late answers are counted and dropped
        if (rsp_snoop[c] && quarantine_q[c][rsp_id[c]]) begin
          late_rsp_seen_q[c][rsp_id[c]] <= 1'b1;
          late_data_q[c][rsp_id[c]] <= srsp_i[c].data;
        end
        for (int k = 0; k < ClusterSnoopLanes; k++) begin
          if (dat_snoop[c*ClusterSnoopLanes+k] && quarantine_q[c][dat_id[c*ClusterSnoopLanes+k]]) begin
            late_beats_q[c][dat_id[c*ClusterSnoopLanes+k]] <=
                late_beats_q[c][dat_id[c*ClusterSnoopLanes+k]] + beat_count_t'(1);
          end
        end

        for (int r = 0; r < NumRounds; r++) begin
          if (quarantine_q[c][r] && late_rsp_seen_q[c][r] &&
              (!late_data_q[c][r] || (late_beats_q[c][r] == FullLine))) begin
            quarantine_q[c][r] <= 1'b0;
            late_rsp_seen_q[c][r] <= 1'b0;
            late_data_q[c][r] <= 1'b0;
            late_beats_q[c][r] <= '0;
          end
        end

        // A cluster that missed the contract is owed nothing it already delivered,
        // including an answer or a beat that arrives in the finishing cycle itself.
        for (int r = 0; r < NumRounds; r++) begin
          if (finish[r] && late[r][c]) begin
            quarantine_q[c][r] <= 1'b1;
            late_rsp_seen_q[c][r] <= answered_q[r][c] || finish_rsp[c][r];
            late_data_q[c][r] <= (answered_q[r][c] && data_expected_q[r] && data_source_q[r][c]) ||
                (finish_rsp[c][r] && srsp_i[c].data);
            late_beats_q[c][r] <= (data_source_q[r][c] ? beats_q[r] : '0) +
                beat_count_t'(finish_dat[c][r]);
          end
        end
      end
    end
  end

  // Snoops to the clusters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_valid_o <= '0;
      snp_o <= '0;
    end else begin
      for (int c = 0; c < NumClusters; c++) begin
        snp_valid_o[c] <= round_valid_i && round_i.targets[c] && !new_quarantined[c];
        snp_o[c].opcode <= round_i.opcode;
        snp_o[c].id <= new_id;
        snp_o[c].line <= round_i.line;
      end
    end
  end

  // Owner data to the tracker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_o <= '0;
      data_o <= '0;
    end else begin
      for (int c = 0; c < NumClusters; c++) begin
        for (int k = 0; k < ClusterSnoopLanes; k++) begin
          data_valid_o[c*ClusterSnoopLanes+k] <= dat_counted[c*ClusterSnoopLanes+k] &&
              !finish_lane[c*ClusterSnoopLanes+k];
          data_o[c*ClusterSnoopLanes+k].entry <= dat_id[c*ClusterSnoopLanes+k][SnoopIdWidth-1:1];
          data_o[c*ClusterSnoopLanes+k].back_inval <= dat_id[c*ClusterSnoopLanes+k][0];
          data_o[c*ClusterSnoopLanes+k].pass_dirty <= pass_dirty_q[dat_id[c*ClusterSnoopLanes+k]] ||
              (rsp_snoop[c] && (rsp_id[c] == dat_id[c*ClusterSnoopLanes+k]) && srsp_i[c].pass_dirty);
          data_o[c*ClusterSnoopLanes+k].beat <= sdat_i[c*ClusterSnoopLanes+k].beat;
          data_o[c*ClusterSnoopLanes+k].data <= sdat_i[c*ClusterSnoopLanes+k].data;
        end
      end
    end
  end

  // Round completion to the tracker and to the ports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_done_valid_o <= '0;
      own_done_o <= '0;
      bi_done_valid_o <= '0;
      bi_done_o <= '0;
      timeout_ids_o <= '0;
    end else begin
      for (int e = 0; e < NumEntries; e++) begin
        own_done_valid_o[e] <= finish[2*e];
        bi_done_valid_o[e]  <= finish[2*e+1];
        if (finish[2*e]) begin
          own_done_o[e] <= result[2*e];
        end
        if (finish[2*e+1]) begin
          bi_done_o[e] <= result[2*e+1];
        end
      end
      for (int c = 0; c < NumClusters; c++) begin
        for (int r = 0; r < NumRounds; r++) begin
          timeout_ids_o[c][r] <= finish[r] && late[r][c];
        end
      end
    end
  end

  // Timeout log
  //
  // Timeouts wait here and go to the log one per cycle in turn. A waiting
  // timeout whose identifier opens a new round goes first, because the open
  // overwrites the line it logs. A cluster whose pair was quarantined when
  // the round opened counts as late, so a round that finishes at once for
  // that reason is logged like any other timeout.
  logic [NumRounds-1:0] log_event;

  always_comb begin
    for (int r = 0; r < NumRounds; r++) begin
      log_event[r] = finish[r] && (result[r].timed_out != '0);
    end
  end

  logic [NumRounds-1:0] log_pending_q;
  cluster_mask_t [NumRounds-1:0] log_clusters_q;
  logic [NumRounds-1:0] log_turn;
  snoop_id_t log_turn_id;
  logic log_turn_valid;
  logic log_reuse;
  logic log_take;
  snoop_id_t log_id;

  assign log_reuse = round_valid_i && log_pending_q[new_id];
  assign log_take  = log_reuse || log_turn_valid;
  assign log_id    = log_reuse ? new_id : log_turn_id;

  slh_rr_arb #(
      .NUM_REQ(NumRounds)
  ) u_log_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (log_pending_q),
      .advance_i    (!log_reuse),
      .grant_o      (log_turn),
      .grant_index_o(log_turn_id),
      .grant_valid_o(log_turn_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_pending_q <= '0;
      log_clusters_q <= '0;
      timeout_valid_o <= 1'b0;
      timeout_clusters_o <= '0;
      timeout_id_o <= '0;
      timeout_line_o <= '0;
    end else begin
      if (log_take) begin
        log_pending_q[log_id] <= 1'b0;
      end
      for (int r = 0; r < NumRounds; r++) begin
        if (log_event[r]) begin
          log_pending_q[r]  <= 1'b1;
          log_clusters_q[r] <= result[r].timed_out;
        end
      end
      timeout_valid_o <= log_take;
      timeout_clusters_o <= log_clusters_q[log_id];
      timeout_id_o <= log_id;
      timeout_line_o <= line_q[log_id];
    end
  end

  // Late answers for the log
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_valid_o <= '0;
      late_id_o <= '0;
    end else begin
      for (int c = 0; c < NumClusters; c++) begin
        late_valid_o[c] <= rsp_snoop[c] && quarantine_q[c][rsp_id[c]];
        late_id_o[c] <= rsp_id[c];
      end
    end
  end

  // Checks
`ifdef SLH_ASSERTS_ON
  logic log_quarantined_only;

  always_comb begin
    log_quarantined_only = 1'b0;
    for (int r = 0; r < NumRounds; r++) begin
      log_quarantined_only |= log_event[r] && (late[r] == '0);
    end
  end

  `SLH_COVER(QuarantinedRoundLogged, log_quarantined_only)
`endif

  logic [NumClusters-1:0] rsp_unexpected;
  logic [NumSnoopLanes-1:0] dat_unexpected;
  logic lanes_share_round;

  always_comb begin
    for (int c = 0; c < NumClusters; c++) begin
      rsp_unexpected[c] = rsp_snoop[c] && !quarantine_q[c][rsp_id[c]] &&
          !(active_q[rsp_id[c]] && pending_q[rsp_id[c]][c]);
      for (int k = 0; k < ClusterSnoopLanes; k++) begin
        dat_unexpected[c*ClusterSnoopLanes+k] = dat_snoop[c*ClusterSnoopLanes+k] &&
            !quarantine_q[c][dat_id[c*ClusterSnoopLanes+k]] &&
            !(active_q[dat_id[c*ClusterSnoopLanes+k]] && !reported_q[dat_id[c*ClusterSnoopLanes+k]]);
      end
    end
    lanes_share_round = 1'b0;
    for (int a = 0; a < NumSnoopLanes; a++) begin
      for (int b = a + 1; b < NumSnoopLanes; b++) begin
        lanes_share_round |= dat_counted[a] && dat_counted[b] && (dat_id[a] == dat_id[b]);
        if ((a / ClusterSnoopLanes) == (b / ClusterSnoopLanes)) begin
          lanes_share_round |= dat_snoop[a] && dat_snoop[b] && (dat_id[a] == dat_id[b]);
        end
      end
    end
  end

  `SLH_ASSERT(NewRoundIdFree, round_valid_i |-> !active_q[new_id] || reported_q[new_id])
  `SLH_ASSERT(NoUnexpectedResponse, rsp_unexpected == '0)
  `SLH_ASSERT(NoUnexpectedData, dat_unexpected == '0)
  `SLH_ASSERT(OneLanePerRound, !lanes_share_round)
  `SLH_COVER(RoundsFinishTogether, $countones(finish) > 1)
  `SLH_COVER(QuarantineEntered, timeout_ids_o != '0)
  `SLH_COVER(TimeoutsWaitForLog, $countones(log_pending_q) > 1)
  `SLH_COVER(LogBeforeReuse, log_reuse)

  // A counted beat reaches the tracker unless its round finishes in that cycle
  for (genvar l = 0; l < NumSnoopLanes; l++) begin : gen_lane_checks
    `SLH_ASSERT(CountedBeatForwarded, dat_counted[l] && !finish_lane[l] |=> data_valid_o[l])
  end

  for (genvar c = 0; c < NumClusters; c++) begin : gen_cluster_checks

    // Quarantine ends once the late answer and its beats are in
    for (genvar r = 0; r < NumRounds; r++) begin : gen_pair_checks
      `SLH_ASSERT(QuarantineClears,
                  quarantine_q[c][r] && late_rsp_seen_q[c][r] &&
                  (!late_data_q[c][r] || (late_beats_q[c][r] == FullLine)) |=> !quarantine_q[c][r])
      `SLH_ASSERT(LateBeatsWithinLine, late_beats_q[c][r] <= FullLine)
    end
  end

  // Done wires of each round, own rounds on even identifiers
  logic      [NumRounds-1:0] done_valid;
  snp_done_t [NumRounds-1:0] done;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      done_valid[2*e] = own_done_valid_o[e];
      done_valid[2*e+1] = bi_done_valid_o[e];
      done[2*e] = own_done_o[e];
      done[2*e+1] = bi_done_o[e];
    end
  end

  // Every round finishes by the end of the contract and is reported to its
  // entry in the next cycle, whatever other rounds finish with it. It is done
  // once per opening, and its timeout is logged exactly once. A contract
  // lowered with rounds open ends them in the cycle it changes.
  for (genvar r = 0; r < NumRounds; r++) begin : gen_round_checks
    `SLH_ASSERT(OneDataSourcePerRound, finish[r] |-> $countones(data_source_q[r]) <= 1)
    `SLH_ASSERT(DataOnlyWhenAnnounced,
                finish[r] && complete[r] |-> data_expected_q[r] || (beats_q[r] == '0))
    `SLH_ASSERT(AtMostFullLine, finish[r] |-> beats_q[r] <= FullLine)
    `SLH_ASSERT(RoundFinishedInTime,
                active_q[r] && !reported_q[r] && $stable(timeout_i) |-> timer_q[r] <= expiry)
    `SLH_ASSERT(FinishedRoundReported, finish[r] |=> done_valid[r] && (done[r] == $past(result[r])))
    `SLH_ASSERT(ReportOnlyWhenFinished, done_valid[r] |-> $past(finish[r]))
    `SLH_ASSERT(
        OneDonePerRound,
        done_valid[r] |=> !done_valid[r] until (round_valid_i && (new_id == snoop_id_t'(r))))
    `SLH_ASSERT(TimeoutNeverOverwritten, log_event[r] |-> !log_pending_q[r])
    `SLH_ASSERT(TimeoutWaitsForLog, log_event[r] |=> log_pending_q[r])
    `SLH_ASSERT(TimeoutKeptUntilLogged,
                log_pending_q[r] && !(log_take && (log_id == snoop_id_t'(r))) |=> log_pending_q[r])
  end

  `SLH_ASSERT(LogTurnPending, (log_turn & ~log_pending_q) == '0)
  `SLH_ASSERT(LogBeforeIdReused,
              round_valid_i && log_pending_q[new_id] |-> log_take && (log_id == new_id))
  `SLH_ASSERT(LogTakenReachesLog, log_take |=> timeout_valid_o && (timeout_id_o == $past(log_id)
                                  ) && (timeout_clusters_o != '0))

endmodule
