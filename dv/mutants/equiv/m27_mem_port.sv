// Memory port fed as the tracker drives it, with the original or the mutated idle value
module m27_mem_port
  import slh_pkg::*;
#(
    parameter bit Mutant = 1'b0,
    parameter int unsigned WriteDepth = 16,
    parameter int unsigned VictimDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic           rd_valid_i,
    input  mem_read_t      rd_i,
    output logic           rd_data_valid_o,
    output mem_read_data_t rd_data_o,
    output logic            queue_line_valid_o,
    output mem_queue_line_t queue_line_o,

    input logic [NumEntries-1:0][NumEntries-1:0] entry_older_i,

    input  logic            wr_valid_i,
    input  mem_write_t      wr_i,
    output logic            wr_ready_o,
    input  logic            victim_valid_i,
    input  mem_write_t      victim_i,
    output logic            victim_ready_o,
    output logic            wr_done_valid_o,
    output mem_write_done_t wr_done_o,

    input logic       [VictimDepth+1:0] victim_line_valid_i,
    input line_addr_t [VictimDepth+1:0] victim_line_i,

    output logic     dram_aw_valid_o,
    input  logic     dram_aw_ready_i,
    output dram_ax_t dram_aw_o,
    output logic     dram_w_valid_o,
    input  logic     dram_w_ready_i,
    output axi_w_t   dram_w_o,
    input  logic     dram_b_valid_i,
    output logic     dram_b_ready_o,
    input  dram_b_t  dram_b_i,
    output logic     dram_ar_valid_o,
    input  logic     dram_ar_ready_i,
    output dram_ax_t dram_ar_o,
    input  logic     dram_r_valid_i,
    output logic     dram_r_ready_o,
    input  dram_r_t  dram_r_i,

    output logic       write_error_o,
    output line_addr_t write_error_line_o,
    output axi_resp_e  write_error_resp_o,
    output logic       read_error_o,
    output line_addr_t read_error_line_o,
    output axi_resp_e  read_error_resp_o,

    output logic [NumEntries-1:0] read_late_o
);

  // The tracker drives '0 between reads, and the mutant drives '1
  mem_read_t read;

  assign read = rd_valid_i ? rd_i : (Mutant ? '1 : '0);

  slh_mem_port #(
      .WriteDepth (WriteDepth),
      .VictimDepth(VictimDepth)
  ) u_port (
      .rd_i(read),
      .*
  );

endmodule
