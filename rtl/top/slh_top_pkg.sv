// Link between the shared home core and the cluster side of the hn build
package slh_top_pkg;

  import slh_pkg::*;

  // Cluster ports and snoop engine to the core
  typedef struct packed {
    logic [NumClusters-1:0]           adm_valid;
    adm_req_t [NumClusters-1:0]       adm_req;
    line_t [NumClusters-1:0]          buf_data;
    line_strb_t [NumClusters-1:0]     buf_strb;
    logic [NumClusters-1:0]           buf_superseded;
    logic [NumClusters-1:0]           compack_valid;
    txn_id_t [NumClusters-1:0]        compack_txn_id;
    logic [NumSnoopLanes-1:0]         snp_data_valid;
    snp_data_t [NumSnoopLanes-1:0]    snp_data;
    logic [NumEntries-1:0]            own_done_valid;
    snp_done_t [NumEntries-1:0]       own_done;
    logic [NumEntries-1:0]            bi_done_valid;
    snp_done_t [NumEntries-1:0]       bi_done;
    logic [NumClusters-1:0]           snoop_sent;
    snoop_id_mask_t [NumClusters-1:0] snoop_timeout_ids;
    logic                             snoop_timeout_valid;
    snoop_log_t                       snoop_log;
  } cluster_in_t;

  // Core to the cluster ports and snoop engine
  typedef struct packed {
    logic                         rst_n;
    logic                         init_done;
    logic [NumClusters-1:0]       adm_pop;
    logic [NumClusters-1:0]       port_rsp_valid;
    home_rsp_t [NumClusters-1:0]  port_rsp;
    logic [NumClusters-1:0]       port_dat_valid;
    home_dat_t [NumClusters-1:0]  port_dat;
    logic [NumClusters-1:0]       buf_read;
    buf_index_t [NumClusters-1:0] buf_index;
    logic [7:0]                   snoop_timeout;
    logic                         round_valid;
    snp_round_t                   round;
  } cluster_out_t;

endpackage
