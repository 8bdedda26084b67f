// Coherent cluster port adapter
module slh_cluster_port
  import slh_pkg::*;
#(
    parameter int unsigned Cluster = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Cluster channels
    input  logic         cluster_req_valid_i,
    input  cluster_req_t cluster_req_i,
    output logic         cluster_req_credit_o,
    input  logic         cluster_rsp_valid_i,
    input  cluster_rsp_t cluster_rsp_i,
    input  logic         cluster_dat_valid_i,
    input  cluster_dat_t cluster_dat_i,
    output logic         cluster_dat_credit_o,
    output logic         home_snp_valid_o,
    output home_snp_t    home_snp_o,
    output logic         home_rsp_valid_o,
    output home_rsp_t    home_rsp_o,
    input  logic         home_rsp_credit_i,
    output logic         home_dat_valid_o,
    output home_dat_t    home_dat_o,
    input  logic         home_dat_credit_i,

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
    output logic       buf_superseded_o,
    output logic       compack_valid_o,
    output txn_id_t    compack_txn_id_o,

    // Snoop engine
    input  logic         snp_valid_i,
    input  home_snp_t    snp_i,
    output logic         srsp_valid_o,
    output cluster_rsp_t srsp_o,
    output logic         sdat_valid_o,
    output cluster_dat_t sdat_o
);

endmodule
