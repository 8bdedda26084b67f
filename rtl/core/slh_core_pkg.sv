// Types shared inside the core: the lookup pipeline and its clients
package slh_core_pkg;

  import slh_pkg::*;

  // Filter entry as the logic sees it. The arrays store only the tag bits and
  // rebuild the line from the set index.
  typedef logic [$clog2(NumClusters)-1:0] cluster_t;

  typedef struct packed {
    logic          valid;
    line_addr_t    line;
    cluster_mask_t presence;
    logic          owner_valid;
    cluster_t      owner;
  } filter_entry_t;

  typedef logic [FilterWayWidth-1:0] filter_way_t;

  typedef struct packed {
    filter_entry_t [FilterWays-1:0] ways;
    filter_way_t                    next_victim;
  } filter_set_t;

  // SLC tag entry and set
  typedef struct packed {
    logic       valid;
    logic       dirty;
    line_addr_t line;
  } slc_tag_t;

  typedef struct packed {
    slc_tag_t [SlcWays-1:0] ways;
    slc_way_t               next_victim;
  } slc_tag_set_t;

  // Lookup kinds. Access runs the class table for an admitted transaction.
  // FilterRewrite writes the presence and owner after a snoop timeout, and
  // allocates (with a possible back-invalidation) when the line has left the
  // filter. SlcDrop invalidates the named way without a write-back, and
  // SlcClean marks the named way clean; neither ever retries. SlcDirty looks a
  // back-invalidated line up in the SLC, marks it dirty and pins it on a hit,
  // and never allocates.
  typedef enum logic [2:0] {
    LookupAccess        = 3'd0,
    LookupFilterRewrite = 3'd1,
    LookupSlcDrop       = 3'd2,
    LookupSlcClean      = 3'd3,
    LookupSlcDirty      = 3'd4
  } lookup_kind_e;

  typedef struct packed {
    lookup_kind_e  kind;
    entry_t        entry;
    requester_t    requester;
    op_e           op;
    line_addr_t    line;
    // Write covers all 64 bytes (IO and non-snoopable writes)
    logic          full_line;
    // WriteBackFull or WriteCleanFull whose data went out with a snoop answer
    logic          superseded;
    // Region attributes
    logic          shareable;
    logic          time_critical;
    slc_way_mask_t way_mask;
    // Access only. The entry holds a line passed along the chain, which can
    // be a cluster's data that DRAM lacks.
    logic          passed_line;
    // FilterRewrite only
    cluster_mask_t rewrite_presence;
    logic          rewrite_owner_valid;
    cluster_t      rewrite_owner;
    // FilterRewrite that also drops the named SLC way, or marks it dirty
    logic          rewrite_drop;
    logic          rewrite_dirty;
    // SlcDrop, SlcClean and a FilterRewrite with either flag only
    slc_way_t      slc_way;
  } lookup_req_t;

  typedef struct packed {
    lookup_kind_e kind;
    entry_t       entry;
    line_addr_t   line;
    // Sent back to wait, with no array written and nothing else valid. The
    // line is the filter victim or a dirty SLC victim of a lookup whose
    // response left at most one cycle before this one was accepted. From the
    // second cycle after rsp_valid_o the tracker must hold such lines in its
    // own release compare and show the response's pin on pin_*_i.
    logic         retry;

    // Filter state before the lookup, and whether the filter was consulted
    logic          filter_used;
    logic          filter_hit;
    cluster_mask_t filter_presence;
    logic          filter_owner_valid;
    cluster_t      filter_owner;
    // CleanUnique whose requester is no longer present, run as ReadUnique
    logic          requester_lost;

    // Granted state, when the lookup can decide it. Otherwise the tracker
    // grants UD when dirty data was passed and UC when not.
    logic         grant_valid;
    cache_state_e grant_state;

    // Snoop round for the transaction itself
    logic          snoop_valid;
    snp_opcode_e   snoop_opcode;
    cluster_mask_t snoop_targets;
    // Dirty snoop data goes into the SLC (slc_hit or slc_fill way), or to
    // memory when neither is set
    logic          snoop_dirty_to_slc;

    // Back-invalidation of the filter victim. The SLC way that held the
    // victim line at this lookup is pinned by the entry until the
    // back-invalidation ends, and this lookup's own fill avoided it.
    logic          back_inval_valid;
    line_addr_t    back_inval_line;
    cluster_mask_t back_inval_targets;
    logic          back_inval_slc_hit;
    slc_way_t      back_inval_slc_way;

    // SLC. slc_way is the hit way or the fill way. The entry reads or writes
    // that way, and keeps it pinned, when slc_pin is set. The way is already
    // marked dirty when its line can differ from DRAM, even if the data
    // depends on a snoop, as for a read fill whose round snoops the owner
    // or whose entry holds a passed line.
    // A fill that gets no data must be dropped with SlcDrop.
    // Clean to physical storage leaves its way clean, so the entry copies the
    // line to memory when slc_dirty was set or dirty snoop data came in.
    logic       slc_hit;
    logic       slc_dirty;
    logic       slc_fill;
    slc_way_t   slc_way;
    logic       slc_pin;
    logic       slc_victim_valid;
    line_addr_t slc_victim_line;
    logic       slc_victim_dirty;

    // Read DRAM now, in parallel with any snoop round
    logic dram_read;
  } lookup_rsp_t;

  // SLC work decided by the class table
  typedef enum logic [2:0] {
    SlcPlanNone       = 3'd0,
    SlcPlanRead       = 3'd1,
    SlcPlanWrite      = 3'd2,
    SlcPlanSnoopData  = 3'd3,
    SlcPlanClean      = 3'd4,
    SlcPlanInvalidate = 3'd5
  } slc_plan_e;

  // Class table decision for one access
  typedef struct packed {
    logic          requester_lost;
    logic          grant_valid;
    cache_state_e  grant_state;
    logic          snoop_valid;
    snp_opcode_e   snoop_opcode;
    cluster_mask_t snoop_targets;
    logic          snoop_dirty_to_slc;
    // Filter entry after the lookup. An entry with no presence is invalid.
    logic          filter_write;
    logic          filter_allocate;
    cluster_mask_t presence;
    logic          owner_valid;
    cluster_t      owner;
    logic          data_needed;
    slc_plan_e     slc_plan;
  } coh_decision_t;

endpackage
