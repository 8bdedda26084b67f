// Latency terms of one tracker entry, checked against their specified figures
//
// We count the cycles of each term of the latency bound as the entry lives
// through it and assert the figure of the entry's class when the term ends. A
// term counts from the first cycle in which the entry is released and the SLC
// writes of the entries ahead are taken, and again after the lookup sends the
// entry back behind a back-invalidation, which is a term of its own. The
// whole latency of the transaction is checked too, against the bound for the
// chain it found ahead of it.
// Terms that rest on a contract (snoop, DRAM read in time and without error,
// room in the write queue) are not checked for a transaction that saw that
// contract broken. A missing CompAck is no exception, because its timer ends
// the hold in the cycle an in-time CompAck would. Only simulation builds
// count.
`include "slh_assert.svh"

module slh_tracker_entry_terms
  import slh_pkg::*;
  import slh_tracker_pkg::*;
#(
    parameter build_e Build = BuildHn
) (
    input logic clk_i,
    input logic rst_ni,

    input logic            [7:0] snoop_timeout_i,
    input logic            [7:0] compack_timeout_i,
    input requester_mask_t       urgent_hosts_i,
    input tc_entries_t           tc_entries_i,

    // Admission and the record
    input logic       adm_valid_i,
    input requester_t requester_i,
    input op_e        op_i,
    input logic       urgent_i,

    // Own line
    input logic released_i,
    input logic clear_i,
    input logic own_claim_i,
    input logic last_response_i,

    // Back-invalidation
    input logic bi_claim_i,
    input logic bi_released_i,
    input logic bi_urgent_i,
    input logic bi_inherit_i,
    input logic bi_done_i,
    input logic bi_late_i,

    // Broken contracts
    input logic snoop_late_i,
    input logic dram_error_i,
    input logic dram_late_i,
    input logic queue_late_i,
    input logic compack_miss_i,

    // Whole transaction: what it found ahead at admission, a later
    // back-invalidation ahead, and a broken contract anywhere in the tracker
    input  seen_t seen_i,
    input  logic  restart_i,
    input  logic  contract_broken_i,
    output logic  broken_o
);

`ifdef SLH_ASSERTS_ON
  typedef term_t count_t;

  // Figures of the current contracts and of the entry's class
  term_limits_t limits;
  class_terms_t own;
  count_t       limit_s;
  count_t       limit_h;
  count_t       limit_hm;
  count_t       limit_b;
  logic         bi_urgent_q;

  assign limits = term_limits(
      Build, requester_i, snoop_timeout_i, compack_timeout_i, urgent_hosts_i, tc_entries_i
  );
  assign own = urgent_i ? limits.urgent : limits.relaxed;
  assign limit_s = takes_buffer(op_i) ? own.service_write : own.service;
  assign limit_h = own.hold;
  assign limit_hm = own.maint_hold;
  assign limit_b = bi_urgent_q ? limits.urgent_back_inval : limits.relaxed_back_inval;

  // Own line: from the start to the last response beat and to the end of the
  // claim. The start is the first cycle with the entries ahead handed over and
  // their SLC writes taken. Successors are released earlier, but each wait of
  // the own term then starts no later than it did from the old release, so the
  // terms and their sum along a chain keep their figures.
  logic   release_start;
  logic   started_q;
  logic   service_open_q;
  logic   hold_open_q;
  logic   broken_q;
  count_t service_q;
  count_t hold_q;
  logic   maintenance;

  assign release_start = own_claim_i && released_i && clear_i && !started_q;
  assign maintenance   = 32'(requester_i) == MaintRequester;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      service_open_q <= 1'b0;
      hold_open_q <= 1'b0;
      broken_q <= 1'b0;
      service_q <= '0;
      hold_q <= '0;
    end else begin
      // Sent back by the lookup, the entry is no longer released
      if (adm_valid_i || !released_i) begin
        started_q <= 1'b0;
      end else if (release_start) begin
        started_q <= 1'b1;
      end
      if (adm_valid_i) begin
        broken_q <= 1'b0;
        service_open_q <= 1'b0;
        hold_open_q <= 1'b0;
      end
      if (snoop_late_i || dram_error_i || dram_late_i || queue_late_i) begin
        broken_q <= 1'b1;
      end
      if (release_start) begin
        service_open_q <= 1'b1;
        hold_open_q <= 1'b1;
        service_q <= '0;
        hold_q <= '0;
      end else begin
        if (service_open_q) begin
          service_q <= service_q + 1'b1;
        end
        if (hold_open_q) begin
          hold_q <= hold_q + 1'b1;
        end
      end
      if (last_response_i) begin
        service_open_q <= 1'b0;
      end
      if (hold_open_q && !own_claim_i) begin
        hold_open_q <= 1'b0;
      end
    end
  end

  // Back-invalidation: from its release to the end of its claim. It counts
  // again from the cycle it takes the class and age of a waiter, because the
  // waiter's own wait starts no earlier.
  logic   bi_open_q;
  logic   bi_broken_q;
  count_t bi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_urgent_q <= 1'b0;
    end else if (bi_claim_i) begin
      bi_urgent_q <= bi_urgent_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_open_q <= 1'b0;
      bi_broken_q <= 1'b0;
      bi_q <= '0;
    end else begin
      if (bi_claim_i && bi_released_i && !bi_open_q) begin
        bi_open_q <= 1'b1;
        bi_broken_q <= 1'b0;
        bi_q <= '0;
      end else if (bi_open_q && bi_inherit_i) begin
        bi_q <= '0;
      end else if (bi_open_q) begin
        bi_q <= bi_q + 1'b1;
      end
      if ((bi_done_i && bi_late_i) || queue_late_i) begin
        bi_broken_q <= 1'b1;
      end
      if (bi_open_q && !bi_claim_i) begin
        bi_open_q <= 1'b0;
      end
    end
  end

  // A clean to physical storage answers after its DRAM write response, which
  // adds its own term Wp
  logic service_checked;
  logic persist_checked;
  logic hold_checked;

  assign service_checked = service_open_q && !broken_q && !maintenance && (op_i != OpCleanPhysical);
  assign persist_checked = service_open_q && !broken_q && !maintenance && (op_i == OpCleanPhysical);
  assign hold_checked = hold_open_q && !broken_q;

  `SLH_ASSERT(TermS, service_checked && last_response_i |-> service_q + 1 <= limit_s)
  `SLH_ASSERT(
      TermSWp,
      persist_checked && last_response_i |-> service_q + 1 <= limit_s + count_t'(MemPersistWaitCycles))
  // A successor on the line is released in the first cycle without the
  // claim, so the hold terms run to that cycle
  `SLH_ASSERT(TermH, hold_checked && !maintenance && !own_claim_i |-> hold_q + 1 <= limit_h)
  `SLH_ASSERT(TermHm, hold_checked && maintenance && !own_claim_i |-> hold_q + 1 <= limit_hm)
  `SLH_ASSERT(TermB, bi_open_q && !bi_broken_q && !bi_claim_i |-> bi_q + 1 <= limit_b)

  // Whole transaction, from the first cycle of its slot to its last response
  // beat, against the bound for the chain it saw. A later back-invalidation
  // that sends the entry back is added, and a contract broken by any entry
  // while we are in flight excuses the check, because a predecessor's broken
  // contract can stretch its hold.
  logic   broken_now;
  logic   contract_broken_q;
  seen_t  seen_q;
  logic   whole_open_q;
  logic   whole_broken_q;
  count_t whole_q;
  count_t whole_limit;

  // A broken contract marks the entry until its next admission, so that the
  // entries behind it are excused for as long as it can still hold them
  assign broken_now = snoop_late_i || dram_error_i || dram_late_i || queue_late_i ||
      (bi_done_i && bi_late_i);
  assign broken_o = broken_now || contract_broken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      contract_broken_q <= 1'b0;
    end else if (adm_valid_i) begin
      contract_broken_q <= 1'b0;
    end else if (broken_now) begin
      contract_broken_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      whole_open_q <= 1'b0;
      whole_broken_q <= 1'b0;
      whole_q <= '0;
    end else begin
      if (adm_valid_i) begin
        seen_q <= seen_i;
        whole_open_q <= 1'b1;
        whole_broken_q <= 1'b0;
        whole_q <= '0;
      end else begin
        if (restart_i) begin
          seen_q.back_inval <= 1'b1;
        end
        if (whole_open_q && (whole_q != '1)) begin
          whole_q <= whole_q + 1'b1;
        end
        if (contract_broken_i) begin
          whole_broken_q <= 1'b1;
        end
        if (last_response_i) begin
          whole_open_q <= 1'b0;
        end
      end
    end
  end

  logic write_data;

  assign write_data = takes_buffer(op_i);
  assign whole_limit = transaction_bound(
      Build,
      requester_i,
      urgent_i,
      write_data,
      snoop_timeout_i,
      compack_timeout_i,
      urgent_hosts_i,
      tc_entries_i,
      seen_q
  ) + ((op_i == OpCleanPhysical) ? count_t'(MemPersistWaitCycles) : '0);

  // The admission reached the tracker one cycle after the slot started
  `SLH_ASSERT(
      TermWhole,
      whole_open_q && !whole_broken_q && !contract_broken_i && last_response_i |-> whole_q + count_t'(AdmissionCycles) <= whole_limit)
  `SLH_COVER(TermWholeEnds, whole_open_q && !whole_broken_q && last_response_i)
  `SLH_COVER(TermWholeBackInval, whole_open_q && seen_q.back_inval && last_response_i)
  `SLH_COVER(TermSWpEnds, persist_checked && last_response_i)
  `SLH_COVER(TermSEnds, service_checked && last_response_i)
  `SLH_COVER(TermBEnds, bi_open_q && !bi_claim_i)
`else
  assign broken_o = 1'b0;
`endif

  // Ports that only the checks read
  logic unused_inputs;

  assign unused_inputs = ^{
    snoop_timeout_i,
    compack_timeout_i,
    urgent_hosts_i,
    tc_entries_i,
    adm_valid_i,
    requester_i,
    op_i,
    urgent_i,
    released_i,
    clear_i,
    own_claim_i,
    last_response_i,
    bi_claim_i,
    bi_released_i,
    bi_urgent_i,
    bi_inherit_i,
    bi_done_i,
    bi_late_i,
    snoop_late_i,
    dram_error_i,
    dram_late_i,
    queue_late_i,
    compack_miss_i,
    seen_i,
    restart_i,
    contract_broken_i
  };

endmodule
