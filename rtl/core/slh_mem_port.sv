// Memory port: AXI4 master to the DRAM controller
//
// Writes are whole lines and wait in one queue until their B response, so a read of a
// queued line is answered from the queue. They go out on AWID 0 in queue order, except
// that the copy of a clean to physical storage goes on AWID 1 as soon as the writes of
// its line already at DRAM have their B, drops the older writes of its line not yet
// sent, and holds later ones of its line until its own B. The line data sits in two
// banks of two-port SRAM, and W sends from a two-line buffer that is filled ahead of it.
`include "slh_assert.svh"

module slh_mem_port
  import slh_pkg::*;
#(
    parameter int unsigned WriteDepth    = 32,
    parameter int unsigned VictimDepth   = 4,
    parameter int unsigned InflightDepth = 16,
    parameter int unsigned PersistDepth  = NumEntries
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
    output axi_resp_e  read_error_resp_o,

    // Reads past the DRAM read limit
    output logic [NumEntries-1:0] read_late_o
);

  localparam int unsigned WriteIndexWidth = $clog2(WriteDepth);
  localparam int unsigned WriteCountWidth = $clog2(WriteDepth + 1);
  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankDepth = WriteDepth / NumBanks;
  localparam int unsigned BankAddrWidth = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam int unsigned BufferLines = 2;
  localparam int unsigned NumWriteIds = 2;
  localparam int unsigned InflightIndexWidth = $clog2(InflightDepth);
  localparam logic [7:0] BurstLen = 8'(BeatsPerLine - 1);
  localparam logic [2:0] BurstSize = 3'($clog2(BeatBytes));
  localparam logic [3:0] DramCache = 4'b0011;

  typedef logic [WriteIndexWidth-1:0] write_index_t;
  typedef logic [WriteCountWidth-1:0] write_count_t;
  typedef logic [BankAddrWidth-1:0] bank_addr_t;
  typedef logic [WriteDepth-1:0] slot_mask_t;
  typedef logic [InflightIndexWidth-1:0] inflight_index_t;
  typedef logic [InflightIndexWidth:0] inflight_count_t;

  typedef struct packed {
    logic         found;
    write_index_t slot;
  } slot_pick_t;

  // Oldest and youngest slot of a mask in queue order, counted from the head
  function automatic slot_pick_t oldest_slot(slot_mask_t mask, write_index_t head);
    logic       [2*WriteDepth-1:0] turned;
    slot_pick_t                    pick;
    turned = {mask, mask} >> head;
    pick   = '0;
    for (int offset = WriteDepth - 1; offset >= 0; offset--) begin
      if (turned[offset]) begin
        pick = '{found: 1'b1, slot: head + write_index_t'(offset)};
      end
    end
    return pick;
  endfunction

  function automatic slot_pick_t youngest_slot(slot_mask_t mask, write_index_t head);
    logic       [2*WriteDepth-1:0] turned;
    slot_pick_t                    pick;
    turned = {mask, mask} >> head;
    pick   = '0;
    for (int offset = 0; offset < WriteDepth; offset++) begin
      if (turned[offset]) begin
        pick = '{found: 1'b1, slot: head + write_index_t'(offset)};
      end
    end
    return pick;
  endfunction

  function automatic slot_mask_t slot_bit(logic valid, write_index_t slot);
    return valid ? slot_mask_t'(1) << slot : '0;
  endfunction

  // The DRAM side takes no response while we are in reset
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Write queue tags. A slot is valid from its push to its B or its drop. A
  // lane slot goes out on the persist write ID once the write it waits for
  // has its B.
  slot_mask_t                     wq_valid_q;
  line_addr_t   [ WriteDepth-1:0] wq_line_q;
  slot_mask_t                     wq_issued_q;
  slot_mask_t                     wq_lane_q;
  slot_mask_t                     wq_wait_q;
  write_index_t [ WriteDepth-1:0] wq_wait_slot_q;
  write_index_t                   wq_head_q;
  write_index_t                   wq_tail_q;
  write_count_t                   wq_count_q;
  beat_index_t                    w_beat_q;

  // W buffer, in the order the lines go out on AW and W
  line_t        [BufferLines-1:0] buffer_q;
  write_index_t [BufferLines-1:0] buffer_slot_q;
  logic         [BufferLines-1:0] buffer_lane_q;
  logic         [BufferLines-1:0] buffer_aw_q;
  logic                           buffer_head_q;
  logic         [            1:0] buffer_count_q;
  logic                           fetch_pending_q;
  logic                           fetch_bank_q;
  logic                           fetch_index_q;
  logic                           bypass;
  logic                           fetch_read;
  logic                           fetch;
  write_index_t                   fetch_slot;
  logic                           fetch_lane;
  logic                           buffer_room;
  logic                           buffer_ready;
  logic                           buffer_fill_index;
  line_t                          bypass_data;

  // A persist token takes no queue slot, and a persist write takes a slot and
  // a record
  logic                           wr_token;
  logic                           wr_persist;

  assign wr_token   = (wr_i.kind == MemWritePersist) && (wr_i.strb == '0);
  assign wr_persist = wr_i.kind == MemWritePersist;

  // Enqueue, tracker first, then the victim buffer. Slots held for a waiting
  // read are skipped over by stalling.
  slot_mask_t   slot_held;
  logic         take_wr;
  logic         push_wr;
  logic         push_victim;
  write_count_t push_count;
  write_index_t victim_slot;

  // A write or token waits while a victim of its line is still on its way
  // from the SLC, so the two reach DRAM, and a token's count, in age order
  logic         wr_victim_match;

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

  // DRAM handshakes
  logic                                                 aw_fire;
  logic                                                 w_fire;
  logic                                                 w_last_fire;
  logic                                                 b_fire;
  logic                                                 b_error;
  logic                                                 b_lane;
  write_index_t                                         b_slot;
  slot_mask_t                                           b_mask;

  // Writes at DRAM per write ID, in AW order, so a B names its slot
  write_index_t    [NumWriteIds-1:0][InflightDepth-1:0] inflight_slot_q;
  inflight_index_t [NumWriteIds-1:0]                    inflight_head_q;
  inflight_count_t [NumWriteIds-1:0]                    inflight_count_q;

  assign b_lane = dram_b_i.id == DramPersistId;
  assign dram_b_ready_o = running_q;
  assign b_fire = dram_b_valid_i && running_q && (inflight_count_q[b_lane] != '0);
  assign b_error = dram_b_i.resp != AxiRespOkay;
  assign b_slot = inflight_slot_q[b_lane][inflight_head_q[b_lane]];
  assign b_mask = slot_bit(b_fire, b_slot);

  // A persist write takes the place of the older writes of its line not yet
  // sent and goes on its own write ID, the lane, once the youngest write of
  // its line already sent has its B. A token makes the youngest unsent write
  // of its line a lane write in the same way. Lane writes are never dropped
  // and leave oldest first, so two of one line reach DRAM in order on the
  // lane. A later write of a line with a lane write in the queue waits for
  // that write's B and goes out on the ordinary ID.
  slot_mask_t fetch_mask;
  slot_mask_t wr_match;
  slot_mask_t wr_sent;
  slot_mask_t wr_unsent;
  slot_pick_t wr_last_sent;
  slot_pick_t wr_last_unsent;
  logic       wr_lane;
  logic       wr_promote;
  slot_mask_t wr_drop;
  slot_mask_t victim_match;
  slot_pick_t wr_last_lane;
  slot_pick_t victim_last_lane;

  always_comb begin
    for (int slot = 0; slot < WriteDepth; slot++) begin
      wr_match[slot] = wq_valid_q[slot] && (wq_line_q[slot] == wr_i.line) && !b_mask[slot];
      victim_match[slot] = wq_valid_q[slot] && (wq_line_q[slot] == victim_i.line) && !b_mask[slot];
    end
  end

  assign fetch_mask = slot_bit(fetch_read, fetch_slot);
  assign wr_sent = wr_match & (wq_issued_q | fetch_mask);
  assign wr_unsent = wr_match & ~wq_issued_q & ~fetch_mask;
  assign wr_last_sent = youngest_slot(wr_sent, wq_head_q);
  assign wr_last_unsent = youngest_slot(wr_unsent, wq_head_q);
  assign wr_lane = wr_persist;
  assign wr_last_lane = youngest_slot(wr_match & wq_lane_q, wq_head_q);
  assign wr_promote = take_wr && wr_token && wr_last_unsent.found;
  assign victim_last_lane = youngest_slot(victim_match & wq_lane_q, wq_head_q);

  always_comb begin
    wr_drop = '0;
    if (push_wr && wr_lane) begin
      wr_drop = wr_unsent & ~wq_lane_q;
    end else if (wr_promote) begin
      wr_drop = wr_unsent & ~wq_lane_q & ~slot_bit(1'b1, wr_last_unsent.slot);
    end
  end

  // Head: the oldest slot still valid, or the tail
  slot_pick_t   head_pick;
  write_index_t head_offset;
  write_count_t head_skip;

  assign head_pick   = oldest_slot(wq_valid_q, wq_head_q);
  assign head_offset = head_pick.slot - wq_head_q;
  assign head_skip   = head_pick.found ? write_count_t'(head_offset) : wq_count_q;

  // Next line to send: the oldest lane slot free to go, else the oldest
  // other slot not yet sent. A line pushed while nothing waits to be sent
  // goes into the W buffer straight from its push.
  slot_pick_t lane_pick;
  slot_pick_t normal_pick;
  logic       wr_goes;
  logic       victim_goes;

  assign lane_pick = oldest_slot(wq_valid_q & wq_lane_q & ~wq_issued_q & ~wq_wait_q, wq_head_q);
  assign normal_pick = oldest_slot(wq_valid_q & ~wq_lane_q & ~wq_issued_q & ~wq_wait_q, wq_head_q);
  assign wr_goes = push_wr && !(wr_lane ? wr_last_sent.found : wr_last_lane.found);
  assign victim_goes = push_victim && !victim_last_lane.found;

  assign buffer_room = 32'(buffer_count_q) - 32'(w_last_fire) < BufferLines;
  assign fetch_read = buffer_room && (lane_pick.found || normal_pick.found);
  assign fetch_slot = lane_pick.found ? lane_pick.slot : normal_pick.slot;
  assign fetch_lane = lane_pick.found;
  assign bypass = buffer_room && !fetch_read && (wr_goes || victim_goes);
  assign fetch = fetch_read || bypass;
  assign buffer_fill_index = buffer_head_q ^ buffer_count_q[0];
  assign bypass_data = wr_goes ? wr_i.data : victim_i.data;
  assign buffer_ready = (buffer_count_q != '0) &&
      !(fetch_pending_q && (fetch_index_q == buffer_head_q));

  logic         bypass_lane;
  write_index_t bypass_slot;
  logic         aw_index;
  logic         aw_waiting;

  assign bypass_lane = wr_goes && wr_lane;
  assign bypass_slot = wr_goes ? wq_tail_q : victim_slot;

  // Tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_valid_q <= '0;
      wq_line_q <= '0;
      wq_issued_q <= '0;
      wq_lane_q <= '0;
      wq_wait_q <= '0;
      wq_wait_slot_q <= '0;
      wq_head_q <= '0;
      wq_tail_q <= '0;
      wq_count_q <= '0;
    end else begin
      for (int slot = 0; slot < WriteDepth; slot++) begin
        if (b_fire && (wq_wait_slot_q[slot] == b_slot)) begin
          wq_wait_q[slot] <= 1'b0;
        end
      end
      wq_valid_q  <= wq_valid_q & ~b_mask & ~wr_drop;
      wq_issued_q <= wq_issued_q & ~b_mask;
      wq_lane_q   <= wq_lane_q & ~b_mask & ~wr_drop;
      if (fetch_read) begin
        wq_issued_q[fetch_slot] <= 1'b1;
      end

      if (wr_promote && !wq_lane_q[wr_last_unsent.slot]) begin
        wq_lane_q[wr_last_unsent.slot] <= 1'b1;
        wq_wait_q[wr_last_unsent.slot] <= wr_last_sent.found;
        wq_wait_slot_q[wr_last_unsent.slot] <= wr_last_sent.slot;
      end
      if (push_wr) begin
        wq_valid_q[wq_tail_q] <= 1'b1;
        wq_line_q[wq_tail_q] <= wr_i.line;
        wq_issued_q[wq_tail_q] <= bypass && wr_goes;
        wq_lane_q[wq_tail_q] <= wr_lane;
        wq_wait_q[wq_tail_q] <= wr_lane ? wr_last_sent.found : wr_last_lane.found;
        wq_wait_slot_q[wq_tail_q] <= wr_lane ? wr_last_sent.slot : wr_last_lane.slot;
      end
      if (push_victim) begin
        wq_valid_q[victim_slot] <= 1'b1;
        wq_line_q[victim_slot] <= victim_i.line;
        wq_issued_q[victim_slot] <= bypass && !wr_goes;
        wq_lane_q[victim_slot] <= 1'b0;
        wq_wait_q[victim_slot] <= victim_last_lane.found;
        wq_wait_slot_q[victim_slot] <= victim_last_lane.slot;
      end

      wq_head_q  <= wq_head_q + write_index_t'(head_skip);
      wq_tail_q  <= wq_tail_q + write_index_t'(push_count);
      wq_count_q <= wq_count_q + push_count - head_skip;
    end
  end

  // Line data banks. A tracker line and a victim taken together go to
  // neighbouring slots, so each bank sees at most one write per cycle. Port B
  // reads for the W buffer first and for the return path otherwise.
  logic         [NumBanks-1:0] bank_write;
  bank_addr_t   [NumBanks-1:0] bank_write_addr;
  line_t        [NumBanks-1:0] bank_write_data;
  logic         [NumBanks-1:0] bank_read;
  bank_addr_t   [NumBanks-1:0] bank_read_addr;
  line_t        [NumBanks-1:0] bank_read_data;

  write_index_t                serve_slot;
  logic                        serve_request;
  logic                        serve_ready;
  logic                        serve_read;

  assign serve_ready = !(fetch_read && (serve_slot[0] == fetch_slot[0]));
  assign serve_read  = serve_request && serve_ready;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      bank_write[bank] = 1'b0;
      bank_write_addr[bank] = '0;
      bank_write_data[bank] = wr_i.data;
      if (push_wr && (wq_tail_q[0] == 1'(bank))) begin
        bank_write[bank] = 1'b1;
        bank_write_addr[bank] = bank_addr_t'(wq_tail_q >> 1);
      end else if (push_victim && (victim_slot[0] == 1'(bank))) begin
        bank_write[bank] = 1'b1;
        bank_write_addr[bank] = bank_addr_t'(victim_slot >> 1);
        bank_write_data[bank] = victim_i.data;
      end

      bank_read[bank] = 1'b0;
      bank_read_addr[bank] = '0;
      if (fetch_read && (fetch_slot[0] == 1'(bank))) begin
        bank_read[bank] = 1'b1;
        bank_read_addr[bank] = bank_addr_t'(fetch_slot >> 1);
      end else if (serve_read && (serve_slot[0] == 1'(bank))) begin
        bank_read[bank] = 1'b1;
        bank_read_addr[bank] = bank_addr_t'(serve_slot >> 1);
      end
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    slh_ram_2p #(
        .DEPTH      (BankDepth),
        .WIDTH      (LineWidth),
        .WHOLE_WORDS(1'b1)
    ) u_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .read_i      (bank_read[bank]),
        .read_addr_i (bank_read_addr[bank]),
        .rdata_o     (bank_read_data[bank]),
        .write_i     (bank_write[bank]),
        .write_addr_i(bank_write_addr[bank]),
        .wdata_i     (bank_write_data[bank]),
        .wmask_i     ('1)
    );
  end

  // W buffer. A bank read is registered a cycle later. A buffer line is free
  // again from the cycle of its last W beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_slot_q <= '0;
      buffer_lane_q <= '0;
      buffer_aw_q <= '0;
      buffer_head_q <= '0;
      buffer_count_q <= '0;
      fetch_pending_q <= 1'b0;
      fetch_bank_q <= '0;
      fetch_index_q <= '0;
    end else begin
      buffer_count_q <= buffer_count_q + 2'(fetch) - 2'(w_last_fire);
      if (w_last_fire) begin
        buffer_head_q <= !buffer_head_q;
        buffer_aw_q[buffer_head_q] <= 1'b0;
      end
      if (aw_fire) begin
        buffer_aw_q[aw_index] <= 1'b1;
      end
      if (fetch) begin
        buffer_slot_q[buffer_fill_index] <= fetch_read ? fetch_slot : bypass_slot;
        buffer_lane_q[buffer_fill_index] <= fetch_read ? fetch_lane : bypass_lane;
      end
      fetch_pending_q <= fetch_read;
      if (fetch_read) begin
        fetch_bank_q  <= fetch_slot[0];
        fetch_index_q <= buffer_fill_index;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (bypass) begin
      buffer_q[buffer_fill_index] <= bypass_data;
    end
    if (fetch_pending_q) begin
      buffer_q[fetch_index_q] <= bank_read_data[fetch_bank_q];
    end
  end

  // AW goes out for the older buffer line first and at most two lines ahead
  // of W, so a write's B comes within the DRAM limit of its AWVALID. Each
  // write ID keeps at most 16 writes at DRAM.

  always_comb begin
    aw_index   = buffer_head_q;
    aw_waiting = (buffer_count_q != '0) && !buffer_aw_q[buffer_head_q];
    if (!aw_waiting && (buffer_count_q == 2'd2) && !buffer_aw_q[!buffer_head_q]) begin
      aw_index   = !buffer_head_q;
      aw_waiting = 1'b1;
    end
  end

  assign dram_aw_valid_o = aw_waiting &&
      (32'(inflight_count_q[buffer_lane_q[aw_index]]) < InflightDepth);
  assign dram_aw_o.id = buffer_lane_q[aw_index] ? DramPersistId : DramWriteId;
  assign dram_aw_o.addr = {wq_line_q[buffer_slot_q[aw_index]], LineOffsetWidth'(0)};
  assign dram_aw_o.len = BurstLen;
  assign dram_aw_o.size = BurstSize;
  assign dram_aw_o.burst = AxiBurstIncr;
  assign dram_aw_o.cache = DramCache;
  assign dram_aw_o.prot = '0;

  // W beats of a line go out only after its AW, which AXI does not require but
  // some controllers expect
  logic w_allowed;

  assign w_allowed = (buffer_count_q != '0) && buffer_aw_q[buffer_head_q];

  assign dram_w_valid_o = w_allowed && buffer_ready;
  assign dram_w_o.data = buffer_q[buffer_head_q][BeatWidth*w_beat_q+:BeatWidth];
  assign dram_w_o.strb = '1;
  assign dram_w_o.last = w_beat_q == beat_index_t'(BeatsPerLine - 1);

  assign aw_fire = dram_aw_valid_o && dram_aw_ready_i;
  assign w_fire = dram_w_valid_o && dram_w_ready_i;
  assign w_last_fire = w_fire && dram_w_o.last;

  logic [NumWriteIds-1:0] aw_id_fire;
  logic [NumWriteIds-1:0] b_id_fire;

  always_comb begin
    for (int id = 0; id < NumWriteIds; id++) begin
      aw_id_fire[id] = aw_fire && (buffer_lane_q[aw_index] == 1'(id));
      b_id_fire[id]  = b_fire && (b_lane == 1'(id));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
      inflight_slot_q <= '0;
      inflight_head_q <= '0;
      inflight_count_q <= '0;
    end else begin
      if (w_fire) begin
        w_beat_q <= w_beat_q + beat_index_t'(1);
      end
      for (int id = 0; id < NumWriteIds; id++) begin
        if (aw_id_fire[id]) begin
          inflight_slot_q[id][inflight_head_q[id]+inflight_index_t'(inflight_count_q[id])] <=
              buffer_slot_q[aw_index];
        end
        if (b_id_fire[id]) begin
          inflight_head_q[id] <= inflight_head_q[id] + inflight_index_t'(1);
        end
        inflight_count_q[id] <= inflight_count_q[id] + inflight_count_t'(aw_id_fire[id]) -
            inflight_count_t'(b_id_fire[id]);
      end
    end
  end

  // Return path: the bank read of a served slot is registered and goes to the
  // tracker in the cycle after
  logic   serve_pending_q;
  logic   serve_bank_q;
  entry_t serve_pending_entry_q;
  entry_t serve_entry;
  entry_t queue_entry_q;
  line_t  queue_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serve_pending_q <= 1'b0;
      serve_bank_q <= 1'b0;
      serve_pending_entry_q <= '0;
      queue_line_valid_o <= 1'b0;
      queue_entry_q <= '0;
    end else begin
      serve_pending_q <= serve_read;
      if (serve_read) begin
        serve_bank_q <= serve_slot[0];
        serve_pending_entry_q <= serve_entry;
      end
      queue_line_valid_o <= serve_pending_q;
      if (serve_pending_q) begin
        queue_entry_q <= serve_pending_entry_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (serve_pending_q) begin
      queue_data_q <= bank_read_data[serve_bank_q];
    end
  end

  assign queue_line_o = '{entry: queue_entry_q, data: queue_data_q};

  // Write errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_error_o <= 1'b0;
      write_error_line_o <= '0;
      write_error_resp_o <= AxiRespOkay;
    end else begin
      write_error_o <= b_fire && b_error;
      write_error_line_o <= wq_line_q[b_slot];
      write_error_resp_o <= dram_b_i.resp;
    end
  end

  // Clean to physical storage completions. A record waits for one B: its own
  // write's, the lane write a token hands its line to, or the youngest write
  // of its line already sent. None of these can be dropped.
  logic         persist_wait;
  write_index_t persist_wait_slot;

  always_comb begin
    persist_wait = 1'b0;
    persist_wait_slot = wq_tail_q;
    if (!wr_token) begin
      persist_wait = 1'b1;
    end else if (wr_last_unsent.found) begin
      persist_wait = 1'b1;
      persist_wait_slot = wr_last_unsent.slot;
    end else if (wr_last_sent.found) begin
      persist_wait = 1'b1;
      persist_wait_slot = wr_last_sent.slot;
    end
  end

  slh_mem_persist #(
      .WriteDepth(WriteDepth),
      .Depth     (PersistDepth)
  ) u_persist (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_i          (take_wr && wr_persist),
      .push_token_i    (wr_token),
      .push_entry_i    (wr_i.entry),
      .push_line_i     (wr_i.line),
      .push_wait_i     (persist_wait),
      .push_wait_slot_i(persist_wait_slot),
      .b_fire_i        (b_fire),
      .b_error_i       (b_error),
      .b_slot_i        (b_slot),
      .b_line_i        (wq_line_q[b_slot]),
      .done_valid_o    (wr_done_valid_o),
      .done_o          (wr_done_o)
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
      .serve_valid_o      (serve_request),
      .serve_ready_i      (serve_ready),
      .serve_entry_o      (serve_entry),
      .serve_slot_o       (serve_slot),
      .wq_valid_i         (wq_valid_q),
      .wq_line_i          (wq_line_q),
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
      .read_error_resp_o  (read_error_resp_o),
      .read_late_o        (read_late_o)
  );

  // Victims never complete a clean, so only their line and data are used.
  // Port A only writes.
  logic unused_fields;

  assign unused_fields = ^{victim_i.kind, victim_i.entry, victim_i.strb};

  // Checks
  `SLH_ASSERT_INIT(WriteDepthPowerOfTwo, (WriteDepth & (WriteDepth - 1)) == 0)
  `SLH_ASSERT(WholeLineWrite, push_wr |-> wr_i.strb == '1)
  `SLH_ASSERT(WholeLineVictim, push_victim |-> victim_i.strb == '1)
  `SLH_ASSERT(WriteResponseId,
              dram_b_valid_i |-> (dram_b_i.id == DramWriteId) || (dram_b_i.id == DramPersistId))
  `SLH_ASSERT(WriteResponseExpected, dram_b_valid_i |-> inflight_count_q[b_lane] != '0)
  `SLH_ASSERT(QueueNoOverflow, 32'(wq_count_q) + 32'(push_count) <= WriteDepth)
  `SLH_ASSERT(AwStable, dram_aw_valid_o && !dram_aw_ready_i |=> dram_aw_valid_o && $stable
                        (dram_aw_o))
  `SLH_ASSERT(WStable, dram_w_valid_o && !dram_w_ready_i |=> dram_w_valid_o && $stable(dram_w_o))

  // The W buffer keeps ahead of W, so a burst whose AW is out never waits for
  // its data, and each bank takes one write per cycle
  `SLH_ASSERT(WDataReady, w_allowed |-> buffer_ready)
  `SLH_ASSERT(BufferWithinDepth, 32'(buffer_count_q) <= BufferLines)
  `SLH_ASSERT(OneWritePerBank, push_wr && push_victim |-> wq_tail_q[0] != victim_slot[0])
  `SLH_ASSERT(FetchOfQueuedLine, fetch_read |-> wq_valid_q[fetch_slot] && !wq_issued_q[fetch_slot])
  `SLH_ASSERT(LaneSentAfterItsWait, fetch_read && fetch_lane |-> !wq_wait_q[fetch_slot])

  // Only lines not yet sent are dropped, and every line sent is still queued
  `SLH_ASSERT(DropOnlyUnsent, (wr_drop & (wq_issued_q | fetch_mask | wq_lane_q)) == '0)
  `SLH_ASSERT(AwForQueuedLine, dram_aw_valid_o |-> wq_valid_q[buffer_slot_q[aw_index]])
  `SLH_ASSERT(WForQueuedLine, dram_w_valid_o |-> wq_valid_q[buffer_slot_q[buffer_head_q]])
  `SLH_ASSERT(BForQueuedLine, b_fire |-> wq_valid_q[b_slot] && wq_issued_q[b_slot])
  `SLH_ASSERT(HeadIsOldest, wq_count_q != '0 |-> (head_pick.found || (head_skip == wq_count_q)))

  // Buffer lines are distinct queued lines that were fetched, and AW goes out
  // for them in buffer order
  `SLH_ASSERT(IssuedIsQueued, (wq_issued_q & ~wq_valid_q) == '0)
  `SLH_ASSERT(BufferHeadIssued, buffer_count_q != '0 |-> wq_issued_q[buffer_slot_q[buffer_head_q]])
  `SLH_ASSERT(BufferNextIssued,
              buffer_count_q == 2'd2 |-> wq_issued_q[buffer_slot_q[!buffer_head_q]])
  `SLH_ASSERT(BufferSlotsDistinct, buffer_count_q == 2'd2 |-> buffer_slot_q[0] != buffer_slot_q[1])
  `SLH_ASSERT(BufferAwOnHeadLine, buffer_aw_q[buffer_head_q] |-> buffer_count_q != '0)
  `SLH_ASSERT(BufferAwOnNextLine,
              buffer_aw_q[!buffer_head_q] |-> buffer_count_q == 2'd2 && buffer_aw_q[buffer_head_q])
  `SLH_ASSERT(FetchBankOfSlot, fetch_pending_q |-> fetch_bank_q == buffer_slot_q[fetch_index_q][0])
  `SLH_ASSERT(BurstBehindItsAw,
              w_beat_q != '0 |-> buffer_count_q != '0 && buffer_aw_q[buffer_head_q])

`ifdef SLH_ASSERTS_ON
  // Per line, DRAM sees the writes in queue order: a write never starts on
  // one write ID while a write of its line is at DRAM on the other
  function automatic logic line_at_dram(int unsigned id, line_addr_t line);
    logic found;
    found = 1'b0;
    for (int k = 0; k < InflightDepth; k++) begin
      if ((k < 32'(inflight_count_q[id])) &&
          (wq_line_q[inflight_slot_q[id][inflight_head_q[id]+inflight_index_t'(k)]] == line)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  line_addr_t aw_line;
  slot_mask_t waited_on;

  always_comb begin
    waited_on = '0;
    for (int slot = 0; slot < WriteDepth; slot++) begin
      if (wq_valid_q[slot] && wq_wait_q[slot]) begin
        waited_on[wq_wait_slot_q[slot]] = 1'b1;
      end
    end
  end

  `SLH_ASSERT(NoWaitOnDroppedSlot, (wr_drop & waited_on) == '0)
  `SLH_ASSERT(WaitOnQueuedSlot, (waited_on & ~wq_valid_q) == '0)

  assign aw_line = wq_line_q[buffer_slot_q[aw_index]];

  `SLH_ASSERT(LineOrderAcrossIds, dram_aw_valid_o |-> !line_at_dram(
                                  buffer_lane_q[aw_index] ? 0 : 1, aw_line))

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
  logic              b_late;
  logic              rule_broken;
  logic              budget_left;
  int unsigned       unsent_aw;
  int unsigned       at_dram;

  assign unsent_aw = $countones(
      wq_valid_q & ~wq_issued_q
  ) + ((buffer_count_q != '0) && !buffer_aw_q[buffer_head_q]) +
      ((buffer_count_q == 2'd2) && !buffer_aw_q[!buffer_head_q]);
  assign at_dram = 32'(inflight_count_q[0]) + 32'(inflight_count_q[1]);

  always_comb begin
    b_late = 1'b0;
    for (int id = 0; id < NumWriteIds; id++) begin
      if ((inflight_count_q[id] != '0) && !b_id_fire[id] &&
          (cycle_q - aw_start_q[inflight_slot_q[id][inflight_head_q[id]]] > DramWriteLimit)) begin
        b_late = 1'b1;
      end
    end
  end

  assign rule_broken = (aw_offered_q && dram_aw_valid_o && !dram_aw_ready_i && (at_dram < 16)) ||
      (w_allowed && !dram_w_ready_i) || b_late;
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
        aw_start_q[buffer_slot_q[aw_index]] <= cycle_q;
      end

      if (unsent_aw == 0) begin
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
  `SLH_COVER(PersistDropsOlderWrite, push_wr && wr_persist && (wr_drop != '0))
  `SLH_COVER(PersistWaitsForSentWrite, push_wr && wr_persist && wr_last_sent.found)
  `SLH_COVER(TokenHandsLineToLane, wr_promote)
  `SLH_COVER(WriteWaitsForLane, push_wr && !wr_persist && wr_last_lane.found)
  `SLH_COVER(VictimWaitsForLane, push_victim && victim_last_lane.found)

  if (WriteDepth >= BudgetMaxLines) begin : gen_room_checks
    `SLH_ASSERT(QueueTakesTrackerLine,
                armed_q && !rule_broken && budget_left && wr_valid_i |-> wr_ready_o)
    `SLH_ASSERT(QueueTakesVictim,
                armed_q && !rule_broken && budget_left && victim_valid_i |-> victim_ready_o)
    `SLH_ASSERT(OccupancyWithinBudget,
                armed_q && !rule_broken && budget_left |-> 32'(wq_count_q) <= BudgetMaxLines)
  end
  `SLH_ASSERT(AwOutstandingBelowDramLimit, at_dram <= 16)
  `SLH_COVER(QueueBeyondHalf, 32'(wq_count_q) > WriteDepth / 2)
`endif

endmodule
