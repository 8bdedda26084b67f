// Snoop engine
//
// The engine runs up to two snoop rounds per tracker entry, its own and its
// back-invalidation, named by the 5-bit snoop identifier {entry, back_inval}.
// A round is multicast to its target clusters, one response per cluster is
// collected, and owner data is passed to the tracker beat by beat on the lane it
// came in on, three per cluster. A per-round timer enforces the snoop contract: at expiry the late
// clusters are quarantined for that identifier until their answer arrives, and
// the round finishes without them.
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

    // Rounds from the tracker, with the class and age of every round id
    input logic                                          round_valid_i,
    input snp_round_t                                    round_i,
    input logic       [2*NumEntries-1:0]                 round_urgent_i,
    input logic       [2*NumEntries-1:0][NumEntries-1:0] round_age_i,
    input logic       [  NumEntries-1:0][NumEntries-1:0] older_i,

    // Owner data and round completion to the tracker
    output logic      [NumSnoopLanes-1:0] data_valid_o,
    output snp_data_t [NumSnoopLanes-1:0] data_o,
    output logic                          done_valid_o,
    output snp_done_t                     done_o,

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

    // Events for the logs and monitors
    output logic                            timeout_valid_o,
    output cluster_mask_t                   timeout_clusters_o,
    output snoop_id_t                       timeout_id_o,
    output line_addr_t                      timeout_line_o,
    output logic          [NumClusters-1:0] late_valid_o,
    output snoop_id_t     [NumClusters-1:0] late_id_o
);

  `include "slh_assert.svh"

  localparam int unsigned NumRounds = 2 * NumEntries;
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

  // One finishing round is reported per cycle. Its data goes to the
  // requester only after the report, so the report is a shared step like any
  // other and goes time-critical first, then oldest first.
  logic report_valid;
  snoop_id_t report_id;
  logic [NumRounds-1:0] report_grant;

  slh_class_arb #(
      .NUM_REQ (NumRounds),
      .NUM_AGES(NumEntries),
      .TURN    (BestEffortTurn)
  ) u_report_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (finish),
      .urgent_i     (round_urgent_i),
      .age_i        (round_age_i),
      .older_i      (older_i),
      .advance_i    (1'b1),
      .grant_o      (report_grant),
      .grant_index_o(report_id),
      .grant_valid_o(report_valid)
  );

  // Clusters that missed the contract in the reported round
  cluster_mask_t report_late;
  logic [NumClusters-1:0] report_rsp;
  logic [NumClusters-1:0] report_dat;
  logic [NumSnoopLanes-1:0] report_lane;

  always_comb begin
    for (int c = 0; c < NumClusters; c++) begin
      report_rsp[c] = report_valid && rsp_snoop[c] && (rsp_id[c] == report_id);
      report_dat[c] = 1'b0;
      for (int k = 0; k < ClusterSnoopLanes; k++) begin
        report_lane[c*ClusterSnoopLanes+k] = report_valid && dat_snoop[c*ClusterSnoopLanes+k] &&
            (dat_id[c*ClusterSnoopLanes+k] == report_id);
        report_dat[c] |= report_lane[c*ClusterSnoopLanes+k];
      end
    end
  end

  always_comb begin
    report_late = pending_q[report_id];
    if (data_expected_q[report_id] && (beats_q[report_id] != FullLine)) begin
      report_late = report_late | data_source_q[report_id];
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
      if (report_valid) begin
        reported_q[report_id]  <= 1'b1;
        timed_out_q[report_id] <= timed_out_q[report_id] | report_late;
      end
      for (int r = 0; r < NumRounds; r++) begin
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
        // including an answer or a beat that arrives in the reporting cycle itself.
        if (report_valid && report_late[c]) begin
          quarantine_q[c][report_id] <= 1'b1;
          late_rsp_seen_q[c][report_id] <= answered_q[report_id][c] || report_rsp[c];
          late_data_q[c][report_id] <= (answered_q[report_id][c] && data_expected_q[report_id] &&
                                        data_source_q[report_id][c]) ||
              (report_rsp[c] && srsp_i[c].data);
          late_beats_q[c][report_id] <= (data_source_q[report_id][c] ? beats_q[report_id] : '0) +
              beat_count_t'(report_dat[c]);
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
              !report_lane[c*ClusterSnoopLanes+k];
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

  // Round completion to the tracker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
      done_o <= '0;
      timeout_valid_o <= 1'b0;
      timeout_clusters_o <= '0;
      timeout_id_o <= '0;
      timeout_line_o <= '0;
    end else begin
      done_valid_o <= report_valid;
      done_o.entry <= report_id[SnoopIdWidth-1:1];
      done_o.back_inval <= report_id[0];
      done_o.answered <= answered_q[report_id] & ~report_late;
      done_o.kept_copy <= kept_q[report_id] & ~report_late;
      done_o.timed_out <= timed_out_q[report_id] | report_late;
      done_o.data <= data_expected_q[report_id] && (beats_q[report_id] == FullLine);
      done_o.pass_dirty <= pass_dirty_q[report_id] && (beats_q[report_id] == FullLine);
      timeout_valid_o <= report_valid && (report_late != '0);
      timeout_clusters_o <= report_late;
      timeout_id_o <= report_id;
      timeout_line_o <= line_q[report_id];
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
  `SLH_ASSERT(OneDataSourcePerRound, report_valid |-> $countones(data_source_q[report_id]) <= 1)
  `SLH_ASSERT(
      DataOnlyWhenAnnounced,
      report_valid && complete[report_id] |-> data_expected_q[report_id] || (beats_q[report_id] == '0))
  `SLH_ASSERT(AtMostFullLine, report_valid |-> beats_q[report_id] <= FullLine)

  // A counted beat reaches the tracker unless its round reports in that cycle.
  // A round that finished but waits behind another report still takes beats.
  for (genvar l = 0; l < NumSnoopLanes; l++) begin : gen_lane_checks
    `SLH_ASSERT(CountedBeatForwarded, dat_counted[l] && !report_lane[l] |=> data_valid_o[l])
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

  // Every round is reported within the contract, one cycle later for each
  // round ahead of it, and is done once per opening
  for (genvar r = 0; r < NumRounds; r++) begin : gen_round_checks
    `SLH_ASSERT(RoundReportedInTime,
                active_q[r] && !reported_q[r] |-> 10'(timer_q[r]) < 10'(expiry) + 10'(NumRounds))
    `SLH_ASSERT(OneDonePerRound,
                done_valid_o && ({done_o.entry, done_o.back_inval} == snoop_id_t'(r)) |=>
                !(done_valid_o && ({done_o.entry, done_o.back_inval} == snoop_id_t'(r)))
                until (round_valid_i && (new_id == snoop_id_t'(r))))
  end

  // Report order: a best-effort round is reported ahead of a finished
  // time-critical one only as its turn after TURN time-critical reports
`ifdef SLH_ASSERTS_ON
  localparam int unsigned StreakWidth = $clog2(BestEffortTurn + 1);

  logic [StreakWidth-1:0] urgent_streak_q;
  logic urgent_waiting;
  logic relaxed_waiting;
  logic report_urgent;
  entry_mask_t report_age;
  logic report_passed_older;

  assign urgent_waiting = (finish & round_urgent_i) != '0;
  assign relaxed_waiting = (finish & ~round_urgent_i) != '0;
  assign report_urgent = round_urgent_i[report_id];
  assign report_age = round_age_i[report_id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_streak_q <= '0;
    end else if (!relaxed_waiting || (report_valid && !report_urgent)) begin
      urgent_streak_q <= '0;
    end else if (report_valid && (urgent_streak_q != StreakWidth'(BestEffortTurn))) begin
      urgent_streak_q <= urgent_streak_q + 1'b1;
    end
  end

  always_comb begin
    report_passed_older = 1'b0;
    for (int r = 0; r < NumRounds; r++) begin
      if (report_valid && finish[r] && (round_urgent_i[r] == report_urgent)) begin
        for (int a = 0; a < NumEntries; a++) begin
          if (round_age_i[r][a] && ((older_i[a] & report_age) != '0)) begin
            report_passed_older = 1'b1;
          end
        end
      end
    end
  end

  `SLH_ASSERT(
      ReportTimeCriticalFirst,
      report_valid && urgent_waiting && !report_urgent |-> urgent_streak_q == StreakWidth'(BestEffortTurn))
  `SLH_ASSERT(ReportOldestOfClass, !report_passed_older)
  `SLH_COVER(ReportUrgentAheadOfOlder, report_valid && report_urgent && relaxed_waiting)
  `SLH_ASSERT(ReportGrantMatches, report_valid |-> $onehot(report_grant) && report_grant[report_id])
`endif

  // Quarantined pairs always end once the late answer is in
  `SLH_COVER(QuarantineEntered, report_valid && (report_late != '0))

endmodule
