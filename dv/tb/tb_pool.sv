// Testbench top of slh_pool_top with flat signals for the Python agents

`include "dv/tb/tb_axi.svh"

module tb_pool
  import slh_pkg::*;
#(
  parameter int unsigned SlcKib = 128
) (
  input logic clk_i,
  input logic rst_ni
);

  localparam int unsigned WalkCycles = slc_sets(SlcKib);
  localparam int unsigned ActivityBits = 5;

  // Flat signals driven and read by the Python agents
  `TB_AXI_SIGNALS(0)
  `TB_AXI_SIGNALS(1)
  `TB_AXI_SIGNALS(2)
  `TB_AXI_SIGNALS(3)
  `TB_AXI_SIGNALS(4)
  `TB_AXI_SIGNALS(5)
  `TB_AXI_SIGNALS(6)
  `TB_AXI_SIGNALS(7)

  `TB_DRAM_APB_SIGNALS

  int unsigned  tb_error_count;
  int unsigned  tb_deviation_count;

  // Handshakes of one cycle in one read: for port p, bits 5p to 5p+4 are
  // AW, last W, B, AR and last R
  logic [NumPoolIoPorts*ActivityBits-1:0] tb_io_activity;
  logic [4:0]                             tb_dram_activity;

  // Packed ports of the top
  `TB_AXI_PORTS(NumPoolIoPorts)

  `TB_AXI_CONNECT(0)
  `TB_AXI_CONNECT(1)
  `TB_AXI_CONNECT(2)
  `TB_AXI_CONNECT(3)
  `TB_AXI_CONNECT(4)
  `TB_AXI_CONNECT(5)
  `TB_AXI_CONNECT(6)
  `TB_AXI_CONNECT(7)

  `TB_DRAM_CONNECT

  slh_pool_top #(
    .SlcKib(SlcKib)
  ) u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    `TB_TOP_PORTS
  );

  for (genvar p = 0; p < NumPoolIoPorts; p++) begin : gen_activity
    assign tb_io_activity[ActivityBits*p+:ActivityBits] = {
      io_r_valid[p] && io_r_ready[p] && io_r[p].last,
      io_ar_valid[p] && io_ar_ready[p],
      io_b_valid[p] && io_b_ready[p],
      io_w_valid[p] && io_w_ready[p] && io_w[p].last,
      io_aw_valid[p] && io_aw_ready[p]
    };
  end

  assign tb_dram_activity = {dram_bready, dram_rready, dram_wvalid, dram_awvalid, dram_arvalid};

  // Cycle count and checks
  int unsigned cycles_since_reset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_since_reset <= 0;
    end else if (cycles_since_reset != 32'hffff_ffff) begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end

  initial begin
    tb_error_count = 0;
    tb_deviation_count = 0;
  end

  function automatic void tb_fail(string name);
    tb_error_count++;
    $error("tb_pool: check %s failed %0d cycles after reset", name, cycles_since_reset);
  endfunction

  function automatic void tb_deviate(string name, int port, int ended, int started);
    tb_deviation_count++;
    $warning("tb_pool: port %0d departs from %s %0d cycles after reset (%0d ending, %0d taken)", port, name,
             cycles_since_reset, ended, started);
  endfunction

  // Everything a port may accept or start stays low in reset
  logic any_accept;
  logic any_start;

  assign any_accept = |io_aw_ready || |io_w_ready || |io_ar_ready;
  assign any_start = |io_b_valid || |io_r_valid || dram_awvalid || dram_wvalid || dram_arvalid;

  reset_quiet: assert property (@(posedge clk_i) !rst_ni |-> !any_accept && !any_start)
    else tb_fail("reset_quiet");

  // No port takes or starts anything while the SLC tags are walked
  `TB_CHECK(walk_quiet, cycles_since_reset < WalkCycles |-> !any_accept && !any_start)

  `TB_CHECK(outputs_known, !$isunknown({io_aw_ready, io_w_ready, io_ar_ready, io_b_valid,
      io_r_valid, dram_awvalid, dram_wvalid, dram_arvalid, dram_bready, dram_rready, apb_pready,
      irq}))

  `TB_DRAM_CHECKS

  // AXI ports
  localparam int unsigned MaxOutstanding = 16;

  for (genvar p = 0; p < NumPoolIoPorts; p++) begin : gen_io_checks
    `TB_IO_CHECKS(p)

    `TB_CHECK(b_no_ex_okay, io_b_valid[p] |-> io_b[p].resp != AxiRespExOkay)
    `TB_CHECK(r_no_ex_okay, io_r_valid[p] |-> io_r[p].resp != AxiRespExOkay)

    // A full port that raises a ready, also in the cycle in which a burst
    // ends, is counted, not stopped on, so that the rest of the test still runs
    always_ff @(posedge clk_i) begin
      if (rst_ni && outstanding == MaxOutstanding && io_aw_ready[p]) begin
        tb_deviate("full_port_holds_aw", p, ended, started);
      end
      if (rst_ni && outstanding == MaxOutstanding && io_ar_ready[p]) begin
        tb_deviate("full_port_holds_ar", p, ended, started);
      end
    end
  end

endmodule
