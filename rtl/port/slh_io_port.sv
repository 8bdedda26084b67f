// AXI4 IO-coherent slave port
//
// Every accepted AW or AR takes one of 16 slots until its B or last R beat,
// and the slot number is the tag the tracker sees. Reads and writes enter
// admission in their own arrival order, a piece waits while the port already
// has its line in the tracker, and a read is offered only with a line buffer
// reserved for its data. Responses leave in AXI order within an ID, tracked by
// a mask of the older slots of the same ID and direction.
module slh_io_port
  import slh_pkg::*;
  import slh_io_pkg::*;
#(
    parameter build_e      Build     = BuildHn,
    parameter int unsigned Requester = FirstHnIoRequester
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // AXI4 slave
    input  logic    aw_valid_i,
    output logic    aw_ready_o,
    input  axi_ax_t aw_i,
    input  logic    w_valid_i,
    output logic    w_ready_o,
    input  axi_w_t  w_i,
    output logic    b_valid_o,
    input  logic    b_ready_i,
    output axi_b_t  b_o,
    input  logic    ar_valid_i,
    output logic    ar_ready_o,
    input  axi_ax_t ar_i,
    output logic    r_valid_o,
    input  logic    r_ready_i,
    output axi_r_t  r_o,

    // Admission
    output logic     adm_valid_o,
    output adm_req_t adm_req_o,
    input  logic     adm_pop_i,

    // Tracker
    input  logic       port_rsp_valid_i,
    input  home_rsp_t  port_rsp_i,
    input  logic       port_dat_valid_i,
    input  home_dat_t  port_dat_i,
    input  logic       buf_read_i,
    input  buf_index_t buf_index_i,
    output line_t      buf_data_o,
    output line_strb_t buf_strb_o,
    output logic       buf_superseded_o
);


  `include "slh_assert.svh"

  localparam int unsigned ReadBufferWidth = (IoReadBuffers > 1) ? $clog2(IoReadBuffers) : 1;
  localparam int unsigned WriteBufferWidth = (IoWriteBuffers > 1) ? $clog2(IoWriteBuffers) : 1;
  localparam int unsigned TagPadWidth = TxnIdWidth - IoSlotWidth;

  typedef logic [ReadBufferWidth-1:0] read_buffer_t;
  typedef logic [IoSlots-1:0] slot_mask_t;
  typedef logic [$clog2(IoSlots+1)-1:0] slot_count_t;

  typedef enum logic [2:0] {
    SlotFree     = 3'd0,
    SlotData     = 3'd1,
    SlotQueued   = 3'd2,
    SlotOffered  = 3'd3,
    SlotAdmitted = 3'd4,
    SlotDone     = 3'd5,
    SlotSending  = 3'd6,
    SlotRetiring = 3'd7
  } slot_state_e;

  typedef struct packed {
    logic                  write;
    logic [AxiIdWidth-1:0] id;
    line_addr_t            line;
    io_burst_t             burst;
    logic                  snoop;
    logic                  has_read_buffer;
    read_buffer_t          read_buffer;
    buf_index_t            write_buffer;
    axi_resp_e             resp;
  } slot_t;

  // Slot table
  slot_state_e [IoSlots-1:0] state_q;
  slot_t       [IoSlots-1:0] slot_q;
  slot_mask_t  [IoSlots-1:0] wait_q;
  slot_mask_t                free_mask;
  slot_mask_t                retiring;
  slot_mask_t                in_flight;
  slot_mask_t                freeing;
  slot_mask_t                released;

  always_comb begin
    for (int s = 0; s < IoSlots; s++) begin
      free_mask[s] = state_q[s] == SlotFree;
      retiring[s]  = state_q[s] == SlotRetiring;
      in_flight[s] = (state_q[s] == SlotOffered) || (state_q[s] == SlotAdmitted);
    end
  end

  // Address acceptance
  io_slot_t   aw_slot;
  io_slot_t   ar_slot;
  logic       slot_available;
  logic       two_free;
  logic       turn_read_q;
  logic       aw_take;
  logic       ar_take;
  io_burst_t  aw_burst;
  io_burst_t  ar_burst;
  logic       aw_fault;
  logic       ar_fault;
  slot_mask_t aw_older;
  slot_mask_t ar_older;

  // Writes take the lowest free slot and reads the highest, so both can be
  // accepted in one cycle while two slots are free.
  always_comb begin
    aw_slot = '0;
    ar_slot = '0;
    for (int s = IoSlots - 1; s >= 0; s--) begin
      if (free_mask[s]) begin
        aw_slot = io_slot_t'(s);
      end
    end
    for (int s = 0; s < IoSlots; s++) begin
      if (free_mask[s]) begin
        ar_slot = io_slot_t'(s);
      end
    end
  end

  assign slot_available = free_mask != '0;
  assign two_free = slot_available && (aw_slot != ar_slot);

  assign aw_ready_o = init_done_i && slot_available && (two_free || !turn_read_q);
  assign ar_ready_o = init_done_i && slot_available && (two_free || turn_read_q);
  assign aw_take = aw_valid_i && aw_ready_o;
  assign ar_take = ar_valid_i && ar_ready_o;

  assign aw_burst = burst_of(aw_i.addr[LineOffsetWidth-1:0], aw_i.len, aw_i.size, aw_i.burst);
  assign ar_burst = burst_of(ar_i.addr[LineOffsetWidth-1:0], ar_i.len, ar_i.size, ar_i.burst);
  assign aw_fault = !single_line(aw_burst);
  assign ar_fault = !single_line(ar_burst);

  always_comb begin
    for (int s = 0; s < IoSlots; s++) begin
      aw_older[s] = !free_mask[s] && !retiring[s] && !freeing[s] && slot_q[s].write &&
          (slot_q[s].id == aw_i.id);
      ar_older[s] = !free_mask[s] && !retiring[s] && !freeing[s] && !slot_q[s].write &&
          (slot_q[s].id == ar_i.id);
    end
  end

  // Nothing is snoopable in the pool build
  function automatic logic snoopable(logic [AxiUserWidth-1:0] user, logic [3:0] cache);
    return (Build == BuildHn) && user[AxiUserSnoopBit] && cache[AxiCacheModifiableBit];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_read_q <= 1'b0;
    end else if (!two_free) begin
      turn_read_q <= !turn_read_q;
    end
  end

  // Write data
  logic                            wdata_done;
  io_slot_t                        wdata_done_slot;
  buf_index_t                      wdata_done_buffer;
  logic                            wdata_done_fault;
  line_strb_t [IoWriteBuffers-1:0] write_strb;
  logic                            write_release;
  io_slot_t                        rsp_slot;
  logic                            w_ready;

  slh_io_wdata #(
      .WriteBuffers(IoWriteBuffers)
  ) u_wdata (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .aw_push_i      (aw_take),
      .aw_slot_i      (aw_slot),
      .aw_burst_i     (aw_burst),
      .aw_fault_i     (aw_fault),
      .w_valid_i      (w_valid_i),
      .w_ready_o      (w_ready),
      .w_i            (w_i),
      .done_valid_o   (wdata_done),
      .done_slot_o    (wdata_done_slot),
      .done_buffer_o  (wdata_done_buffer),
      .done_fault_o   (wdata_done_fault),
      .strb_o         (write_strb),
      .buf_read_i     (buf_read_i),
      .buf_index_i    (buf_index_i),
      .buf_data_o     (buf_data_o),
      .buf_strb_o     (buf_strb_o),
      .release_valid_i(write_release),
      .release_slot_i (rsp_slot)
  );

  assign w_ready_o = init_done_i && w_ready;
  assign buf_superseded_o = 1'b0;

  // Admission order, reads and writes apart
  logic        read_queue_ready;
  logic        read_queue_valid;
  io_slot_t    read_head;
  logic        read_pop;
  logic        write_queue_ready;
  logic        write_queue_valid;
  io_slot_t    write_head;
  logic        write_pop;
  slot_count_t read_queue_count;
  slot_count_t write_queue_count;

  slh_fifo #(
      .DEPTH             (IoSlots),
      .payload_t         (io_slot_t),
      .INPUT_STABLE_CHECK(1'b0)
  ) u_read_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_take && !ar_fault),
      .in_ready_o (read_queue_ready),
      .in_data_i  (ar_slot),
      .out_valid_o(read_queue_valid),
      .out_ready_i(read_pop),
      .out_data_o (read_head),
      .count_o    (read_queue_count)
  );

  slh_fifo #(
      .DEPTH             (IoSlots),
      .payload_t         (io_slot_t),
      .INPUT_STABLE_CHECK(1'b0)
  ) u_write_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wdata_done && !wdata_done_fault),
      .in_ready_o (write_queue_ready),
      .in_data_i  (wdata_done_slot),
      .out_valid_o(write_queue_valid),
      .out_ready_i(write_pop),
      .out_data_o (write_head),
      .count_o    (write_queue_count)
  );

  // Offer
  logic         read_buffer_available;
  read_buffer_t read_buffer_alloc;
  logic         read_line_busy;
  logic         write_line_busy;
  logic         read_ok;
  logic         write_ok;
  logic         take_read;
  logic         take_write;
  logic         offer_turn_read_q;
  logic         offer_valid_q;
  io_slot_t     offer_slot_q;
  adm_req_t     offer_q;
  io_slot_t     take_slot;
  adm_req_t     take_req;

  always_comb begin
    read_line_busy  = 1'b0;
    write_line_busy = 1'b0;
    for (int s = 0; s < IoSlots; s++) begin
      if (in_flight[s] && (slot_q[s].line == slot_q[read_head].line)) begin
        read_line_busy = 1'b1;
      end
      if (in_flight[s] && (slot_q[s].line == slot_q[write_head].line)) begin
        write_line_busy = 1'b1;
      end
    end
  end

  assign read_ok = read_queue_valid && !read_line_busy && read_buffer_available;
  assign write_ok = write_queue_valid && !write_line_busy;
  assign take_read = !offer_valid_q && read_ok && (!write_ok || offer_turn_read_q);
  assign take_write = !offer_valid_q && write_ok && !take_read;
  assign read_pop = take_read;
  assign write_pop = take_write;
  assign take_slot = take_read ? read_head : write_head;

  always_comb begin
    take_req.line   = slot_q[take_slot].line;
    take_req.txn_id = {{TagPadWidth{1'b0}}, take_slot};
    if (take_read) begin
      take_req.op = slot_q[take_slot].snoop ? OpIoRead : OpNsRead;
      take_req.strb = '0;
      take_req.buf_index = '0;
    end else begin
      take_req.op = slot_q[take_slot].snoop ? OpIoWrite : OpNsWrite;
      take_req.strb = write_strb[slot_q[take_slot].write_buffer[WriteBufferWidth-1:0]];
      take_req.buf_index = slot_q[take_slot].write_buffer;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      offer_slot_q <= '0;
      offer_q <= '0;
      offer_turn_read_q <= 1'b0;
    end else begin
      if (adm_pop_i) begin
        offer_valid_q <= 1'b0;
      end
      if (take_read || take_write) begin
        offer_valid_q <= 1'b1;
        offer_slot_q <= take_slot;
        offer_q <= take_req;
      end
      if (read_ok && write_ok && !offer_valid_q) begin
        offer_turn_read_q <= !offer_turn_read_q;
      end
    end
  end

  assign adm_valid_o = offer_valid_q;
  assign adm_req_o   = offer_q;

  // Tracker responses
  io_slot_t dat_slot;
  logic     dat_last;

  assign rsp_slot = io_slot_t'(port_rsp_i.txn_id);
  assign dat_slot = io_slot_t'(port_dat_i.txn_id);
  assign dat_last = port_dat_valid_i && (port_dat_i.beat == beat_index_t'(BeatsPerLine - 1));
  assign write_release = port_rsp_valid_i && slot_q[rsp_slot].write;

  // Read data
  slot_mask_t read_ready;
  slot_mask_t read_grant;
  io_slot_t   read_pick;
  logic       read_pick_valid;
  logic       read_start_ready;
  logic       read_start;
  logic       read_done;
  io_slot_t   read_done_slot;

  always_comb begin
    for (int s = 0; s < IoSlots; s++) begin
      read_ready[s] = (state_q[s] == SlotDone) && !slot_q[s].write && (wait_q[s] == '0);
    end
  end

  assign read_start = read_pick_valid && read_start_ready;

  slh_rr_arb #(
      .NUM_REQ(IoSlots)
  ) u_read_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (read_ready),
      .advance_i    (read_start),
      .grant_o      (read_grant),
      .grant_index_o(read_pick),
      .grant_valid_o(read_pick_valid)
  );

  slh_io_rdata #(
      .ReadBuffers(IoReadBuffers)
  ) u_rdata (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_i           (take_read),
      .available_o       (read_buffer_available),
      .alloc_index_o     (read_buffer_alloc),
      .fill_valid_i      (port_dat_valid_i),
      .fill_buffer_i     (slot_q[dat_slot].read_buffer),
      .fill_beat_i       (port_dat_i.beat),
      .fill_data_i       (port_dat_i.data),
      .start_valid_i     (read_pick_valid),
      .start_ready_o     (read_start_ready),
      .start_slot_i      (read_pick),
      .start_id_i        (slot_q[read_pick].id),
      .start_burst_i     (slot_q[read_pick].burst),
      .start_has_buffer_i(slot_q[read_pick].has_read_buffer),
      .start_buffer_i    (slot_q[read_pick].read_buffer),
      .start_resp_i      (slot_q[read_pick].resp),
      .done_valid_o      (read_done),
      .done_slot_o       (read_done_slot),
      .r_valid_o         (r_valid_o),
      .r_ready_i         (r_ready_i),
      .r_o               (r_o)
  );

  // Write responses
  slot_mask_t write_ready;
  slot_mask_t write_grant;
  io_slot_t   write_pick;
  logic       write_pick_valid;
  logic       b_load;

  always_comb begin
    for (int s = 0; s < IoSlots; s++) begin
      write_ready[s] = (state_q[s] == SlotDone) && slot_q[s].write && (wait_q[s] == '0);
    end
  end

  assign b_load = write_pick_valid && (!b_valid_o || b_ready_i);

  slh_rr_arb #(
      .NUM_REQ(IoSlots)
  ) u_write_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (write_ready),
      .advance_i    (b_load),
      .grant_o      (write_grant),
      .grant_index_o(write_pick),
      .grant_valid_o(write_pick_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_o <= 1'b0;
      b_o <= '0;
    end else if (b_load) begin
      b_valid_o <= 1'b1;
      b_o.id <= slot_q[write_pick].id;
      b_o.resp <= slot_q[write_pick].resp;
    end else if (b_ready_i) begin
      b_valid_o <= 1'b0;
    end
  end

  // Slot updates. A slot whose last R beat or B has been handed to the output
  // register releases the transactions of its ID that wait behind it, but it
  // stays counted as outstanding until the master takes that beat.
  logic     b_slot_valid_q;
  io_slot_t b_slot_q;
  logic     r_slot_valid_q;
  io_slot_t r_slot_q;
  logic     b_taken;
  logic     r_last_taken;

  assign b_taken = b_valid_o && b_ready_i;
  assign r_last_taken = r_valid_o && r_ready_i && r_o.last;

  always_comb begin
    freeing = '0;
    if (read_done) begin
      freeing[read_done_slot] = 1'b1;
    end
    if (b_load) begin
      freeing = freeing | write_grant;
    end
    released = '0;
    if (b_taken && b_slot_valid_q) begin
      released[b_slot_q] = 1'b1;
    end
    if (r_last_taken && r_slot_valid_q) begin
      released[r_slot_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_slot_valid_q <= 1'b0;
      b_slot_q <= '0;
      r_slot_valid_q <= 1'b0;
      r_slot_q <= '0;
    end else begin
      if (b_load) begin
        b_slot_valid_q <= 1'b1;
        b_slot_q <= write_pick;
      end else if (b_taken) begin
        b_slot_valid_q <= 1'b0;
      end
      if (read_done) begin
        r_slot_valid_q <= 1'b1;
        r_slot_q <= read_done_slot;
      end else if (r_last_taken) begin
        r_slot_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {IoSlots{SlotFree}};
      slot_q  <= '0;
      wait_q  <= '0;
    end else begin
      for (int s = 0; s < IoSlots; s++) begin
        wait_q[s] <= wait_q[s] & ~freeing;
        if (freeing[s]) begin
          state_q[s] <= SlotRetiring;
        end
        if (released[s]) begin
          state_q[s] <= SlotFree;
        end
      end

      if (aw_take) begin
        state_q[aw_slot] <= SlotData;
        wait_q[aw_slot] <= aw_older;
        slot_q[aw_slot] <= '{
            write: 1'b1,
            id: aw_i.id,
            line: aw_i.addr[AddrWidth-1:LineOffsetWidth],
            burst: aw_burst,
            snoop: snoopable(aw_i.user, aw_i.cache),
            has_read_buffer: 1'b0,
            read_buffer: '0,
            write_buffer: '0,
            resp: aw_fault ? AxiRespSlvErr : AxiRespOkay
        };
      end

      if (ar_take) begin
        state_q[ar_slot] <= ar_fault ? SlotDone : SlotQueued;
        wait_q[ar_slot] <= ar_older;
        slot_q[ar_slot] <= '{
            write: 1'b0,
            id: ar_i.id,
            line: ar_i.addr[AddrWidth-1:LineOffsetWidth],
            burst: ar_burst,
            snoop: snoopable(ar_i.user, ar_i.cache),
            has_read_buffer: 1'b0,
            read_buffer: '0,
            write_buffer: '0,
            resp: ar_fault ? AxiRespSlvErr : AxiRespOkay
        };
      end

      if (wdata_done) begin
        state_q[wdata_done_slot] <= wdata_done_fault ? SlotDone : SlotQueued;
        slot_q[wdata_done_slot].write_buffer <= wdata_done_buffer;
      end

      if (take_read || take_write) begin
        state_q[take_slot] <= SlotOffered;
      end
      if (take_read) begin
        slot_q[take_slot].has_read_buffer <= 1'b1;
        slot_q[take_slot].read_buffer <= read_buffer_alloc;
      end

      if (adm_pop_i) begin
        state_q[offer_slot_q] <= SlotAdmitted;
      end

      if (port_rsp_valid_i) begin
        state_q[rsp_slot] <= SlotDone;
        slot_q[rsp_slot].resp <= axi_resp_of(port_rsp_i.err);
      end

      if (port_dat_valid_i && (port_dat_i.err != ErrOkay)) begin
        slot_q[dat_slot].resp <= axi_resp_of(port_dat_i.err);
      end
      if (dat_last) begin
        state_q[dat_slot] <= SlotDone;
      end

      for (int s = 0; s < IoSlots; s++) begin
        if (read_start && read_grant[s]) begin
          state_q[s] <= SlotSending;
        end
      end
    end
  end

  // Checks
  `SLH_ASSERT(released_slot_retiring, (released & ~retiring) == '0)
  `SLH_ASSERT(b_slot_tracked, b_valid_o |-> b_slot_valid_q)
  `SLH_ASSERT(r_last_slot_tracked, r_valid_o && r_o.last |-> r_slot_valid_q)

  logic        [TagPadWidth-1:0] rsp_tag_pad;
  logic        [TagPadWidth-1:0] dat_tag_pad;
  logic                          line_clash;
  logic                          wait_on_free;
  logic                          done_waiting;
  slot_count_t                   queued_slots;
  logic                          unused_state;

  // Cache states in responses mean nothing to an IO requester
  assign unused_state = ^{port_rsp_i.state, port_dat_i.state};

  assign rsp_tag_pad  = port_rsp_i.txn_id[TxnIdWidth-1:IoSlotWidth];
  assign dat_tag_pad  = port_dat_i.txn_id[TxnIdWidth-1:IoSlotWidth];

  always_comb begin
    line_clash   = 1'b0;
    wait_on_free = 1'b0;
    done_waiting = 1'b0;
    queued_slots = '0;
    for (int s = 0; s < IoSlots; s++) begin
      for (int t = s + 1; t < IoSlots; t++) begin
        if (in_flight[s] && in_flight[t] && (slot_q[s].line == slot_q[t].line)) begin
          line_clash = 1'b1;
        end
      end
      if ((wait_q[s] & free_mask) != '0) begin
        wait_on_free = 1'b1;
      end
      queued_slots = queued_slots + slot_count_t'(state_q[s] == SlotQueued);
      if ((state_q[s] == SlotDone) && (wait_q[s] != '0)) begin
        done_waiting = 1'b1;
      end
    end
  end

  `SLH_ASSERT_INIT(requester_is_io_port, (Requester >= first_io_requester(Build
                   )) && (Requester < first_io_requester(Build) + num_io_ports(Build)))
  `SLH_ASSERT_INIT(slot_fits_tag, IoSlotWidth <= TxnIdWidth)
  `SLH_ASSERT(aw_held, aw_valid_i && !aw_ready_o |=> aw_valid_i && $stable(aw_i))
  `SLH_ASSERT(w_held, w_valid_i && !w_ready_o |=> w_valid_i && $stable(w_i))
  `SLH_ASSERT(ar_held, ar_valid_i && !ar_ready_o |=> ar_valid_i && $stable(ar_i))
  `SLH_ASSERT(b_held, b_valid_o && !b_ready_i |=> b_valid_o && $stable(b_o))
  `SLH_ASSERT(r_held, r_valid_o && !r_ready_i |=> r_valid_o && $stable(r_o))
  `SLH_ASSERT(nothing_before_init, !init_done_i |-> !aw_ready_o && !w_ready_o && !ar_ready_o)
  `SLH_ASSERT(distinct_slots, aw_take && ar_take |-> aw_slot != ar_slot)
  `SLH_ASSERT(
      queues_have_room,
      (!(ar_take && !ar_fault) || read_queue_ready) && (!(wdata_done && !wdata_done_fault) || write_queue_ready))
  `SLH_ASSERT(data_done_from_data_state, wdata_done |-> state_q[wdata_done_slot] == SlotData)
  `SLH_ASSERT(offer_held, adm_valid_o && !adm_pop_i |=> adm_valid_o && $stable(adm_req_o))
  `SLH_ASSERT(pop_only_offered, adm_pop_i |-> adm_valid_o)
  `SLH_ASSERT(offer_state, adm_valid_o |-> state_q[offer_slot_q] == SlotOffered)
  `SLH_ASSERT(one_piece_per_line, !line_clash)
  `SLH_ASSERT(queued_in_queues, 32'(read_queue_count) + 32'(write_queue_count) == 32'(queued_slots))
  `SLH_ASSERT(rsp_for_admitted,
              port_rsp_valid_i |-> (rsp_tag_pad == '0) && (state_q[rsp_slot] == SlotAdmitted))
  `SLH_ASSERT(
      dat_for_admitted_read,
      port_dat_valid_i |-> (dat_tag_pad == '0) && (state_q[dat_slot] == SlotAdmitted) && !slot_q[dat_slot].write)
  `SLH_ASSERT(one_answer_per_cycle, !(port_rsp_valid_i && dat_last && (rsp_slot == dat_slot)))
  `SLH_ASSERT(
      read_has_buffer,
      read_start |-> slot_q[read_pick].has_read_buffer || (slot_q[read_pick].resp != AxiRespOkay))
  `SLH_ASSERT(wait_only_on_busy, !wait_on_free)
  `SLH_ASSERT_KNOWN(aw_valid_known, aw_valid_i)
  `SLH_ASSERT_KNOWN(ar_valid_known, ar_valid_i)
  `SLH_ASSERT_KNOWN(b_ready_known, b_ready_i)
  `SLH_ASSERT_KNOWN(pop_known, adm_pop_i)
  `SLH_ASSERT_KNOWN(rsp_valid_known, port_rsp_valid_i)
  `SLH_ASSERT_KNOWN(dat_valid_known, port_dat_valid_i)
  `SLH_COVER(all_slots_busy, free_mask == '0)
  `SLH_COVER(line_held_back, read_queue_valid && read_line_busy)
  `SLH_COVER(same_id_waits, done_waiting)

endmodule
