// Set-per-row RAM of the lookup pipeline with a coalescing write buffer
//
// The RAM has one port, and the pipeline reads a set in stage 0 while it
// writes another in stage 2, so we park every stage-2 write in a small buffer
// and drain it in cycles without a read. Each set sits in the buffer at most
// once. A read picks up the newest image of its set from the stage-2 write or
// the buffer in stage 1, and stage 2 uses that instead of the RAM data.
`include "slh_assert.svh"

module slh_lookup_store #(
    parameter  int unsigned Sets        = 256,
    parameter  int unsigned Width       = 64,
    parameter  int unsigned BufferDepth = 4,
    localparam int unsigned SetWidth    = $clog2(Sets),
    localparam int unsigned CountWidth  = $clog2(BufferDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    output logic init_done_o,
    output logic ready_o,
    output logic empty_o,

    // Stage 0
    input logic                read_i,
    input logic [SetWidth-1:0] read_set_i,

    // Stage 2. write_data_i is the set as the lookup leaves it, in every
    // stage-2 cycle, and write_i puts it into the buffer.
    output logic [   Width-1:0] data_o,
    output logic [SetWidth-1:0] data_set_o,
    input  logic                write_i,
    input  logic [SetWidth-1:0] write_set_i,
    input  logic [   Width-1:0] write_data_i
);

  localparam logic [SetWidth-1:0] LastSet = SetWidth'(Sets - 1);
  localparam int unsigned IndexWidth = (BufferDepth > 1) ? $clog2(BufferDepth) : 1;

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

  // Pipeline registers
  logic                                 stage1_valid_q;
  logic [   SetWidth-1:0]               stage1_set_q;
  logic                                 stage2_valid_q;
  logic [   SetWidth-1:0]               stage2_set_q;
  logic [      Width-1:0]               stage2_ram_q;
  logic                                 stage2_forward_q;
  logic [      Width-1:0]               stage2_forward_data_q;

  // Write buffer
  logic [BufferDepth-1:0]               buffer_valid_q;
  logic [BufferDepth-1:0][SetWidth-1:0] buffer_set_q;
  logic [BufferDepth-1:0][   Width-1:0] buffer_data_q;
  logic [BufferDepth-1:0]               buffer_valid_d;
  logic [BufferDepth-1:0]               write_match;
  logic [BufferDepth-1:0]               read_match;
  logic [ IndexWidth-1:0]               write_index;
  logic [ IndexWidth-1:0]               drain_index;
  logic [ IndexWidth-1:0]               forward_index;
  logic                                 write_found;
  logic                                 free_found;
  logic                                 drain;
  logic                                 forward_found;
  logic [ CountWidth-1:0]               buffer_count;

  always_comb begin
    write_found   = 1'b0;
    free_found    = 1'b0;
    forward_found = 1'b0;
    write_index   = '0;
    drain_index   = '0;
    forward_index = '0;
    buffer_count  = '0;

    for (int unsigned i = 0; i < BufferDepth; i++) begin
      write_match[i] = buffer_valid_q[i] && (buffer_set_q[i] == write_set_i);
      read_match[i]  = buffer_valid_q[i] && (buffer_set_q[i] == stage1_set_q);
      buffer_count   = buffer_count + CountWidth'(buffer_valid_q[i]);
    end

    // Same set first, else the lowest free entry
    for (int i = BufferDepth - 1; i >= 0; i--) begin
      if (write_match[i]) begin
        write_found = 1'b1;
        write_index = IndexWidth'(i);
      end
    end
    if (!write_found) begin
      for (int i = BufferDepth - 1; i >= 0; i--) begin
        if (!buffer_valid_q[i]) begin
          free_found  = 1'b1;
          write_index = IndexWidth'(i);
        end
      end
    end

    for (int i = BufferDepth - 1; i >= 0; i--) begin
      if (buffer_valid_q[i]) begin
        drain_index = IndexWidth'(i);
      end
      if (read_match[i]) begin
        forward_found = 1'b1;
        forward_index = IndexWidth'(i);
      end
    end
  end

  // The RAM port goes to the walk, then to reads, then to draining
  assign drain = init_done_q && !read_i && (buffer_valid_q != '0);

  always_comb begin
    buffer_valid_d = buffer_valid_q;
    if (drain) begin
      buffer_valid_d[drain_index] = 1'b0;
    end
    if (write_i) begin
      buffer_valid_d[write_index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q <= '0;
    end else begin
      buffer_valid_q <= buffer_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      buffer_set_q[write_index]  <= write_set_i;
      buffer_data_q[write_index] <= write_data_i;
    end
  end

  // A lookup accepted now adds at most one entry two cycles later, and the two
  // ahead of it may add one each before it, with no drain in between.
  assign ready_o = init_done_q
      && (32'(buffer_count) + 32'(stage1_valid_q) + 32'(stage2_valid_q) < BufferDepth);

  // RAM
  logic                ram_req;
  logic                ram_we;
  logic [SetWidth-1:0] ram_addr;
  logic [   Width-1:0] ram_wdata;
  logic [   Width-1:0] ram_rdata;

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = read_set_i;
    ram_wdata = '0;
    if (!init_done_q) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = init_set_q;
    end else if (read_i) begin
      ram_req = 1'b1;
    end else if (drain) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = buffer_set_q[drain_index];
      ram_wdata = buffer_data_q[drain_index];
    end
  end

  slh_ram_sp #(
      .DEPTH(Sets),
      .WIDTH(Width)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .wmask_i('1),
      .rdata_o(ram_rdata)
  );

  // Stage 1 registers the RAM output untouched, next to the forwarded image.
  // The lookup ahead hands over its set whether it writes or not, which keeps
  // the late write decision off the forwarding select.
  logic stage2_follows;

  assign stage2_follows = stage2_valid_q && (stage2_set_q == stage1_set_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q   <= 1'b0;
      stage1_set_q     <= '0;
      stage2_valid_q   <= 1'b0;
      stage2_set_q     <= '0;
      stage2_forward_q <= 1'b0;
    end else begin
      stage1_valid_q <= read_i;
      stage2_valid_q <= stage1_valid_q;
      if (read_i) begin
        stage1_set_q <= read_set_i;
      end
      if (stage1_valid_q) begin
        stage2_set_q     <= stage1_set_q;
        stage2_forward_q <= stage2_follows || forward_found;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage1_valid_q) begin
      stage2_ram_q <= ram_rdata;
      if (stage2_follows) begin
        stage2_forward_data_q <= write_data_i;
      end else begin
        stage2_forward_data_q <= buffer_data_q[forward_index];
      end
    end
  end

  assign empty_o    = buffer_valid_q == '0;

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
`endif

  `SLH_ASSERT_INIT(buffer_depth_nonzero, BufferDepth > 0)
  `SLH_ASSERT(read_after_init, read_i |-> init_done_q)
  `SLH_ASSERT(read_when_ready, read_i |-> ready_o)
  `SLH_ASSERT(buffer_room, write_i |-> (write_found || free_found))
  `SLH_ASSERT(write_follows_read, write_i |-> stage2_valid_q)
  `SLH_ASSERT(write_set_is_read_set, write_i |-> (write_set_i == stage2_set_q))
  `SLH_ASSERT(buffer_sets_unique, $onehot0(write_match) && $onehot0(read_match))
  `SLH_ASSERT_KNOWN(write_known, write_i)

endmodule
