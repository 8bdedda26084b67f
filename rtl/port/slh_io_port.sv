// AXI4 IO-coherent slave port
module slh_io_port
  import slh_pkg::*;
#(
    parameter build_e      Build     = BuildHn,
    parameter int unsigned Requester = FirstHnIoRequester
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // AXI4 slave
    input  logic    aw_valid_i,
    output logic    aw_ready_o,
    input  axi_ax_t aw_i,
    input  logic    w_valid_i,
    output logic    w_ready_o,
    input  axi_w_t  w_i,
    output logic    b_valid_o,
    input  logic    b_ready_i,
    output axi_b_t  b_o,
    input  logic    ar_valid_i,
    output logic    ar_ready_o,
    input  axi_ax_t ar_i,
    output logic    r_valid_o,
    input  logic    r_ready_i,
    output axi_r_t  r_o,

    // Admission
    output logic     adm_valid_o,
    output adm_req_t adm_req_o,
    input  logic     adm_pop_i,

    // Tracker
    input  logic       port_rsp_valid_i,
    input  home_rsp_t  port_rsp_i,
    input  logic       port_dat_valid_i,
    input  home_dat_t  port_dat_i,
    input  logic       buf_read_i,
    input  buf_index_t buf_index_i,
    output line_t      buf_data_o,
    output line_strb_t buf_strb_o,
    output logic       buf_superseded_o
);

endmodule
