// Types shared by the admission units and the tops
package slh_adm_pkg;

  import slh_pkg::*;

  // One requester (or SlotIdle) per slot, slot 0 in the low bits
  typedef requester_t [NumSlots-1:0] slot_table_t;

  // Record of one admission, from the scheduler to the region stage
  typedef struct packed {
    entry_t     entry;
    requester_t requester;
    adm_req_t   req;
    stamp_t     eligible_stamp;
    logic       reclaimed;
  } sched_t;

  function automatic slot_table_t reset_slot_table(build_e build);
    slot_table_t table_value;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      table_value[slot] = reset_slot_owner(build, slot_index_t'(slot));
    end
    return table_value;
  endfunction

endpackage
