// Unchanged and mutated memory port reads side by side on the same inputs
module m67_miter
  import slh_pkg::*;
#(
    localparam int unsigned WriteDepth  = 2,
    localparam int unsigned VictimDepth = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic rd_valid_i,
    input logic rd_entry_i,
    input logic rd_line_i,
    input logic rd_urgent_i,

    input logic [WriteDepth-1:0] wq_valid_i,
    input logic [WriteDepth-1:0] wq_line_i,
    input logic                  wq_head_i,

    input logic [VictimDepth+1:0] victim_line_valid_i,
    input logic [VictimDepth+1:0] victim_line_i,
    input logic                   victim_push_i,
    input logic                   victim_push_line_i,
    input logic                   victim_push_slot_i,
    input logic                   write_push_i,
    input logic                   write_push_line_i,
    input logic                   write_push_slot_i,

    input logic serve_ready_i,

    input logic [NumEntries-1:0][NumEntries-1:0] entry_older_i,

    input logic      dram_ar_ready_i,
    input logic      dram_r_valid_i,
    input logic      dram_r_id_i,
    input axi_resp_e dram_r_resp_i,
    input logic      dram_r_last_i
);

  // Lines and entries narrowed to one bit
  mem_read_t                    rd;
  line_addr_t [ WriteDepth-1:0] wq_line;
  line_addr_t [VictimDepth+1:0] victim_line;
  dram_r_t                      dram_r;

  always_comb begin
    rd = '{
        entry: entry_t'(rd_entry_i),
        line: line_addr_t'(rd_line_i),
        time_critical: rd_urgent_i
    };
    for (int s = 0; s < WriteDepth; s++) begin
      wq_line[s] = line_addr_t'(wq_line_i[s]);
    end
    for (int v = 0; v < VictimDepth + 2; v++) begin
      victim_line[v] = line_addr_t'(victim_line_i[v]);
    end
    dram_r = '{id: 4'(dram_r_id_i), data: '0, resp: dram_r_resp_i, last: dram_r_last_i};
  end

  logic                            gold_rd_data_valid;
  mem_read_data_t                  gold_rd_data;
  logic                            gold_serve_valid;
  entry_t                          gold_serve_entry;
  logic                            gold_serve_slot;
  logic           [WriteDepth-1:0] gold_slot_held;
  logic                            gold_ar_valid;
  dram_ax_t                        gold_ar;
  logic                            gold_r_ready;
  logic                            gold_read_error;
  line_addr_t                      gold_read_error_line;
  axi_resp_e                       gold_read_error_resp;

  logic                            gate_rd_data_valid;
  mem_read_data_t                  gate_rd_data;
  logic                            gate_serve_valid;
  entry_t                          gate_serve_entry;
  logic                            gate_serve_slot;
  logic           [WriteDepth-1:0] gate_slot_held;
  logic                            gate_ar_valid;
  dram_ax_t                        gate_ar;
  logic                            gate_r_ready;
  logic                            gate_read_error;
  line_addr_t                      gate_read_error_line;
  axi_resp_e                       gate_read_error_resp;

  // Both are read as black boxes here and swapped for the two copies later
  slh_mem_reads u_gold (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .running_i          (1'b1),
      .rd_valid_i         (rd_valid_i),
      .rd_i               (rd),
      .rd_data_valid_o    (gold_rd_data_valid),
      .rd_data_o          (gold_rd_data),
      .serve_valid_o      (gold_serve_valid),
      .entry_older_i      (entry_older_i),
      .serve_ready_i      (serve_ready_i),
      .serve_entry_o      (gold_serve_entry),
      .serve_slot_o       (gold_serve_slot),
      .wq_valid_i         (wq_valid_i),
      .wq_line_i          (wq_line),
      .wq_head_i          (wq_head_i),
      .victim_line_valid_i(victim_line_valid_i),
      .victim_line_i      (victim_line),
      .victim_push_i      (victim_push_i),
      .victim_push_line_i (line_addr_t'(victim_push_line_i)),
      .victim_push_slot_i (victim_push_slot_i),
      .write_push_i       (write_push_i),
      .write_push_line_i  (line_addr_t'(write_push_line_i)),
      .write_push_slot_i  (write_push_slot_i),
      .slot_held_o        (gold_slot_held),
      .dram_ar_valid_o    (gold_ar_valid),
      .dram_ar_ready_i    (dram_ar_ready_i),
      .dram_ar_o          (gold_ar),
      .dram_r_valid_i     (dram_r_valid_i),
      .dram_r_ready_o     (gold_r_ready),
      .dram_r_i           (dram_r),
      .read_error_o       (gold_read_error),
      .read_error_line_o  (gold_read_error_line),
      .read_error_resp_o  (gold_read_error_resp)
  );

  slh_mem_reads u_gate (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .running_i          (1'b1),
      .rd_valid_i         (rd_valid_i),
      .rd_i               (rd),
      .rd_data_valid_o    (gate_rd_data_valid),
      .rd_data_o          (gate_rd_data),
      .serve_valid_o      (gate_serve_valid),
      .entry_older_i      (entry_older_i),
      .serve_ready_i      (serve_ready_i),
      .serve_entry_o      (gate_serve_entry),
      .serve_slot_o       (gate_serve_slot),
      .wq_valid_i         (wq_valid_i),
      .wq_line_i          (wq_line),
      .wq_head_i          (wq_head_i),
      .victim_line_valid_i(victim_line_valid_i),
      .victim_line_i      (victim_line),
      .victim_push_i      (victim_push_i),
      .victim_push_line_i (line_addr_t'(victim_push_line_i)),
      .victim_push_slot_i (victim_push_slot_i),
      .write_push_i       (write_push_i),
      .write_push_line_i  (line_addr_t'(write_push_line_i)),
      .write_push_slot_i  (write_push_slot_i),
      .slot_held_o        (gate_slot_held),
      .dram_ar_valid_o    (gate_ar_valid),
      .dram_ar_ready_i    (dram_ar_ready_i),
      .dram_ar_o          (gate_ar),
      .dram_r_valid_i     (dram_r_valid_i),
      .dram_r_ready_o     (gate_r_ready),
      .dram_r_i           (dram_r),
      .read_error_o       (gate_read_error),
      .read_error_line_o  (gate_read_error_line),
      .read_error_resp_o  (gate_read_error_resp)
  );

  // Reset in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // Same outputs. Payloads are compared while their valid is high.
  always_comb begin
    assert (gold_rd_data_valid == gate_rd_data_valid);
    assert (gold_serve_valid == gate_serve_valid);
    assert (gold_slot_held == gate_slot_held);
    assert (gold_ar_valid == gate_ar_valid);
    assert (gold_r_ready == gate_r_ready);
    assert (gold_read_error == gate_read_error);
    if (gold_rd_data_valid) assert (gold_rd_data == gate_rd_data);
    if (gold_serve_valid) begin
      assert (gold_serve_entry == gate_serve_entry);
      assert (gold_serve_slot == gate_serve_slot);
    end
    if (gold_ar_valid) assert (gold_ar == gate_ar);
    if (gold_read_error) begin
      assert (gold_read_error_line == gate_read_error_line);
      assert (gold_read_error_resp == gate_read_error_resp);
    end
  end

  // Reached under the reset assumption
  always_comb begin
    if (!first_q) begin
      cover (gold_serve_valid && serve_ready_i);
      cover (gold_ar_valid && dram_ar_ready_i);
      cover (gold_serve_valid && serve_ready_i && (gold_slot_held != '0));
    end
  end

endmodule
