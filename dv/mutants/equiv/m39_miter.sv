// Unchanged and mutated maintenance line source side by side on the same inputs
module m39_miter
  import slh_pkg::*;
  import slh_core_pkg::*;
  import slh_maint_pkg::*;
#(
    localparam int unsigned SlcKib   = 128,
    localparam int unsigned SetWidth = $clog2(slc_sets(SlcKib))
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                          start_i,
    input logic                          abort_i,
    input maint_cmd_t                    cmd_i,
    input region_cfg_t  [NumRegions-1:0] regions_i,
    input logic                          line_take_i,
    input logic                          walk_ready_i,
    input logic                          walk_valid_i,
    input slc_tag_set_t                  walk_set_i
);

  logic                      gold_line_valid;
  line_addr_t                gold_line;
  logic                      gold_done;
  logic                      gold_walk_req;
  logic       [SetWidth-1:0] gold_walk_set;

  logic                      gate_line_valid;
  line_addr_t                gate_line;
  logic                      gate_done;
  logic                      gate_walk_req;
  logic       [SetWidth-1:0] gate_walk_set;

  // Both are read as black boxes here and swapped for the two copies later
  slh_maint_source u_gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .abort_i     (abort_i),
      .cmd_i       (cmd_i),
      .regions_i   (regions_i),
      .line_valid_o(gold_line_valid),
      .line_o      (gold_line),
      .line_take_i (line_take_i),
      .done_o      (gold_done),
      .walk_req_o  (gold_walk_req),
      .walk_set_o  (gold_walk_set),
      .walk_ready_i(walk_ready_i),
      .walk_valid_i(walk_valid_i),
      .walk_set_i  (walk_set_i)
  );

  slh_maint_source u_gate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .abort_i     (abort_i),
      .cmd_i       (cmd_i),
      .regions_i   (regions_i),
      .line_valid_o(gate_line_valid),
      .line_o      (gate_line),
      .line_take_i (line_take_i),
      .done_o      (gate_done),
      .walk_req_o  (gate_walk_req),
      .walk_set_o  (gate_walk_set),
      .walk_ready_i(walk_ready_i),
      .walk_valid_i(walk_valid_i),
      .walk_set_i  (walk_set_i)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Same outputs
  // The offered line is compared only while it is valid. Its walk source
  // (one line per SLC way) is not reset, so the two copies start with
  // unrelated values there, and slh_maint takes a line only with its valid.
  always_comb begin
    assert (gold_line_valid == gate_line_valid);
    assert (gold_done == gate_done);
    assert (gold_walk_req == gate_walk_req);
    assert (gold_walk_set == gate_walk_set);
    if (gold_line_valid) assert (gold_line == gate_line);
  end

  // Reached under the reset assumption
  logic read_sent_q = 1'b0;
  logic answered_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (gold_walk_req && walk_ready_i) read_sent_q <= 1'b1;
    if (walk_valid_i && read_sent_q) answered_q <= 1'b1;
  end

  always_comb begin
    if (!first_q) begin
      cover (gold_line_valid && line_take_i);
      cover (gold_walk_req && walk_ready_i);
      cover (answered_q && gold_line_valid && line_take_i);
    end
  end

endmodule
