// Outcome and follow-up work of one tracker entry
//
// When every source has answered, the class table decides the outcome once.
// We keep what it asks for (the line write, a DRAM copy for clean to physical
// storage, an SLC way drop and a filter rewrite) as pending bits that clear as
// the shared resources take them, and hand the response part to the response
// logic. The DRAM copy or persist token is then waited for until it completes.
`include "slh_assert.svh"

module slh_tracker_entry_outcome
  import slh_pkg::*;
  import slh_core_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic adm_valid_i,
    input logic adm_error_i,
    input logic settle_i,

    // What the table decides from
    input op_e           op_i,
    input lookup_rsp_t   result_i,
    input logic          superseded_i,
    input logic          full_line_i,
    input line_strb_t    wmask_i,
    input logic          snoop_line_i,
    input logic          snoop_dirty_i,
    input cluster_mask_t snoop_late_i,
    input cluster_mask_t snoop_kept_i,
    input logic          base_whole_i,
    input logic          dram_err_i,

    // Work taken by the shared resources, or sent back by the lookup
    input logic write_taken_i,
    input logic persist_taken_i,
    input logic persist_done_i,
    input logic rewrite_taken_i,
    input logic drop_taken_i,
    input logic rewrite_retry_i,
    input logic drop_retry_i,

    output logic          resolved_o,
    output logic          write_need_o,
    output logic          write_slc_o,
    output line_strb_t    write_strb_o,
    output logic          write_merge_o,
    output logic          persist_need_o,
    output logic          persist_wait_o,
    output logic          persist_barrier_o,
    output logic          drop_need_o,
    output logic          rewrite_need_o,
    output cluster_mask_t rewrite_presence_o,
    output logic          rewrite_owner_valid_o,
    output cluster_t      rewrite_owner_o,

    // Decision of this cycle
    output logic         rewrite_o,
    output logic         write_whole_o,
    output logic         with_data_o,
    output cache_state_e state_o,
    output resp_err_e    err_o
);

  logic          resolved_q;
  logic          write_need_q;
  logic          write_slc_q;
  line_strb_t    write_strb_q;
  logic          write_merge_q;
  logic          persist_need_q;
  logic          persist_wait_q;
  logic          drop_need_q;
  logic          drop_in_rewrite_q;
  logic          rewrite_need_q;
  cluster_mask_t rewrite_presence_q;
  logic          rewrite_owner_valid_q;
  cluster_t      rewrite_owner_q;

  logic          decide_write;
  logic          decide_write_slc;
  line_strb_t    decide_strb;
  logic          decide_merge;
  logic          decide_drop;
  logic          decide_rewrite;
  logic          decide_persist;
  logic          decide_barrier;
  logic          persist_barrier_q;
  cluster_mask_t new_presence;
  logic          new_owner_valid;

  slh_tracker_decide u_decide (
      .op_i             (op_i),
      .result_i         (result_i),
      .superseded_i     (superseded_i),
      .full_line_i      (full_line_i),
      .wmask_i          (wmask_i),
      .snoop_line_i     (snoop_line_i),
      .snoop_dirty_i    (snoop_dirty_i),
      .snoop_late_i     (snoop_late_i),
      .snoop_kept_i     (snoop_kept_i),
      .base_whole_i     (base_whole_i),
      .dram_err_i       (dram_err_i),
      .write_o          (decide_write),
      .write_slc_o      (decide_write_slc),
      .strb_o           (decide_strb),
      .merge_o          (decide_merge),
      .drop_o           (decide_drop),
      .rewrite_o        (decide_rewrite),
      .persist_o        (decide_persist),
      .persist_barrier_o(decide_barrier),
      .data_o           (with_data_o),
      .err_o            (err_o),
      .state_o          (state_o),
      .presence_o       (new_presence),
      .owner_valid_o    (new_owner_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolved_q <= 1'b0;
      write_need_q <= 1'b0;
      write_slc_q <= 1'b0;
      write_strb_q <= '0;
      write_merge_q <= 1'b0;
      persist_need_q <= 1'b0;
      persist_wait_q <= 1'b0;
      persist_barrier_q <= 1'b0;
      drop_need_q <= 1'b0;
      drop_in_rewrite_q <= 1'b0;
      rewrite_need_q <= 1'b0;
      rewrite_presence_q <= '0;
      rewrite_owner_valid_q <= 1'b0;
      rewrite_owner_q <= '0;
    end else begin
      if (adm_valid_i) begin
        resolved_q <= adm_error_i;
        write_merge_q <= 1'b0;
        drop_in_rewrite_q <= 1'b0;
      end

      if (settle_i) begin
        resolved_q <= 1'b1;
        write_need_q <= decide_write;
        write_slc_q <= decide_write_slc;
        write_strb_q <= decide_strb;
        write_merge_q <= decide_merge;
        persist_need_q <= decide_persist;
        persist_barrier_q <= decide_barrier;
        drop_need_q <= decide_drop;
        rewrite_need_q <= decide_rewrite;
        rewrite_presence_q <= new_presence;
        rewrite_owner_valid_q <= new_owner_valid;
        rewrite_owner_q <= result_i.filter_owner;
      end

      if (write_taken_i) begin
        write_need_q <= 1'b0;
      end

      if (persist_taken_i) begin
        persist_need_q <= 1'b0;
        persist_wait_q <= 1'b1;
      end
      if (persist_done_i) begin
        persist_wait_q <= 1'b0;
      end

      if (rewrite_taken_i) begin
        rewrite_need_q <= 1'b0;
        drop_in_rewrite_q <= drop_taken_i;
      end
      if (drop_taken_i) begin
        drop_need_q <= 1'b0;
      end
      if (rewrite_retry_i) begin
        rewrite_need_q <= 1'b1;
      end
      if (drop_retry_i || (rewrite_retry_i && drop_in_rewrite_q)) begin
        drop_need_q <= 1'b1;
      end
    end
  end

  assign resolved_o = resolved_q;
  assign write_need_o = write_need_q;
  assign write_slc_o = write_slc_q;
  assign write_strb_o = write_strb_q;
  assign write_merge_o = write_merge_q;
  assign persist_need_o = persist_need_q;
  assign persist_wait_o = persist_wait_q;
  assign persist_barrier_o = persist_barrier_q;
  assign drop_need_o = drop_need_q;
  assign rewrite_need_o = rewrite_need_q;
  assign rewrite_presence_o = rewrite_presence_q;
  assign rewrite_owner_valid_o = rewrite_owner_valid_q;
  assign rewrite_owner_o = rewrite_owner_q;
  assign rewrite_o = decide_rewrite;
  assign write_whole_o = decide_write && (decide_strb == '1);

  `SLH_ASSERT(RewriteTakesReadyDrop, rewrite_taken_i && drop_need_q |-> drop_taken_i)
  `SLH_ASSERT(FillWrittenOrDropped, settle_i && result_i.slc_fill |-> decide_write || decide_drop)
  `SLH_ASSERT(PersistDoneExpected, persist_done_i |-> persist_wait_q)
  `SLH_ASSERT(PersistBesideSlcWrite, persist_taken_i |-> !write_need_q || write_slc_q)

endmodule
