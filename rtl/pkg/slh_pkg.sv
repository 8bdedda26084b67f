// Shared parameters, encodings and channel structs
package slh_pkg;

  // Builds
  typedef enum logic {
    BuildHn   = 1'b0,
    BuildPool = 1'b1
  } build_e;

  // Addresses and data
  localparam int unsigned AddrWidth = 40;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineAddrWidth = AddrWidth - LineOffsetWidth;
  localparam int unsigned BeatWidth = 128;
  localparam int unsigned BeatBytes = BeatWidth / 8;
  localparam int unsigned BeatsPerLine = LineBytes / BeatBytes;
  localparam int unsigned BeatIndexWidth = $clog2(BeatsPerLine);
  localparam int unsigned LineWidth = LineBytes * 8;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [BeatBytes-1:0] beat_strb_t;
  typedef logic [BeatIndexWidth-1:0] beat_index_t;
  typedef logic [LineWidth-1:0] line_t;
  typedef logic [LineBytes-1:0] line_strb_t;

  // Requesters
  localparam int unsigned NumClusters = 4;
  localparam int unsigned NumHnIoPorts = 4;
  localparam int unsigned NumPoolIoPorts = 8;
  localparam int unsigned MaxIoPorts = 8;
  localparam int unsigned NumRequesters = 9;
  localparam int unsigned RequesterIdWidth = 4;
  localparam int unsigned FirstHnIoRequester = 4;
  localparam int unsigned MaintRequester = 8;

  // Write-back line buffers of a cluster port. Snoop data reaches the engine on
  // one lane for the cluster's own beats and one lane per buffer for crossing
  // replays, so a replay never waits for the data channel.
  localparam int unsigned ClusterWbBuffers = 2;
  localparam int unsigned ClusterSnoopLanes = 1 + ClusterWbBuffers;
  localparam int unsigned NumSnoopLanes = NumClusters * ClusterSnoopLanes;

  typedef logic [RequesterIdWidth-1:0] requester_t;
  typedef logic [NumClusters-1:0] cluster_mask_t;
  typedef logic [NumRequesters-1:0] requester_mask_t;

  // Tracker
  localparam int unsigned NumEntries = 16;
  localparam int unsigned EntryIdWidth = $clog2(NumEntries);
  localparam int unsigned EntriesPerCluster = 2;

  // A best-effort request gets the next grant after this many urgent grants in
  // a row, so it never starves
  localparam int unsigned BestEffortTurn = 8;

  typedef logic [EntryIdWidth-1:0] entry_t;
  typedef logic [NumEntries-1:0] entry_mask_t;

  // Snoop identifiers: the entry number and one bit for the back-invalidation round
  localparam int unsigned SnoopIdWidth = EntryIdWidth + 1;

  localparam int unsigned NumSnoopIds = 2 * NumEntries;

  typedef logic [SnoopIdWidth-1:0] snoop_id_t;
  typedef logic [NumSnoopIds-1:0] snoop_id_mask_t;

  // Transaction tags seen at the ports
  localparam int unsigned TxnIdWidth = 6;

  typedef logic [TxnIdWidth-1:0] txn_id_t;

  // Snoop filter
  localparam int unsigned FilterWays = 8;
  localparam int unsigned FilterWayWidth = $clog2(FilterWays);
  localparam int unsigned FilterEntriesFull = 4096;
  localparam int unsigned FilterEntriesSmall = 1024;

  // System-level cache
  localparam int unsigned SlcWays = 8;
  localparam int unsigned SlcWayWidth = $clog2(SlcWays);
  localparam int unsigned SlcBanks = 2;
  localparam int unsigned SlcKibFull = 128;
  localparam int unsigned SlcKibSmall = 32;

  typedef logic [SlcWayWidth-1:0] slc_way_t;
  typedef logic [SlcWays-1:0] slc_way_mask_t;

  // Admission schedule
  localparam int unsigned NumSlots = 32;
  localparam int unsigned SlotIndexWidth = $clog2(NumSlots);
  localparam int unsigned SlotCycles = 8;
  localparam int unsigned FrameCycles = NumSlots * SlotCycles;

  typedef logic [SlotIndexWidth-1:0] slot_index_t;

  // A slot names a requester, or nobody with this code
  localparam requester_t SlotIdle = 4'hf;

  // Regions
  localparam int unsigned NumRegions = 16;
  localparam int unsigned RegionIndexWidth = $clog2(NumRegions);
  localparam int unsigned RegionGranuleWidth = 12;
  localparam int unsigned RegionAddrWidth = AddrWidth - RegionGranuleWidth;

  typedef logic [RegionIndexWidth-1:0] region_index_t;
  typedef logic [RegionAddrWidth-1:0] region_addr_t;

  // Cycle stamps for latency measurement
  localparam int unsigned StampWidth = 16;

  typedef logic [StampWidth-1:0] stamp_t;

  // Size helpers
  function automatic int unsigned filter_sets(int unsigned entries);
    return entries / FilterWays;
  endfunction

  function automatic int unsigned slc_sets(int unsigned kib);
    return (kib * 1024) / (LineBytes * SlcWays);
  endfunction

  function automatic int unsigned num_io_ports(build_e build);
    return (build == BuildHn) ? NumHnIoPorts : NumPoolIoPorts;
  endfunction

  function automatic int unsigned first_io_requester(build_e build);
    return (build == BuildHn) ? FirstHnIoRequester : 0;
  endfunction

  // Tracker partition. The hn build gives cluster c entries 2c and 2c+1, IO port
  // p entry 8+p, the maintenance engine entry 12 and the pool 13 to 15. The pool
  // build gives IO port p entry p, maintenance entry 8 and the pool 9 to 15.
  function automatic entry_mask_t reserved_entries(build_e build, requester_t requester);
    entry_mask_t mask;
    int unsigned index;
    mask  = '0;
    index = 32'(requester);
    if (build == BuildHn) begin
      if (index < NumClusters) begin
        mask[EntriesPerCluster*index]   = 1'b1;
        mask[EntriesPerCluster*index+1] = 1'b1;
      end else if (index < MaintRequester) begin
        mask[index+4] = 1'b1;
      end else if (index == MaintRequester) begin
        mask[12] = 1'b1;
      end
    end else begin
      if (index <= MaintRequester) begin
        mask[index] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic entry_mask_t pool_entries(build_e build);
    return (build == BuildHn) ? 16'he000 : 16'hfe00;
  endfunction

  // Cluster line states
  typedef enum logic [2:0] {
    StateI   = 3'd0,
    StateSC  = 3'd1,
    StateUC  = 3'd2,
    StateSD  = 3'd3,
    StateUD  = 3'd4,
    StateUCE = 3'd5
  } cache_state_e;

  // Response error field
  typedef enum logic [1:0] {
    ErrOkay    = 2'd0,
    ErrData    = 2'd1,
    ErrNonData = 2'd2,
    ErrDecode  = 2'd3
  } resp_err_e;

  // Cluster request opcodes
  typedef enum logic [3:0] {
    ReqReadShared     = 4'd0,
    ReqReadUnique     = 4'd1,
    ReqCleanUnique    = 4'd2,
    ReqMakeUnique     = 4'd3,
    ReqWriteBackFull  = 4'd4,
    ReqWriteCleanFull = 4'd5,
    ReqEvict          = 4'd6,
    ReqCleanShared    = 4'd7,
    ReqCleanInvalid   = 4'd8,
    ReqMakeInvalid    = 4'd9,
    ReqCleanOuter     = 4'd10,
    ReqCleanPhysical  = 4'd11
  } req_opcode_e;

  // Snoop opcodes
  typedef enum logic [1:0] {
    SnpShared       = 2'd0,
    SnpUnique       = 2'd1,
    SnpCleanInvalid = 2'd2
  } snp_opcode_e;

  // Cluster to home: request channel (credited)
  typedef struct packed {
    req_opcode_e opcode;
    txn_id_t     txn_id;
    line_addr_t  line;
  } cluster_req_t;

  // Cluster to home: response channel (no credit)
  typedef enum logic {
    ClusterRspSnoop   = 1'b0,
    ClusterRspCompAck = 1'b1
  } cluster_rsp_kind_e;

  // For a snoop response, id holds the snoop identifier in its low bits.
  // For CompAck it holds the transaction tag of the acknowledged request.
  typedef struct packed {
    cluster_rsp_kind_e kind;
    txn_id_t           id;
    cache_state_e      state;
    logic              data;
    logic              pass_dirty;
  } cluster_rsp_t;

  // Cluster to home: data channel. Write-back data is credited per line,
  // snoop data takes no credit. A transfer is four consecutive beats.
  typedef enum logic {
    ClusterDatWrite = 1'b0,
    ClusterDatSnoop = 1'b1
  } cluster_dat_kind_e;

  typedef struct packed {
    cluster_dat_kind_e kind;
    txn_id_t           id;
    beat_index_t       beat;
    beat_t             data;
  } cluster_dat_t;

  // Home to cluster: snoop channel (no credit, the cluster takes every snoop)
  typedef struct packed {
    snp_opcode_e opcode;
    snoop_id_t   id;
    line_addr_t  line;
  } home_snp_t;

  // Home to cluster: dataless response channel (credited by the cluster)
  typedef struct packed {
    txn_id_t      txn_id;
    cache_state_e state;
    resp_err_e    err;
  } home_rsp_t;

  // Home to cluster: read data channel (credited by the cluster, one credit a line)
  typedef struct packed {
    txn_id_t      txn_id;
    cache_state_e state;
    resp_err_e    err;
    beat_index_t  beat;
    beat_t        data;
  } home_dat_t;

  // AXI4 slave ports and the DRAM master
  localparam int unsigned AxiIdWidth = 6;
  localparam int unsigned AxiUserWidth = 1;
  localparam int unsigned DramIdWidth = EntryIdWidth;
  localparam logic [DramIdWidth-1:0] DramWriteId = '0;
  localparam logic [DramIdWidth-1:0] DramPersistId = DramIdWidth'(1);

  typedef enum logic [1:0] {
    AxiBurstFixed = 2'd0,
    AxiBurstIncr  = 2'd1,
    AxiBurstWrap  = 2'd2
  } axi_burst_e;

  typedef enum logic [1:0] {
    AxiRespOkay   = 2'd0,
    AxiRespExOkay = 2'd1,
    AxiRespSlvErr = 2'd2,
    AxiRespDecErr = 2'd3
  } axi_resp_e;

  // The snoop bit of AxUSER, and the modifiable bit of AxCACHE
  localparam int unsigned AxiUserSnoopBit = 0;
  localparam int unsigned AxiCacheModifiableBit = 1;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    addr_t                   addr;
    logic [7:0]              len;
    logic [2:0]              size;
    axi_burst_e              burst;
    logic                    lock;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [3:0]              qos;
    logic [AxiUserWidth-1:0] user;
  } axi_ax_t;

  typedef struct packed {
    beat_t      data;
    beat_strb_t strb;
    logic       last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    axi_resp_e             resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    beat_t                 data;
    axi_resp_e             resp;
    logic                  last;
  } axi_r_t;

  typedef struct packed {
    logic [DramIdWidth-1:0] id;
    addr_t                  addr;
    logic [7:0]             len;
    logic [2:0]             size;
    axi_burst_e             burst;
    logic [3:0]             cache;
    logic [2:0]             prot;
  } dram_ax_t;

  typedef struct packed {
    logic [DramIdWidth-1:0] id;
    axi_resp_e              resp;
  } dram_b_t;

  typedef struct packed {
    logic [DramIdWidth-1:0] id;
    beat_t                  data;
    axi_resp_e              resp;
    logic                   last;
  } dram_r_t;

  // APB4
  localparam int unsigned ApbAddrWidth = 16;
  localparam int unsigned ApbDataWidth = 32;

  // Register windows served outside the register block. An access is one
  // cycle, and rdata and error follow offset in the same cycle.
  localparam int unsigned RegWindowOffsetWidth = 8;

  typedef struct packed {
    logic                            write;
    logic [RegWindowOffsetWidth-1:0] offset;
    logic [ApbDataWidth-1:0]         wdata;
    logic [ApbDataWidth/8-1:0]       strb;
  } reg_req_t;

  typedef struct packed {
    logic [ApbDataWidth-1:0] rdata;
    logic                    error;
  } reg_rsp_t;

  // Interrupt status bits
  typedef enum int unsigned {
    IrqSnoopTimeout   = 0,
    IrqCompackTimeout = 1,
    IrqDramWriteError = 2,
    IrqDramReadError  = 3,
    IrqBoundViolation = 4,
    IrqMaintDone      = 5,
    IrqMaintError     = 6
  } irq_bit_e;

  localparam int unsigned NumIrqs = 7;

  // Internal transaction classes, as admitted
  typedef enum logic [4:0] {
    OpReadShared     = 5'd0,
    OpReadUnique     = 5'd1,
    OpCleanUnique    = 5'd2,
    OpMakeUnique     = 5'd3,
    OpWriteBackFull  = 5'd4,
    OpWriteCleanFull = 5'd5,
    OpEvict          = 5'd6,
    OpCleanShared    = 5'd7,
    OpCleanInvalid   = 5'd8,
    OpMakeInvalid    = 5'd9,
    OpCleanOuter     = 5'd10,
    OpCleanPhysical  = 5'd11,
    OpIoRead         = 5'd16,
    OpIoWrite        = 5'd17,
    OpNsRead         = 5'd18,
    OpNsWrite        = 5'd19,
    OpSlcClean       = 5'd20,
    OpSlcCleanInval  = 5'd21,
    OpIllegal        = 5'd31
  } op_e;

  // Port buffers that the tracker reads a line from
  localparam int unsigned BufIndexWidth = 4;

  typedef logic [BufIndexWidth-1:0] buf_index_t;

  // Head request a port offers for admission. It is complete: write data is in
  // the port's line buffer and room for the response is reserved.
  typedef struct packed {
    op_e        op;
    line_addr_t line;
    line_strb_t strb;
    txn_id_t    txn_id;
    buf_index_t buf_index;
  } adm_req_t;

  // Region table entry as programmed
  typedef struct packed {
    logic            enable;
    region_addr_t    base;
    region_addr_t    limit;
    requester_mask_t host_mask;
    logic            shareable;
    logic            time_critical;
    slc_way_mask_t   way_mask;
  } region_cfg_t;

  // Region lookup result, carried with an admitted transaction
  typedef struct packed {
    logic          hit;
    logic          host_ok;
    region_index_t index;
    logic          shareable;
    logic          time_critical;
    slc_way_mask_t way_mask;
  } region_attr_t;

  // Admitted transaction, from the region stage to the tracker
  typedef struct packed {
    entry_t       entry;
    requester_t   requester;
    adm_req_t     req;
    region_attr_t region;
    stamp_t       eligible_stamp;
    logic         stamp_wrapped;
    logic         reclaimed;
  } adm_t;

  // Tracker to snoop engine: one snoop round
  typedef struct packed {
    entry_t        entry;
    logic          back_inval;
    snp_opcode_e   opcode;
    cluster_mask_t targets;
    line_addr_t    line;
  } snp_round_t;

  // Snoop engine to tracker: one beat of owner data
  typedef struct packed {
    entry_t      entry;
    logic        back_inval;
    logic        pass_dirty;
    beat_index_t beat;
    beat_t       data;
  } snp_data_t;

  // Snoop engine to tracker: end of a round, on the wires of its own round
  typedef struct packed {
    cluster_mask_t answered;
    cluster_mask_t kept_copy;
    cluster_mask_t timed_out;
    logic          data;
    logic          pass_dirty;
  } snp_done_t;

  // Tracker to SLC data banks
  typedef enum logic [1:0] {
    SlcReadToEntry  = 2'd0,
    SlcReadToVictim = 2'd1,
    SlcWrite        = 2'd2
  } slc_access_e;

  typedef struct packed {
    slc_access_e access;
    entry_t              entry;
    line_addr_t          line;
    slc_way_t            way;
    line_t               data;
    line_strb_t          strb;
  } slc_data_req_t;

  typedef struct packed {
    entry_t entry;
    line_t  data;
  } slc_data_rsp_t;

  // Memory write queue. Under the slot budget it holds at most two lines for
  // every tracker entry and four in the victim path from the last cycle with
  // no line waiting for its AW, two for the slot in progress, one for the AW
  // behind, and 11 lines between AW and B, so 64 lines never refuse one.
  localparam int unsigned MemWriteDepth = 64;

  // DRAM controller contract: the last R beat of a read within this many
  // cycles of its first cycle of ARVALID
  localparam int unsigned DramReadLimit = 40;

  // Longest wait of a clean to physical storage for its DRAM write, from its
  // copy or token entering the queue: the B of the youngest write of its line
  // already sent (its AW within 3 cycles, B within 40, and a cycle to see
  // it), then at most 11 other lane writes and the two buffered lines ahead
  // of its own on W with 6 cycles of fetch and AW, its own B, its completion
  // and those of the other cleans ahead
  localparam int unsigned MemPersistWaitCycles = (3 + 40 + 1) + (4 * (11 + 1) + 6) + 40 + 1 + 11;

  // Tracker to memory port
  typedef struct packed {
    entry_t     entry;
    line_addr_t line;
    logic       time_critical;
  } mem_read_t;

  typedef struct packed {
    entry_t      entry;
    beat_index_t beat;
    beat_t       data;
    resp_err_e   err;
  } mem_read_data_t;

  // A read answered from the write queue, whole
  typedef struct packed {
    entry_t entry;
    line_t  data;
  } mem_queue_line_t;

  typedef enum logic [1:0] {
    MemWriteVictim    = 2'd0,
    MemWriteBackInval = 2'd1,
    MemWriteNoAlloc   = 2'd2,
    MemWritePersist   = 2'd3
  } mem_write_kind_e;

  typedef struct packed {
    mem_write_kind_e kind;
    entry_t          entry;
    line_addr_t      line;
    line_t           data;
    line_strb_t      strb;
  } mem_write_t;

  // Completion of a clean to physical storage
  typedef struct packed {
    entry_t     entry;
    line_addr_t line;
    resp_err_e  err;
  } mem_write_done_t;

  // Configuration held in the register block
  typedef struct packed {
    region_cfg_t [NumRegions-1:0] regions;
    slc_way_mask_t                locked_ways;
    logic [7:0]                   snoop_timeout;
    logic [7:0]                   compack_timeout;
  } cfg_t;

  // Log records
  typedef struct packed {
    cluster_mask_t clusters;
    snoop_id_t     id;
    line_addr_t    line;
  } snoop_log_t;

  typedef struct packed {
    requester_t requester;
    txn_id_t    txn_id;
    line_addr_t line;
  } compack_log_t;

  typedef struct packed {
    axi_resp_e  resp;
    line_addr_t line;
  } dram_log_t;

  // Reset schedule tables
  function automatic requester_t reset_slot_owner(build_e build, slot_index_t slot);
    if (build == BuildHn) begin
      if (slot == slot_index_t'(NumSlots - 1)) begin
        return requester_t'(MaintRequester);
      end else if (slot[0] == 1'b0) begin
        return requester_t'(slot[2:1]);
      end else begin
        return requester_t'(FirstHnIoRequester + 32'(slot[2:1]));
      end
    end else begin
      if (slot == slot_index_t'(NumSlots - 1)) begin
        return requester_t'(MaintRequester);
      end else begin
        return requester_t'(slot[2:0]);
      end
    end
  endfunction

endpackage
