// SLC data banks and memory port, with their structs opened into plain signals for cocotb
module tb_memory
  import slh_pkg::*;
#(
    parameter  int unsigned SlcKib      = 128,
    parameter  int unsigned VictimDepth = 4,
    parameter  int unsigned WriteDepth  = 16,
    localparam int unsigned VictimLines = VictimDepth + 2
);

  logic                                            clk;
  logic                                            rst_n;

  // SLC accesses
  logic                                            slc_req_valid;
  logic                                            slc_req_ready;
  logic            [                          1:0] slc_req_access;
  entry_t                                          slc_req_entry;
  line_addr_t                                      slc_req_line;
  slc_way_t                                        slc_req_way;
  line_t                                           slc_req_data;
  line_strb_t                                      slc_req_strb;
  logic                                            slc_rsp_valid;
  entry_t                                          slc_rsp_entry;
  line_t                                           slc_rsp_data;

  // Victim buffer to write queue
  logic                                            victim_valid;
  logic                                            victim_ready;
  logic            [                          1:0] victim_kind;
  entry_t                                          victim_entry;
  line_addr_t                                      victim_line;
  line_t                                           victim_data;
  line_strb_t                                      victim_strb;
  logic            [              VictimLines-1:0] victim_line_valid;
  logic            [VictimLines*LineAddrWidth-1:0] victim_lines;

  // Tracker reads
  logic                                            rd_valid;
  entry_t                                          rd_entry;
  line_addr_t                                      rd_line;
  logic                                            rd_data_valid;
  entry_t                                          rd_data_entry;
  beat_index_t                                     rd_data_beat;
  beat_t                                           rd_data_data;
  logic            [                          1:0] rd_data_err;
  logic                                            rd_time_critical;
  logic                                            queue_line_valid;
  entry_t                                          queue_line_entry;
  line_t                                           queue_line_data;

  // Tracker writes
  logic                                            wr_valid;
  logic                                            wr_ready;
  logic            [                          1:0] wr_kind;
  entry_t                                          wr_entry;
  line_addr_t                                      wr_line;
  line_t                                           wr_data;
  line_strb_t                                      wr_strb;
  logic                                            wr_done_valid;
  entry_t                                          wr_done_entry;
  line_addr_t                                      wr_done_line;
  logic            [                          1:0] wr_done_err;

  // DRAM
  logic                                            aw_valid;
  logic                                            aw_ready;
  logic            [              DramIdWidth-1:0] aw_id;
  addr_t                                           aw_addr;
  logic            [                          7:0] aw_len;
  logic            [                          2:0] aw_size;
  logic            [                          1:0] aw_burst;
  logic                                            w_valid;
  logic                                            w_ready;
  beat_t                                           w_data;
  beat_strb_t                                      w_strb;
  logic                                            w_last;
  logic                                            b_valid;
  logic                                            b_ready;
  logic            [              DramIdWidth-1:0] b_id;
  logic            [                          1:0] b_resp;
  logic                                            ar_valid;
  logic                                            ar_ready;
  logic            [              DramIdWidth-1:0] ar_id;
  addr_t                                           ar_addr;
  logic            [                          7:0] ar_len;
  logic            [                          2:0] ar_size;
  logic            [                          1:0] ar_burst;
  logic                                            r_valid;
  logic                                            r_ready;
  logic            [              DramIdWidth-1:0] r_id;
  beat_t                                           r_data;
  logic            [                          1:0] r_resp;
  logic                                            r_last;

  // Error events
  logic                                            write_error;
  line_addr_t                                      write_error_line;
  logic                                            read_error;
  line_addr_t                                      read_error_line;

  slc_data_req_t                                   slc_req;
  slc_data_rsp_t                                   slc_rsp;
  mem_write_t                                      victim;
  line_addr_t      [              VictimLines-1:0] victim_line_array;
  mem_read_t                                       rd;
  mem_read_data_t                                  rd_data;
  mem_queue_line_t                                 queue_line;
  mem_write_t                                      wr;
  mem_write_done_t                                 wr_done;
  dram_ax_t                                        aw;
  axi_w_t                                          w;
  dram_b_t                                         b;
  dram_ax_t                                        ar;
  dram_r_t                                         r;

  always_comb begin
    slc_req        = '0;
    slc_req.access = slc_access_e'(slc_req_access);
    slc_req.entry  = slc_req_entry;
    slc_req.line   = slc_req_line;
    slc_req.way    = slc_req_way;
    slc_req.data   = slc_req_data;
    slc_req.strb   = slc_req_strb;

    rd             = '0;
    rd.entry       = rd_entry;
    rd.line        = rd_line;
    rd.time_critical = rd_time_critical;

    wr             = '0;
    wr.kind        = mem_write_kind_e'(wr_kind);
    wr.entry       = wr_entry;
    wr.line        = wr_line;
    wr.data        = wr_data;
    wr.strb        = wr_strb;

    b              = '0;
    b.id           = b_id;
    b.resp         = axi_resp_e'(b_resp);

    r              = '0;
    r.id           = r_id;
    r.data         = r_data;
    r.resp         = axi_resp_e'(r_resp);
    r.last         = r_last;
  end

  slh_slc_data #(
      .SlcKib     (SlcKib),
      .VictimDepth(VictimDepth)
  ) u_slc_data (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .req_valid_i        (slc_req_valid),
      .req_i              (slc_req),
      .req_ready_o        (slc_req_ready),
      .rsp_valid_o        (slc_rsp_valid),
      .rsp_o              (slc_rsp),
      .victim_valid_o     (victim_valid),
      .victim_o           (victim),
      .victim_ready_i     (victim_ready),
      .victim_line_valid_o(victim_line_valid),
      .victim_line_o      (victim_line_array)
  );

  // Reads are issued in admission order here, so their order stands in for
  // the tracker's
  entry_mask_t [NumEntries-1:0] entry_older;

  slh_age_matrix #(
      .NUM(NumEntries)
  ) u_age (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .alloc_valid_i(rd_valid),
      .alloc_index_i(rd.entry),
      .live_i       ('0),
      .older_o      (entry_older)
  );

  slh_mem_port #(
      .WriteDepth (WriteDepth),
      .VictimDepth(VictimDepth)
  ) u_mem_port (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .rd_valid_i         (rd_valid),
      .rd_i               (rd),
      .entry_older_i      (entry_older),
      .rd_data_valid_o    (rd_data_valid),
      .rd_data_o          (rd_data),
      .queue_line_valid_o (queue_line_valid),
      .queue_line_o       (queue_line),
      .wr_valid_i         (wr_valid),
      .wr_i               (wr),
      .wr_ready_o         (wr_ready),
      .victim_valid_i     (victim_valid),
      .victim_i           (victim),
      .victim_ready_o     (victim_ready),
      .wr_done_valid_o    (wr_done_valid),
      .wr_done_o          (wr_done),
      .victim_line_valid_i(victim_line_valid),
      .victim_line_i      (victim_line_array),
      .dram_aw_valid_o    (aw_valid),
      .dram_aw_ready_i    (aw_ready),
      .dram_aw_o          (aw),
      .dram_w_valid_o     (w_valid),
      .dram_w_ready_i     (w_ready),
      .dram_w_o           (w),
      .dram_b_valid_i     (b_valid),
      .dram_b_ready_o     (b_ready),
      .dram_b_i           (b),
      .dram_ar_valid_o    (ar_valid),
      .dram_ar_ready_i    (ar_ready),
      .dram_ar_o          (ar),
      .dram_r_valid_i     (r_valid),
      .dram_r_ready_o     (r_ready),
      .dram_r_i           (r),
      .write_error_o      (write_error),
      .write_error_line_o (write_error_line),
      .write_error_resp_o (),
      .read_error_o       (read_error),
      .read_error_line_o  (read_error_line),
      .read_error_resp_o  ()
  );

  // Outputs as plain signals
  assign slc_rsp_entry      = slc_rsp.entry;
  assign slc_rsp_data       = slc_rsp.data;

  assign victim_kind        = victim.kind;
  assign victim_entry       = victim.entry;
  assign victim_line        = victim.line;
  assign victim_data        = victim.data;
  assign victim_strb        = victim.strb;
  assign victim_lines       = victim_line_array;

  assign rd_data_entry      = rd_data.entry;
  assign rd_data_beat       = rd_data.beat;
  assign rd_data_data       = rd_data.data;
  assign rd_data_err        = rd_data.err;
  assign queue_line_entry   = queue_line.entry;
  assign queue_line_data    = queue_line.data;

  assign wr_done_entry      = wr_done.entry;
  assign wr_done_line       = wr_done.line;
  assign wr_done_err        = wr_done.err;

  assign aw_id              = aw.id;
  assign aw_addr            = aw.addr;
  assign aw_len             = aw.len;
  assign aw_size            = aw.size;
  assign aw_burst           = aw.burst;
  assign w_data             = w.data;
  assign w_strb             = w.strb;
  assign w_last             = w.last;
  assign ar_id              = ar.id;
  assign ar_addr            = ar.addr;
  assign ar_len             = ar.len;
  assign ar_size            = ar.size;
  assign ar_burst           = ar.burst;

endmodule
