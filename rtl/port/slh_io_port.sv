// AXI4 IO-coherent slave port
//
// Every accepted AW or AR takes one of 16 slots until its B or last R beat.
// Bursts are cut into line pieces, reads by the splitter and writes as their
// beats arrive, and the bursts take turns to send one piece each to the
// tracker. Writes are answered after their last piece and reads send pieces
// on R as they come back, in AXI order within an ID.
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

  localparam int unsigned Pieces = io_pieces(Build);
  localparam int unsigned PieceWidth = (Pieces > 1) ? $clog2(Pieces) : 1;
  localparam int unsigned PendingWidth = $clog2(Pieces + 1);
  localparam int unsigned ReadBufferWidth = (IoReadBuffers > 1) ? $clog2(IoReadBuffers) : 1;
  localparam int unsigned WriteBufferWidth = (IoWriteBuffers > 1) ? $clog2(IoWriteBuffers) : 1;

  typedef logic [ReadBufferWidth-1:0] read_buffer_t;
  typedef logic [WriteBufferWidth-1:0] write_buffer_t;
  typedef logic [IoWriteBuffers-1:0] write_mask_t;
  typedef io_slot_t [IoWriteBuffers-1:0] write_slots_t;
  typedef logic [PieceWidth-1:0] piece_t;
  typedef logic [PendingWidth-1:0] pending_t;
  typedef logic [IoSlots-1:0] slot_mask_t;

  typedef enum logic [1:0] {
    SlotFree     = 2'd0,
    SlotBusy     = 2'd1,
    SlotDone     = 2'd2,
    SlotRetiring = 2'd3
  } slot_state_e;

  // The burst offset of a read moves on with every piece sent on R
  typedef struct packed {
    logic                  write;
    logic [AxiIdWidth-1:0] id;
    page_addr_t            page;
    io_burst_t             burst;
    logic [7:0]            count;
    logic                  snoop;
    logic                  fault;
    axi_resp_e             resp;
    logic                  last_taken;
    pending_t              pending;
  } slot_t;

  // Slot table
  slot_state_e [IoSlots-1:0] state_q;
  slot_t       [IoSlots-1:0] slot_q;
  slot_mask_t  [IoSlots-1:0] wait_q;
  slot_mask_t                free_mask;
  slot_mask_t                retiring;
  slot_mask_t                freeing;
  slot_mask_t                released;

  always_comb begin
    for (int s = 0; s < IoSlots; s++) begin
      free_mask[s] = state_q[s] == SlotFree;
      retiring[s]  = state_q[s] == SlotRetiring;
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

  assign aw_burst = burst_of(aw_i.addr[PageOffsetWidth-1:0], aw_i.len, aw_i.size, aw_i.burst);
  assign ar_burst = burst_of(ar_i.addr[PageOffsetWidth-1:0], ar_i.len, ar_i.size, ar_i.burst);
  assign aw_fault = !burst_legal(aw_burst);
  assign ar_fault = !burst_legal(ar_burst);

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
  logic          w_ready;
  logic          fault_done;
  io_slot_t      fault_slot;
  logic          write_valid;
  io_slot_t      write_slot;
  line_in_page_t write_line_in_page;
  write_buffer_t write_buffer;
  line_strb_t    write_strb;
  logic          write_last;
  logic          take_write;
  piece_t        take_piece;
  logic          write_done;
  io_slot_t      write_done_slot;
  piece_t        write_done_piece;
  axi_resp_e     write_done_resp;
  write_mask_t   write_complete;
  write_slots_t  write_complete_slot;

  slh_io_wdata #(
      .WriteBuffers(IoWriteBuffers),
      .PieceWidth  (PieceWidth)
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
      .fault_done_o   (fault_done),
      .fault_slot_o   (fault_slot),
      .piece_valid_o  (write_valid),
      .piece_slot_o   (write_slot),
      .piece_line_o   (write_line_in_page),
      .piece_buffer_o (write_buffer),
      .piece_strb_o   (write_strb),
      .piece_last_o   (write_last),
      .piece_take_i   (take_write),
      .piece_take_id_i(take_piece),
      .complete_o     (write_complete),
      .complete_slot_o(write_complete_slot),
      .buf_read_i     (buf_read_i),
      .buf_index_i    (buf_index_i),
      .buf_data_o     (buf_data_o),
      .buf_strb_o     (buf_strb_o),
      .release_valid_i(write_done),
      .release_piece_i(write_done_piece)
  );

  assign w_ready_o = init_done_i && w_ready;
  assign buf_superseded_o = 1'b0;

  // Read pieces and turns
  io_slot_t   split_start;
  io_slot_t   pick_slot;
  logic       pick_valid;
  logic       pick_write;
  logic       read_valid;
  line_addr_t read_line;
  logic       read_snoop;
  logic       take_read;

  slh_io_split #(
      .WriteBufferWidth(WriteBufferWidth)
  ) u_split (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .push_i               (ar_take && !ar_fault),
      .push_slot_i          (ar_slot),
      .start_slot_o         (split_start),
      .start_burst_i        (slot_q[split_start].burst),
      .older_i              (wait_q),
      .write_valid_i        (write_valid),
      .write_slot_i         (write_slot),
      .write_buffer_i       (write_buffer),
      .write_complete_i     (write_complete),
      .write_complete_slot_i(write_complete_slot),
      .pick_slot_o          (pick_slot),
      .pick_page_i          (slot_q[pick_slot].page),
      .pick_shape_i         (slot_q[pick_slot].burst.shape),
      .pick_snoop_i         (slot_q[pick_slot].snoop),
      .pick_valid_o         (pick_valid),
      .pick_write_o         (pick_write),
      .read_line_o          (read_line),
      .read_snoop_o         (read_snoop),
      .take_i               (take_read || take_write)
  );

  assign read_valid = pick_valid && !pick_write;

  // Offer
  logic         read_buffer_available;
  read_buffer_t read_buffer_alloc;
  logic         fill_valid;
  read_buffer_t fill_buffer;
  beat_index_t  fill_beat;
  beat_t        fill_data;
  logic         fill_last;
  logic         read_fail;
  read_buffer_t read_fail_buffer;
  axi_resp_e    read_fail_resp;

  slh_io_offer #(
      .Pieces          (Pieces),
      .ReadBufferWidth (ReadBufferWidth),
      .WriteBufferWidth(WriteBufferWidth)
  ) u_offer (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .read_valid_i           (read_valid),
      .read_slot_i            (pick_slot),
      .read_line_i            (read_line),
      .read_snoop_i           (read_snoop),
      .read_buffer_available_i(read_buffer_available),
      .read_buffer_i          (read_buffer_alloc),
      .write_valid_i          (pick_valid && pick_write),
      .write_slot_i           (write_slot),
      .write_line_i           ({slot_q[write_slot].page, write_line_in_page}),
      .write_snoop_i          (slot_q[write_slot].snoop),
      .write_buffer_i         (write_buffer),
      .write_strb_i           (write_strb),
      .take_read_o            (take_read),
      .take_write_o           (take_write),
      .take_piece_o           (take_piece),
      .adm_valid_o            (adm_valid_o),
      .adm_req_o              (adm_req_o),
      .adm_pop_i              (adm_pop_i),
      .port_rsp_valid_i       (port_rsp_valid_i),
      .port_rsp_i             (port_rsp_i),
      .port_dat_valid_i       (port_dat_valid_i),
      .port_dat_i             (port_dat_i),
      .write_done_o           (write_done),
      .write_done_slot_o      (write_done_slot),
      .write_done_piece_o     (write_done_piece),
      .write_done_resp_o      (write_done_resp),
      .fill_valid_o           (fill_valid),
      .fill_buffer_o          (fill_buffer),
      .fill_beat_o            (fill_beat),
      .fill_data_o            (fill_data),
      .fill_last_o            (fill_last),
      .read_fail_o            (read_fail),
      .read_fail_buffer_o     (read_fail_buffer),
      .read_fail_resp_o       (read_fail_resp)
  );

  // Read data
  slot_mask_t         head_ready;
  slot_mask_t         read_ready;
  slot_mask_t         read_grant;
  io_slot_t           read_pick;
  logic               read_pick_valid;
  logic               read_start_ready;
  logic               read_start;
  logic               piece_sent;
  io_slot_t           piece_sent_slot;
  page_offset_t       piece_sent_offset;
  logic         [7:0] piece_sent_count;
  logic               read_done;
  io_slot_t           read_done_slot;

  always_comb begin
    for (int s = 0; s < IoSlots; s++) begin
      read_ready[s] = (state_q[s] == SlotBusy) && !slot_q[s].write && (wait_q[s] == '0) &&
          (slot_q[s].fault || head_ready[s]);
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
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_i            (take_read),
      .alloc_slot_i       (pick_slot),
      .available_o        (read_buffer_available),
      .alloc_index_o      (read_buffer_alloc),
      .fill_valid_i       (fill_valid),
      .fill_buffer_i      (fill_buffer),
      .fill_beat_i        (fill_beat),
      .fill_data_i        (fill_data),
      .fill_last_i        (fill_last),
      .fail_valid_i       (read_fail),
      .fail_buffer_i      (read_fail_buffer),
      .fail_resp_i        (read_fail_resp),
      .head_ready_o       (head_ready),
      .start_valid_i      (read_pick_valid),
      .start_ready_o      (read_start_ready),
      .start_slot_i       (read_pick),
      .start_id_i         (slot_q[read_pick].id),
      .start_shape_i      (slot_q[read_pick].burst.shape),
      .start_offset_i     (slot_q[read_pick].burst.offset),
      .start_count_i      (slot_q[read_pick].count),
      .start_fault_i      (slot_q[read_pick].fault),
      .piece_done_o       (piece_sent),
      .piece_done_slot_o  (piece_sent_slot),
      .piece_done_offset_o(piece_sent_offset),
      .piece_done_count_o (piece_sent_count),
      .burst_done_o       (read_done),
      .burst_done_slot_o  (read_done_slot),
      .r_valid_o          (r_valid_o),
      .r_ready_i          (r_ready_i),
      .r_o                (r_o)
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

  // Write pieces in flight per slot. A write is answered when the response
  // of its last piece in flight arrives after its last piece was taken.
  pending_t   [IoSlots-1:0] pending_next;
  slot_mask_t               write_finished;

  always_comb begin
    for (int s = 0; s < IoSlots; s++) begin
      pending_next[s] = slot_q[s].pending;
      if (take_write && (write_slot == io_slot_t'(s))) begin
        pending_next[s] = pending_next[s] + pending_t'(1);
      end
      if (write_done && (write_done_slot == io_slot_t'(s))) begin
        pending_next[s] = pending_next[s] - pending_t'(1);
      end
      write_finished[s] = write_done && (write_done_slot == io_slot_t'(s)) &&
          slot_q[s].last_taken && (pending_next[s] == '0);
    end
  end

  // Slot updates. A slot whose last R beat or B has been handed to the output
  // register releases the bursts of its ID that wait behind it, but it stays
  // counted as outstanding until the master takes that beat.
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
        slot_q[s].pending <= pending_next[s];
        if (write_finished[s]) begin
          state_q[s] <= SlotDone;
        end
        if (freeing[s]) begin
          state_q[s] <= SlotRetiring;
        end
        if (released[s]) begin
          state_q[s] <= SlotFree;
        end
      end

      if (aw_take) begin
        state_q[aw_slot] <= SlotBusy;
        wait_q[aw_slot] <= aw_older;
        slot_q[aw_slot] <= '{
            write: 1'b1,
            id: aw_i.id,
            page: aw_i.addr[AddrWidth-1:PageOffsetWidth],
            burst: aw_burst,
            count: '0,
            snoop: snoopable(aw_i.user, aw_i.cache),
            fault: aw_fault,
            resp: aw_fault ? AxiRespSlvErr : AxiRespOkay,
            last_taken: 1'b0,
            pending: '0
        };
      end

      if (ar_take) begin
        state_q[ar_slot] <= SlotBusy;
        wait_q[ar_slot] <= ar_older;
        slot_q[ar_slot] <= '{
            write: 1'b0,
            id: ar_i.id,
            page: ar_i.addr[AddrWidth-1:PageOffsetWidth],
            burst: ar_burst,
            count: '0,
            snoop: snoopable(ar_i.user, ar_i.cache),
            fault: ar_fault,
            resp: ar_fault ? AxiRespSlvErr : AxiRespOkay,
            last_taken: 1'b0,
            pending: '0
        };
      end

      if (fault_done) begin
        state_q[fault_slot] <= SlotDone;
      end

      if (take_write && write_last) begin
        slot_q[write_slot].last_taken <= 1'b1;
      end

      if (write_done) begin
        slot_q[write_done_slot].resp <= worse_resp(slot_q[write_done_slot].resp, write_done_resp);
      end

      if (piece_sent) begin
        slot_q[piece_sent_slot].burst.offset <= piece_sent_offset;
        slot_q[piece_sent_slot].count <= piece_sent_count;
      end
    end
  end

  // Checks
`ifdef SLH_ASSERTS_ON
  logic wait_on_free;
  logic done_waiting;
  logic refused_read_waiting;
  logic pending_overflow;

  // Only writes pass through SlotDone. A read goes from SlotBusy to
  // SlotRetiring with its last beat, so a refused read waits in SlotBusy.
  always_comb begin
    wait_on_free         = 1'b0;
    done_waiting         = 1'b0;
    refused_read_waiting = 1'b0;
    pending_overflow     = 1'b0;
    for (int s = 0; s < IoSlots; s++) begin
      if ((wait_q[s] & free_mask) != '0) begin
        wait_on_free = 1'b1;
      end
      if ((state_q[s] == SlotDone) && (wait_q[s] != '0)) begin
        done_waiting = 1'b1;
      end
      if ((state_q[s] == SlotBusy) && !slot_q[s].write && slot_q[s].fault && (wait_q[s] != '0)) begin
        refused_read_waiting = 1'b1;
      end
      if (32'(slot_q[s].pending) > Pieces) begin
        pending_overflow = 1'b1;
      end
    end
  end

`endif

  `SLH_ASSERT_INIT(requester_is_io_port, (Requester >= first_io_requester(Build
                   )) && (Requester < first_io_requester(Build) + num_io_ports(Build)))
  `SLH_ASSERT_INIT(pieces_fit_tag, PieceWidth <= TxnIdWidth)
  `SLH_ASSERT(aw_held, aw_valid_i && !aw_ready_o |=> aw_valid_i && $stable(aw_i))
  `SLH_ASSERT(w_held, w_valid_i && !w_ready_o |=> w_valid_i && $stable(w_i))
  `SLH_ASSERT(ar_held, ar_valid_i && !ar_ready_o |=> ar_valid_i && $stable(ar_i))
  `SLH_ASSERT(b_held, b_valid_o && !b_ready_i |=> b_valid_o && $stable(b_o))
  `SLH_ASSERT(r_held, r_valid_o && !r_ready_i |=> r_valid_o && $stable(r_o))
  `SLH_ASSERT(nothing_before_init, !init_done_i |-> !aw_ready_o && !w_ready_o && !ar_ready_o)
  `SLH_ASSERT(distinct_slots, aw_take && ar_take |-> aw_slot != ar_slot)
  `SLH_ASSERT(
      write_done_for_busy_write,
      write_done |-> (state_q[write_done_slot] == SlotBusy) && slot_q[write_done_slot].write && (slot_q[write_done_slot].pending != '0))
  `SLH_ASSERT(
      write_take_for_busy_write,
      take_write |-> (state_q[write_slot] == SlotBusy) && slot_q[write_slot].write && !slot_q[write_slot].last_taken)
  `SLH_ASSERT(fault_done_for_refused_write,
              fault_done |-> (state_q[fault_slot] == SlotBusy) && slot_q[fault_slot].fault)
  `SLH_ASSERT(read_take_for_busy_read,
              take_read |-> (state_q[pick_slot] == SlotBusy) && !slot_q[pick_slot].write)
  `SLH_ASSERT(
      start_for_busy_read,
      read_start |-> read_grant[read_pick] && (state_q[read_pick] == SlotBusy) && !slot_q[read_pick].write)
  `SLH_ASSERT(pending_in_range, !pending_overflow)
  `SLH_ASSERT(wait_only_on_busy, !wait_on_free)
  `SLH_ASSERT_KNOWN(aw_valid_known, aw_valid_i)
  `SLH_ASSERT_KNOWN(ar_valid_known, ar_valid_i)
  `SLH_ASSERT_KNOWN(b_ready_known, b_ready_i)
  `SLH_COVER(all_slots_busy, free_mask == '0)
  `SLH_COVER(same_id_waits, done_waiting)
  `SLH_COVER(refused_read_waits, refused_read_waiting)
  `SLH_COVER(refused_read, ar_take && ar_fault)
  `SLH_COVER(refused_write, aw_take && aw_fault)
  `SLH_COVER(pieces_of_one_write_in_flight, write_done && (slot_q[write_done_slot].pending > 1))

endmodule
