// Proof wrapper of the snoop engine
//
// The clusters are free inputs, held only to the snoop protocol: one answer
// per snoop they were sent, data beats 0 to 3 in order before, with or after
// an answer that announces them, and at most one data source per round. They
// may answer late or never. The tracker opens a round only for an identifier
// whose last round is done. Rounds use the identifiers of the first
// UsedEntries entries and target the first UsedClusters clusters. The
// contract may drop by one cycle at any time, as when software lowers it
// with rounds open, which is the only way two rounds time out together.
module slh_snoop_formal
  import slh_pkg::*;
#(
    parameter int unsigned UsedEntries = 1,
    parameter int unsigned UsedClusters = 2,
    parameter logic [7:0] Timeout = 8'd2,
    parameter int unsigned PortDelay = 4,
    // Cycles from a round opening to its done, beyond the contract: the
    // expiry cycle and the registered done
    parameter int unsigned DoneSlack = 2,
    // Cycles from a timeout to its log event: the wait and the log register,
    // and one turn for each other identifier
    parameter int unsigned LogSlack = 2 * UsedEntries + 1
) (
    input logic clk_i,
    input logic timeout_short_i,

    input logic                                      round_valid_i,
    input logic          [$clog2(2*UsedEntries)-1:0] round_id_i,
    input snp_opcode_e                               round_opcode_i,
    input cluster_mask_t                             round_targets_i,

    input logic              [NumClusters-1:0]                            srsp_valid_i,
    input cluster_rsp_kind_e [NumClusters-1:0]                            srsp_kind_i,
    input logic              [NumClusters-1:0][$clog2(2*UsedEntries)-1:0] srsp_id_i,
    input cache_state_e      [NumClusters-1:0]                            srsp_state_i,
    input logic              [NumClusters-1:0]                            srsp_data_i,
    input logic              [NumClusters-1:0]                            srsp_pass_dirty_i,
    input logic              [NumClusters-1:0]                            sdat_valid_i,
    input cluster_dat_kind_e [NumClusters-1:0]                            sdat_kind_i,
    input logic              [NumClusters-1:0][$clog2(2*UsedEntries)-1:0] sdat_id_i,
    input beat_index_t       [NumClusters-1:0]                            sdat_beat_i,
    input logic              [NumClusters-1:0][                      1:0] sdat_lane_i
);

  localparam int unsigned NumIds = 2 * UsedEntries;
  localparam int unsigned DoneBound = 32'(Timeout) + PortDelay + DoneSlack;
  localparam int unsigned AgeWidth = $clog2(DoneBound + 2);

  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [2:0] count_t;

  // Identifiers beyond the first entries and clusters beyond the first ones
  // are never driven, which keeps them out of the proof
  snp_round_t                     round;
  logic         [NumClusters-1:0] srsp_valid;
  logic         [NumClusters-1:0] sdat_valid;
  cluster_rsp_t [NumClusters-1:0] srsp;
  cluster_dat_t [NumClusters-1:0] sdat;

  always_comb begin
    round = '0;
    round.entry = entry_t'(round_id_i >> 1);
    round.back_inval = round_id_i[0];
    round.opcode = round_opcode_i;
    round.targets = round_targets_i & cluster_mask_t'((1 << UsedClusters) - 1);
    srsp_valid = srsp_valid_i & cluster_mask_t'((1 << UsedClusters) - 1);
    sdat_valid = sdat_valid_i & cluster_mask_t'((1 << UsedClusters) - 1);
    for (int c = 0; c < NumClusters; c++) begin
      srsp[c] = '0;
      srsp[c].kind = srsp_kind_i[c];
      srsp[c].id = txn_id_t'(srsp_id_i[c]);
      srsp[c].state = srsp_state_i[c];
      srsp[c].data = srsp_data_i[c];
      srsp[c].pass_dirty = srsp_pass_dirty_i[c];
      sdat[c] = '0;
      sdat[c].kind = sdat_kind_i[c];
      sdat[c].id = txn_id_t'(sdat_id_i[c]);
      sdat[c].beat = sdat_beat_i[c];
    end
  end

  // Reset in the first cycle only. The proof script simulates that cycle and
  // starts the proof from the state it leaves.
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // Each beat of a cluster takes any one of its lanes, so the port's own lane
  // and its replay lanes are all in the proof
  logic         [NumSnoopLanes-1:0] lane_valid;
  cluster_dat_t [NumSnoopLanes-1:0] lane_dat;

  always_comb begin
    for (int c = 0; c < NumClusters; c++) begin
      for (int k = 0; k < ClusterSnoopLanes; k++) begin
        lane_valid[c*ClusterSnoopLanes+k] = sdat_valid[c] &&
            ((32'(sdat_lane_i[c]) < ClusterSnoopLanes) ? (32'(sdat_lane_i[c]) == k) : (k == 0));
        lane_dat[c*ClusterSnoopLanes+k] = sdat[c];
      end
    end
  end

  // Engine
  logic           [NumSnoopLanes-1:0] data_valid;
  snp_data_t      [NumSnoopLanes-1:0] data;
  logic           [   NumEntries-1:0] own_done_valid;
  snp_done_t      [   NumEntries-1:0] own_done;
  logic           [   NumEntries-1:0] bi_done_valid;
  snp_done_t      [   NumEntries-1:0] bi_done;
  snoop_id_mask_t [  NumClusters-1:0] timeout_ids;
  logic                               log_valid;
  cluster_mask_t                      log_clusters;
  snoop_id_t                          log_id;
  logic           [  NumClusters-1:0] snp_valid;
  home_snp_t      [  NumClusters-1:0] snp;

  slh_snoop #(
      .PortDelay(PortDelay)
  ) dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .round_valid_i     (round_valid_i),
      .round_i           (round),
      .data_valid_o      (data_valid),
      .data_o            (data),
      .own_done_valid_o  (own_done_valid),
      .own_done_o        (own_done),
      .bi_done_valid_o   (bi_done_valid),
      .bi_done_o         (bi_done),
      .snp_valid_o       (snp_valid),
      .snp_o             (snp),
      .srsp_valid_i      (srsp_valid),
      .srsp_i            (srsp),
      .sdat_valid_i      (lane_valid),
      .sdat_i            (lane_dat),
      .timeout_i         (timeout_short_i ? Timeout - 8'd1 : Timeout),
      .timeout_ids_o     (timeout_ids),
      .timeout_valid_o   (log_valid),
      .timeout_clusters_o(log_clusters),
      .timeout_id_o      (log_id),
      .timeout_line_o    (),
      .late_valid_o      (),
      .late_id_o         ()
  );

  // Done wires by identifier, and the clusters each round missed
  logic          [NumIds-1:0] done_here;
  snp_done_t     [NumIds-1:0] done_of;
  cluster_mask_t [NumIds-1:0] missed;

  always_comb begin
    for (int i = 0; i < NumIds; i++) begin
      done_here[i] = i[0] ? bi_done_valid[i>>1] : own_done_valid[i>>1];
      done_of[i]   = i[0] ? bi_done[i>>1] : own_done[i>>1];
      for (int c = 0; c < NumClusters; c++) begin
        missed[i][c] = timeout_ids[c][i];
      end
    end
  end

  // Identifiers of this cycle
  snoop_id_t                     open_id;
  snoop_id_t [NumSnoopLanes-1:0] data_id;
  logic      [  NumClusters-1:0] rsp_snoop;
  logic      [  NumClusters-1:0] dat_snoop;
  snoop_id_t [  NumClusters-1:0] rsp_id;
  snoop_id_t [  NumClusters-1:0] dat_id;

  always_comb begin
    open_id = {round.entry, round.back_inval};
    for (int l = 0; l < NumSnoopLanes; l++) begin
      data_id[l] = {data[l].entry, data[l].back_inval};
    end
    for (int c = 0; c < NumClusters; c++) begin
      rsp_snoop[c] = srsp_valid[c] && (srsp[c].kind == ClusterRspSnoop);
      dat_snoop[c] = sdat_valid[c] && (sdat[c].kind == ClusterDatSnoop);
      rsp_id[c]    = srsp[c].id[SnoopIdWidth-1:0];
      dat_id[c]    = sdat[c].id[SnoopIdWidth-1:0];
    end
  end

  // What each cluster owes per identifier: the answer, and the beats it announced
  logic   [NumClusters-1:0][NumIds-1:0] owed_q;
  logic   [NumClusters-1:0][NumIds-1:0] owed_past_q;
  logic   [NumClusters-1:0][NumIds-1:0] answered_q;
  logic   [NumClusters-1:0][NumIds-1:0] with_data_q;
  count_t [NumClusters-1:0][NumIds-1:0] beats_q;

  // Clusters snooped by the current round of each identifier, and its data source
  logic   [NumClusters-1:0][NumIds-1:0] current_q;
  logic   [NumClusters-1:0][NumIds-1:0] source_q;

  // Rounds as the tracker sees them
  logic   [     NumIds-1:0]             open_q;
  age_t   [     NumIds-1:0]             age_q;
  count_t [     NumIds-1:0]             forwarded_q;
  logic   [     NumIds-1:0]             data_answer_q;

  // Snoops that must go out in the next cycle, and pairs that were late once
  logic   [NumClusters-1:0]             snoop_due_q;
  logic   [NumClusters-1:0][NumIds-1:0] was_late_q;

  // Arrivals, decoded per cluster and identifier
  logic   [NumClusters-1:0][NumIds-1:0] rsp_here;
  logic   [NumClusters-1:0][NumIds-1:0] dat_here;
  logic   [NumClusters-1:0][NumIds-1:0] snp_here;
  logic   [NumClusters-1:0][NumIds-1:0] settled;
  count_t [     NumIds-1:0]             forwarded_now;
  logic   [     NumIds-1:0]             opening;

  always_comb begin
    for (int c = 0; c < NumClusters; c++) begin
      for (int i = 0; i < NumIds; i++) begin
        rsp_here[c][i] = rsp_snoop[c] && (rsp_id[c] == snoop_id_t'(i));
        dat_here[c][i] = dat_snoop[c] && (dat_id[c] == snoop_id_t'(i));
        snp_here[c][i] = snp_valid[c] && (snp[c].id == snoop_id_t'(i));
        settled[c][i] = (answered_q[c][i] || rsp_here[c][i]) &&
            (!(with_data_q[c][i] || (rsp_here[c][i] && srsp[c].data)) ||
             (beats_q[c][i] + count_t'(dat_here[c][i]) == count_t'(BeatsPerLine)));
      end
    end
    for (int i = 0; i < NumIds; i++) begin
      opening[i] = round_valid_i && (open_id == snoop_id_t'(i));
      forwarded_now[i] = forwarded_q[i];
      for (int l = 0; l < NumSnoopLanes; l++) begin
        if (data_valid[l] && (data_id[l] == snoop_id_t'(i))) begin
          forwarded_now[i] = forwarded_now[i] + count_t'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      owed_q <= '0;
      owed_past_q <= '0;
      answered_q <= '0;
      with_data_q <= '0;
      beats_q <= '0;
      current_q <= '0;
      source_q <= '0;
      open_q <= '0;
      age_q <= '0;
      forwarded_q <= '0;
      data_answer_q <= '0;
      snoop_due_q <= '0;
      was_late_q <= '0;
    end else begin
      owed_past_q <= owed_q;

      for (int i = 0; i < NumIds; i++) begin
        if (open_q[i] && (age_q[i] != '1)) begin
          age_q[i] <= age_q[i] + age_t'(1);
        end
        forwarded_q[i] <= forwarded_now[i];
        if (done_here[i]) begin
          open_q[i] <= 1'b0;
        end
        if (opening[i]) begin
          open_q[i] <= 1'b1;
          age_q[i] <= '0;
          forwarded_q[i] <= '0;
          data_answer_q[i] <= 1'b0;
        end
      end

      for (int c = 0; c < NumClusters; c++) begin
        snoop_due_q[c] <= round_valid_i && round.targets[c] &&
            !owed_q[c][open_id] && !owed_past_q[c][open_id];

        for (int i = 0; i < NumIds; i++) begin
          if (rsp_here[c][i]) begin
            answered_q[c][i]  <= 1'b1;
            with_data_q[c][i] <= srsp[c].data;
            if (current_q[c][i] && srsp[c].data && !opening[i]) begin
              data_answer_q[i] <= 1'b1;
            end
          end
          if (dat_here[c][i]) begin
            beats_q[c][i] <= beats_q[c][i] + count_t'(1);
          end
          if (current_q[c][i] && ((rsp_here[c][i] && srsp[c].data) || dat_here[c][i])) begin
            source_q[c][i] <= 1'b1;
          end
          if (owed_q[c][i] && settled[c][i]) begin
            owed_q[c][i] <= 1'b0;
          end

          if (opening[i]) begin
            current_q[c][i] <= 1'b0;
            source_q[c][i]  <= 1'b0;
          end
          if (done_here[i] && done_of[i].timed_out[c]) begin
            was_late_q[c][i] <= 1'b1;
          end
          if (snp_here[c][i]) begin
            owed_q[c][i] <= 1'b1;
            answered_q[c][i] <= 1'b0;
            with_data_q[c][i] <= 1'b0;
            beats_q[c][i] <= '0;
            current_q[c][i] <= 1'b1;
          end
        end
      end
    end
  end

  // Timeouts owed to the log, with their clusters and their wait. A round
  // that reports a cluster timed out owes a log event, whether the cluster
  // missed this round or its pair was still quarantined when it opened.
  logic          [NumIds-1:0] log_due;
  logic          [NumIds-1:0] log_owed_q;
  cluster_mask_t [NumIds-1:0] log_clusters_q;
  age_t          [NumIds-1:0] log_age_q;

  always_comb begin
    for (int i = 0; i < NumIds; i++) begin
      log_due[i] = done_here[i] && (done_of[i].timed_out != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      log_owed_q <= '0;
      log_clusters_q <= '0;
      log_age_q <= '0;
    end else begin
      for (int i = 0; i < NumIds; i++) begin
        if (log_owed_q[i] && (log_age_q[i] != '1)) begin
          log_age_q[i] <= log_age_q[i] + age_t'(1);
        end
        if (log_valid && (log_id == snoop_id_t'(i))) begin
          log_owed_q[i] <= 1'b0;
        end
        if (log_due[i]) begin
          log_owed_q[i] <= 1'b1;
          log_clusters_q[i] <= done_of[i].timed_out;
          log_age_q[i] <= '0;
        end
      end
    end
  end

  // Tracker and cluster protocol
  always_comb begin
    if (rst_n) begin
      if (round_valid_i) begin
        assume (!open_q[open_id]);
      end
      for (int c = 0; c < NumClusters; c++) begin
        if (rsp_snoop[c]) begin
          assume (owed_q[c][rsp_id[c]] && !answered_q[c][rsp_id[c]]);
          assume (srsp[c].data || ((beats_q[c][rsp_id[c]] == '0) && !dat_here[c][rsp_id[c]]));
        end
        if (dat_snoop[c]) begin
          assume (owed_q[c][dat_id[c]]);
          assume (!answered_q[c][dat_id[c]] || with_data_q[c][dat_id[c]]);
          assume (beats_q[c][dat_id[c]] < count_t'(BeatsPerLine));
          assume (sdat[c].beat == beat_index_t'(beats_q[c][dat_id[c]]));
        end
      end
      for (int i = 0; i < NumIds; i++) begin
        logic [NumClusters-1:0] sources;
        for (int c = 0; c < NumClusters; c++) begin
          sources[c] = source_q[c][i] ||
              (current_q[c][i] && ((rsp_here[c][i] && srsp[c].data) || dat_here[c][i]));
        end
        assume ($countones(sources) <= 1);
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < NumIds; i++) begin
        // Progress: every open round is done within the bound
        if (open_q[i]) begin
          assert (32'(age_q[i]) <= DoneBound);
        end
        // Nothing duplicated: owner data of a round never exceeds a line
        assert (forwarded_now[i] <= count_t'(BeatsPerLine));
      end

      for (int i = 0; i < NumIds; i++) begin
        cover (done_here[i] && done_of[i].data && (done_of[i].timed_out == '0));
        cover (done_here[i] && (done_of[i].timed_out != '0) && (done_of[i].answered != '0));

        // Exactly one done per opened round
        if (done_here[i]) begin
          assert (open_q[i]);
          // Nothing lost: a round done with data passed all four beats to the
          // tracker, and a round without a timeout has data exactly when an
          // answer announced it
          if (done_of[i].data) begin
            assert (forwarded_now[i] == count_t'(BeatsPerLine));
          end
          if (done_of[i].timed_out == '0) begin
            assert (done_of[i].data == data_answer_q[i]);
          end
        end

        // The clusters a round missed are among those it reports timed out
        assert ((missed[i] & ~(done_here[i] ? done_of[i].timed_out : '0)) == '0);

        // Every timeout reaches the log once, with its clusters, in time
        if (log_owed_q[i]) begin
          assert (32'(log_age_q[i]) <= LogSlack);
        end
        if (log_due[i]) begin
          assert (!log_owed_q[i]);
        end
        cover (log_due[i] && (missed[i] == '0));
      end
      // Rounds beyond the identifiers in use never report
      assert ((own_done_valid >> UsedEntries) == '0);
      assert ((bi_done_valid >> UsedEntries) == '0);
      if (log_valid) begin
        assert (32'(log_id) < NumIds);
        assert (log_owed_q[log_id]);
        assert (log_clusters == log_clusters_q[log_id]);
      end
      cover (log_valid && log_owed_q[0] && log_owed_q[1]);
      cover (done_here[0] && done_here[1]);

      for (int l = 0; l < NumSnoopLanes; l++) begin
        // Owner data only for an open round
        if (data_valid[l]) begin
          assert (32'(data_id[l]) < NumIds);
          assert (open_q[data_id[l]]);
        end
      end

      for (int c = 0; c < NumClusters; c++) begin
        // A cluster never has two snoops of one identifier outstanding
        if (snp_valid[c]) begin
          assert (32'(snp[c].id) < NumIds);
          assert (!owed_q[c][snp[c].id]);
          assert (open_q[snp[c].id]);
        end
        // Quarantine clears once the late answer is in: a cluster that owes
        // nothing gets the next snoop of the identifier
        if (snoop_due_q[c]) begin
          assert (snp_valid[c]);
        end

        // The proof is not vacuous: a late cluster is snooped again once it
        // has answered
        if (c < UsedClusters) begin
          cover (snp_valid[c] && was_late_q[c][snp[c].id]);
        end
      end
    end
  end

endmodule
