// Proof wrapper of the tracker's same-line chains
//
// The chain module runs alone. Its entries are modelled here from their
// contract with it: an entry takes its own claim and the line at admission,
// passes the lookup only while released, hands the line over only after
// passing, and drops its own claim only once it has handed the line over. It
// may offer its line only while it holds the line after passing the lookup. A
// lookup answer may add a back-invalidation claim and, on the first lookup, a
// dirty SLC victim claim. A back-invalidation claim is dropped only once it is
// released, and a victim claim at any time. Only the first UsedEntries entries
// are admitted, and lines are narrowed to LineBits bits.
module slh_tracker_chain_formal
  import slh_pkg::*;
#(
    parameter int unsigned UsedEntries = 8,
    parameter int unsigned LineBits    = 2
) (
    input logic clk_i,

    input logic                           adm_valid_i,
    input logic [$clog2(UsedEntries)-1:0] adm_entry_i,
    input logic [           LineBits-1:0] adm_line_i,

    input logic                           answer_valid_i,
    input logic                           answer_access_i,
    input logic [$clog2(UsedEntries)-1:0] answer_entry_i,
    input logic                           answer_bi_valid_i,
    input logic [           LineBits-1:0] answer_bi_line_i,
    input logic                           answer_sv_valid_i,
    input logic [           LineBits-1:0] answer_sv_line_i,

    input logic [UsedEntries-1:0] hold_drop_i,
    input logic [UsedEntries-1:0] pass_avail_i,
    input logic [UsedEntries-1:0] bi_pass_avail_i,
    input logic [UsedEntries-1:0] own_drop_i,
    input logic [UsedEntries-1:0] bi_drop_i,
    input logic [UsedEntries-1:0] sv_drop_i,

    // The two entries whose order is checked, fixed after reset
    input logic [$clog2(UsedEntries)-1:0] first_i,
    input logic [$clog2(UsedEntries)-1:0] second_i
);

  localparam int unsigned IndexWidth = $clog2(UsedEntries);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [LineBits-1:0] small_line_t;

  // Reset in the first cycle only. The proof script simulates that cycle and
  // starts the proof from the state it leaves.
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // Claims of the modelled entries
  logic        [UsedEntries-1:0] own_claim_q;
  logic        [UsedEntries-1:0] hold_q;
  small_line_t [UsedEntries-1:0] line_q;
  logic        [UsedEntries-1:0] passed_q;
  logic        [UsedEntries-1:0] bi_claim_q;
  small_line_t [UsedEntries-1:0] bi_line_q;
  logic        [UsedEntries-1:0] sv_claim_q;
  small_line_t [UsedEntries-1:0] sv_line_q;

  // Chains
  logic        [ NumEntries-1:0] own_claim;
  logic        [ NumEntries-1:0] hold;
  line_addr_t  [ NumEntries-1:0] line;
  logic        [ NumEntries-1:0] passed;
  logic        [ NumEntries-1:0] bi_claim;
  line_addr_t  [ NumEntries-1:0] bi_line;
  logic        [ NumEntries-1:0] sv_claim;
  line_addr_t  [ NumEntries-1:0] sv_line;
  logic        [ NumEntries-1:0] released;
  logic        [ NumEntries-1:0] clear;
  logic        [ NumEntries-1:0] pass_avail;
  logic        [ NumEntries-1:0] bi_pass_avail;
  logic        [ NumEntries-1:0] pass_src_valid;
  logic        [ NumEntries-1:0] pass_src_bi;
  logic        [ NumEntries-1:0] bi_take_valid;
  entry_t      [ NumEntries-1:0] pass_src;
  logic        [ NumEntries-1:0] bi_released;

  always_comb begin
    own_claim = '0;
    hold = '0;
    pass_avail = '0;
    bi_pass_avail = '0;
    line = '0;
    passed = '0;
    bi_claim = '0;
    bi_line = '0;
    sv_claim = '0;
    sv_line = '0;
    for (int e = 0; e < UsedEntries; e++) begin
      own_claim[e] = own_claim_q[e];
      hold[e] = hold_q[e];
      pass_avail[e] = pass_avail_i[e];
      bi_pass_avail[e] = bi_pass_avail_i[e];
      line[e] = line_addr_t'(line_q[e]);
      passed[e] = passed_q[e];
      bi_claim[e] = bi_claim_q[e];
      bi_line[e] = line_addr_t'(bi_line_q[e]);
      sv_claim[e] = sv_claim_q[e];
      sv_line[e] = line_addr_t'(sv_line_q[e]);
    end
  end

  slh_tracker_chain dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .adm_valid_i      (adm_valid_i),
      .adm_entry_i      (entry_t'(adm_entry_i)),
      .adm_line_i       (line_addr_t'(adm_line_i)),
      .answer_valid_i   (answer_valid_i),
      .answer_entry_i   (entry_t'(answer_entry_i)),
      .answer_bi_valid_i(answer_bi_valid_i),
      .answer_bi_line_i (line_addr_t'(answer_bi_line_i)),
      .answer_sv_valid_i(answer_sv_valid_i),
      .answer_sv_line_i (line_addr_t'(answer_sv_line_i)),
      .own_claim_i      (own_claim),
      .hold_i           (hold),
      .pass_avail_i     (pass_avail),
      .bi_pass_avail_i  (bi_pass_avail),
      .line_i           (line),
      .passed_i         (passed),
      .bi_claim_i       (bi_claim),
      .bi_line_i        (bi_line),
      .sv_claim_i       (sv_claim),
      .sv_line_i        (sv_line),
      .released_o       (released),
      .clear_o          (clear),
      .pass_src_valid_o (pass_src_valid),
      .bi_take_valid_o  (bi_take_valid),
      .pass_src_o       (pass_src),
      .pass_src_bi_o    (pass_src_bi),
      .successor_o      (),
      .bi_released_o    (bi_released),
      .waiting_o        ()
  );

  // The pair under watch, free but fixed, and whether the first was admitted
  // before the second while holding the same line. The watch ends with either
  // claim, because the second may retire and be admitted again while the first
  // still claims.
  logic   started_q = 1'b0;
  index_t first_q;
  index_t second_q;
  logic   ahead_q;
  logic   chained_q;
  logic   was_behind_q;

  always_ff @(posedge clk_i) begin
    started_q <= rst_n;
    first_q   <= first_i;
    second_q  <= second_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      own_claim_q <= '0;
      hold_q <= '0;
      line_q <= '0;
      passed_q <= '0;
      bi_claim_q <= '0;
      bi_line_q <= '0;
      sv_claim_q <= '0;
      sv_line_q <= '0;
      ahead_q <= 1'b0;
      chained_q <= 1'b0;
      was_behind_q <= 1'b0;
    end else begin
      for (int e = 0; e < UsedEntries; e++) begin
        if (hold_drop_i[e]) begin
          hold_q[e] <= 1'b0;
        end
        if (own_drop_i[e]) begin
          own_claim_q[e] <= 1'b0;
        end
        if (bi_drop_i[e]) begin
          bi_claim_q[e] <= 1'b0;
        end
        if (sv_drop_i[e]) begin
          sv_claim_q[e] <= 1'b0;
        end
      end

      if (answer_valid_i) begin
        if (answer_access_i) begin
          passed_q[answer_entry_i]   <= 1'b1;
          sv_claim_q[answer_entry_i] <= answer_sv_valid_i;
          sv_line_q[answer_entry_i]  <= answer_sv_line_i;
        end
        if (answer_bi_valid_i) begin
          bi_claim_q[answer_entry_i] <= 1'b1;
          bi_line_q[answer_entry_i]  <= answer_bi_line_i;
        end
      end

      if (adm_valid_i) begin
        own_claim_q[adm_entry_i] <= 1'b1;
        hold_q[adm_entry_i] <= 1'b1;
        line_q[adm_entry_i] <= adm_line_i;
        passed_q[adm_entry_i] <= 1'b0;
      end

      if (!own_claim_q[first_i] || !own_claim_q[second_i]) begin
        ahead_q <= 1'b0;
      end
      if (adm_valid_i && (adm_entry_i == second_i) && own_claim_q[first_i] &&
          (line_q[first_i] == adm_line_i)) begin
        ahead_q <= 1'b1;
      end
      if (ahead_q) begin
        chained_q <= 1'b1;
      end
      if (!own_claim_q[second_i]) begin
        chained_q <= 1'b0;
      end
      if (ahead_q) begin
        was_behind_q <= 1'b1;
      end
      if (!own_claim_q[first_i]) begin
        was_behind_q <= 1'b0;
      end
    end
  end

  // What the entries and the lookup promise
  always_comb begin
    if (rst_n) begin
      assume (first_i != second_i);
      if (started_q) begin
        assume ((first_i == first_q) && (second_i == second_q));
      end
      if (adm_valid_i) begin
        assume (!own_claim_q[adm_entry_i] && !bi_claim_q[adm_entry_i] && !sv_claim_q[adm_entry_i]);
      end
      if (answer_valid_i) begin
        assume (hold_q[answer_entry_i]);
        assume (!(adm_valid_i && (adm_entry_i == answer_entry_i)));
        // The victim is a line in the filter, and a back-invalidated line
        // returns there only through a lookup behind the back-invalidation
        for (int e = 0; e < UsedEntries; e++) begin
          if (answer_bi_valid_i) begin
            assume (!(bi_claim_q[e] && (bi_line_q[e] == answer_bi_line_i)));
          end
        end
        if (answer_access_i) begin
          assume (!passed_q[answer_entry_i] && released[answer_entry_i]);
        end else begin
          assume (passed_q[answer_entry_i] && !bi_claim_q[answer_entry_i] && !answer_sv_valid_i);
        end
      end
      for (int e = 0; e < UsedEntries; e++) begin
        if (hold_drop_i[e]) begin
          assume (hold_q[e] && passed_q[e]);
        end
        if (pass_avail_i[e]) begin
          assume (hold_q[e] && passed_q[e]);
        end
        if (own_drop_i[e]) begin
          assume (own_claim_q[e] && passed_q[e] && (!hold_q[e] || hold_drop_i[e]));
        end
        if (bi_drop_i[e]) begin
          assume (bi_claim_q[e] && bi_released[e]);
        end
        if (bi_pass_avail_i[e]) begin
          assume (bi_claim_q[e] && bi_released[e]);
        end
        if (sv_drop_i[e]) begin
          assume (sv_claim_q[e]);
        end
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      for (int e = 0; e < UsedEntries; e++) begin
        for (int f = 0; f < UsedEntries; f++) begin
          if (e != f) begin
            // Exclusive ownership: one released entry per line holds it
            assert (!(released[e] && released[f] && hold_q[e] && hold_q[f] &&
                      (line_q[e] == line_q[f])));
            // Each offered line goes to one taker on its own line, and a
            // taker is not yet released. A back-invalidation takes its line
            // from an entry on the victim line that has passed the lookup.
            assert (!(pass_src_valid[e] && pass_src_valid[f] && (pass_src[e] == pass_src[f]) &&
                      (pass_src_bi[e] == pass_src_bi[f])));
            assert (!(bi_take_valid[e] && bi_take_valid[f] && (pass_src[e] == pass_src[f])));
            assert (!(bi_take_valid[e] && pass_src_valid[f] && !pass_src_bi[f] &&
                      (pass_src[e] == pass_src[f])));
            if (pass_src_valid[e] && (pass_src[e] == entry_t'(f))) begin
              if (pass_src_bi[e]) begin
                assert (line_q[e] == bi_line_q[f]);
              end else begin
                assert (line_q[e] == line_q[f]);
              end
            end
            if (bi_take_valid[e] && (pass_src[e] == entry_t'(f))) begin
              assert (bi_line_q[e] == line_q[f] && passed_q[f] && hold_q[f]);
            end
            // A back-invalidation never runs beside a holder of its line
            assert (!(bi_claim_q[e] && bi_released[e] && released[f] && passed_q[f] &&
                      (bi_line_q[e] == line_q[f])));
          end
        end
        if (pass_src_valid[e]) begin
          assert (!released[e] && own_claim_q[e]);
        end
        // A released entry stays released once it has passed the lookup
        if (own_claim_q[e] && passed_q[e]) begin
          assert (released[e]);
        end
      end

      // Admission order: an entry admitted behind a live claim on its line is
      // not released before that entry hands the line over, and its line is
      // not clear while that claim is live
      if (ahead_q && hold_q[first_i]) begin
        assert (!released[second_i]);
      end
      if (ahead_q && own_claim_q[first_i]) begin
        assert (!clear[second_i]);
      end

      // The proof is not vacuous: a chain forms and is released in turn, the
      // entry behind is admitted again while the entry ahead still claims, and
      // a back-invalidation holds back an entry on its line
      cover (chained_q && !ahead_q && released[second_i]);
      cover (was_behind_q && adm_valid_i && (adm_entry_i == second_i) && own_claim_q[first_i]);
      cover (ahead_q && released[second_i] && !clear[second_i]);
      cover (ahead_q && pass_src_valid[second_i] && (pass_src[second_i] == entry_t'(first_i)));
      cover ((bi_claim_q & bi_released[UsedEntries-1:0]) != '0 && own_claim_q[first_i] &&
             !passed_q[first_i] && !released[first_i] && (bi_line_q[second_i] == line_q[first_i]));
    end
  end

endmodule
