// Set-per-row RAM of the lookup pipeline, on a two-port RAM
//
// The read port takes a set in stage 0 and the write port writes back the
// set that left stage 2 one cycle earlier, from a register, so a lookup can
// enter every cycle. A write reaches the RAM two cycles after the read of a
// lookup right behind it, so stage 1 takes the newest image of its set from
// stage 2, the write register or the last written set before the RAM data.
`include "slh_assert.svh"

module slh_lookup_store #(
    parameter  int unsigned Sets     = 256,
    parameter  int unsigned Width    = 64,
    localparam int unsigned SetWidth = $clog2(Sets)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic init_done_o,

    // Stage 0
    input logic                read_i,
    input logic [SetWidth-1:0] read_set_i,

    // Stage 2. write_data_i is the set as the lookup leaves it, in every
    // stage-2 cycle, and write_i sends it to the RAM.
    output logic [   Width-1:0] data_o,
    output logic [SetWidth-1:0] data_set_o,
    input  logic                write_i,
    input  logic [SetWidth-1:0] write_set_i,
    input  logic [   Width-1:0] write_data_i
);

  localparam logic [SetWidth-1:0] LastSet = SetWidth'(Sets - 1);

  // Init walk
  logic                init_done_q;
  logic [SetWidth-1:0] init_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_set_q  <= '0;
    end else if (!init_done_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == LastSet) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // Pipeline registers. Stage 3 holds the set that left stage 2 and is
  // written now, and stage 4 the set written one cycle ago. Both keep their
  // image for forwarding whether the lookup wrote or not.
  logic                stage1_valid_q;
  logic [SetWidth-1:0] stage1_set_q;
  logic                stage1_read_q;
  logic                stage2_valid_q;
  logic [SetWidth-1:0] stage2_set_q;
  logic [   Width-1:0] stage2_ram_q;
  logic                stage2_forward_q;
  logic [   Width-1:0] stage2_forward_data_q;
  logic                stage3_valid_q;
  logic                stage3_write_q;
  logic [SetWidth-1:0] stage3_set_q;
  logic [   Width-1:0] stage3_data_q;
  logic                stage4_valid_q;
  logic [SetWidth-1:0] stage4_set_q;
  logic [   Width-1:0] stage4_data_q;

  // RAM. A read of the set being written in the same cycle is left out,
  // because the macros do not resolve the collision. That set is in stage 4
  // when the read reaches stage 1, so forwarding covers it.
  logic                ram_read;
  logic                ram_write;
  logic [SetWidth-1:0] ram_write_set;
  logic [   Width-1:0] ram_write_data;
  logic [   Width-1:0] ram_rdata;

  assign ram_write      = !init_done_q || stage3_write_q;
  assign ram_write_set  = init_done_q ? stage3_set_q : init_set_q;
  assign ram_write_data = init_done_q ? stage3_data_q : '0;
  assign ram_read       = read_i && !(stage3_write_q && (stage3_set_q == read_set_i));

  slh_ram_2p #(
      .DEPTH      (Sets),
      .WIDTH      (Width),
      .WHOLE_WORDS(1'b1)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (ram_read),
      .read_addr_i (read_set_i),
      .rdata_o     (ram_rdata),
      .write_i     (ram_write),
      .write_addr_i(ram_write_set),
      .wdata_i     (ram_write_data),
      .wmask_i     ('1)
  );

  // Newest image for stage 1, stage 2 first. The lookup ahead hands over its
  // set whether it writes or not, which keeps the late write decision off the
  // forwarding select.
  logic stage2_follows;
  logic stage3_follows;
  logic stage4_follows;

  assign stage2_follows = stage2_valid_q && (stage2_set_q == stage1_set_q);
  assign stage3_follows = stage3_valid_q && (stage3_set_q == stage1_set_q);
  assign stage4_follows = stage4_valid_q && (stage4_set_q == stage1_set_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q   <= 1'b0;
      stage1_set_q     <= '0;
      stage1_read_q    <= 1'b0;
      stage2_valid_q   <= 1'b0;
      stage2_set_q     <= '0;
      stage2_forward_q <= 1'b0;
      stage3_valid_q   <= 1'b0;
      stage3_write_q   <= 1'b0;
      stage3_set_q     <= '0;
      stage4_valid_q   <= 1'b0;
      stage4_set_q     <= '0;
    end else begin
      stage1_valid_q <= read_i;
      stage1_read_q  <= ram_read;
      stage2_valid_q <= stage1_valid_q;
      stage3_valid_q <= stage2_valid_q;
      stage3_write_q <= write_i;
      stage4_valid_q <= stage3_valid_q;
      if (read_i) begin
        stage1_set_q <= read_set_i;
      end
      if (stage1_valid_q) begin
        stage2_set_q     <= stage1_set_q;
        stage2_forward_q <= stage2_follows || stage3_follows || stage4_follows;
      end
      if (stage2_valid_q) begin
        stage3_set_q <= stage2_set_q;
      end
      if (stage3_valid_q) begin
        stage4_set_q <= stage3_set_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage1_valid_q) begin
      stage2_ram_q <= ram_rdata;
      if (stage2_follows) begin
        stage2_forward_data_q <= write_data_i;
      end else if (stage3_follows) begin
        stage2_forward_data_q <= stage3_data_q;
      end else begin
        stage2_forward_data_q <= stage4_data_q;
      end
    end
    if (stage2_valid_q) begin
      stage3_data_q <= write_data_i;
    end
    if (stage3_valid_q) begin
      stage4_data_q <= stage3_data_q;
    end
  end

  assign data_o     = stage2_forward_q ? stage2_forward_data_q : stage2_ram_q;
  assign data_set_o = stage2_set_q;

  // Checks
`ifdef SLH_ASSERTS_ON
  // Reference copy of the array, written when stage 2 writes, to check that
  // every lookup sees the newest image of its set
  logic [Width-1:0] reference_q[Sets];

  always_ff @(posedge clk_i) begin
    if (!init_done_q) begin
      reference_q[init_set_q] <= '0;
    end else if (write_i) begin
      reference_q[write_set_i] <= write_data_i;
    end
  end

  `SLH_ASSERT(forward_newest, stage2_valid_q |-> (data_o == reference_q[stage2_set_q]))
  `SLH_ASSERT(skipped_read_forwarded, (stage1_valid_q && !stage1_read_q) |-> stage4_follows)
`endif

  `SLH_ASSERT(read_after_init, read_i |-> init_done_q)
  `SLH_ASSERT(write_follows_read, write_i |-> stage2_valid_q)
  `SLH_ASSERT(write_set_is_read_set, write_i |-> (write_set_i == stage2_set_q))
  `SLH_ASSERT(no_write_during_init, !init_done_q |-> !stage3_write_q)
  `SLH_ASSERT_KNOWN(write_known, write_i)

endmodule
