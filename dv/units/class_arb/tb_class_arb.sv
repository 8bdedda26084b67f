// Urgent-first arbiter testbench, checked against the rules of the latency bound
module tb_class_arb;

  localparam int unsigned NumReq = 8;
  localparam int unsigned Turn = 8;
  localparam int unsigned IndexWidth = $clog2(NumReq);
  // Grants to others while one request waits
  localparam int unsigned UrgentLimit = (NumReq - 1) + 1 + (NumReq - 1) / Turn;
  localparam int unsigned RelaxedLimit = (Turn + 1) * NumReq - 1;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic [    NumReq-1:0] req;
  logic [    NumReq-1:0] urgent;
  logic                  advance;
  logic [    NumReq-1:0] grant;
  logic [IndexWidth-1:0] grant_index;
  logic                  grant_valid;

  slh_class_arb #(
      .NUM_REQ(NumReq),
      .TURN   (Turn)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .req_i        (req),
      .urgent_i     (urgent),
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

  // Reference: grants to others while each request waits, how often each
  // other urgent requester was served meanwhile, and urgent grants in a row
  int unsigned waited[NumReq];
  int unsigned served[NumReq][NumReq];
  int unsigned urgent_run;
  int unsigned longest_relaxed;
  int unsigned relaxed_turns;
  logic taken;

  assign taken = advance && grant_valid;

  always @(posedge clk) begin
    if (rst_n) begin
      check($onehot0(grant), "one grant at most");
      check((grant & ~req) == '0, "grant only to a requester");
      check(grant_valid == (req != '0), "a grant whenever someone asks");
      check(!grant_valid || grant[grant_index], "index matches the grant");

      // Urgent first, except for the turn after Turn urgent grants in a row
      if (grant_valid && ((req & urgent) != '0) && ((req & ~urgent) != '0)) begin
        if (urgent_run >= Turn) begin
          check((grant & ~urgent) != '0, "best-effort turn after a run of urgent grants");
        end else begin
          check((grant & urgent) != '0, "urgent request served first");
        end
      end
      if (grant_valid && ((req & urgent) != '0) && ((req & ~urgent) == '0)) begin
        check((grant & urgent) != '0, "urgent request granted when alone");
      end

      if (taken) begin
        if ((req & ~urgent) == '0 || (grant & ~urgent) != '0) begin
          urgent_run = 0;
        end else begin
          urgent_run++;
        end
        if ((grant & ~urgent) != '0 && ((req & urgent) != '0)) begin
          relaxed_turns++;
        end
        for (int r = 0; r < NumReq; r++) begin
          if (req[r] && !grant[r]) begin
            waited[r]++;
            if (urgent[r] && urgent[grant_index]) begin
              served[r][grant_index]++;
              check(served[r][grant_index] <= 1,
                    $sformatf("requester %0d served twice while urgent %0d waits", grant_index, r));
            end
            check(waited[r] <= (urgent[r] ? UrgentLimit : RelaxedLimit),
                  $sformatf("requester %0d waited %0d grants", r, waited[r]));
            if (!urgent[r] && waited[r] > longest_relaxed) begin
              longest_relaxed = waited[r];
            end
          end
        end
      end
    end
  end

  // Requests stay up until their grant is taken, and keep their class
  logic [NumReq-1:0] next_req;
  logic [NumReq-1:0] next_urgent;
  int unsigned       load;

  always @(posedge clk) begin
    if (!rst_n) begin
      req <= '0;
      urgent <= '0;
      advance <= 1'b0;
    end else begin
      next_req = req;
      next_urgent = urgent;
      for (int r = 0; r < NumReq; r++) begin
        if (taken && grant[r]) begin
          next_req[r] = 1'b0;
          waited[r] = 0;
          for (int o = 0; o < NumReq; o++) begin
            served[r][o] = 0;
          end
        end
        // Urgent requesters come back at once under heavy load
        if (!next_req[r] && ($urandom_range(99) < load)) begin
          next_req[r] = 1'b1;
          next_urgent[r] = (r < NumReq / 2) ? ($urandom_range(9) != 0) : ($urandom_range(3) == 0);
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
    longest_relaxed = 0;
    relaxed_turns = 0;
    for (int r = 0; r < NumReq; r++) begin
      waited[r] = 0;
      for (int o = 0; o < NumReq; o++) begin
        served[r][o] = 0;
      end
    end
    rst_n = 1'b0;
    load = 100;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Saturated, then mixed
    repeat (4000) @(posedge clk);
    load = 30;
    repeat (4000) @(posedge clk);
    load = 70;
    repeat (4000) @(posedge clk);

    check(relaxed_turns > 0, "best-effort turns happened under urgent load");
    check(longest_relaxed > Turn, "a best-effort request waited behind a run of urgent grants");
    if (errors == 0) begin
      $display("tb_class_arb: all checks passed, %0d best-effort turns, longest wait %0d",
               relaxed_turns, longest_relaxed);
    end else begin
      $error("tb_class_arb: %0d checks failed", errors);
    end
    $finish;
  end

endmodule
