// Response channels of the tracker toward the requester ports
//
// Each requester has a dataless response channel and a data channel, both
// always accepted. Time-critical entries of a requester go first and the
// oldest admission first within a class, with the best-effort turn of the
// class arbiter, and a data line keeps its port from the first beat to the
// last so lines never mix.
`include "slh_assert.svh"

module slh_tracker_reply
  import slh_pkg::*;
#(
    parameter build_e Build = BuildHn
) (
    input logic clk_i,
    input logic rst_ni,

    input  requester_t [NumEntries-1:0] requester_i,
    input  logic       [NumEntries-1:0] urgent_i,
    input  logic       [NumEntries-1:0] rsp_req_i,
    input  home_rsp_t  [NumEntries-1:0] rsp_i,
    output logic       [NumEntries-1:0] rsp_grant_o,
    input  logic       [NumEntries-1:0] dat_req_i,
    input  logic       [NumEntries-1:0] dat_first_i,
    input  home_dat_t  [NumEntries-1:0] dat_i,
    output logic       [NumEntries-1:0] dat_grant_o,

    // Admission order of the entries, [a][b] when a came first
    input entry_mask_t [NumEntries-1:0] older_i,

    output logic      [NumRequesters-1:0] port_rsp_valid_o,
    output home_rsp_t [NumRequesters-1:0] port_rsp_o,
    output logic      [NumRequesters-1:0] port_dat_valid_o,
    output home_dat_t [NumRequesters-1:0] port_dat_o
);

  localparam beat_index_t LastBeat = beat_index_t'(BeatsPerLine - 1);

  entry_mask_t [NumRequesters-1:0] rsp_grant;
  entry_mask_t [NumRequesters-1:0] dat_grant;
  logic        [NumRequesters-1:0] lock_q;
  entry_t      [NumRequesters-1:0] owner_q;
  entry_mask_t [   NumEntries-1:0] own_age;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      own_age[e] = '0;
      own_age[e][e] = 1'b1;
    end
  end

  for (genvar r = 0; r < NumRequesters; r++) begin : gen_port
    // Entries this requester can hold under the fixed partition
    localparam entry_mask_t Reachable = reserved_entries(
        Build, requester_t'(r)
    ) | pool_entries(
        Build
    );

    entry_mask_t on_port;
    entry_mask_t rsp_mask;
    entry_mask_t start_mask;
    entry_mask_t start_offer;
    entry_mask_t start_grant;
    entry_t      start_index;
    logic        start_offered;
    logic        start_valid;
    logic        rsp_valid;
    entry_t      rsp_index;

    always_comb begin
      for (int e = 0; e < NumEntries; e++) begin
        on_port[e] = requester_i[e] == requester_t'(r);
        rsp_mask[e] = Reachable[e] && rsp_req_i[e] && on_port[e];
        start_mask[e] = Reachable[e] && dat_req_i[e] && dat_first_i[e] && on_port[e];
      end
    end

    slh_class_arb #(
        .NUM_REQ (NumEntries),
        .NUM_AGES(NumEntries),
        .TURN    (BestEffortTurn)
    ) u_rsp_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (rsp_mask),
        .urgent_i     (urgent_i),
        .age_i        (own_age),
        .older_i      (older_i),
        .advance_i    (1'b1),
        .grant_o      (rsp_grant[r]),
        .grant_index_o(rsp_index),
        .grant_valid_o(rsp_valid)
    );

    // Waiting lines stay visible to the arbiter while a line runs, so a
    // best-effort line keeps its count of urgent grants toward its turn.
    slh_class_arb #(
        .NUM_REQ (NumEntries),
        .NUM_AGES(NumEntries),
        .TURN    (BestEffortTurn)
    ) u_dat_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (start_mask),
        .urgent_i     (urgent_i),
        .age_i        (own_age),
        .older_i      (older_i),
        .advance_i    (!lock_q[r]),
        .grant_o      (start_offer),
        .grant_index_o(start_index),
        .grant_valid_o(start_offered)
    );

    assign start_grant = lock_q[r] ? '0 : start_offer;
    assign start_valid = start_offered && !lock_q[r];

    // A started line owns the channel until its last beat
    always_comb begin
      dat_grant[r] = start_grant;
      if (lock_q[r]) begin
        dat_grant[r] = '0;
        dat_grant[r][owner_q[r]] = dat_req_i[owner_q[r]];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lock_q[r]  <= 1'b0;
        owner_q[r] <= '0;
      end else if (lock_q[r]) begin
        if (dat_req_i[owner_q[r]] && (dat_i[owner_q[r]].beat == LastBeat)) begin
          lock_q[r] <= 1'b0;
        end
      end else if (start_valid) begin
        lock_q[r]  <= 1'b1;
        owner_q[r] <= start_index;
      end
    end

    assign port_rsp_valid_o[r] = rsp_valid;
    assign port_rsp_o[r] = rsp_valid ? rsp_i[rsp_index] : '0;
    assign port_dat_valid_o[r] = dat_grant[r] != '0;

    // The grant is one-hot over the reachable entries, so the beat is an
    // AND-OR of those entries alone instead of a read by index of all 16
    always_comb begin
      port_dat_o[r] = '0;
      for (int e = 0; e < NumEntries; e++) begin
        if (Reachable[e] && dat_grant[r][e]) begin
          port_dat_o[r] |= dat_i[e];
        end
      end
    end

    `SLH_ASSERT(RequestsInPartition, ((rsp_req_i | dat_req_i) & on_port & ~Reachable) == '0)
    `SLH_ASSERT(OneDataGrant, $onehot0(dat_grant[r]))
    `SLH_ASSERT(LockedOwnerKeepsSending, lock_q[r] |-> dat_req_i[owner_q[r]])
    `SLH_ASSERT(LockedOwnerOnPort, lock_q[r] |-> requester_i[owner_q[r]] == requester_t'(r))
    `SLH_ASSERT(
        BeatsInOrder,
        port_dat_valid_o[r] && lock_q[r] |-> port_dat_o[r].beat == $past(port_dat_o[r].beat) + 1'b1)
    `SLH_ASSERT(LineStartsAtBeatZero,
                port_dat_valid_o[r] && !lock_q[r] |-> port_dat_o[r].beat == '0)
  end

  // Grants back to the entries
  always_comb begin
    rsp_grant_o = '0;
    dat_grant_o = '0;
    for (int r = 0; r < NumRequesters; r++) begin
      rsp_grant_o |= rsp_grant[r];
      dat_grant_o |= dat_grant[r];
    end
  end

  `SLH_ASSERT(RspGrantToRequester, (rsp_grant_o & ~rsp_req_i) == '0)
  `SLH_ASSERT(DatGrantToRequester, (dat_grant_o & ~dat_req_i) == '0)

`ifdef SLH_ASSERTS_ON
  // A time-critical line waits for a started line, one line of the other
  // reserved entry and one best-effort turn, because time-critical work sits
  // only in the reserved entries of its requester
  localparam int unsigned UrgentLineWait = BeatsPerLine * (EntriesPerCluster + 1);

  logic [NumEntries-1:0][7:0] start_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_wait_q <= '0;
    end else begin
      for (int e = 0; e < NumEntries; e++) begin
        if (!dat_req_i[e] || !dat_first_i[e] || dat_grant_o[e]) begin
          start_wait_q[e] <= '0;
        end else begin
          start_wait_q[e] <= start_wait_q[e] + 8'd1;
        end
      end
    end
  end

  for (genvar e = 0; e < NumEntries; e++) begin : gen_wait_checks
    `SLH_ASSERT(UrgentLineWaitBounded, urgent_i[e] |-> 32'(start_wait_q[e]) <= UrgentLineWait)
  end
`endif

endmodule
