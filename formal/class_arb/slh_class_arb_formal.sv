// Proof wrapper of the class arbiter on the admission order
//
// The age matrix takes free allocations of entries that are not live, and
// live entries leave at any time. Every request names a live entry as its
// age, as the tracker's own and back-invalidation work does, so two requests
// may share an age. Requests, their classes and their ages are free, and a
// grant is taken whenever advance_i is set.
module slh_class_arb_formal #(
    parameter int unsigned Entries  = 6,
    parameter int unsigned Requests = 8,
    parameter int unsigned Turn     = 3
) (
    input logic clk_i,

    input logic                       alloc_valid_i,
    input logic [$clog2(Entries)-1:0] alloc_index_i,
    input logic [        Entries-1:0] free_i,

    input logic [Requests-1:0]                      req_i,
    input logic [Requests-1:0]                      urgent_i,
    input logic [Requests-1:0][$clog2(Entries)-1:0] owner_i,
    input logic                                     advance_i
);

  localparam int unsigned IndexWidth = $clog2(Requests);

  // Reset in the first cycle only. The proof script simulates that cycle and
  // starts the proof from the state it leaves.
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // Live entries
  logic [Entries-1:0] live_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      live_q <= (live_q & ~free_i) | ((alloc_valid_i ? Entries'(1) : '0) << alloc_index_i);
    end
  end

  logic [Entries-1:0][Entries-1:0] older;

  slh_age_matrix #(
      .NUM(Entries)
  ) u_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .alloc_valid_i(alloc_valid_i),
      .alloc_index_i(alloc_index_i),
      .live_i       (live_q),
      .older_o      (older)
  );

  logic [  Requests-1:0][Entries-1:0] age;
  logic [  Requests-1:0]              grant;
  logic [IndexWidth-1:0]              grant_index;
  logic                               grant_valid;

  always_comb begin
    for (int r = 0; r < Requests; r++) begin
      age[r] = Entries'(1) << owner_i[r];
    end
  end

  slh_class_arb #(
      .NUM_REQ (Requests),
      .NUM_AGES(Entries),
      .TURN    (Turn)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .req_i        (req_i),
      .urgent_i     (urgent_i),
      .age_i        (age),
      .older_i      (older),
      .advance_i    (advance_i),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .grant_valid_o(grant_valid)
  );

  // Time-critical grants taken in a row while a best-effort request waits
  logic [3:0] run_q;
  logic       relaxed_waits;
  logic       taken;

  assign relaxed_waits = (req_i & ~urgent_i) != '0;
  assign taken = advance_i && grant_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      run_q <= '0;
    end else if (!relaxed_waits || (taken && !urgent_i[grant_index])) begin
      run_q <= '0;
    end else if (taken && (run_q != 4'hF)) begin
      run_q <= run_q + 1'b1;
    end
  end

  // The entry allocated last cycle, for the youngest check
  logic                       alloc_q;
  logic [$clog2(Entries)-1:0] alloc_index_q;

  always_ff @(posedge clk_i) begin
    alloc_q <= rst_n && alloc_valid_i;
    alloc_index_q <= alloc_index_i;
  end

  // Neighbours: allocations only of entries that are not live, and requests
  // only with live ages
  always_comb begin
    assume (32'(alloc_index_i) < Entries);
    for (int r = 0; r < Requests; r++) begin
      assume (32'(owner_i[r]) < Entries);
    end
    if (rst_n) begin
      if (alloc_valid_i) begin
        assume (!live_q[alloc_index_i]);
      end
      for (int r = 0; r < Requests; r++) begin
        if (req_i[r]) begin
          assume (live_q[owner_i[r]]);
        end
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // Strict total order over every entry, so over the live ones too
      for (int a = 0; a < Entries; a++) begin
        assert (!older[a][a]);
        for (int b = 0; b < Entries; b++) begin
          if (a != b) begin
            assert (older[a][b] != older[b][a]);
          end
          for (int c = 0; c < Entries; c++) begin
            if (older[a][b] && older[b][c]) begin
              assert (older[a][c]);
            end
          end
        end
      end
      if (alloc_q) begin
        assert (older[alloc_index_q] == '0);
      end

      // A grant exactly when someone asks, to one requester
      assert (grant_valid == (req_i != '0));
      assert ((grant & (grant - 1'b1)) == '0);
      if (grant_valid) begin
        assert (req_i[grant_index] && grant[grant_index]);
      end

      // No request of the winner's class is older than the winner, or of the
      // same age with a lower index
      for (int r = 0; r < Requests; r++) begin
        if (grant_valid && req_i[r] && (r != 32'(grant_index)) &&
            (urgent_i[r] == urgent_i[grant_index])) begin
          assert (!older[owner_i[r]][owner_i[grant_index]]);
          if (owner_i[r] == owner_i[grant_index]) begin
            assert (r > 32'(grant_index));
          end
        end
      end

      // Time-critical first, and best-effort work waits for at most Turn
      // time-critical grants in a row
      if (grant_valid && relaxed_waits && (run_q < Turn)) begin
        assert (urgent_i[grant_index] || ((req_i & urgent_i) == '0));
      end
      if (grant_valid && relaxed_waits && (run_q >= Turn)) begin
        assert (!urgent_i[grant_index]);
      end
      assert (run_q <= Turn);
    end
  end

  // The cases the order is about stay reachable
  always_comb begin
    if (rst_n) begin
      cover (taken && relaxed_waits && !urgent_i[grant_index] && ((req_i & urgent_i) != '0));
      cover (taken && (req_i[0] && req_i[1]) && (urgent_i[0] == urgent_i[1]) && grant[1] &&
             older[owner_i[1]][owner_i[0]]);
      cover (taken && (req_i[0] && req_i[1]) && (owner_i[0] == owner_i[1]) && grant[0]);
    end
  end

endmodule
