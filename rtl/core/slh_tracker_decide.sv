// Outcome of a settled transaction
//
// Once the snoop round, the SLC read and the DRAM read (when it still matters)
// have answered, this table decides what the entry writes, which SLC way it
// drops, whether the filter must be rewritten, and what the requester gets.
// Clean to physical storage also copies the line to DRAM, because the lookup
// has already marked its SLC way clean.
module slh_tracker_decide
  import slh_pkg::*;
  import slh_core_pkg::*;
  import slh_tracker_pkg::*;
(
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

    output logic          write_o,
    output logic          write_slc_o,
    output line_strb_t    strb_o,
    output logic          merge_o,
    output logic          drop_o,
    output logic          rewrite_o,
    output logic          persist_o,
    output logic          persist_barrier_o,
    output logic          data_o,
    output resp_err_e     err_o,
    output cache_state_e  state_o,
    output cluster_mask_t presence_o,
    output logic          owner_valid_o
);

  logic timed_out;
  logic have_line;
  logic dirty_snoop;
  logic slc_target;
  logic dram_failed;

  assign timed_out   = snoop_late_i != '0;
  assign have_line   = snoop_line_i || base_whole_i;
  assign dirty_snoop = snoop_line_i && snoop_dirty_i;
  assign slc_target  = result_i.slc_hit || result_i.slc_fill;
  assign dram_failed = dram_err_i && !snoop_line_i;

  always_comb begin
    write_o = 1'b0;
    write_slc_o = 1'b0;
    strb_o = '1;
    merge_o = 1'b0;
    drop_o = 1'b0;
    rewrite_o = 1'b0;
    persist_o = 1'b0;
    persist_barrier_o = 1'b0;
    data_o = 1'b0;
    err_o = ErrOkay;
    state_o = result_i.grant_valid ? result_i.grant_state : StateI;

    if (timed_out) begin
      // Dirty data that came in time goes into the SLC way that the lookup
      // pinned, and the filter rewrite marks that way dirty. The SLC victim and
      // the back-invalidation of the rewrite then stay the only queue lines.
      // Without a pinned way, and for a clean to physical storage, the line
      // goes to the write queue instead and any SLC copy is dropped.
      err_o = ErrNonData;
      state_o = StateI;
      rewrite_o = result_i.filter_used;
      if (dirty_snoop) begin
        write_o = 1'b1;
        write_slc_o = result_i.slc_pin && (op_i != OpCleanPhysical);
        drop_o = slc_target && !write_slc_o;
      end else begin
        drop_o = result_i.slc_fill;
        // The SLC line read for a clean to physical storage can hold beats
        // of the late answer, so we write nothing. The rewrite marks the
        // pinned way dirty again instead, because the lookup cleaned it.
        write_slc_o = (op_i == OpCleanPhysical) && result_i.slc_dirty;
      end
    end else if (is_read(op_i, result_i.requester_lost)) begin
      if (dram_failed) begin
        err_o   = ErrData;
        state_o = StateI;
        drop_o  = result_i.slc_fill;
      end else begin
        data_o = 1'b1;
        if (!result_i.grant_valid) begin
          state_o = snoop_dirty_i ? StateUD : StateUC;
        end
        write_o = result_i.slc_fill;
        write_slc_o = 1'b1;
      end
    end else if (is_io_write(op_i)) begin
      state_o = StateI;
      merge_o = 1'b1;
      if (!result_i.slc_hit && !full_line_i && !have_line) begin
        // A new way and the write queue both take whole lines only, so a
        // partial piece whose DRAM read failed writes nothing
        err_o  = ErrData;
        drop_o = result_i.slc_fill;
      end else begin
        write_o = 1'b1;
        write_slc_o = slc_target;
        strb_o = (have_line || full_line_i) ? '1 : wmask_i;
      end
    end else if (is_write_back(op_i)) begin
      merge_o = 1'b1;
      write_o = !superseded_i;
      write_slc_o = slc_target;
      drop_o = superseded_i && result_i.slc_fill;
    end else if (op_i == OpEvict) begin
      state_o = StateI;
    end else if (is_slc_clean(op_i)) begin
      // The lookup already cleaned or invalidated the way, and the dirty
      // line read from it goes to the write queue
      write_o = result_i.slc_dirty;
    end else if (op_i == OpCleanPhysical) begin
      // Cluster data is merged into the SLC first, then exactly one DRAM write
      // carries the newest line, the snoop data or else the SLC line
      write_o = dirty_snoop && result_i.slc_hit;
      write_slc_o = 1'b1;
      persist_o = 1'b1;

      // With nothing dirty to copy, an older write of the line may still sit
      // in the memory write queue. A write with no strobes behind it on the
      // one write ID completes only after that write, so we wait for it.
      persist_barrier_o = !(dirty_snoop || result_i.slc_dirty);
    end else begin
      // CleanUnique, MakeUnique and the clean operations
      if (dirty_snoop && result_i.snoop_dirty_to_slc) begin
        write_o = 1'b1;
        write_slc_o = slc_target;
      end else begin
        drop_o = result_i.slc_fill;
      end
    end
  end

  // Filter after a timeout: late clusters and those that kept a copy stay,
  // and so does anybody the round did not snoop
  always_comb begin
    presence_o = (result_i.filter_presence & ~result_i.snoop_targets) | snoop_kept_i | snoop_late_i;
    owner_valid_o = 1'b0;
    if (result_i.filter_owner_valid) begin
      owner_valid_o = !result_i.snoop_targets[result_i.filter_owner] ||
          snoop_late_i[result_i.filter_owner] || snoop_kept_i[result_i.filter_owner];
    end
  end

  // The rest of the answer is for the entry itself
  logic unused_result;

  assign unused_result = ^{
    result_i.kind,
    result_i.entry,
    result_i.line,
    result_i.retry,
    result_i.filter_hit,
    result_i.snoop_valid,
    result_i.snoop_opcode,
    result_i.back_inval_valid,
    result_i.back_inval_line,
    result_i.back_inval_targets,
    result_i.back_inval_slc_hit,
    result_i.back_inval_slc_way,
    result_i.slc_way,
    result_i.slc_pin,
    result_i.slc_victim_valid,
    result_i.slc_victim_line,
    result_i.slc_victim_dirty,
    result_i.dram_read
  };

endmodule
