// SLC data banks and victim buffer
//
// The data arrays hold whole 64-byte lines, one row per set and way, split into
// two banks on the low set bit. Every access reads or writes a full line with
// byte enables, so a partial write needs no read-modify-write. Read data is
// registered once after the macro and returned two cycles after the request. A
// read for a dirty victim lands in the victim buffer instead, which drains into
// the memory write queue and shows its lines to the memory port so that a read
// of an evicted line is held until the line has reached the write queue.
module slh_slc_data
  import slh_pkg::*;
#(
    parameter int unsigned SlcKib = 128,
    parameter int unsigned VictimDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Accesses from the tracker
    input  logic          req_valid_i,
    input  slc_data_req_t req_i,
    output logic          req_ready_o,

    // Line read for an entry
    output logic          rsp_valid_o,
    output slc_data_rsp_t rsp_o,

    // Victim buffer toward the memory write queue
    output logic       victim_valid_o,
    output mem_write_t victim_o,
    input  logic       victim_ready_i,

    // Lines on their way out, for the memory port's read compare
    output logic       [VictimDepth+1:0] victim_line_valid_o,
    output line_addr_t [VictimDepth+1:0] victim_line_o
);

  `include "slh_assert.svh"

  localparam int unsigned Sets = slc_sets(SlcKib);
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned BankSets = Sets / SlcBanks;
  localparam int unsigned BankRows = BankSets * SlcWays;
  localparam int unsigned BankRowWidth = $clog2(BankRows);
  localparam int unsigned VictimIndexWidth = $clog2(VictimDepth);
  localparam int unsigned VictimCountWidth = $clog2(VictimDepth + 1);

  typedef logic [VictimIndexWidth-1:0] victim_index_t;
  typedef logic [VictimCountWidth-1:0] victim_count_t;

  // Request decode
  logic [SetWidth-1:0] set;
  logic bank;
  logic [BankRowWidth-1:0] row;
  logic is_write;
  logic to_victim;
  logic accept;
  line_t write_mask;

  assign set = req_i.line[SetWidth-1:0];
  assign bank = set[0];
  assign row = {set[SetWidth-1:1], req_i.way};
  assign is_write = req_i.access == SlcWrite;
  assign to_victim = req_i.access == SlcReadToVictim;
  assign accept = req_valid_i && req_ready_o;

  always_comb begin
    for (int b = 0; b < LineBytes; b++) begin
      write_mask[8*b+:8] = {8{req_i.strb[b]}};
    end
  end

  // Banks
  line_t [SlcBanks-1:0] bank_rdata;

  for (genvar b = 0; b < SlcBanks; b++) begin : gen_bank
    slh_ram_sp #(
        .DEPTH(BankRows),
        .WIDTH(LineWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (accept && (bank == 1'(b))),
        .we_i   (is_write),
        .addr_i (row),
        .wdata_i(req_i.data),
        .wmask_i(write_mask),
        .rdata_o(bank_rdata[b])
    );
  end

  // Read pipeline: macro cycle, then the output register
  logic read_valid_q;
  logic read_victim_q;
  logic read_bank_q;
  entry_t read_entry_q;
  line_addr_t read_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q  <= 1'b0;
      read_victim_q <= 1'b0;
      read_bank_q   <= 1'b0;
      read_entry_q  <= '0;
      read_line_q   <= '0;
    end else begin
      read_valid_q  <= accept && !is_write;
      read_victim_q <= to_victim;
      read_bank_q   <= bank;
      read_entry_q  <= req_i.entry;
      read_line_q   <= req_i.line;
    end
  end

  logic out_valid_q;
  logic out_victim_q;
  entry_t out_entry_q;
  line_addr_t out_line_q;
  line_t out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_victim_q <= 1'b0;
      out_entry_q  <= '0;
      out_line_q   <= '0;
    end else begin
      out_valid_q  <= read_valid_q;
      out_victim_q <= read_victim_q;
      out_entry_q  <= read_entry_q;
      out_line_q   <= read_line_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      out_data_q <= bank_rdata[read_bank_q];
    end
  end

  assign rsp_valid_o = out_valid_q && !out_victim_q;
  assign rsp_o.entry = out_entry_q;
  assign rsp_o.data  = out_data_q;

  // Victim buffer. Room is counted at the request, so a victim read never finds
  // the buffer full when its data arrives.
  logic [VictimDepth-1:0] slot_valid_q;
  line_addr_t [VictimDepth-1:0] slot_line_q;
  entry_t [VictimDepth-1:0] slot_entry_q;
  line_t [VictimDepth-1:0] slot_data_q;
  victim_index_t head_q;
  victim_index_t tail_q;
  victim_count_t reserved_q;
  logic victim_push;
  logic victim_pop;

  assign victim_push = out_valid_q && out_victim_q;
  assign victim_pop  = victim_valid_o && victim_ready_i;
  assign req_ready_o = !to_victim || (reserved_q != victim_count_t'(VictimDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_line_q <= '0;
      slot_entry_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      reserved_q <= '0;
    end else begin
      if (accept && to_victim && !victim_pop) begin
        reserved_q <= reserved_q + victim_count_t'(1);
      end else if (victim_pop && !(accept && to_victim)) begin
        reserved_q <= reserved_q - victim_count_t'(1);
      end
      if (victim_push) begin
        slot_valid_q[tail_q] <= 1'b1;
        slot_line_q[tail_q] <= out_line_q;
        slot_entry_q[tail_q] <= out_entry_q;
        tail_q <= tail_q + victim_index_t'(1);
      end
      if (victim_pop) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q <= head_q + victim_index_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (victim_push) begin
      slot_data_q[tail_q] <= out_data_q;
    end
  end

  assign victim_valid_o = slot_valid_q[head_q];
  assign victim_o.kind = MemWriteVictim;
  assign victim_o.entry = slot_entry_q[head_q];
  assign victim_o.line = slot_line_q[head_q];
  assign victim_o.data = slot_data_q[head_q];
  assign victim_o.strb = '1;

  // The two read stages count too, so a victim is visible from the cycle its
  // read is accepted until the memory port has queued it.
  assign victim_line_valid_o = {
    out_valid_q && out_victim_q, read_valid_q && read_victim_q, slot_valid_q
  };
  assign victim_line_o = {out_line_q, read_line_q, slot_line_q};

`ifdef SLH_ASSERTS_ON
  // A victim that never waits in the buffer frees its reservation three cycles
  // after its read, so the buffer can refuse a victim read only after some
  // victim waited for the write queue since the buffer was last empty
  logic victim_waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_waited_q <= 1'b0;
    end else if (victim_valid_o && !victim_ready_i) begin
      victim_waited_q <= 1'b1;
    end else if (reserved_q == '0) begin
      victim_waited_q <= 1'b0;
    end
  end

  `SLH_ASSERT(VictimReadTakenWhileDraining,
              req_valid_i && to_victim && !victim_waited_q |-> req_ready_o)
`endif

  // Checks
  `SLH_ASSERT_INIT(BanksSplitSets, (Sets % SlcBanks) == 0 && BankSets >= 1)
  `SLH_ASSERT_INIT(VictimDepthPowerOfTwo, (VictimDepth & (VictimDepth - 1)) == 0)
  `SLH_ASSERT(VictimPushHasRoom, victim_push |-> !slot_valid_q[tail_q])
  `SLH_ASSERT(VictimReserveBound, reserved_q <= victim_count_t'(VictimDepth))
  `SLH_ASSERT(VictimHeldStable, victim_valid_o && !victim_ready_i |=> victim_valid_o && $stable
                                (victim_o.line))
  `SLH_ASSERT_KNOWN(RequestKnown, req_valid_i)
  `SLH_ASSERT(RequestFieldsKnown, req_valid_i |-> !$isunknown({req_i.access, req_i.line, req_i.way}
                                                                 ))

endmodule
