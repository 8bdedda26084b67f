// Class arbiter testbench, checked grant by grant against a reference of the arbitration rules
module tb_class_arb;

  localparam int unsigned NumReq = 8;
  localparam int unsigned NumAges = 6;
  localparam int unsigned Turn = 8;
  localparam int unsigned IndexWidth = $clog2(NumReq);

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic [    NumReq-1:0]              req;
  logic [    NumReq-1:0]              urgent;
  logic [    NumReq-1:0][NumAges-1:0] age;
  logic [   NumAges-1:0][NumAges-1:0] older;
  logic                               advance;
  logic [    NumReq-1:0]              grant;
  logic [IndexWidth-1:0]              grant_index;
  logic                               grant_valid;

  slh_class_arb #(
      .NUM_REQ (NumReq),
      .NUM_AGES(NumAges),
      .TURN    (Turn)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_i        (req),
      .urgent_i     (urgent),
      .age_i        (age),
      .older_i      (older),
      .advance_i    (advance),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .grant_valid_o(grant_valid)
  );

  int errors;

  function automatic void check(logic condition, string what);
    if (!condition) begin
      errors++;
      $error("tb_class_arb: %s", what);
    end
  endfunction

  // Ages are admission stamps. Request r carries the age of owner[r], and a
  // new stamp makes an age younger than every other.
  int unsigned stamp[NumAges];
  int unsigned next_stamp;
  int unsigned owner[NumReq];

  always_comb begin
    for (int a = 0; a < NumAges; a++) begin
      for (int b = 0; b < NumAges; b++) begin
        older[a][b] = stamp[a] < stamp[b];
      end
    end
    for (int r = 0; r < NumReq; r++) begin
      age[r] = '0;
      age[r][owner[r]] = 1'b1;
    end
  end

  // Reference: time-critical first unless Turn time-critical grants in a row
  // have passed a waiting best-effort request, then the smallest stamp, then
  // the lowest index
  int unsigned urgent_run;
  int unsigned relaxed_turns;
  int unsigned ties;
  int unsigned longest_relaxed;
  int unsigned waited[NumReq];
  logic taken;

  function automatic int expected_winner();
    logic any_urgent;
    logic any_relaxed;
    logic pick_urgent;
    int   best;
    any_urgent = (req & urgent) != '0;
    any_relaxed = (req & ~urgent) != '0;
    pick_urgent = any_urgent && !(any_relaxed && (urgent_run >= Turn));
    best = -1;
    for (int r = 0; r < NumReq; r++) begin
      if (req[r] && (urgent[r] == pick_urgent)) begin
        if ((best < 0) || (stamp[owner[r]] < stamp[owner[best]])) begin
          best = r;
        end
      end
    end
    return best;
  endfunction

  assign taken = advance && grant_valid;

  // Sampled between edges, where the stimulus is stable
  always @(negedge clk) begin
    if (rst_n) begin
      int winner;
      winner = expected_winner();
      check(grant_valid == (winner >= 0), "a grant exactly when someone asks");
      if (winner >= 0) begin
        check(grant == (NumReq'(1) << winner), $sformatf(
              "granted %b, the rules give requester %0d", grant, winner));
        check(32'(grant_index) == winner, "index matches the grant");
      end

      if (taken) begin
        for (int r = 0; r < NumReq; r++) begin
          if (req[r] && (r != winner) && (owner[r] == owner[winner]) &&
              (urgent[r] == urgent[winner])) begin
            ties++;
          end
        end
        if (((req & ~urgent) == '0) || !urgent[winner]) begin
          if (!urgent[winner] && ((req & urgent) != '0)) begin
            relaxed_turns++;
          end
          urgent_run = 0;
        end else begin
          urgent_run++;
        end
        for (int r = 0; r < NumReq; r++) begin
          if (req[r] && !grant[r]) begin
            waited[r]++;
            if (!urgent[r] && waited[r] > longest_relaxed) begin
              longest_relaxed = waited[r];
            end
          end
        end
      end
    end
  end

  // Requests stay up until their grant is taken. A free age may be taken by
  // a new admission, and a waiting request may move to an older age, as a
  // back-invalidation does when a waiter gives it its key.
  int unsigned load;

  always @(posedge clk) begin
    if (!rst_n) begin
      req <= '0;
      urgent <= '0;
      advance <= 1'b0;
    end else begin
      logic [NumReq-1:0] next_req;
      logic [NumReq-1:0] next_urgent;
      next_req = req;
      next_urgent = urgent;
      for (int r = 0; r < NumReq; r++) begin
        if (taken && grant[r]) begin
          next_req[r] = 1'b0;
          waited[r]   = 0;
        end
        if (!next_req[r] && ($urandom_range(99) < load)) begin
          next_req[r] = 1'b1;
          next_urgent[r] = (r < NumReq / 2) ? ($urandom_range(9) != 0) : ($urandom_range(3) == 0);
          owner[r] = $urandom_range(NumAges - 1);
        end else if (next_req[r] && ($urandom_range(199) == 0)) begin
          owner[r]  = $urandom_range(NumAges - 1);
          waited[r] = 0;
        end
      end
      for (int a = 0; a < NumAges; a++) begin
        logic used;
        used = 1'b0;
        for (int r = 0; r < NumReq; r++) begin
          used |= next_req[r] && (owner[r] == a);
        end
        if (!used && ($urandom_range(7) == 0)) begin
          stamp[a] = next_stamp;
          next_stamp++;
        end
      end
      req <= next_req;
      urgent <= next_urgent;
      advance <= $urandom_range(9) != 0;
    end
  end

  initial begin
    errors = 0;
    urgent_run = 0;
    relaxed_turns = 0;
    ties = 0;
    longest_relaxed = 0;
    for (int a = 0; a < NumAges; a++) begin
      stamp[a] = a;
    end
    next_stamp = NumAges;
    for (int r = 0; r < NumReq; r++) begin
      owner[r]  = r % NumAges;
      waited[r] = 0;
    end
    rst_n = 1'b0;
    load  = 100;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Saturated, then mixed
    repeat (4000) @(posedge clk);
    load = 30;
    repeat (4000) @(posedge clk);
    load = 70;
    repeat (4000) @(posedge clk);

    check(relaxed_turns > 0, "best-effort turns happened under time-critical load");
    check(longest_relaxed > Turn, "a best-effort request waited behind a run of grants");
    check(ties > 0, "requests of one age met");
    if (errors == 0) begin
      $display("tb_class_arb: all checks passed, %0d best-effort turns, %0d ties, longest wait %0d",
               relaxed_turns, ties, longest_relaxed);
    end else begin
      $error("tb_class_arb: %0d checks failed", errors);
    end
    $finish;
  end

endmodule
