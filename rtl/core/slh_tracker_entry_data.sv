// Line buffers of one tracker entry
//
// The own buffer collects the line from snoop data, the SLC, memory (DRAM
// beats or a whole line from the write queue) or the entry ahead on the chain,
// where a snoop beat wins over the others on every beat. The other buffer holds
// either the port's write line or the back-invalidation line, never both. The
// back-invalidation line is the one taken from the entry ahead on the victim
// line, with the beats of its own round written over it.
`include "slh_assert.svh"

module slh_tracker_entry_data
  import slh_pkg::*;
  import slh_tracker_pkg::*;
#(
    parameter int unsigned Index = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic adm_valid_i,

    // Port write line, the cycle after the buffer read
    input logic       capture_i,
    input logic       pass_i,
    input logic       pass_poison_i,
    input logic       pass_void_i,
    input logic       bi_take_i,
    input logic       bi_open_i,
    input logic       write_back_i,
    input line_t      buf_data_i,
    input line_strb_t buf_strb_i,

    // Snoop data of every lane
    input logic      [NumSnoopLanes-1:0] snp_data_valid_i,
    input snp_data_t [NumSnoopLanes-1:0] snp_data_i,

    // SLC read data and DRAM beats for this entry
    input logic        slc_valid_i,
    input line_t       slc_data_i,
    input logic        dram_valid_i,
    input beat_index_t dram_beat_i,
    input beat_t       dram_data_i,
    input logic        dram_ok_i,
    input logic        queue_valid_i,
    input line_t       queue_data_i,

    input logic merge_i,

    output line_t                         data_o,
    output line_t                         alt_o,
    output line_strb_t                    wmask_o,
    output line_t                         write_data_o,
    output logic                          base_full_o,
    output logic       [BeatsPerLine-1:0] snoop_beat_o,
    output logic                          snoop_whole_o,
    output logic       [BeatsPerLine-1:0] bi_beat_o,
    output logic                          bi_whole_o
);

  localparam entry_t ThisEntry = entry_t'(Index);

  line_t                           data_q;
  line_t                           alt_q;
  line_strb_t                      wmask_q;
  logic        [ BeatsPerLine-1:0] snoop_beats_q;
  logic        [ BeatsPerLine-1:0] base_beats_q;
  logic        [ BeatsPerLine-1:0] bi_beats_q;

  logic        [ BeatsPerLine-1:0] snoop_beat_now;
  logic        [ BeatsPerLine-1:0] bi_beat_now;

  // Snoop beats for this entry. Only the owner sends data, so each of the
  // two rounds has at most one lane in a cycle, and we pick the beat with a
  // one-hot select before it goes into the line.
  logic        [NumSnoopLanes-1:0] own_lane;
  logic        [NumSnoopLanes-1:0] bi_lane;
  beat_t                           own_data;
  beat_t                           bi_data;
  beat_index_t                     own_index;
  beat_index_t                     bi_index;

  always_comb begin
    own_data  = '0;
    bi_data   = '0;
    own_index = '0;
    bi_index  = '0;
    for (int l = 0; l < NumSnoopLanes; l++) begin
      own_lane[l] = snp_data_valid_i[l] && (snp_data_i[l].entry == ThisEntry) &&
          !snp_data_i[l].back_inval;
      bi_lane[l] = snp_data_valid_i[l] && (snp_data_i[l].entry == ThisEntry) &&
          snp_data_i[l].back_inval;
      own_data |= snp_data_i[l].data & {BeatWidth{own_lane[l]}};
      bi_data |= snp_data_i[l].data & {BeatWidth{bi_lane[l]}};
      own_index |= snp_data_i[l].beat & {BeatIndexWidth{own_lane[l]}};
      bi_index |= snp_data_i[l].beat & {BeatIndexWidth{bi_lane[l]}};
    end
    snoop_beat_now = '0;
    bi_beat_now = '0;
    snoop_beat_now[own_index] = own_lane != '0;
    bi_beat_now[bi_index] = bi_lane != '0;
  end

  // Line buffers
  always_ff @(posedge clk_i) begin
    if (capture_i || bi_take_i) begin
      alt_q <= buf_data_i;
    end else if (bi_lane != '0) begin
      alt_q[BeatWidth*bi_index+:BeatWidth] <= bi_data;
    end

    if (own_lane != '0) begin
      data_q[BeatWidth*own_index+:BeatWidth] <= own_data;
    end else if (slc_valid_i) begin
      data_q <= (data_q & beat_mask(snoop_beats_q)) | (slc_data_i & ~beat_mask(snoop_beats_q));
    end else if (pass_i && !pass_void_i) begin
      data_q <= (data_q & beat_mask(snoop_beats_q)) | (buf_data_i & ~beat_mask(snoop_beats_q));
    end else if (queue_valid_i) begin
      data_q <= (data_q & beat_mask(snoop_beats_q)) | (queue_data_i & ~beat_mask(snoop_beats_q));
    end else if (dram_valid_i && !snoop_beats_q[dram_beat_i]) begin
      data_q[BeatWidth*dram_beat_i+:BeatWidth] <= dram_data_i;
    end
  end

  // Which bytes and beats are known
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wmask_q <= '0;
      snoop_beats_q <= '0;
      base_beats_q <= '0;
      bi_beats_q <= '0;
    end else begin
      if (adm_valid_i) begin
        wmask_q <= '0;
        snoop_beats_q <= '0;
        base_beats_q <= '0;
      end
      if (pass_i && !pass_poison_i) begin
        base_beats_q <= '1;
      end
      if (pass_i && pass_void_i) begin
        base_beats_q <= '0;
      end
      if (bi_open_i) begin
        bi_beats_q <= '0;
      end else begin
        bi_beats_q <= bi_beats_q | bi_beat_now;
      end
      if (capture_i) begin
        wmask_q <= write_back_i ? '1 : buf_strb_i;
      end
      if (!adm_valid_i) begin
        snoop_beats_q <= snoop_beats_q | snoop_beat_now;
      end
      if (slc_valid_i || queue_valid_i) begin
        base_beats_q <= '1;
      end
      if (dram_valid_i && dram_ok_i) begin
        base_beats_q[dram_beat_i] <= 1'b1;
      end
    end
  end

  // Write line: the port's strobed bytes over the own buffer
  assign write_data_o = merge_i ? ((alt_q & byte_mask(
      wmask_q
  )) | (data_q & ~byte_mask(
      wmask_q
  ))) : data_q;

  assign data_o = data_q;
  assign alt_o = alt_q;
  assign wmask_o = wmask_q;
  assign base_full_o = base_beats_q == '1;
  assign snoop_beat_o = snoop_beat_now;
  assign snoop_whole_o = snoop_beats_q == '1;
  assign bi_beat_o = bi_beat_now;
  assign bi_whole_o = (bi_beats_q | bi_beat_now) == '1;

  `SLH_ASSERT(OneSnoopLanePerRound, $onehot0(own_lane) && $onehot0(bi_lane))
  `SLH_ASSERT(PassNotWithOtherSource,
              pass_i |-> !capture_i && !slc_valid_i && !queue_valid_i && !dram_valid_i)
  `SLH_ASSERT(BiTakeNotWithOtherSource, bi_take_i |-> !capture_i && (bi_beat_now == '0))
  `SLH_ASSERT(EmptyPassWithoutPoison, pass_i && pass_void_i |-> !pass_poison_i)

endmodule
