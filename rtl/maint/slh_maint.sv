// Maintenance engine, requester 8
//
// A command from the register window feeds the line source, and each line
// becomes an ordinary request that we offer to admission like a port head.
// Every line in the tracker keeps a row here, indexed by its transaction tag,
// so completions and DRAM write errors find their line. The command ends when
// the source is used up and every row is free again.
`include "slh_assert.svh"

module slh_maint
  import slh_pkg::*;
  import slh_core_pkg::*;
  import slh_maint_pkg::*;
#(
    parameter  build_e      Build       = BuildHn,
    parameter  int unsigned SlcKib      = 128,
    localparam int unsigned SlcSetWidth = $clog2(slc_sets(SlcKib))
) (
    input logic clk_i,
    input logic rst_ni,

    // Register window and interrupt events
    input  logic     reg_valid_i,
    input  reg_req_t reg_i,
    output reg_rsp_t reg_o,
    output logic     done_o,
    output logic     error_o,

    input region_cfg_t [NumRegions-1:0] regions_i,
    input logic                         init_done_i,

    // Admission
    output logic     adm_valid_o,
    output adm_req_t adm_req_o,
    input  logic     adm_pop_i,

    // Completions, and DRAM write responses of clean to physical storage
    input logic                        rsp_valid_i,
    input home_rsp_t                   rsp_i,
    input logic                        write_done_valid_i,
    input entry_t                      write_done_entry_i,
    input line_addr_t                  write_done_line_i,
    input resp_err_e                   write_done_err_i,
    input requester_t [NumEntries-1:0] txn_requester_i,

    // SLC tag walk
    output logic                           walk_req_o,
    output logic         [SlcSetWidth-1:0] walk_set_o,
    input  logic                           walk_ready_i,
    input  logic                           walk_valid_i,
    input  slc_tag_set_t                   walk_set_i
);

  localparam int unsigned Rows = maint_rows(Build);
  localparam int unsigned RowWidth = $clog2(Rows);

  typedef logic [RowWidth-1:0] row_t;

  // Registers
  maint_cmd_t cmd;
  logic       start;
  logic       abort;
  logic       busy;
  logic       command_end;
  logic       line_done;
  logic       line_failed;
  line_addr_t fail_line;
  resp_err_e  fail_cause;

  slh_maint_regs u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .reg_valid_i  (reg_valid_i),
      .reg_i        (reg_i),
      .reg_o        (reg_o),
      .cmd_o        (cmd),
      .start_o      (start),
      .abort_o      (abort),
      .busy_o       (busy),
      .end_i        (command_end),
      .line_done_i  (line_done),
      .line_failed_i(line_failed),
      .fail_line_i  (fail_line),
      .fail_cause_i (fail_cause),
      .done_o       (done_o),
      .error_o      (error_o)
  );

  // Line source
  logic       source_valid;
  line_addr_t source_line;
  logic       source_take;
  logic       source_done;

  slh_maint_source #(
      .SlcKib(SlcKib)
  ) u_source (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .abort_i     (abort),
      .cmd_i       (cmd),
      .regions_i   (regions_i),
      .line_valid_o(source_valid),
      .line_o      (source_line),
      .line_take_i (source_take),
      .done_o      (source_done),
      .walk_req_o  (walk_req_o),
      .walk_set_o  (walk_set_o),
      .walk_ready_i(walk_ready_i),
      .walk_valid_i(walk_valid_i),
      .walk_set_i  (walk_set_i)
  );

  // Rows of lines in flight, the offered head included
  logic       [Rows-1:0] row_valid_q;
  line_addr_t [Rows-1:0] row_line_q;
  logic       [Rows-1:0] row_write_error_q;
  logic                  free_found;
  row_t                  free_row;

  always_comb begin
    free_found = 1'b0;
    free_row   = '0;
    for (int row = Rows - 1; row >= 0; row--) begin
      if (!row_valid_q[row]) begin
        free_found = 1'b1;
        free_row   = row_t'(row);
      end
    end
  end

  // Head offered to admission
  op_e        op_q;
  logic       head_valid_q;
  row_t       head_row_q;
  line_addr_t head_line_q;

  // Like a port, we offer nothing before the init walk is done, because the
  // scheduler admits whatever is offered
  assign source_take = busy && !abort && init_done_i && source_valid && free_found && (!head_valid_q || adm_pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q         <= OpIllegal;
      head_valid_q <= 1'b0;
      head_row_q   <= '0;
      head_line_q  <= '0;
    end else begin
      if (start) begin
        op_q <= line_op(cmd.op);
      end
      if (adm_pop_i) begin
        head_valid_q <= 1'b0;
      end
      if (source_take) begin
        head_valid_q <= 1'b1;
        head_row_q   <= free_row;
        head_line_q  <= source_line;
      end
    end
  end

  assign adm_valid_o = head_valid_q;

  always_comb begin
    adm_req_o        = '0;
    adm_req_o.op     = op_q;
    adm_req_o.line   = head_line_q;
    adm_req_o.txn_id = txn_id_t'(head_row_q);
  end

  // Completions
  row_t                  rsp_row;
  line_addr_t            rsp_line;
  logic                  rsp_write_error;
  logic       [Rows-1:0] write_error_match;

  assign rsp_row = row_t'(rsp_i.txn_id);

  always_comb begin
    rsp_line        = '0;
    rsp_write_error = 1'b0;
    for (int unsigned row = 0; row < Rows; row++) begin
      if (rsp_row == row_t'(row)) begin
        rsp_line        = row_line_q[row];
        rsp_write_error = row_write_error_q[row];
      end
    end
  end

  // Only clean to physical storage asks for its write response, and we keep
  // one line operation per line, so the line names the row.
  logic write_done_own;

  assign write_done_own = write_done_valid_i &&
      (txn_requester_i[write_done_entry_i] == requester_t'(MaintRequester));

  always_comb begin
    for (int unsigned row = 0; row < Rows; row++) begin
      write_error_match[row] = write_done_own && (write_done_err_i != ErrOkay) &&
          row_valid_q[row] && (row_line_q[row] == write_done_line_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q       <= '0;
      row_write_error_q <= '0;
    end else begin
      row_write_error_q <= row_write_error_q | write_error_match;
      if (rsp_valid_i) begin
        for (int unsigned row = 0; row < Rows; row++) begin
          if (rsp_row == row_t'(row)) begin
            row_valid_q[row] <= 1'b0;
          end
        end
      end
      if (source_take) begin
        row_valid_q[free_row]       <= 1'b1;
        row_write_error_q[free_row] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (source_take) begin
      row_line_q[free_row] <= source_line;
    end
  end

  assign line_done   = rsp_valid_i;
  assign line_failed = rsp_valid_i && ((rsp_i.err != ErrOkay) || rsp_write_error);
  assign fail_line   = rsp_line;
  assign fail_cause  = (rsp_i.err != ErrOkay) ? rsp_i.err : ErrData;

  // End of the command
  assign command_end = busy && source_done && (row_valid_q == '0);

  // Checks
`ifdef SLH_ASSERTS_ON
  function automatic logic lines_unique(logic [Rows-1:0] valid, line_addr_t [Rows-1:0] lines);
    for (int unsigned first = 0; first < Rows; first++) begin
      for (int unsigned second = first + 1; second < Rows; second++) begin
        if (valid[first] && valid[second] && (lines[first] == lines[second])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  logic rsp_for_head;

  assign rsp_for_head = head_valid_q && (rsp_row == head_row_q);
`endif

  `SLH_ASSERT_INIT(rows_fit_tag, RowWidth <= TxnIdWidth)
  `SLH_ASSERT(one_line_per_row, lines_unique(row_valid_q, row_line_q))
  `SLH_ASSERT(head_has_row, head_valid_q |-> row_valid_q[head_row_q])
  `SLH_ASSERT(pop_only_head, adm_pop_i |-> head_valid_q)
  `SLH_ASSERT(response_for_admitted_row,
              rsp_valid_i |-> (32'(rsp_i.txn_id) < Rows) && row_valid_q[rsp_row] && !rsp_for_head)
  `SLH_ASSERT(response_grants_nothing, rsp_valid_i |-> rsp_i.state == StateI)
  `SLH_ASSERT(head_held_until_admitted, head_valid_q && !adm_pop_i |=> head_valid_q && $stable
                                        (adm_req_o))
  `SLH_ASSERT(rows_only_while_busy, (row_valid_q != '0) |-> busy)
  `SLH_ASSERT(nothing_offered_before_init, adm_valid_o |-> init_done_i)
  `SLH_COVER(all_rows_used, row_valid_q == '1)
  `SLH_COVER(dram_write_error_counted, line_failed && rsp_write_error)
  `SLH_COVER(aborted_with_lines_in_flight, abort && (row_valid_q != '0))

endmodule
