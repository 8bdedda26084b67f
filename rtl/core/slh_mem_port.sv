// Memory port: AXI4 master to the DRAM controller
//
// Writes are whole lines and go through one in-order queue on a single AWID,
// keeping their data until the B response, so DRAM applies them in order and
// a read of a queued line is answered from the queue. A write never waits for
// a read: a DRAM read of its line still in flight lost its line to a later
// transaction, and its data is dropped. A clean to physical storage leaves a
// record that completes once every write queued ahead of it has its B.
`include "slh_assert.svh"

module slh_mem_port
  import slh_pkg::*;
#(
    parameter int unsigned WriteDepth  = 32,
    parameter int unsigned VictimDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Reads from the tracker
    input  logic            rd_valid_i,
    input  mem_read_t       rd_i,
    output logic            rd_data_valid_o,
    output mem_read_data_t  rd_data_o,
    output logic            queue_line_valid_o,
    output mem_queue_line_t queue_line_o,

    // Admission order of the tracker entries, [a][b] when a came first
    input logic [NumEntries-1:0][NumEntries-1:0] entry_older_i,

    // Writes from the tracker and from the SLC victim buffer
    input  logic            wr_valid_i,
    input  mem_write_t      wr_i,
    output logic            wr_ready_o,
    input  logic            victim_valid_i,
    input  mem_write_t      victim_i,
    output logic            victim_ready_o,
    output logic            wr_done_valid_o,
    output mem_write_done_t wr_done_o,

    // Lines in the SLC victim buffer and its read stages
    input logic       [VictimDepth+1:0] victim_line_valid_i,
    input line_addr_t [VictimDepth+1:0] victim_line_i,

    // DRAM master
    output logic     dram_aw_valid_o,
    input  logic     dram_aw_ready_i,
    output dram_ax_t dram_aw_o,
    output logic     dram_w_valid_o,
    input  logic     dram_w_ready_i,
    output axi_w_t   dram_w_o,
    input  logic     dram_b_valid_i,
    output logic     dram_b_ready_o,
    input  dram_b_t  dram_b_i,
    output logic     dram_ar_valid_o,
    input  logic     dram_ar_ready_i,
    output dram_ax_t dram_ar_o,
    input  logic     dram_r_valid_i,
    output logic     dram_r_ready_o,
    input  dram_r_t  dram_r_i,

    // Error events
    output logic       write_error_o,
    output line_addr_t write_error_line_o,
    output axi_resp_e  write_error_resp_o,
    output logic       read_error_o,
    output line_addr_t read_error_line_o,
    output axi_resp_e  read_error_resp_o
);

  localparam int unsigned WriteIndexWidth = $clog2(WriteDepth);
  localparam int unsigned WriteCountWidth = $clog2(WriteDepth + 1);
  localparam logic [7:0] BurstLen = 8'(BeatsPerLine - 1);
  localparam logic [2:0] BurstSize = 3'($clog2(BeatBytes));
  localparam logic [3:0] DramCache = 4'b0011;

  typedef logic [WriteIndexWidth-1:0] write_index_t;
  typedef logic [WriteCountWidth-1:0] write_count_t;

  // The DRAM side takes no response while we are in reset
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Write queue
  logic         [WriteDepth-1:0] wq_valid_q;
  line_addr_t   [WriteDepth-1:0] wq_line_q;
  line_t        [WriteDepth-1:0] wq_data_q;
  write_index_t                  wq_head_q;
  write_index_t                  wq_aw_q;
  write_index_t                  wq_w_q;
  write_index_t                  wq_tail_q;
  write_count_t                  wq_count_q;
  write_count_t                  wq_unsent_aw_q;
  write_count_t                  wq_unsent_w_q;
  beat_index_t                   w_beat_q;

  // A persist token takes no queue slot, and a persist write takes a slot and
  // a record
  logic                          wr_token;
  logic                          wr_persist;

  assign wr_token   = (wr_i.kind == MemWritePersist) && (wr_i.strb == '0);
  assign wr_persist = wr_i.kind == MemWritePersist;

  // Enqueue, tracker first, then the victim buffer. Slots held for a waiting
  // read are skipped over by stalling.
  logic         [WriteDepth-1:0] slot_held;
  logic                          take_wr;
  logic                          push_wr;
  logic                          push_victim;
  write_count_t                  push_count;
  write_index_t                  victim_slot;

  // A write or token waits while a victim of its line is still on its way
  // from the SLC, so the two reach DRAM, and a token's count, in age order
  logic                          wr_victim_match;

  always_comb begin
    wr_victim_match = 1'b0;
    for (int v = 0; v < VictimDepth + 2; v++) begin
      if (victim_line_valid_i[v] && (victim_line_i[v] == wr_i.line)) begin
        wr_victim_match = 1'b1;
      end
    end
  end

  assign wr_ready_o = !wr_victim_match && (wr_token ||
      ((wq_count_q != write_count_t'(WriteDepth)) && !slot_held[wq_tail_q]));
  assign victim_ready_o = ((32'(wq_count_q) + 32'(push_wr)) < WriteDepth) &&
      !slot_held[victim_slot];
  assign take_wr = wr_valid_i && wr_ready_o;
  assign push_wr = take_wr && !wr_token;
  assign push_victim = victim_valid_i && victim_ready_o;
  assign push_count = write_count_t'(push_wr) + write_count_t'(push_victim);
  assign victim_slot = push_wr ? wq_tail_q + write_index_t'(1) : wq_tail_q;

  // AW runs at most one line ahead of the W burst in progress, so a write's B
  // comes within the DRAM limit of its AWVALID and never more than a few
  // writes are outstanding at DRAM
  logic aw_room;

  assign aw_room = (32'(wq_unsent_w_q) - 32'(wq_unsent_aw_q)) <= 1;
  assign dram_aw_valid_o = (wq_unsent_aw_q != '0) && aw_room;
  assign dram_aw_o.id = DramWriteId;
  assign dram_aw_o.addr = {wq_line_q[wq_aw_q], LineOffsetWidth'(0)};
  assign dram_aw_o.len = BurstLen;
  assign dram_aw_o.size = BurstSize;
  assign dram_aw_o.burst = AxiBurstIncr;
  assign dram_aw_o.cache = DramCache;
  assign dram_aw_o.prot = '0;

  // W beats of a line go out only after its AW, which AXI does not require but
  // some controllers expect
  logic w_allowed;

  assign w_allowed = 32'(wq_unsent_w_q) > 32'(wq_unsent_aw_q);

  assign dram_w_valid_o = w_allowed;
  assign dram_w_o.data = wq_data_q[wq_w_q][BeatWidth*w_beat_q+:BeatWidth];
  assign dram_w_o.strb = '1;
  assign dram_w_o.last = w_beat_q == beat_index_t'(BeatsPerLine - 1);

  logic aw_fire;
  logic w_fire;
  logic w_last_fire;
  logic b_fire;
  logic b_error;

  assign aw_fire = dram_aw_valid_o && dram_aw_ready_i;
  assign w_fire = dram_w_valid_o && dram_w_ready_i;
  assign w_last_fire = w_fire && dram_w_o.last;
  assign dram_b_ready_o = running_q;
  assign b_fire = dram_b_valid_i && (wq_count_q != '0);
  assign b_error = dram_b_i.resp != AxiRespOkay;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_valid_q <= '0;
      wq_line_q <= '0;
      wq_head_q <= '0;
      wq_aw_q <= '0;
      wq_w_q <= '0;
      wq_tail_q <= '0;
      wq_count_q <= '0;
      wq_unsent_aw_q <= '0;
      wq_unsent_w_q <= '0;
      w_beat_q <= '0;
    end else begin
      if (push_wr) begin
        wq_valid_q[wq_tail_q] <= 1'b1;
        wq_line_q[wq_tail_q]  <= wr_i.line;
      end
      if (push_victim) begin
        wq_valid_q[victim_slot] <= 1'b1;
        wq_line_q[victim_slot]  <= victim_i.line;
      end
      wq_tail_q <= wq_tail_q + write_index_t'(push_count);

      if (aw_fire) begin
        wq_aw_q <= wq_aw_q + write_index_t'(1);
      end
      if (w_fire) begin
        w_beat_q <= w_beat_q + beat_index_t'(1);
        if (dram_w_o.last) begin
          wq_w_q <= wq_w_q + write_index_t'(1);
        end
      end
      if (b_fire) begin
        wq_valid_q[wq_head_q] <= 1'b0;
        wq_head_q <= wq_head_q + write_index_t'(1);
      end

      wq_count_q <= wq_count_q + push_count - write_count_t'(b_fire);
      wq_unsent_aw_q <= wq_unsent_aw_q + push_count - write_count_t'(aw_fire);
      wq_unsent_w_q <= wq_unsent_w_q + push_count - write_count_t'(w_last_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_wr) begin
      wq_data_q[wq_tail_q] <= wr_i.data;
    end
    if (push_victim) begin
      wq_data_q[victim_slot] <= victim_i.data;
    end
  end

  // Write errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_error_o <= 1'b0;
      write_error_line_o <= '0;
      write_error_resp_o <= AxiRespOkay;
    end else begin
      write_error_o <= b_fire && b_error;
      write_error_line_o <= wq_line_q[wq_head_q];
      write_error_resp_o <= dram_b_i.resp;
    end
  end

  // Clean to physical storage completions. A B in this cycle is not counted
  // ahead of a new record, and a persist write counts itself.
  write_count_t persist_ahead;

  assign persist_ahead = wq_count_q - write_count_t'(b_fire) + write_count_t'(push_wr);

  slh_mem_persist #(
      .WriteDepth(WriteDepth)
  ) u_persist (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (take_wr && wr_persist),
      .push_token_i(wr_token),
      .push_entry_i(wr_i.entry),
      .push_line_i (wr_i.line),
      .push_ahead_i(persist_ahead),
      .b_fire_i    (b_fire),
      .b_error_i   (b_error),
      .b_line_i    (wq_line_q[wq_head_q]),
      .done_valid_o(wr_done_valid_o),
      .done_o      (wr_done_o)
  );

  // Reads
  slh_mem_reads #(
      .WriteDepth (WriteDepth),
      .VictimDepth(VictimDepth)
  ) u_reads (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .running_i          (running_q),
      .rd_valid_i         (rd_valid_i),
      .rd_i               (rd_i),
      .entry_older_i      (entry_older_i),
      .rd_data_valid_o    (rd_data_valid_o),
      .rd_data_o          (rd_data_o),
      .queue_line_valid_o (queue_line_valid_o),
      .queue_line_o       (queue_line_o),
      .wq_valid_i         (wq_valid_q),
      .wq_line_i          (wq_line_q),
      .wq_data_i          (wq_data_q),
      .wq_head_i          (wq_head_q),
      .victim_line_valid_i(victim_line_valid_i),
      .victim_line_i      (victim_line_i),
      .victim_push_i      (push_victim),
      .victim_push_line_i (victim_i.line),
      .victim_push_slot_i (victim_slot),
      .write_push_i       (push_wr),
      .write_push_line_i  (wr_i.line),
      .write_push_slot_i  (wq_tail_q),
      .slot_held_o        (slot_held),
      .dram_ar_valid_o    (dram_ar_valid_o),
      .dram_ar_ready_i    (dram_ar_ready_i),
      .dram_ar_o          (dram_ar_o),
      .dram_r_valid_i     (dram_r_valid_i),
      .dram_r_ready_o     (dram_r_ready_o),
      .dram_r_i           (dram_r_i),
      .read_error_o       (read_error_o),
      .read_error_line_o  (read_error_line_o),
      .read_error_resp_o  (read_error_resp_o)
  );

  // Victims never complete a clean, so only their line and data are used
  logic unused_fields;

  assign unused_fields = ^{victim_i.kind, victim_i.entry, victim_i.strb};

  // Checks
  `SLH_ASSERT_INIT(WriteDepthPowerOfTwo, (WriteDepth & (WriteDepth - 1)) == 0)
  `SLH_ASSERT(WholeLineWrite, push_wr |-> wr_i.strb == '1)
  `SLH_ASSERT(WholeLineVictim, push_victim |-> victim_i.strb == '1)
  `SLH_ASSERT(WriteResponseExpected, dram_b_valid_i |-> wq_count_q != '0)
  `SLH_ASSERT(WriteResponseId, dram_b_valid_i |-> dram_b_i.id == DramWriteId)
  `SLH_ASSERT(QueueNoOverflow, 32'(wq_count_q) + 32'(push_count) <= WriteDepth)
  `SLH_ASSERT(AwOrderKept, 32'(wq_unsent_aw_q) <= 32'(wq_count_q))
  `SLH_ASSERT(AwStable, dram_aw_valid_o && !dram_aw_ready_i |=> dram_aw_valid_o && $stable
                        (dram_aw_o))
  `SLH_ASSERT(WStable, dram_w_valid_o && !dram_w_ready_i |=> dram_w_valid_o && $stable(dram_w_o))

  // Writes leave in queue order: AW and W only for queued lines, W behind its
  // own AW, and B only for the oldest line, once its W burst is out
  `SLH_ASSERT(AwForQueuedLine, dram_aw_valid_o |-> wq_valid_q[wq_aw_q])
  `SLH_ASSERT(WBehindItsAw,
              dram_w_valid_o |-> wq_valid_q[wq_w_q] && (32'(wq_unsent_aw_q) < 32'(wq_unsent_w_q)))
  `SLH_ASSERT(BForOldestSentLine,
              b_fire |-> wq_valid_q[wq_head_q] && (32'(wq_unsent_w_q) < 32'(wq_count_q)))

`ifdef SLH_ASSERTS_ON
  // Room under the write budget. The queue is sized so that it never refuses
  // a line while DRAM keeps its rules and the lines arrive within the budget:
  // since the last cycle with no line waiting for its AW, at most
  // BudgetStartLines plus two per 8 cycles. The check is off from a broken
  // rule or budget until the queue is next empty.
  localparam int unsigned BudgetStartLines = 2 * NumEntries + VictimDepth + 2;
  localparam int unsigned DramWriteLimit = 40;
  localparam int unsigned BudgetMaxLines = BudgetStartLines + 1 + DramWriteLimit / 4 + 1;

  int unsigned       cycle_q;
  int unsigned       aw_start_q   [WriteDepth];
  logic        [2:0] phase_q;
  int                budget_q;
  logic              armed_q;
  logic              aw_offered_q;
  logic              w_open;
  logic              b_late;
  logic              rule_broken;
  logic              budget_left;

  assign w_open = 32'(wq_unsent_w_q) > 32'(wq_unsent_aw_q);
  assign b_late = (32'(wq_unsent_aw_q) < 32'(wq_count_q)) &&
      (cycle_q - aw_start_q[wq_head_q] > DramWriteLimit) && !b_fire;
  assign rule_broken = (aw_offered_q && dram_aw_valid_o && !dram_aw_ready_i &&
      (32'(wq_count_q) - 32'(wq_unsent_aw_q) < 16)) || (w_open && !dram_w_ready_i) || b_late;
  assign budget_left = budget_q - int'(push_count) >= 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= 0;
      aw_start_q <= '{default: 0};
      phase_q <= '0;
      budget_q <= int'(BudgetStartLines);
      armed_q <= 1'b1;
      aw_offered_q <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 1;
      aw_offered_q <= dram_aw_valid_o && !dram_aw_ready_i;
      if (dram_aw_valid_o && !aw_offered_q) begin
        aw_start_q[wq_aw_q] <= cycle_q;
      end

      if (wq_unsent_aw_q == '0) begin
        phase_q  <= '0;
        budget_q <= int'(BudgetStartLines) - int'(push_count);
      end else begin
        phase_q  <= phase_q + 3'd1;
        budget_q <= budget_q - int'(push_count) + ((phase_q == 3'd7) ? 2 : 0);
      end

      if (rule_broken || !budget_left) begin
        armed_q <= 1'b0;
      end else if (wq_count_q == '0) begin
        armed_q <= 1'b1;
      end
    end
  end

  // A queue smaller than the budget needs, as in the unit testbench, is not
  // checked for room
  `SLH_COVER(WriteMeetsItsVictim, wr_valid_i && wr_victim_match)

  if (WriteDepth >= BudgetMaxLines) begin : gen_room_checks
    `SLH_ASSERT(QueueTakesTrackerLine,
                armed_q && !rule_broken && budget_left && wr_valid_i |-> wr_ready_o)
    `SLH_ASSERT(QueueTakesVictim,
                armed_q && !rule_broken && budget_left && victim_valid_i |-> victim_ready_o)
    `SLH_ASSERT(OccupancyWithinBudget,
                armed_q && !rule_broken && budget_left |-> 32'(wq_count_q) <= BudgetMaxLines)
  end
  `SLH_ASSERT(AwOutstandingBelowDramLimit, 32'(wq_count_q) - 32'(wq_unsent_aw_q) <= 16)
  `SLH_COVER(QueueBeyondHalf, 32'(wq_count_q) > WriteDepth / 2)
`endif


endmodule
