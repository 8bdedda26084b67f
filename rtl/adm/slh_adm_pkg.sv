// Types shared by the admission units and the tops
package slh_adm_pkg;

  import slh_pkg::*;

  // One requester (or SlotIdle) per slot, slot 0 in the low bits
  typedef requester_t [NumSlots-1:0] slot_table_t;

  // How many reserved entries of a cluster may hold time-critical work, 1 or 2
  typedef logic [1:0] tc_limit_t;

  localparam tc_limit_t TcLimitReset = 2'd1;

  typedef logic [NumRegions-1:0] region_mask_t;

  function automatic slot_table_t reset_slot_table(build_e build);
    slot_table_t table_value;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      table_value[slot] = reset_slot_owner(build, slot_index_t'(slot));
    end
    return table_value;
  endfunction

endpackage
