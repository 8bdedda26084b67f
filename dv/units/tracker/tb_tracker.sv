// Tracker unit testbench with behavioural lookup, snoop, SLC and memory models
module tb_tracker;
  import slh_pkg::*;
  import slh_core_pkg::*;

  localparam int unsigned LookupLatency = 3;
  localparam int unsigned SlcLatency = 2;
  localparam int unsigned DramLatency = 12;
  localparam int unsigned SnoopTimeout = 24;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Tracker ports
  logic                               alloc_valid;
  entry_t                             alloc_entry;
  logic                               adm_valid;
  adm_t                               adm;
  entry_mask_t                        entry_busy;
  logic           [NumRequesters-1:0] port_rsp_valid;
  home_rsp_t      [NumRequesters-1:0] port_rsp;
  logic           [NumRequesters-1:0] port_dat_valid;
  home_dat_t      [NumRequesters-1:0] port_dat;
  logic           [NumRequesters-1:0] buf_read;
  buf_index_t     [NumRequesters-1:0] buf_index;
  line_t          [NumRequesters-1:0] buf_data;
  line_strb_t     [NumRequesters-1:0] buf_strb;
  logic           [NumRequesters-1:0] buf_superseded;
  logic           [NumRequesters-1:0] compack_valid;
  txn_id_t        [NumRequesters-1:0] compack_txn_id;
  logic                               round_valid;
  snp_round_t                         round;
  logic           [NumSnoopLanes-1:0] snp_data_valid;
  snp_data_t      [NumSnoopLanes-1:0] snp_data;
  logic           [   NumEntries-1:0] own_done_valid;
  snp_done_t      [   NumEntries-1:0] own_done;
  logic           [   NumEntries-1:0] bi_done_valid;
  snp_done_t      [   NumEntries-1:0] bi_done;
  logic                               lookup_req_valid;
  lookup_req_t                        lookup_req;
  logic                               lookup_req_ready;
  logic                               lookup_rsp_valid;
  lookup_rsp_t                        lookup_rsp;
  logic           [   NumEntries-1:0] pin_valid;
  line_addr_t     [   NumEntries-1:0] pin_line;
  slc_way_t       [   NumEntries-1:0] pin_way;
  logic           [   NumEntries-1:0] bi_pin_valid;
  line_addr_t     [   NumEntries-1:0] bi_pin_line;
  slc_way_t       [   NumEntries-1:0] bi_pin_way;
  logic           [   NumEntries-1:0] waiting;
  line_addr_t     [   NumEntries-1:0] entry_line;
  logic                               slc_req_valid;
  slc_data_req_t                      slc_req;
  logic                               slc_req_ready;
  logic                               slc_rsp_valid;
  slc_data_rsp_t                      slc_rsp;
  logic                               mem_rd_valid;
  mem_read_t                          mem_rd;
  logic                               mem_rd_data_valid;
  mem_read_data_t                     mem_rd_data;
  logic                               mem_wr_valid;
  mem_write_t                         mem_wr;
  logic                               mem_wr_ready;
  entry_mask_t                        txn_done;
  requester_t     [   NumEntries-1:0] txn_requester;
  stamp_t         [   NumEntries-1:0] txn_eligible;
  stamp_t                             txn_finish;
  logic                               filter_hit;
  logic           [              2:0] snoops_sent;
  logic                               back_inval;
  logic                               compack_miss;
  stamp_t                             now;

  slh_tracker u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .snoop_timeout_i    (8'd24),
      .compack_timeout_i  (8'd8),
      .urgent_hosts_i     ('0),
      .tc_entries_i       ('0),
      .now_i              (now),
      .alloc_valid_i      (alloc_valid),
      .alloc_entry_i      (alloc_entry),
      .adm_valid_i        (adm_valid),
      .adm_i              (adm),
      .entry_busy_o       (entry_busy),
      .entry_older_o      (),
      .port_rsp_valid_o   (port_rsp_valid),
      .port_rsp_o         (port_rsp),
      .port_dat_valid_o   (port_dat_valid),
      .port_dat_o         (port_dat),
      .buf_read_o         (buf_read),
      .buf_index_o        (buf_index),
      .buf_data_i         (buf_data),
      .buf_strb_i         (buf_strb),
      .buf_superseded_i   (buf_superseded),
      .compack_valid_i    (compack_valid),
      .compack_txn_id_i   (compack_txn_id),
      .round_valid_o      (round_valid),
      .round_o            (round),
      .snp_data_valid_i   (snp_data_valid),
      .snp_data_i         (snp_data),
      .own_done_valid_i   (own_done_valid),
      .own_done_i         (own_done),
      .bi_done_valid_i    (bi_done_valid),
      .bi_done_i          (bi_done),
      .lookup_req_valid_o (lookup_req_valid),
      .lookup_req_o       (lookup_req),
      .lookup_req_ready_i (lookup_req_ready),
      .lookup_rsp_valid_i (lookup_rsp_valid),
      .lookup_rsp_i       (lookup_rsp),
      .pin_valid_o        (pin_valid),
      .pin_line_o         (pin_line),
      .pin_way_o          (pin_way),
      .bi_pin_valid_o     (bi_pin_valid),
      .bi_pin_line_o      (bi_pin_line),
      .bi_pin_way_o       (bi_pin_way),
      .waiting_o          (waiting),
      .entry_line_o       (entry_line),
      .slc_req_valid_o    (slc_req_valid),
      .slc_req_o          (slc_req),
      .slc_req_ready_i    (slc_req_ready),
      .slc_rsp_valid_i    (slc_rsp_valid),
      .slc_rsp_i          (slc_rsp),
      .mem_rd_valid_o     (mem_rd_valid),
      .mem_rd_o           (mem_rd),
      .mem_rd_data_valid_i(mem_rd_data_valid),
      .mem_rd_data_i      (mem_rd_data),
      .mem_rd_late_i      ('0),
      .mem_queue_line_valid_i(1'b0),
      .mem_queue_line_i   ('0),
      .mem_wr_valid_o     (mem_wr_valid),
      .mem_wr_o           (mem_wr),
      .mem_wr_ready_i     (mem_wr_ready),
      .mem_wr_done_valid_i(1'b0),
      .mem_wr_done_i      ('0),
      .victim_valid_i     (1'b0),
      .victim_ready_i     (1'b0),
      .txn_done_o         (txn_done),
      .txn_requester_o    (txn_requester),
      .txn_eligible_o     (txn_eligible),
      .txn_finish_o       (txn_finish),
      .filter_hit_o       (filter_hit),
      .snoops_sent_o      (snoops_sent),
      .back_inval_o       (back_inval),
      .compack_miss_o     (compack_miss),
      .compack_log_o      ()
  );

  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Event trace with +trace
  always @(posedge clk) begin
    if ($test$plusargs("trace")) begin
      if (round_valid)
        $display(
            "%0d: round entry %0d bi %0d op %0d targets %b",
            cycle,
            round.entry,
            round.back_inval,
            round.opcode,
            round.targets
        );
      if (lookup_req_valid)
        $display(
            "%0d: lookup entry %0d kind %0d line %h",
            cycle,
            lookup_req.entry,
            lookup_req.kind,
            lookup_req.line
        );
      for (int r = 0; r < NumRequesters; r++) begin
        if (port_rsp_valid[r])
          $display(
              "%0d: rsp r%0d tag %0d state %0d err %0d",
              cycle,
              r,
              port_rsp[r].txn_id,
              port_rsp[r].state,
              port_rsp[r].err
          );
        if (port_dat_valid[r])
          $display(
              "%0d: dat r%0d tag %0d beat %0d state %0d",
              cycle,
              r,
              port_dat[r].txn_id,
              port_dat[r].beat,
              port_dat[r].state
          );
      end
      if (txn_done != 0) $display("%0d: done %b", cycle, txn_done);
      if (slc_req_valid)
        $display("%0d: slc access %0d line %h", cycle, slc_req.access, slc_req.line);
    end
  end

  assign now = stamp_t'(cycle);

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Backing state of the models, set up by each test
  typedef struct {
    cluster_mask_t presence;
    logic          owner_valid;
    int            owner;
  } filter_t;

  filter_t      filter_state     [  line_addr_t];
  line_t        slc_state        [  line_addr_t];
  line_t        dram_state       [  line_addr_t];
  cache_state_e cluster_state    [  NumClusters] [line_addr_t];
  line_t        cluster_data     [  NumClusters] [line_addr_t];
  bit           cluster_mute     [  NumClusters];
  line_addr_t   evict_on_lookup  [  line_addr_t];
  int unsigned  lookups_seen     [lookup_kind_e];
  int unsigned  last_lookup_cycle[  line_addr_t];

  function automatic line_t pattern(int unsigned seed);
    line_t value;
    for (int w = 0; w < LineWidth / 32; w++) begin
      value[32*w+:32] = seed * 32'h9e37_79b9 + w;
    end
    return value;
  endfunction

  // Lookup model: the class table of the specification over a map of lines
  lookup_rsp_t lookup_pipe      [LookupLatency];
  logic        lookup_pipe_valid[LookupLatency];

  // A test can make the filter evict a chosen line when another line is
  // looked up, as a full set would
  function automatic void evict_victim(lookup_req_t req, inout lookup_rsp_t rsp);
    line_addr_t victim;
    if (!evict_on_lookup.exists(req.line) || filter_state.exists(req.line)) return;
    victim = evict_on_lookup[req.line];
    if (!filter_state.exists(victim)) return;
    rsp.back_inval_valid = 1'b1;
    rsp.back_inval_line = victim;
    rsp.back_inval_targets = filter_state[victim].presence;
    filter_state.delete(victim);
  endfunction

  function automatic lookup_rsp_t lookup_answer(lookup_req_t req);
    lookup_rsp_t   rsp;
    filter_t       entry;
    int            r;
    cluster_mask_t others;
    rsp = '0;
    rsp.kind = req.kind;
    rsp.entry = req.entry;
    rsp.line = req.line;
    r = int'(req.requester);
    if (req.kind == LookupFilterRewrite) begin
      rsp.filter_used = 1'b1;
      rsp.filter_hit  = filter_state.exists(req.line);
      evict_victim(req, rsp);
      filter_state[req.line] = '{
          req.rewrite_presence,
          req.rewrite_owner_valid,
          int'(req.rewrite_owner)
      };
      return rsp;
    end
    if (req.kind == LookupAccess) begin
      evict_victim(req, rsp);
    end
    if (req.kind == LookupSlcDrop) begin
      slc_state.delete(req.line);
      return rsp;
    end
    entry = '{'0, 1'b0, 0};
    if (filter_state.exists(req.line)) entry = filter_state[req.line];
    others = entry.presence;
    if (r < NumClusters) others[r] = 1'b0;
    rsp.filter_used = 1'b1;
    rsp.filter_hit = filter_state.exists(req.line);
    rsp.filter_presence = entry.presence;
    rsp.filter_owner_valid = entry.owner_valid;
    rsp.filter_owner = cluster_t'(entry.owner);
    rsp.slc_hit = slc_state.exists(req.line);
    rsp.slc_way = '0;
    case (req.op)
      OpReadShared, OpIoRead: begin
        if (entry.owner_valid && (entry.owner != r)) begin
          rsp.snoop_valid   = 1'b1;
          rsp.snoop_opcode  = SnpShared;
          rsp.snoop_targets = cluster_mask_t'(1 << entry.owner);
        end
        if (req.op == OpReadShared) begin
          rsp.grant_valid   = 1'b1;
          rsp.grant_state   = (others == '0) ? StateUC : StateSC;
          entry.presence[r] = 1'b1;
          if (others == '0) begin
            entry.owner_valid = 1'b1;
            entry.owner = r;
          end
          filter_state[req.line] = entry;
        end
        rsp.slc_fill  = !rsp.slc_hit;
        rsp.dram_read = !rsp.slc_hit;
      end
      OpReadUnique: begin
        rsp.snoop_valid = others != '0;
        rsp.snoop_opcode = SnpUnique;
        rsp.snoop_targets = others;
        filter_state[req.line] = '{cluster_mask_t'(1 << r), 1'b1, r};
        rsp.slc_fill = !rsp.slc_hit;
        rsp.dram_read = !rsp.slc_hit;
      end
      OpWriteBackFull: begin
        rsp.grant_valid = 1'b1;
        rsp.grant_state = StateI;
        if (!req.superseded) begin
          entry.presence[r] = 1'b0;
          if (entry.owner_valid && (entry.owner == r)) entry.owner_valid = 1'b0;
          filter_state[req.line] = entry;
          rsp.slc_fill = !rsp.slc_hit;
        end
      end
      default: begin
      end
    endcase
    rsp.slc_pin = rsp.slc_hit || rsp.slc_fill;
    if (rsp.slc_fill) begin
      slc_state[req.line] = '0;
    end
    return rsp;
  endfunction

  assign lookup_req_ready = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < LookupLatency; s++) lookup_pipe_valid[s] <= 1'b0;
    end else begin
      lookup_pipe_valid[0] <= lookup_req_valid;
      if (lookup_req_valid) begin
        lookup_pipe[0] <= lookup_answer(lookup_req);
        lookups_seen[lookup_req.kind] = lookups_seen.exists(lookup_req.kind) ?
            lookups_seen[lookup_req.kind] + 1 : 1;
        last_lookup_cycle[lookup_req.line] = cycle;
      end
      for (int s = 1; s < LookupLatency; s++) begin
        lookup_pipe_valid[s] <= lookup_pipe_valid[s-1];
        lookup_pipe[s] <= lookup_pipe[s-1];
      end
    end
  end

  assign lookup_rsp_valid = lookup_pipe_valid[LookupLatency-1];
  assign lookup_rsp = lookup_pipe[LookupLatency-1];

  // SLC data model, keyed by line
  logic          slc_pipe_valid[SlcLatency];
  slc_data_rsp_t slc_pipe      [SlcLatency];

  assign slc_req_ready = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SlcLatency; s++) slc_pipe_valid[s] <= 1'b0;
    end else begin
      slc_pipe_valid[0] <= slc_req_valid && (slc_req.access == SlcReadToEntry);
      if (slc_req_valid && (slc_req.access == SlcReadToEntry)) begin
        slc_pipe[0] <= '{entry: slc_req.entry, data: slc_state[slc_req.line]};
      end
      if (slc_req_valid && (slc_req.access == SlcWrite)) begin
        for (int b = 0; b < LineBytes; b++) begin
          if (slc_req.strb[b]) slc_state[slc_req.line][8*b+:8] = slc_req.data[8*b+:8];
        end
      end
      for (int s = 1; s < SlcLatency; s++) begin
        slc_pipe_valid[s] <= slc_pipe_valid[s-1];
        slc_pipe[s] <= slc_pipe[s-1];
      end
    end
  end

  assign slc_rsp_valid = slc_pipe_valid[SlcLatency-1];
  assign slc_rsp = slc_pipe[SlcLatency-1];

  // Memory model: reads answer after a fixed delay, one beat a cycle
  typedef struct {
    int unsigned due;
    entry_t      entry;
    line_addr_t  line;
  } mem_job_t;

  mem_job_t mem_jobs[$];
  int unsigned mem_beat;

  assign mem_wr_ready = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_rd_data_valid <= 1'b0;
      mem_beat <= 0;
    end else begin
      mem_rd_data_valid <= 1'b0;
      if (mem_rd_valid) mem_jobs.push_back('{cycle + DramLatency, mem_rd.entry, mem_rd.line});
      if ((mem_jobs.size() != 0) && (mem_jobs[0].due <= cycle)) begin
        mem_rd_data_valid <= 1'b1;
        mem_rd_data.entry <= mem_jobs[0].entry;
        mem_rd_data.beat <= beat_index_t'(mem_beat);
        mem_rd_data.data <= dram_state[mem_jobs[0].line][BeatWidth*mem_beat+:BeatWidth];
        mem_rd_data.err <= ErrOkay;
        if (mem_beat == BeatsPerLine - 1) begin
          mem_beat <= 0;
          void'(mem_jobs.pop_front());
        end else begin
          mem_beat <= mem_beat + 1;
        end
      end
      if (mem_wr_valid) begin
        for (int b = 0; b < LineBytes; b++) begin
          if (mem_wr.strb[b]) dram_state[mem_wr.line][8*b+:8] = mem_wr.data[8*b+:8];
        end
      end
    end
  end

  // Snoop engine and cluster model: answers follow the snoop response table
  typedef struct {
    int unsigned   due;
    snp_round_t    round;
    logic          data;
    logic          pass_dirty;
    line_t         line_data;
    int            source;
    cluster_mask_t kept;
    cluster_mask_t late;
  } round_job_t;

  round_job_t round_jobs[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_done_valid <= '0;
      bi_done_valid <= '0;
      snp_data_valid <= '0;
    end else begin
      own_done_valid <= '0;
      bi_done_valid <= '0;
      snp_data_valid <= '0;
      if (round_valid) begin
        round_job_t job;
        job = '{0, round, 1'b0, 1'b0, '0, 0, '0, '0};
        job.due = cycle + 6;
        for (int c = 0; c < NumClusters; c++) begin
          if (round.targets[c]) begin
            cache_state_e state;
            cache_state_e after;
            state = StateI;
            if (cluster_state[c].exists(round.line)) state = cluster_state[c][round.line];
            after = state;
            if (cluster_mute[c]) begin
              job.late[c] = 1'b1;
              job.due = cycle + SnoopTimeout;
              continue;
            end
            case (round.opcode)
              SnpShared: begin
                if (state inside {StateUD, StateSD, StateUC}) begin
                  job.data = 1'b1;
                  job.line_data = cluster_data[c][round.line];
                  job.source = c;
                end
                if (state == StateUD) after = StateSD;
                if (state == StateUC) after = StateSC;
                if (state == StateUCE) after = StateI;
              end
              default: begin
                if ((state inside {StateUD, StateSD}) ||
                    ((round.opcode == SnpUnique) && (state == StateUC))) begin
                  job.data = 1'b1;
                  job.pass_dirty = state inside {StateUD, StateSD};
                  job.line_data = cluster_data[c][round.line];
                  job.source = c;
                end
                after = StateI;
              end
            endcase
            cluster_state[c][round.line] = after;
            if (after != StateI) job.kept[c] = 1'b1;
          end
        end
        round_jobs.push_back(job);
      end
      // One round at a time is enough for these tests: its beats, then its end
      if (round_jobs.size() != 0) begin
        int unsigned start;
        start = round_jobs[0].due;
        if (round_jobs[0].data && (cycle >= start) && (cycle < start + BeatsPerLine)) begin
          snp_data_valid[round_jobs[0].source] <= 1'b1;
          snp_data[round_jobs[0].source] <= '{
              entry: round_jobs[0].round.entry,
              back_inval: round_jobs[0].round.back_inval,
              pass_dirty: round_jobs[0].pass_dirty,
              beat: beat_index_t'(cycle - start),
              data: round_jobs[0].line_data[BeatWidth*(cycle-start)+:BeatWidth]
          };
        end
        if (cycle == start + BeatsPerLine) begin
          snp_done_t done;
          done = '{
              answered: round_jobs[0].round.targets & ~round_jobs[0].late,
              kept_copy: round_jobs[0].kept,
              timed_out: round_jobs[0].late,
              data: round_jobs[0].data,
              pass_dirty: round_jobs[0].pass_dirty
          };
          if (round_jobs[0].round.back_inval) begin
            bi_done_valid[round_jobs[0].round.entry] <= 1'b1;
            bi_done[round_jobs[0].round.entry] <= done;
          end else begin
            own_done_valid[round_jobs[0].round.entry] <= 1'b1;
            own_done[round_jobs[0].round.entry] <= done;
          end
          void'(round_jobs.pop_front());
        end
      end
    end
  end

  // Port model: records responses, checks beat order and sends CompAck
  typedef struct {
    logic         with_data;
    line_t        data;
    cache_state_e state;
    resp_err_e    err;
    int unsigned  cycle;
  } answer_t;

  answer_t     answers   [NumRequesters] [txn_id_t];
  line_t       assembling[NumRequesters];
  int unsigned next_beat [NumRequesters];
  txn_id_t     ack_queue [NumRequesters] [       $];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compack_valid <= '0;
      for (int r = 0; r < NumRequesters; r++) next_beat[r] <= 0;
    end else begin
      compack_valid <= '0;
      for (int r = 0; r < NumRequesters; r++) begin
        if (port_rsp_valid[r]) begin
          answers[r][port_rsp[r].txn_id] = '{1'b0, '0, port_rsp[r].state, port_rsp[r].err, cycle};
          if (r < NumClusters) ack_queue[r].push_back(port_rsp[r].txn_id);
        end
        if (port_dat_valid[r]) begin
          check(int'(port_dat[r].beat) == next_beat[r], "data beats out of order");
          assembling[r][BeatWidth*port_dat[r].beat+:BeatWidth] = port_dat[r].data;
          if (port_dat[r].beat == beat_index_t'(BeatsPerLine - 1)) begin
            answers[r][port_dat[r].txn_id] = '{
                1'b1,
                assembling[r],
                port_dat[r].state,
                port_dat[r].err,
                cycle
            };
            if (r < NumClusters) ack_queue[r].push_back(port_dat[r].txn_id);
            next_beat[r] <= 0;
          end else begin
            next_beat[r] <= next_beat[r] + 1;
          end
        end
        if (ack_queue[r].size() != 0) begin
          compack_valid[r]  <= 1'b1;
          compack_txn_id[r] <= ack_queue[r].pop_front();
        end
      end
    end
  end

  // Admission driver: allocate, then deliver the record two cycles later as
  // the scheduler and the region stage do
  task automatic admit(input entry_t entry, input requester_t requester, input op_e op,
                       input line_addr_t line, input txn_id_t txn_id, input bit region_hit = 1'b1);
    @(posedge clk);
    alloc_valid <= 1'b1;
    alloc_entry <= entry;
    @(posedge clk);
    alloc_valid <= 1'b0;
    @(posedge clk);
    adm_valid <= 1'b1;
    adm <= '0;
    adm.entry <= entry;
    adm.requester <= requester;
    adm.req.op <= op;
    adm.req.line <= line;
    adm.req.txn_id <= txn_id;
    adm.req.buf_index <= buf_index_t'(txn_id);
    adm.region.hit <= region_hit;
    adm.region.host_ok <= 1'b1;
    adm.region.shareable <= 1'b1;
    adm.region.way_mask <= '1;
    adm.eligible_stamp <= stamp_t'(cycle);
    adm.stamp_wrapped <= 1'b0;
    @(posedge clk);
    adm_valid <= 1'b0;
  endtask

  task automatic wait_answer(input int r, input txn_id_t txn_id, input int unsigned limit = 400);
    int unsigned start;
    start = cycle;
    while (!answers[r].exists(txn_id) && (cycle - start < limit)) @(posedge clk);
    check(answers[r].exists(txn_id), $sformatf("no answer for requester %0d tag %0d", r, txn_id));
  endtask

  task automatic wait_idle(input int unsigned limit = 400);
    int unsigned start;
    start = cycle;
    while ((entry_busy != '0) && (cycle - start < limit)) @(posedge clk);
    check(entry_busy == '0, "entries still busy");
  endtask

  // Port buffers hold a fixed line per requester for write-backs
  always_comb begin
    for (int r = 0; r < NumRequesters; r++) begin
      buf_data[r] = pattern(100 + r);
      buf_strb[r] = '1;
      buf_superseded[r] = 1'b0;
    end
  end

  // Tests
  localparam line_addr_t LineA = line_addr_t'(34'h0_0000_1040);
  localparam line_addr_t LineB = line_addr_t'(34'h0_0000_2081);
  localparam line_addr_t LineC = line_addr_t'(34'h0_0000_30c2);
  localparam line_addr_t LineD = line_addr_t'(34'h0_0000_4103);

  initial begin
    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    alloc_entry = '0;
    adm_valid = 1'b0;
    adm = '0;
    compack_txn_id = '0;
    snp_data = '0;
    own_done = '0;
    bi_done = '0;
    mem_rd_data = '0;
    for (int c = 0; c < NumClusters; c++) cluster_mute[c] = 1'b0;
    dram_state[LineA] = pattern(1);
    dram_state[LineB] = pattern(2);
    dram_state[LineC] = pattern(3);
    dram_state[LineD] = pattern(4);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // ReadShared of an uncached line: DRAM data, UC, and the SLC is filled
    admit(entry_t'(0), requester_t'(0), OpReadShared, LineA, txn_id_t'(1));
    wait_answer(0, txn_id_t'(1));
    check(answers[0][1].with_data && (answers[0][1].data == pattern(1)), "read data from DRAM");
    check(answers[0][1].state == StateUC, "sole reader gets UC");
    wait_idle();
    check(slc_state.exists(LineA) && (slc_state[LineA] == pattern(1)), "fill written");
    cluster_state[0][LineA] = StateUC;
    cluster_data[0][LineA]  = pattern(1);

    // A second reader on the same line, admitted while the first is in
    // flight, runs only after the first has its CompAck
    admit(entry_t'(2), requester_t'(1), OpReadShared, LineB, txn_id_t'(2));
    admit(entry_t'(4), requester_t'(2), OpReadShared, LineB, txn_id_t'(3));
    wait_answer(1, txn_id_t'(2));
    wait_answer(2, txn_id_t'(3));
    check(answers[2][3].cycle > answers[1][2].cycle, "same line served in admission order");
    check(last_lookup_cycle[LineB] > answers[1][2].cycle, "second lookup after the first answer");
    check(answers[2][3].state == StateSC, "second reader gets SC");
    check(answers[2][3].data == pattern(2), "second reader data from the SLC");
    wait_idle();

    // ReadUnique of a line held UD elsewhere: dirty data passes, grant UD
    filter_state[LineC] = '{cluster_mask_t'(4'b0010), 1'b1, 1};
    cluster_state[1][LineC] = StateUD;
    cluster_data[1][LineC] = pattern(33);
    admit(entry_t'(6), requester_t'(3), OpReadUnique, LineC, txn_id_t'(4));
    wait_answer(3, txn_id_t'(4));
    check(answers[3][4].with_data && (answers[3][4].data == pattern(33)), "owner data forwarded");
    check(answers[3][4].state == StateUD, "dirty data passed gives UD");
    check(cluster_state[1][LineC] == StateI, "old owner invalidated");
    wait_idle();

    // WriteBackFull: the port line lands in the SLC, the cluster gets Comp
    admit(entry_t'(1), requester_t'(0), OpWriteBackFull, LineA, txn_id_t'(5));
    wait_answer(0, txn_id_t'(5));
    check(!answers[0][5].with_data && (answers[0][5].err == ErrOkay), "write-back answered");
    wait_idle();
    check(slc_state[LineA] == pattern(100), "write-back data in the SLC");

    // Address in no region: ErrDecode and no lookup
    begin
      int unsigned access_count;
      access_count = lookups_seen.exists(LookupAccess) ? lookups_seen[LookupAccess] : 0;
      admit(entry_t'(3), requester_t'(1), OpReadShared, LineB, txn_id_t'(6), 1'b0);
      wait_answer(1, txn_id_t'(6));
      check(answers[1][6].err == ErrDecode, "decode error");
      check(lookups_seen[LookupAccess] == access_count, "no lookup for a region error");
      wait_idle();
    end

    // Snoop timeout: error to the requester and the filter rewritten with
    // the late owner still present
    filter_state[LineB] = '{cluster_mask_t'(4'b0110), 1'b1, 2};
    cluster_state[2][LineB] = StateUD;
    cluster_data[2][LineB] = pattern(44);
    cluster_mute[2] = 1'b1;
    admit(entry_t'(7), requester_t'(3), OpReadUnique, LineB, txn_id_t'(7));
    wait_answer(3, txn_id_t'(7));
    check(!answers[3][7].with_data && (answers[3][7].err == ErrNonData), "timeout error");
    wait_idle();
    check(lookups_seen.exists(LookupFilterRewrite), "filter rewritten");
    check(
        filter_state[LineB].presence[2] && filter_state[LineB].owner_valid &&
          (filter_state[LineB].owner == 2),
        "late owner kept");
    check(!filter_state[LineB].presence[3], "requester not added");
    cluster_mute[2] = 1'b0;

    // A rewrite after a timeout finds its line evicted. Entry 3 times out on
    // C, and entry 0's ReadShared of D allocates in the filter and evicts C,
    // whose back-invalidation waits behind entry 3. Entry 3's rewrite then
    // allocates C again and evicts D in turn.
    filter_state.delete(LineA);
    filter_state[LineC] = '{cluster_mask_t'(4'b0100), 1'b1, 2};
    filter_state.delete(LineD);
    cluster_state[2][LineC] = StateUD;
    cluster_data[2][LineC] = pattern(55);
    cluster_mute[2] = 1'b1;
    evict_on_lookup[LineD] = LineC;
    evict_on_lookup[LineC] = LineD;
    begin
      int unsigned bi_rounds;
      bi_rounds = 0;
      fork
        forever begin
          @(posedge clk);
          if (round_valid && round.back_inval) bi_rounds++;
        end
      join_none
      admit(entry_t'(3), requester_t'(1), OpReadUnique, LineC, txn_id_t'(8));
      repeat (4) @(posedge clk);
      admit(entry_t'(0), requester_t'(0), OpReadShared, LineD, txn_id_t'(9));
      wait_answer(1, txn_id_t'(8));
      wait_answer(0, txn_id_t'(9));
      check(answers[1][8].err == ErrNonData, "timeout answered with an error");
      check(answers[0][9].with_data && (answers[0][9].data == pattern(4)), "reader served");
      wait_idle(600);
      disable fork;
      check(bi_rounds == 2, "both evicted lines back-invalidated");
    end
    check(filter_state.exists(LineC
          ) && filter_state[LineC].presence[2] && filter_state[LineC].owner_valid &&
              (filter_state[LineC].owner == 2),
          "late owner kept after the line was allocated again");
    check(!filter_state.exists(LineD), "second line evicted by the rewrite");
    cluster_mute[2] = 1'b0;
    evict_on_lookup.delete();

    repeat (10) @(posedge clk);
    if (errors == 0) begin
      $display("tb_tracker: all checks passed");
    end else begin
      $error("tb_tracker: %0d checks failed", errors);
    end
    $finish;
  end

  initial begin
    #200000;
    $error("tb_tracker: timeout");
    $finish;
  end

endmodule
