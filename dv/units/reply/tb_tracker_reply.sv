// Response and data channel testbench, checked against the channel rules of the latency bound
module tb_tracker_reply;
  import slh_pkg::*;

  localparam int unsigned Turn = BestEffortTurn;
  localparam int unsigned PoolFirst = 13;
  // Line waits of the latency bound for a cluster: five entries, two of them
  // time critical
  localparam int unsigned ClusterEntries = 5;
  localparam int unsigned UrgentLines = 2;
  localparam int unsigned UrgentLimit = 4 * (UrgentLines + 1);
  localparam int unsigned RelaxedLimit = 8 * (ClusterEntries + UrgentLines + 1);

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  requester_t  [   NumEntries-1:0] requester;
  logic        [   NumEntries-1:0] urgent;
  logic        [   NumEntries-1:0] rsp_req;
  home_rsp_t   [   NumEntries-1:0] rsp;
  logic        [   NumEntries-1:0] rsp_grant;
  logic        [   NumEntries-1:0] dat_req;
  logic        [   NumEntries-1:0] dat_first;
  home_dat_t   [   NumEntries-1:0] dat;
  logic        [   NumEntries-1:0] dat_grant;
  entry_mask_t [   NumEntries-1:0] older;

  logic        [NumRequesters-1:0] port_rsp_valid;
  home_rsp_t   [NumRequesters-1:0] port_rsp;
  logic        [NumRequesters-1:0] port_dat_valid;
  home_dat_t   [NumRequesters-1:0] port_dat;

  slh_tracker_reply u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .requester_i     (requester),
      .urgent_i        (urgent),
      .older_i         (older),
      .rsp_req_i       (rsp_req),
      .rsp_i           (rsp),
      .rsp_grant_o     (rsp_grant),
      .dat_req_i       (dat_req),
      .dat_first_i     (dat_first),
      .dat_i           (dat),
      .dat_grant_o     (dat_grant),
      .port_rsp_valid_o(port_rsp_valid),
      .port_rsp_o      (port_rsp),
      .port_dat_valid_o(port_dat_valid),
      .port_dat_o      (port_dat)
  );

  int errors;

  function automatic void check(logic condition, string what);
    if (!condition) begin
      errors++;
      $error("tb_tracker_reply: %s", what);
    end
  endfunction

  // Entries: a line of four beats and a dataless response, tagged with the
  // entry number so the port side can tell whose they are
  logic [NumEntries-1:0] line_open;
  beat_index_t [NumEntries-1:0] next_beat;
  int unsigned line_wait[NumEntries];
  int unsigned rsp_wait[NumEntries];

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      dat_req[e] = line_open[e];
      dat_first[e] = line_open[e] && (next_beat[e] == '0);
      dat[e] = '0;
      dat[e].txn_id = txn_id_t'(e);
      dat[e].beat = next_beat[e];
      dat[e].data = beat_t'({e[7:0], 8'(next_beat[e])});
      rsp[e] = '0;
      rsp[e].txn_id = txn_id_t'(e);
    end
  end

  // Admission order: every new transaction is younger than all others
  int unsigned stamp[NumEntries];
  int unsigned next_stamp;

  always_comb begin
    for (int a = 0; a < NumEntries; a++) begin
      for (int b = 0; b < NumEntries; b++) begin
        older[a][b] = stamp[a] < stamp[b];
      end
    end
  end

  // Reference of each port: the line in progress, and the urgent line starts
  // in a row while a best-effort line waits
  int port_owner[NumRequesters];
  int unsigned port_beat[NumRequesters];
  int unsigned urgent_run[NumRequesters];
  int unsigned relaxed_turns;
  int unsigned longest_urgent;
  int unsigned longest_relaxed;
  logic rate_limited;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < NumRequesters; r++) begin
        logic urgent_waits;
        logic relaxed_waits;
        int   started;

        urgent_waits = 1'b0;
        relaxed_waits = 1'b0;
        started = -1;
        for (int e = 0; e < NumEntries; e++) begin
          if (dat_first[e] && (requester[e] == requester_t'(r))) begin
            if (urgent[e]) begin
              urgent_waits = 1'b1;
            end else begin
              relaxed_waits = 1'b1;
            end
            if (dat_grant[e]) begin
              started = e;
            end
          end
        end

        // Beats of one line in order, and no other line in between
        if (port_dat_valid[r]) begin
          int owner;
          owner = int'(port_dat[r].txn_id);
          check(dat_grant[owner], $sformatf("port %0d carries entry %0d without its grant", r, owner
                ));
          if (port_owner[r] >= 0) begin
            check(owner == port_owner[r], $sformatf(
                  "port %0d mixes entries %0d and %0d", r, port_owner[r], owner));
            check(32'(port_dat[r].beat) == port_beat[r], $sformatf("port %0d beat out of order", r
                  ));
          end else begin
            check(port_dat[r].beat == '0, $sformatf("port %0d starts a line mid-way", r));
            check(started == owner, $sformatf("port %0d starts entry %0d unseen", r, owner));
          end
          check(port_dat[r].data == beat_t'({owner[7:0], 8'(port_dat[r].beat)}), $sformatf(
                "port %0d data of entry %0d", r, owner));
          if (port_dat[r].beat == beat_index_t'(BeatsPerLine - 1)) begin
            port_owner[r] = -1;
          end else begin
            port_owner[r] = owner;
            port_beat[r]  = 32'(port_dat[r].beat) + 1;
          end
        end else begin
          check(port_owner[r] < 0, $sformatf("port %0d drops a line", r));
        end

        // Within the class of the started line, the oldest goes first
        if (started >= 0) begin
          for (int e = 0; e < NumEntries; e++) begin
            if (dat_first[e] && (requester[e] == requester_t'(r)) && (e != started) &&
                (urgent[e] == urgent[started])) begin
              check(stamp[e] > stamp[started], $sformatf(
                    "port %0d starts entry %0d ahead of older entry %0d", r, started, e));
            end
          end
        end

        // Urgent lines first, with a best-effort turn after Turn urgent starts
        if (started >= 0 && urgent_waits && relaxed_waits) begin
          if (urgent_run[r] >= Turn) begin
            check(!urgent[started], $sformatf("port %0d skips the best-effort turn", r));
            relaxed_turns++;
          end else begin
            check(urgent[started], $sformatf("port %0d starts a best-effort line first", r));
          end
        end
        if (!relaxed_waits || (started >= 0 && !urgent[started])) begin
          urgent_run[r] = 0;
        end else if (started >= 0) begin
          urgent_run[r]++;
        end

        // One dataless response per port and cycle, urgent first
        if (port_rsp_valid[r]) begin
          int owner;
          owner = int'(port_rsp[r].txn_id);
          check(rsp_grant[owner] && (requester[owner] == requester_t'(r)), $sformatf(
                "port %0d response of entry %0d", r, owner));
          for (int e = 0; e < NumEntries; e++) begin
            if (rsp_req[e] && (requester[e] == requester_t'(r)) && (e != owner) &&
                (urgent[e] == urgent[owner])) begin
              check(stamp[e] > stamp[owner], $sformatf(
                    "port %0d answers entry %0d ahead of older entry %0d", r, owner, e));
            end
          end
        end
      end

      for (int e = 0; e < NumEntries; e++) begin
        if (dat_first[e] && !dat_grant[e]) begin
          line_wait[e]++;
        end
        if (dat_first[e]) begin
          if (urgent[e]) begin
            check(line_wait[e] <= UrgentLimit, $sformatf(
                  "urgent line of entry %0d waited %0d cycles", e, line_wait[e]));
            longest_urgent = (line_wait[e] > longest_urgent) ? line_wait[e] : longest_urgent;
          end else if (rate_limited && (32'(requester[e]) < NumClusters)) begin
            check(line_wait[e] <= RelaxedLimit, $sformatf(
                  "best-effort line of entry %0d waited %0d cycles", e, line_wait[e]));
            longest_relaxed = (line_wait[e] > longest_relaxed) ? line_wait[e] : longest_relaxed;
          end
        end
        if (rsp_req[e] && !rsp_grant[e]) begin
          rsp_wait[e]++;
          check(rsp_wait[e] < NumEntries, $sformatf(
                "response of entry %0d waited %0d cycles", e, rsp_wait[e]));
        end
      end
    end
  end

  // Stimulus. Entries 0 to 7 belong to the clusters two by two, 8 to 12 to
  // the AXI ports and the engine, and the pool takes a new cluster for every
  // line. Only reserved cluster entries carry time-critical lines. While rate
  // limited, one transaction is admitted per 8 cycles, as in the scheduler,
  // its line is ready up to 60 cycles later, and every line goes to cluster 0
  // so that its lines meet.
  int unsigned load;
  int unsigned since_line;
  logic [NumEntries-1:0] admitted;
  logic [NumEntries-1:0] answer_only;
  int unsigned ready_in[NumEntries];

  always @(posedge clk) begin
    if (!rst_n) begin
      line_open <= '0;
      next_beat <= '0;
      rsp_req <= '0;
      urgent <= '0;
      since_line <= 0;
      for (int e = 0; e < NumEntries; e++) begin
        requester[e] <= (e < 8) ? requester_t'(e / 2) :
            (e < PoolFirst) ? requester_t'(e - 4) : requester_t'(0);
      end
    end else begin
      logic new_line;
      new_line = 1'b0;
      for (int e = 0; e < NumEntries; e++) begin
        if (dat_grant[e]) begin
          if (next_beat[e] == beat_index_t'(BeatsPerLine - 1)) begin
            line_open[e] <= 1'b0;
            next_beat[e] <= '0;
          end else begin
            next_beat[e] <= next_beat[e] + 1'b1;
          end
          if (next_beat[e] == '0) begin
            line_wait[e] = 0;
          end
        end
        if (rsp_grant[e]) begin
          rsp_req[e] <= 1'b0;
          rsp_wait[e] = 0;
        end
        if (admitted[e]) begin
          if (ready_in[e] == 0) begin
            admitted[e] = 1'b0;
            if (answer_only[e]) begin
              rsp_req[e] <= 1'b1;
            end else begin
              line_open[e] <= 1'b1;
            end
          end else begin
            ready_in[e]--;
          end
        end else if (!line_open[e] && !rsp_req[e] && ($urandom_range(
                99
            ) < load) && !(rate_limited && (new_line || (since_line < SlotCycles) ||
                                            ((e >= 2) && (e < PoolFirst))))) begin
          new_line = 1'b1;
          admitted[e] = 1'b1;
          stamp[e] = next_stamp;
          next_stamp++;
          ready_in[e] = rate_limited ? $urandom_range(60) : 0;
          answer_only[e] = $urandom_range(3) == 0;
          if (e >= PoolFirst) begin
            requester[e] <= rate_limited ? requester_t'(0) :
                requester_t'($urandom_range(NumClusters - 1));
          end
          urgent[e] <= (e < 8) && ($urandom_range(3) != 0);
        end
      end
      since_line <= new_line ? 0 : since_line + 1;
    end
  end

  initial begin
    errors = 0;
    relaxed_turns = 0;
    longest_urgent = 0;
    longest_relaxed = 0;
    rate_limited = 1'b0;
    for (int r = 0; r < NumRequesters; r++) begin
      port_owner[r] = -1;
      port_beat[r]  = 0;
      urgent_run[r] = 0;
    end
    for (int e = 0; e < NumEntries; e++) begin
      line_wait[e] = 0;
      rsp_wait[e]  = 0;
      ready_in[e]  = 0;
      stamp[e]     = e;
    end
    next_stamp = NumEntries;
    admitted = '0;
    answer_only = '0;
    rst_n = 1'b0;
    load = 100;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Saturated for the order rules, then at the admission rate for the waits
    repeat (6000) @(posedge clk);
    load = 40;
    repeat (2000) @(posedge clk);
    load = 0;
    wait (line_open == '0 && rsp_req == '0 && admitted == '0);
    rate_limited = 1'b1;
    load = 100;
    repeat (8000) @(posedge clk);

    check(relaxed_turns > 0, "best-effort turns happened under urgent load");
    check(longest_urgent > 4, "an urgent line waited behind more than one line");
    check(longest_relaxed > 0, "a best-effort line waited at the admission rate");
    if (errors == 0) begin
      $display(
          "tb_tracker_reply: all checks passed, %0d best-effort turns, longest waits %0d and %0d",
          relaxed_turns, longest_urgent, longest_relaxed);
    end else begin
      $error("tb_tracker_reply: %0d checks failed", errors);
    end
    $finish;
  end

endmodule
