// APB4 register block
//
// Every transfer completes without wait states. We decode the address once and
// use the same decode for the read word and the write, so a partial write
// merges its strobed bytes into the register's current value. Unmapped
// addresses answer with PSLVERR. The monitor and log windows are served by
// their own modules, and the maintenance window by the engine, each over a
// one-cycle window port.
module slh_regs
  import slh_pkg::*;
  import slh_adm_pkg::*;
#(
    parameter build_e      Build         = BuildHn,
    parameter int unsigned SlcKib        = 128,
    parameter int unsigned FilterEntries = 4096
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [ApbDataWidth-1:0] apb_pwdata_i,
    input  logic [             3:0] apb_pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every register is open to every protection level.
    input  logic [             2:0] apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ApbDataWidth-1:0] apb_prdata_o,
    output logic                    apb_pready_o,
    output logic                    apb_pslverr_o,

    output logic irq_o,
    output cfg_t cfg_o,

    // Schedule tables and frame state
    output slot_table_t shadow_table_o,
    output logic        swap_pending_o,
    input  logic        swap_done_i,
    input  slot_table_t active_table_i,
    input  slot_index_t slot_i,
    input  logic        frame_parity_i,
    input  logic        init_done_i,

    // Time-critical admission
    output tc_limit_t    [NumClusters-1:0] tc_limit_o,
    input  region_mask_t                   region_busy_i,

    // Maintenance window
    output logic     maint_reg_valid_o,
    output reg_req_t maint_reg_o,
    input  reg_rsp_t maint_reg_i,

    // Interrupt events
    input logic snoop_timeout_i,
    input logic compack_timeout_i,
    input logic dram_write_error_i,
    input logic dram_read_error_i,
    input logic maint_done_i,
    input logic maint_error_i,

    // Monitor sources
    input stamp_t                        txn_finish_i,
    input entry_mask_t                   txn_done_i,
    input requester_t  [ NumEntries-1:0] txn_requester_i,
    input stamp_t      [ NumEntries-1:0] txn_eligible_i,
    input entry_mask_t                   txn_wrapped_i,
    input logic                          filter_hit_i,
    input logic        [NumClusters-1:0] snoop_sent_i,
    input logic                          back_inval_i,
    input logic                          slot_reclaimed_i,
    input logic                          slot_spare_i,

    // Log records of the interrupt events
    input snoop_log_t   snoop_log_i,
    input compack_log_t compack_log_i,
    input dram_log_t    dram_write_log_i,
    input dram_log_t    dram_read_log_i
);

  `include "slh_assert.svh"

  typedef logic [ApbDataWidth-1:0] word_t;
  typedef logic [ApbAddrWidth-1:0] offset_t;

  localparam word_t IdValue = 32'h534C_4801;
  localparam int unsigned IrqWidth = NumIrqs;
  localparam int unsigned RegionFieldWidth = 3;
  localparam int unsigned RegionLowShift = 32 - RegionGranuleWidth;

  // Register offsets
  localparam offset_t OffsetId = 16'h000;
  localparam offset_t OffsetBuild = 16'h004;
  localparam offset_t OffsetStatus = 16'h008;
  localparam offset_t OffsetSwap = 16'h00C;
  localparam offset_t OffsetLockedWays = 16'h010;
  localparam offset_t OffsetSnoopTimeout = 16'h014;
  localparam offset_t OffsetCompackTimeout = 16'h018;
  localparam offset_t OffsetIrqStatus = 16'h01C;
  localparam offset_t OffsetIrqEnable = 16'h020;
  localparam offset_t OffsetTcEntries = 16'h030;
  localparam offset_t OffsetRegionBusy = 16'h034;

  // Windows, matched on the bits above their size
  localparam offset_t WindowShadow = 16'h100;
  localparam offset_t WindowActive = 16'h200;
  localparam offset_t WindowRegion = 16'h400;
  localparam offset_t WindowMonitor = 16'h800;
  localparam offset_t WindowLog = 16'hA00;
  localparam offset_t WindowMaintenance = 16'hC00;
  localparam int unsigned SlotWindowBits = $clog2(NumSlots * 4);
  localparam int unsigned RegionWindowBits = $clog2(NumRegions * 32);
  localparam int unsigned WindowBits = RegWindowOffsetWidth;

  localparam word_t BuildValue = {
    16'((Build == BuildHn) ? FilterEntries / 64 : 0), 8'(SlcKib / 4), 7'd0, 1'(Build)
  };

  typedef enum logic [4:0] {
    RegNone,
    RegId,
    RegBuild,
    RegStatus,
    RegSwap,
    RegLockedWays,
    RegSnoopTimeout,
    RegCompackTimeout,
    RegIrqStatus,
    RegIrqEnable,
    RegTcEntries,
    RegRegionBusy,
    RegShadow,
    RegActive,
    RegRegion,
    RegMaint,
    RegMonitor,
    RegLog
  } reg_e;

  typedef enum logic [RegionFieldWidth-1:0] {
    RegionCtrl    = 3'd0,
    RegionBaseLo  = 3'd1,
    RegionBaseHi  = 3'd2,
    RegionLimitLo = 3'd3,
    RegionLimitHi = 3'd4
  } region_field_e;

  function automatic logic in_window(offset_t address, offset_t window, int unsigned bits);
    return (address >> bits) == (window >> bits);
  endfunction

  // Address decode
  offset_t       offset;
  reg_e          selected;
  slot_index_t   slot_index;
  region_index_t region_index;
  region_field_e region_field;

  assign offset       = apb_paddr_i;
  assign slot_index   = offset[2+:SlotIndexWidth];
  assign region_index = offset[5+:RegionIndexWidth];
  assign region_field = region_field_e'(offset[2+:RegionFieldWidth]);

  always_comb begin
    selected = RegNone;
    if (offset[1:0] == 2'b00) begin
      if (offset == OffsetId) begin
        selected = RegId;
      end else if (offset == OffsetBuild) begin
        selected = RegBuild;
      end else if (offset == OffsetStatus) begin
        selected = RegStatus;
      end else if (offset == OffsetSwap) begin
        selected = RegSwap;
      end else if (offset == OffsetLockedWays) begin
        selected = RegLockedWays;
      end else if (offset == OffsetSnoopTimeout) begin
        selected = RegSnoopTimeout;
      end else if (offset == OffsetCompackTimeout) begin
        selected = RegCompackTimeout;
      end else if (offset == OffsetIrqStatus) begin
        selected = RegIrqStatus;
      end else if (offset == OffsetIrqEnable) begin
        selected = RegIrqEnable;
      end else if (offset == OffsetTcEntries) begin
        selected = RegTcEntries;
      end else if (offset == OffsetRegionBusy) begin
        selected = RegRegionBusy;
      end else if (in_window(offset, WindowShadow, SlotWindowBits)) begin
        selected = RegShadow;
      end else if (in_window(offset, WindowActive, SlotWindowBits)) begin
        selected = RegActive;
      end else if (in_window(offset, WindowRegion, RegionWindowBits)) begin
        selected = (offset[4:2] <= 3'(RegionLimitHi)) ? RegRegion : RegNone;
      end else if (in_window(offset, WindowMaintenance, WindowBits)) begin
        selected = RegMaint;
      end else if (in_window(offset, WindowMonitor, WindowBits)) begin
        selected = RegMonitor;
      end else if (in_window(offset, WindowLog, WindowBits)) begin
        selected = RegLog;
      end
    end
  end

  // Register state
  slc_way_mask_t                             locked_ways_q;
  logic          [                      7:0] snoop_timeout_q;
  logic          [                      7:0] compack_timeout_q;
  logic          [             IrqWidth-1:0] irq_status_q;
  logic          [             IrqWidth-1:0] irq_enable_q;
  logic                                      swap_pending_q;
  slot_table_t                               shadow_q;
  region_cfg_t   [           NumRegions-1:0] regions_q;
  tc_limit_t     [          NumClusters-1:0] tc_limit_q;

  // Monitors and logs
  reg_req_t                                  window_reg;
  reg_rsp_t                                  monitor_reg;
  reg_rsp_t                                  log_reg;
  logic                                      bound_violation;
  logic          [$clog2(NumClusters+1)-1:0] snoops_sent;

  assign window_reg.write  = apb_pwrite_i;
  assign window_reg.offset = offset[RegWindowOffsetWidth-1:0];
  assign window_reg.wdata  = apb_pwdata_i;
  assign window_reg.strb   = apb_pstrb_i;
  assign snoops_sent       = $bits(snoops_sent)'($countones(snoop_sent_i));

  slh_monitor #(
      .Build(Build)
  ) u_monitor (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reg_valid_i      (apb_psel_i && apb_penable_i && (selected == RegMonitor)),
      .reg_i            (window_reg),
      .reg_o            (monitor_reg),
      .now_i            (txn_finish_i),
      .txn_done_i       (txn_done_i),
      .txn_requester_i  (txn_requester_i),
      .txn_eligible_i   (txn_eligible_i),
      .txn_wrapped_i    (txn_wrapped_i),
      .filter_hit_i     (filter_hit_i),
      .snoops_sent_i    (snoops_sent),
      .back_inval_i     (back_inval_i),
      .slot_reclaimed_i (slot_reclaimed_i),
      .slot_spare_i     (slot_spare_i),
      .bound_violation_o(bound_violation)
  );

  slh_logs u_logs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reg_valid_i       (apb_psel_i && apb_penable_i && (selected == RegLog)),
      .reg_i             (window_reg),
      .reg_o             (log_reg),
      .snoop_timeout_i   (snoop_timeout_i),
      .snoop_log_i       (snoop_log_i),
      .compack_miss_i    (compack_timeout_i),
      .compack_log_i     (compack_log_i),
      .dram_read_error_i (dram_read_error_i),
      .dram_read_log_i   (dram_read_log_i),
      .dram_write_error_i(dram_write_error_i),
      .dram_write_log_i  (dram_write_log_i)
  );

  // Read word
  word_t       read_word;
  region_cfg_t region;

  assign region = regions_q[region_index];

  always_comb begin
    read_word = '0;
    case (selected)
      RegId:             read_word = IdValue;
      RegBuild:          read_word = BuildValue;
      RegStatus: begin
        read_word[0]    = init_done_i;
        read_word[1]    = swap_pending_q;
        read_word[12:8] = slot_i;
        read_word[16]   = frame_parity_i;
      end
      RegSwap:           read_word[0] = swap_pending_q;
      RegLockedWays:     read_word[7:0] = locked_ways_q;
      RegSnoopTimeout:   read_word[7:0] = snoop_timeout_q;
      RegCompackTimeout: read_word[7:0] = compack_timeout_q;
      RegIrqStatus:      read_word[IrqWidth-1:0] = irq_status_q;
      RegIrqEnable:      read_word[IrqWidth-1:0] = irq_enable_q;
      RegTcEntries:      read_word[2*NumClusters-1:0] = tc_limit_q;
      RegRegionBusy:     read_word[NumRegions-1:0] = region_busy_i;
      RegShadow:         read_word[RequesterIdWidth-1:0] = shadow_q[slot_index];
      RegActive:         read_word[RequesterIdWidth-1:0] = active_table_i[slot_index];
      RegRegion: begin
        case (region_field)
          RegionCtrl: begin
            read_word[0]     = region.enable;
            read_word[1]     = region.shareable;
            read_word[2]     = region.time_critical;
            read_word[15:8]  = region.way_mask;
            read_word[24:16] = region.host_mask;
          end
          RegionBaseLo: read_word[31:RegionGranuleWidth] = region.base[RegionLowShift-1:0];
          RegionBaseHi: read_word[7:0] = region.base[RegionAddrWidth-1:RegionLowShift];
          RegionLimitLo: read_word[31:RegionGranuleWidth] = region.limit[RegionLowShift-1:0];
          RegionLimitHi: read_word[7:0] = region.limit[RegionAddrWidth-1:RegionLowShift];
          default: read_word = '0;
        endcase
      end
      RegMaint:          read_word = maint_reg_i.rdata;
      RegMonitor:        read_word = monitor_reg.rdata;
      RegLog:            read_word = log_reg.rdata;
      default:           read_word = '0;
    endcase
  end

  // Write data
  logic access;
  logic write;
  word_t byte_mask;
  word_t write_word;
  logic [IrqWidth-1:0] write_ones;

  assign access = apb_psel_i && apb_penable_i;
  assign write = access && apb_pwrite_i;
  assign byte_mask = {
    {8{apb_pstrb_i[3]}}, {8{apb_pstrb_i[2]}}, {8{apb_pstrb_i[1]}}, {8{apb_pstrb_i[0]}}
  };
  assign write_word = (read_word & ~byte_mask) | (apb_pwdata_i & byte_mask);
  assign write_ones = apb_pwdata_i[IrqWidth-1:0] & byte_mask[IrqWidth-1:0];

  // Swap request and interrupt status
  // A request in the last cycle of a frame goes to the scheduler at once, so
  // it swaps at the boundary that follows, as a write one cycle earlier does.
  logic                swap_request;
  logic [IrqWidth-1:0] irq_events;
  logic [IrqWidth-1:0] irq_clear;

  assign swap_request = write && (selected == RegSwap) && write_ones[0];
  always_comb begin
    irq_events                    = '0;
    irq_events[IrqSnoopTimeout]   = snoop_timeout_i;
    irq_events[IrqCompackTimeout] = compack_timeout_i;
    irq_events[IrqDramWriteError] = dram_write_error_i;
    irq_events[IrqDramReadError]  = dram_read_error_i;
    irq_events[IrqBoundViolation] = bound_violation;
    irq_events[IrqMaintDone]      = maint_done_i;
    irq_events[IrqMaintError]     = maint_error_i;
  end
  assign irq_clear = (write && (selected == RegIrqStatus)) ? write_ones : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_pending_q <= 1'b0;
      irq_status_q   <= '0;
    end else begin
      swap_pending_q <= (swap_pending_q || swap_request) && !swap_done_i;
      irq_status_q   <= (irq_status_q & ~irq_clear) | irq_events;
    end
  end

  // Read-write registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_ways_q     <= '0;
      snoop_timeout_q   <= 8'd24;
      compack_timeout_q <= 8'd2;
      irq_enable_q      <= '0;
      shadow_q          <= reset_slot_table(Build);
      regions_q         <= '0;
      tc_limit_q        <= {NumClusters{TcLimitReset}};
    end else if (write) begin
      case (selected)
        RegLockedWays:     locked_ways_q <= write_word[7:0];
        RegSnoopTimeout:   snoop_timeout_q <= write_word[7:0];
        RegCompackTimeout: compack_timeout_q <= write_word[7:0];
        RegIrqEnable:      irq_enable_q <= write_word[IrqWidth-1:0];
        RegShadow:         shadow_q[slot_index] <= write_word[RequesterIdWidth-1:0];
        RegTcEntries: begin
          // Only 1 and 2 are limits, so other values leave the field alone
          for (int unsigned c = 0; c < NumClusters; c++) begin
            if (write_word[2*c+:2] inside {2'd1, 2'd2}) begin
              tc_limit_q[c] <= write_word[2*c+:2];
            end
          end
        end
        RegRegion: begin
          case (region_field)
            RegionCtrl: begin
              regions_q[region_index].enable        <= write_word[0];
              regions_q[region_index].shareable     <= write_word[1];
              regions_q[region_index].time_critical <= write_word[2];
              regions_q[region_index].way_mask      <= write_word[15:8];
              regions_q[region_index].host_mask     <= write_word[24:16];
            end
            RegionBaseLo: begin
              regions_q[region_index].base[RegionLowShift-1:0] <= write_word[31:RegionGranuleWidth];
            end
            RegionBaseHi: begin
              regions_q[region_index].base[RegionAddrWidth-1:RegionLowShift] <= write_word[7:0];
            end
            RegionLimitLo: begin
              regions_q[region_index].limit[RegionLowShift-1:0] <= write_word[31:RegionGranuleWidth];
            end
            RegionLimitHi: begin
              regions_q[region_index].limit[RegionAddrWidth-1:RegionLowShift] <= write_word[7:0];
            end
            default: ;
          endcase
        end
        default:           ;
      endcase
    end
  end

  // Outputs
  assign apb_prdata_o = read_word;
  assign apb_pready_o = 1'b1;
  assign apb_pslverr_o         = access && ((selected == RegNone) ||
                                            (selected == RegMaint && maint_reg_i.error) ||
                                            (selected == RegMonitor && monitor_reg.error) ||
                                            (selected == RegLog && log_reg.error));

  assign maint_reg_valid_o = access && (selected == RegMaint);
  assign maint_reg_o = window_reg;
  assign irq_o = (irq_status_q & irq_enable_q) != '0;

  assign cfg_o.regions = regions_q;
  assign cfg_o.locked_ways = locked_ways_q;
  assign cfg_o.snoop_timeout = snoop_timeout_q;
  assign cfg_o.compack_timeout = compack_timeout_q;

  assign shadow_table_o = shadow_q;
  assign tc_limit_o = tc_limit_q;
  assign swap_pending_o = swap_pending_q || swap_request;

  // Checks
  `SLH_ASSERT_INIT(region_fields_fit, RegionAddrWidth - RegionLowShift == 8)
  `SLH_ASSERT_INIT(build_fields_fit, SlcKib / 4 < 256 && FilterEntries / 64 < 65536)
  `SLH_ASSERT_KNOWN(select_known, apb_psel_i)
  `SLH_ASSERT_KNOWN(enable_known, apb_penable_i)
  `SLH_ASSERT_KNOWN(transfer_known, apb_psel_i ? {apb_pwrite_i, apb_paddr_i} : '0)
  `SLH_ASSERT_KNOWN(write_data_known, write ? {apb_pwdata_i, apb_pstrb_i} : '0)
  `SLH_ASSERT_KNOWN(events_known, irq_events)
  `SLH_ASSERT(enable_needs_select, apb_penable_i |-> apb_psel_i)
  `SLH_ASSERT(setup_then_access, apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i)
  `SLH_ASSERT(access_held, apb_psel_i && !apb_penable_i |=> $stable({apb_pwrite_i, apb_paddr_i}))
  `SLH_ASSERT(one_access_cycle, apb_penable_i |=> !apb_penable_i)
  `SLH_ASSERT(swap_only_when_pending, swap_done_i |-> swap_pending_q || swap_request)
  `SLH_ASSERT(irq_follows_status, irq_o == ((irq_status_q & irq_enable_q) != '0))
  for (genvar c = 0; c < NumClusters; c++) begin : gen_tc_limit_checks
    `SLH_ASSERT(tc_limit_legal, tc_limit_q[c] inside {2'd1, 2'd2})
  end

  `SLH_COVER(unmapped_access, apb_pslverr_o)
  `SLH_COVER(irq_set_and_clear, irq_clear != '0 && irq_events != '0)

endmodule
