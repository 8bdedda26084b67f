// Memory pool: eight non-coherent AXI ports, no snoop filter and no snoop engine
module slh_pool_top
  import slh_pkg::*;
  import slh_adm_pkg::*;
#(
    parameter int unsigned SlcKib = 128
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4 slave ports
    input  logic    [NumPoolIoPorts-1:0] io_aw_valid_i,
    output logic    [NumPoolIoPorts-1:0] io_aw_ready_o,
    input  axi_ax_t [NumPoolIoPorts-1:0] io_aw_i,
    input  logic    [NumPoolIoPorts-1:0] io_w_valid_i,
    output logic    [NumPoolIoPorts-1:0] io_w_ready_o,
    input  axi_w_t  [NumPoolIoPorts-1:0] io_w_i,
    output logic    [NumPoolIoPorts-1:0] io_b_valid_o,
    input  logic    [NumPoolIoPorts-1:0] io_b_ready_i,
    output axi_b_t  [NumPoolIoPorts-1:0] io_b_o,
    input  logic    [NumPoolIoPorts-1:0] io_ar_valid_i,
    output logic    [NumPoolIoPorts-1:0] io_ar_ready_o,
    input  axi_ax_t [NumPoolIoPorts-1:0] io_ar_i,
    output logic    [NumPoolIoPorts-1:0] io_r_valid_o,
    input  logic    [NumPoolIoPorts-1:0] io_r_ready_i,
    output axi_r_t  [NumPoolIoPorts-1:0] io_r_o,

    // AXI4 master to the DRAM controller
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

    // APB4
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [ApbDataWidth-1:0] apb_pwdata_i,
    input  logic [             3:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    output logic [ApbDataWidth-1:0] apb_prdata_o,
    output logic                    apb_pready_o,
    output logic                    apb_pslverr_o,

    output logic irq_o
);

  `include "slh_assert.svh"

  localparam build_e Build = BuildPool;

  // The pool build has no cluster ports and no snoop engine, so the core's
  // link to them stays idle.
  slh_home_core #(
      .Build (Build),
      .SlcKib(SlcKib)
  ) u_core (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cluster_i      ('0),
      /* verilator lint_off PINCONNECTEMPTY */
      .cluster_o      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .io_aw_valid_i  (io_aw_valid_i),
      .io_aw_ready_o  (io_aw_ready_o),
      .io_aw_i        (io_aw_i),
      .io_w_valid_i   (io_w_valid_i),
      .io_w_ready_o   (io_w_ready_o),
      .io_w_i         (io_w_i),
      .io_b_valid_o   (io_b_valid_o),
      .io_b_ready_i   (io_b_ready_i),
      .io_b_o         (io_b_o),
      .io_ar_valid_i  (io_ar_valid_i),
      .io_ar_ready_o  (io_ar_ready_o),
      .io_ar_i        (io_ar_i),
      .io_r_valid_o   (io_r_valid_o),
      .io_r_ready_i   (io_r_ready_i),
      .io_r_o         (io_r_o),
      .dram_aw_valid_o(dram_aw_valid_o),
      .dram_aw_ready_i(dram_aw_ready_i),
      .dram_aw_o      (dram_aw_o),
      .dram_w_valid_o (dram_w_valid_o),
      .dram_w_ready_i (dram_w_ready_i),
      .dram_w_o       (dram_w_o),
      .dram_b_valid_i (dram_b_valid_i),
      .dram_b_ready_o (dram_b_ready_o),
      .dram_b_i       (dram_b_i),
      .dram_ar_valid_o(dram_ar_valid_o),
      .dram_ar_ready_i(dram_ar_ready_i),
      .dram_ar_o      (dram_ar_o),
      .dram_r_valid_i (dram_r_valid_i),
      .dram_r_ready_o (dram_r_ready_o),
      .dram_r_i       (dram_r_i),
      .apb_psel_i     (apb_psel_i),
      .apb_penable_i  (apb_penable_i),
      .apb_pwrite_i   (apb_pwrite_i),
      .apb_paddr_i    (apb_paddr_i),
      .apb_pwdata_i   (apb_pwdata_i),
      .apb_pstrb_i    (apb_pstrb_i),
      .apb_pprot_i    (apb_pprot_i),
      .apb_prdata_o   (apb_prdata_o),
      .apb_pready_o   (apb_pready_o),
      .apb_pslverr_o  (apb_pslverr_o),
      .irq_o          (irq_o)
  );

  // Checks
  `SLH_ASSERT_KNOWN(io_outputs_known, {io_aw_ready_o, io_w_ready_o, io_b_valid_o, io_ar_ready_o,
                                       io_r_valid_o}, clk_i, rst_ni)

endmodule
