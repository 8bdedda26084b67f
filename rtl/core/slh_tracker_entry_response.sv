// Response and CompAck of one tracker entry
//
// Once the outcome is decided the entry sends either one dataless response or
// four data beats in order. A cluster read then owes a CompAck, and a timer
// finishes the line without it when the cluster is late.
`include "slh_assert.svh"

module slh_tracker_entry_response
  import slh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [7:0] compack_timeout_i,

    // Admission
    input logic      adm_valid_i,
    input resp_err_e adm_err_i,
    input logic      adm_compack_i,

    // Decision
    input logic         settle_i,
    input logic         with_data_i,
    input cache_state_e state_i,
    input resp_err_e    err_i,

    // A failed DRAM write of a clean to physical storage
    input logic persist_error_i,

    input logic    ready_i,
    input txn_id_t txn_id_i,
    input line_t   data_i,

    // Requester port
    output logic      rsp_req_o,
    output home_rsp_t rsp_o,
    input  logic      rsp_grant_i,
    output logic      dat_req_o,
    output logic      dat_first_o,
    output home_dat_t dat_o,
    input  logic      dat_grant_i,
    input  logic      compack_valid_i,
    input  txn_id_t   compack_txn_id_i,

    output logic         last_o,
    output logic         responded_o,
    output logic         compack_need_o,
    output cache_state_e state_o,
    output logic         compack_miss_o
);

  // The timer is one bit wider than the register, so that the largest
  // contract is still reached before it wraps
  localparam int unsigned TimerWidth = 9;

  logic                          with_data_q;
  logic                          responded_q;
  beat_index_t                   dat_beat_q;
  cache_state_e                  state_q;
  resp_err_e                     err_q;
  logic                          compack_need_q;
  logic         [TimerWidth-1:0] compack_timer_q;

  logic                          last_response;
  logic                          compack_expired;

  assign rsp_req_o = ready_i && !responded_q && !with_data_q;
  assign rsp_o = '{txn_id: txn_id_i, state: state_q, err: err_q};
  assign dat_req_o = ready_i && !responded_q && with_data_q;
  assign dat_first_o = dat_beat_q == '0;
  assign dat_o = '{
          txn_id: txn_id_i,
          state: state_q,
          err: ErrOkay,
          beat: dat_beat_q,
          data: data_i[BeatWidth*dat_beat_q+:BeatWidth]
      };

  // The timer starts as the last beat reaches the pins and CompAck comes
  // from the pins unregistered, so it needs no allowance beyond the contract
  assign compack_expired = compack_timer_q >= TimerWidth'(compack_timeout_i);

  assign last_response = (rsp_req_o && rsp_grant_i) ||
      (dat_req_o && dat_grant_i && (dat_beat_q == beat_index_t'(BeatsPerLine - 1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      with_data_q <= 1'b0;
      responded_q <= 1'b0;
      dat_beat_q <= '0;
      state_q <= StateI;
      err_q <= ErrOkay;
      compack_need_q <= 1'b0;
      compack_timer_q <= '0;
    end else begin
      if (adm_valid_i) begin
        with_data_q <= 1'b0;
        responded_q <= 1'b0;
        dat_beat_q <= '0;
        state_q <= StateI;
        err_q <= adm_err_i;
        compack_need_q <= adm_compack_i;
        compack_timer_q <= '0;
      end

      if (settle_i) begin
        with_data_q <= with_data_i;
        state_q <= state_i;
        err_q <= err_i;
      end
      if (persist_error_i) begin
        state_q <= StateI;
        err_q   <= ErrData;
      end

      if (dat_req_o && dat_grant_i) begin
        dat_beat_q <= dat_beat_q + 1'b1;
      end
      if (last_response) begin
        responded_q <= 1'b1;
        compack_timer_q <= '0;
      end

      // CompAck, or its timer
      if (responded_q && compack_need_q) begin
        compack_timer_q <= compack_timer_q + 1'b1;
        if (compack_valid_i && (compack_txn_id_i == txn_id_i)) begin
          compack_need_q <= 1'b0;
        end else if (compack_expired) begin
          compack_need_q <= 1'b0;
        end
      end
    end
  end

  assign compack_miss_o = responded_q && compack_need_q &&
      !(compack_valid_i && (compack_txn_id_i == txn_id_i)) && compack_expired;

  assign last_o = last_response;
  assign responded_o = responded_q;
  assign compack_need_o = compack_need_q;
  assign state_o = state_q;

  `SLH_ASSERT(BeatsOnlyAfterStart, dat_req_o && !dat_first_o |-> dat_grant_i)
  `SLH_ASSERT(PersistErrorBeforeResponse, persist_error_i |-> !responded_q && !with_data_q)
  `SLH_ASSERT(NoDataWithError, dat_req_o |-> err_q == ErrOkay)
  `SLH_ASSERT(ErrorResponseIsStateI, rsp_req_o && (err_q != ErrOkay) |-> state_q == StateI)
  `SLH_ASSERT(CompAckTimerNeverWraps, compack_timer_q != '1)
  `SLH_COVER(CompAckMissed, compack_miss_o)

endmodule
