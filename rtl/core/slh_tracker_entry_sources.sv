// Data sources of one tracker entry
//
// The lookup answer starts up to three sources of the line at once: the own
// snoop round, an SLC read on a hit and a DRAM read. Each is tracked by its
// own pending bit until it answers. A dirty SLC victim is also read out to the
// victim buffer here before the fill can overwrite its way.
`include "slh_assert.svh"

module slh_tracker_entry_sources
  import slh_pkg::*;
#(
    parameter int unsigned Index = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic adm_valid_i,
    input logic run_i,
    input logic clear_i,

    // Access answer of the lookup
    input logic       answer_i,
    input logic       round_open_i,
    input logic       victim_open_i,
    input line_addr_t victim_line_i,
    input logic       slc_read_open_i,
    input logic       dram_open_i,

    // Own snoop round
    output logic          round_req_o,
    output snp_round_t    round_o,
    input  logic          round_grant_i,
    input  snp_opcode_e   round_opcode_i,
    input  cluster_mask_t round_targets_i,
    input  line_addr_t    line_i,
    input  logic          own_done_valid_i,
    input  snp_done_t     own_done_i,
    output logic          round_busy_o,
    output logic          snoop_line_o,
    output logic          snoop_dirty_o,
    output cluster_mask_t snoop_late_o,
    output cluster_mask_t snoop_kept_o,

    // SLC reads
    output logic       victim_claim_o,
    output logic       victim_read_o,
    output line_addr_t victim_line_o,
    output logic       slc_read_o,
    input  logic       slc_taken_i,
    input  logic       slc_rsp_valid_i,
    input  entry_t     slc_rsp_entry_i,
    output logic       slc_here_o,

    // DRAM read
    input  logic   mem_rd_data_valid_i,
    input  entry_t mem_rd_data_entry_i,
    input  logic   mem_rd_data_err_i,
    input  logic   mem_queue_valid_i,
    input  entry_t mem_queue_entry_i,
    output logic   dram_here_o,
    output logic   queue_here_o,
    output logic   dram_busy_o,
    output logic   dram_err_o,

    output logic round_settled_o,
    output logic read_settled_o,
    output logic dram_settled_o
);

  localparam entry_t ThisEntry = entry_t'(Index);

  // Own snoop round
  logic                             round_need_q;
  logic                             round_busy_q;
  logic                             snoop_line_q;
  logic                             snoop_dirty_q;
  cluster_mask_t                    snoop_late_q;
  cluster_mask_t                    snoop_kept_q;

  // SLC victim and data reads
  logic                             victim_claim_q;
  line_addr_t                       victim_line_q;
  logic                             slc_read_need_q;
  logic                             slc_read_busy_q;

  // DRAM read
  logic                             dram_busy_q;
  logic          [BeatIndexWidth:0] dram_beats_q;
  logic                             dram_err_q;

  logic                             done_own;
  logic                             slc_rsp_here;
  logic                             dram_beat_here;
  logic                             queue_line_here;
  logic                             want_victim_read;
  logic                             want_slc_read;

  assign done_own = own_done_valid_i && round_busy_q;
  assign slc_rsp_here = slc_rsp_valid_i && (slc_rsp_entry_i == ThisEntry) && slc_read_busy_q;
  assign dram_beat_here = mem_rd_data_valid_i && (mem_rd_data_entry_i == ThisEntry) && dram_busy_q;
  assign queue_line_here = mem_queue_valid_i && (mem_queue_entry_i == ThisEntry) && dram_busy_q;

  // The victim read goes first, because the fill overwrites its way. The read
  // of the own line waits until the SLC writes of the entries ahead are taken.
  assign want_victim_read = run_i && victim_claim_q;
  assign want_slc_read = run_i && clear_i && slc_read_need_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_need_q <= 1'b0;
      round_busy_q <= 1'b0;
      snoop_line_q <= 1'b0;
      snoop_dirty_q <= 1'b0;
      snoop_late_q <= '0;
      snoop_kept_q <= '0;
      victim_claim_q <= 1'b0;
      victim_line_q <= '0;
      slc_read_need_q <= 1'b0;
      slc_read_busy_q <= 1'b0;
      dram_busy_q <= 1'b0;
      dram_beats_q <= '0;
      dram_err_q <= 1'b0;
    end else begin
      if (adm_valid_i) begin
        snoop_line_q <= 1'b0;
        snoop_dirty_q <= 1'b0;
        snoop_late_q <= '0;
        snoop_kept_q <= '0;
        dram_err_q <= 1'b0;
      end

      if (answer_i) begin
        round_need_q <= round_open_i;
        victim_claim_q <= victim_open_i;
        victim_line_q <= victim_line_i;
        slc_read_need_q <= slc_read_open_i;
        if (dram_open_i) begin
          dram_busy_q  <= 1'b1;
          dram_beats_q <= '0;
        end
      end

      if (round_req_o && round_grant_i) begin
        round_need_q <= 1'b0;
        round_busy_q <= 1'b1;
      end
      if (done_own) begin
        round_busy_q  <= 1'b0;
        snoop_line_q  <= own_done_i.data;
        snoop_dirty_q <= own_done_i.data && own_done_i.pass_dirty;
        snoop_late_q  <= own_done_i.timed_out;
        snoop_kept_q  <= own_done_i.kept_copy;
      end

      if (slc_taken_i) begin
        if (want_victim_read) begin
          victim_claim_q <= 1'b0;
        end else if (want_slc_read) begin
          slc_read_need_q <= 1'b0;
          slc_read_busy_q <= 1'b1;
        end
      end
      if (slc_rsp_here) begin
        slc_read_busy_q <= 1'b0;
      end

      if (dram_beat_here) begin
        dram_beats_q <= dram_beats_q + 1'b1;
        if (mem_rd_data_err_i) begin
          dram_err_q <= 1'b1;
        end
        if (dram_beats_q == (BeatIndexWidth + 1)'(BeatsPerLine - 1)) begin
          dram_busy_q <= 1'b0;
        end
      end
      if (queue_line_here) begin
        dram_busy_q <= 1'b0;
      end
    end
  end

  assign round_req_o = run_i && round_need_q;
  assign round_o = '{
          entry: ThisEntry,
          back_inval: 1'b0,
          opcode: round_opcode_i,
          targets: round_targets_i,
          line: line_i
      };
  assign round_busy_o = round_busy_q;
  assign snoop_line_o = snoop_line_q;
  assign snoop_dirty_o = snoop_dirty_q;
  assign snoop_late_o = snoop_late_q;
  assign snoop_kept_o = snoop_kept_q;
  assign victim_claim_o = victim_claim_q;
  assign victim_read_o = want_victim_read;
  assign victim_line_o = victim_line_q;
  assign slc_read_o = want_slc_read;
  assign slc_here_o = slc_rsp_here;
  assign dram_here_o = dram_beat_here;
  assign queue_here_o = queue_line_here;
  assign dram_busy_o = dram_busy_q;
  assign dram_err_o = dram_err_q;

  // Settled: every source that can decide the outcome has answered
  assign round_settled_o = !round_need_q && !round_busy_q;
  assign read_settled_o = !slc_read_need_q && !slc_read_busy_q;
  assign dram_settled_o = !dram_busy_q || snoop_line_q || (snoop_late_q != '0);

  logic unused_done;

  assign unused_done = ^own_done_i.answered;

  `SLH_ASSERT(SlcDataExpected,
              slc_rsp_valid_i && (slc_rsp_entry_i == ThisEntry) |-> slc_read_busy_q)
  `SLH_ASSERT(DramDataExpected,
              mem_rd_data_valid_i && (mem_rd_data_entry_i == ThisEntry) |-> dram_busy_q)
  `SLH_ASSERT(
      QueueLineExpected,
      mem_queue_valid_i && (mem_queue_entry_i == ThisEntry) |-> dram_busy_q && (dram_beats_q == '0))

endmodule
