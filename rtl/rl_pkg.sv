// Rurutu-LLC shared definitions

package rl_pkg;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned LlcSets;
    int unsigned LlcWays;
    int unsigned BlockSets;
    int unsigned ColumnWays;
    int unsigned SfSets;
    int unsigned SfWays;
    int unsigned NumDomains;
    int unsigned NumSlots;
    int unsigned NumCores;
    int unsigned NumTrackers;
    int unsigned EvictEntries;
    int unsigned WbEntries;
    int unsigned BinvShared;
    int unsigned BinvReserve;
    int unsigned WqEntries;
    int unsigned ReqQueueDepth;
    int unsigned WqAgeLimit;
  } rl_cfg_t;

  // Each build, the proofs and the unit layouts elaborate one of these instances
  /* verilator lint_off UNUSEDPARAM */
  localparam rl_cfg_t RlCfgLarge = '{
      LlcSets: 2048,
      LlcWays: 16,
      BlockSets: 16,
      ColumnWays: 4,
      SfSets: 2048,
      SfWays: 16,
      NumDomains: 64,
      NumSlots: 16,
      NumCores: 32,
      NumTrackers: 48,
      EvictEntries: 64,
      WbEntries: 16,
      BinvShared: 16,
      BinvReserve: 64,
      WqEntries: 8,
      ReqQueueDepth: 16,
      WqAgeLimit: 32
  };

  localparam rl_cfg_t RlCfgSmall = '{
      LlcSets: 512,
      LlcWays: 16,
      BlockSets: 16,
      ColumnWays: 4,
      SfSets: 1024,
      SfWays: 16,
      NumDomains: 16,
      NumSlots: 8,
      NumCores: 8,
      NumTrackers: 48,
      EvictEntries: 64,
      WbEntries: 16,
      BinvShared: 16,
      BinvReserve: 64,
      WqEntries: 8,
      ReqQueueDepth: 16,
      WqAgeLimit: 32
  };

  // Layout sizes of the tag pipeline
  //
  // Each is its build with 256 sets in both arrays, so that the tag pipeline and its arrays can be
  // laid out within one run. The stored entries and the tag compares keep the build's widths,
  // because a smaller set index moves its bits from the chunk field into the tag.
  localparam rl_cfg_t RlCfgLayoutLarge = '{
      LlcSets: 256,
      LlcWays: RlCfgLarge.LlcWays,
      BlockSets: RlCfgLarge.BlockSets,
      ColumnWays: RlCfgLarge.ColumnWays,
      SfSets: 256,
      SfWays: RlCfgLarge.SfWays,
      NumDomains: RlCfgLarge.NumDomains,
      NumSlots: RlCfgLarge.NumSlots,
      NumCores: RlCfgLarge.NumCores,
      NumTrackers: RlCfgLarge.NumTrackers,
      EvictEntries: RlCfgLarge.EvictEntries,
      WbEntries: RlCfgLarge.WbEntries,
      BinvShared: RlCfgLarge.BinvShared,
      BinvReserve: RlCfgLarge.BinvReserve,
      WqEntries: RlCfgLarge.WqEntries,
      ReqQueueDepth: RlCfgLarge.ReqQueueDepth,
      WqAgeLimit: RlCfgLarge.WqAgeLimit
  };

  localparam rl_cfg_t RlCfgLayoutSmall = '{
      LlcSets: 256,
      LlcWays: RlCfgSmall.LlcWays,
      BlockSets: RlCfgSmall.BlockSets,
      ColumnWays: RlCfgSmall.ColumnWays,
      SfSets: 256,
      SfWays: RlCfgSmall.SfWays,
      NumDomains: RlCfgSmall.NumDomains,
      NumSlots: RlCfgSmall.NumSlots,
      NumCores: RlCfgSmall.NumCores,
      NumTrackers: RlCfgSmall.NumTrackers,
      EvictEntries: RlCfgSmall.EvictEntries,
      WbEntries: RlCfgSmall.WbEntries,
      BinvShared: RlCfgSmall.BinvShared,
      BinvReserve: RlCfgSmall.BinvReserve,
      WqEntries: RlCfgSmall.WqEntries,
      ReqQueueDepth: RlCfgSmall.ReqQueueDepth,
      WqAgeLimit: RlCfgSmall.WqAgeLimit
  };

  // Four chunks of two sets, two columns of two ways, two domains
  localparam rl_cfg_t RlCfgProof = '{
      LlcSets: 8,
      LlcWays: 4,
      BlockSets: 2,
      ColumnWays: 2,
      SfSets: 8,
      SfWays: 4,
      NumDomains: 2,
      NumSlots: 2,
      NumCores: 2,
      NumTrackers: 4,
      EvictEntries: 8,
      WbEntries: 2,
      BinvShared: 2,
      BinvReserve: 8,
      WqEntries: 2,
      ReqQueueDepth: 4,
      WqAgeLimit: 8
  };
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Fixed sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned PaWidth = 48;
  localparam int unsigned IssueFreshCopies = 4;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineAddrWidth = PaWidth - LineOffsetWidth;
  localparam int unsigned LineWidth = 512;
  localparam int unsigned BeatWidth = 256;
  localparam int unsigned WordWidth = 64;
  localparam int unsigned WordsPerLine = LineWidth / WordWidth;
  localparam int unsigned FrameSlots = 8;
  localparam int unsigned MigrationSlot = 7;
  localparam int unsigned ReadHitLatency = 9;
  localparam int unsigned NumProfileGroups = 4;
  // Per domain: all accesses, all misses, then accesses and misses of each group
  localparam int unsigned NumProfCounters = 2 + 2 * NumProfileGroups;
  localparam int unsigned MeshCreditWidth = 5;
  localparam int unsigned TxnWidth = 8;

  // Inter-unit fields are sized for the largest build; smaller builds tie the
  // unused upper bits to zero.
  localparam int unsigned MaxDomainWidth = 6;
  localparam int unsigned MaxCoreWidth = 5;
  localparam int unsigned MaxCores = 32;
  localparam int unsigned MaxSlotWidth = 4;
  localparam int unsigned MaxSetWidth = 11;
  localparam int unsigned MaxWayWidth = 4;
  localparam int unsigned MaxWays = 16;
  localparam int unsigned MaxChunkWidth = 7;
  localparam int unsigned MaxColumnWidth = 2;
  localparam int unsigned MaxOffsetWidth = 4;
  localparam int unsigned MaxTagWidth = LineAddrWidth - 3;
  localparam int unsigned MaxTrackerWidth = 6;
  localparam int unsigned HomeIdWidth = 8;
  localparam int unsigned MaxBinvWidth = 7;

  // AXI and APB
  localparam int unsigned AxiIdWidth = 6;
  localparam int unsigned AxiAddrWidth = PaWidth;
  localparam int unsigned AxiDataWidth = BeatWidth;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned ApbAddrWidth = 16;
  localparam int unsigned ApbDataWidth = 32;

  // ---------------------------------------------------------------------------
  // Derived sizes
  // ---------------------------------------------------------------------------

  // Each function reads only the fields it needs from the whole struct
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic int unsigned llc_chunks(rl_cfg_t cfg);
    return cfg.LlcSets / cfg.BlockSets;
  endfunction

  function automatic int unsigned llc_columns(rl_cfg_t cfg);
    return cfg.LlcWays / cfg.ColumnWays;
  endfunction

  function automatic int unsigned llc_blocks(rl_cfg_t cfg);
    return llc_chunks(cfg) * llc_columns(cfg);
  endfunction

  function automatic int unsigned sf_chunks(rl_cfg_t cfg);
    return cfg.SfSets / cfg.BlockSets;
  endfunction

  function automatic int unsigned sf_columns(rl_cfg_t cfg);
    return cfg.SfWays / cfg.ColumnWays;
  endfunction

  function automatic int unsigned sf_blocks(rl_cfg_t cfg);
    return sf_chunks(cfg) * sf_columns(cfg);
  endfunction

  function automatic int unsigned offset_width(rl_cfg_t cfg);
    return $clog2(cfg.BlockSets);
  endfunction

  function automatic int unsigned llc_set_width(rl_cfg_t cfg);
    return $clog2(cfg.LlcSets);
  endfunction

  function automatic int unsigned llc_chunk_width(rl_cfg_t cfg);
    return llc_set_width(cfg) - offset_width(cfg);
  endfunction

  function automatic int unsigned llc_tag_width(rl_cfg_t cfg);
    return LineAddrWidth - llc_set_width(cfg);
  endfunction

  function automatic int unsigned sf_set_width(rl_cfg_t cfg);
    return $clog2(cfg.SfSets);
  endfunction

  function automatic int unsigned sf_chunk_width(rl_cfg_t cfg);
    return sf_set_width(cfg) - offset_width(cfg);
  endfunction

  function automatic int unsigned sf_tag_width(rl_cfg_t cfg);
    return LineAddrWidth - sf_set_width(cfg);
  endfunction

  function automatic int unsigned way_width(rl_cfg_t cfg);
    return $clog2(cfg.LlcWays);
  endfunction

  function automatic int unsigned column_width(rl_cfg_t cfg);
    return (llc_columns(cfg) > 1) ? $clog2(llc_columns(cfg)) : 1;
  endfunction

  function automatic int unsigned domain_width(rl_cfg_t cfg);
    return (cfg.NumDomains > 1) ? $clog2(cfg.NumDomains) : 1;
  endfunction

  function automatic int unsigned slot_width(rl_cfg_t cfg);
    return (cfg.NumSlots > 1) ? $clog2(cfg.NumSlots) : 1;
  endfunction

  function automatic int unsigned core_width(rl_cfg_t cfg);
    return (cfg.NumCores > 1) ? $clog2(cfg.NumCores) : 1;
  endfunction

  function automatic int unsigned tracker_width(rl_cfg_t cfg);
    return $clog2(cfg.NumTrackers);
  endfunction

  // Valid, dirty, logical chunk and tag
  function automatic int unsigned llc_entry_width(rl_cfg_t cfg);
    return 2 + llc_chunk_width(cfg) + llc_tag_width(cfg);
  endfunction

  // Valid, exclusive, sharers, logical chunk and tag
  function automatic int unsigned sf_entry_width(rl_cfg_t cfg);
    return 2 + cfg.NumCores + sf_chunk_width(cfg) + sf_tag_width(cfg);
  endfunction


  // Migration slots: close, per offset two row reads and two slots a way, commit
  function automatic int unsigned llc_window_slots(rl_cfg_t cfg);
    return 1 + cfg.BlockSets * (2 + 2 * cfg.ColumnWays) + 1;
  endfunction

  // Migration slots: close, per offset two row reads and two row writes, commit
  function automatic int unsigned sf_window_slots(rl_cfg_t cfg);
    return 1 + cfg.BlockSets * 4 + 1;
  endfunction

  function automatic int unsigned llc_window_cycles(rl_cfg_t cfg);
    return FrameSlots * llc_window_slots(cfg);
  endfunction

  function automatic int unsigned sf_window_cycles(rl_cfg_t cfg);
    return FrameSlots * sf_window_slots(cfg);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Common field types
  // ---------------------------------------------------------------------------

  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [MaxDomainWidth-1:0] domain_id_t;
  typedef logic [MaxCoreWidth-1:0] core_id_t;
  typedef logic [TxnWidth-1:0] txn_id_t;
  typedef logic [HomeIdWidth-1:0] home_id_t;
  typedef logic [MaxCores-1:0] sharers_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [LineWidth-1:0] line_t;
  typedef logic [MaxSlotWidth-1:0] slot_id_t;
  typedef logic [MaxSetWidth-1:0] set_idx_t;
  typedef logic [MaxWayWidth-1:0] way_idx_t;
  typedef logic [MaxWays-1:0] way_mask_t;
  typedef logic [MaxChunkWidth-1:0] chunk_idx_t;
  typedef logic [MaxColumnWidth-1:0] column_idx_t;
  typedef logic [MaxOffsetWidth-1:0] offset_t;
  typedef logic [MaxTagWidth-1:0] tag_t;
  typedef logic [1:0] group_t;

  typedef enum logic [1:0] {
    MesiI = 2'd0,
    MesiS = 2'd1,
    MesiE = 2'd2,
    MesiM = 2'd3
  } mesi_e;

  // Home identifier: bit 7 set names a back-invalidation entry, clear a tracker
  localparam int unsigned HomeIdBinvBit = HomeIdWidth - 1;

  // ---------------------------------------------------------------------------
  // Mesh flits
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ReqRdShared  = 2'd0,
    ReqRdUnique  = 2'd1,
    ReqUpgrade   = 2'd2,
    ReqWriteback = 2'd3
  } req_op_e;

  typedef enum logic [1:0] {
    SnpShared  = 2'd0,
    SnpInv     = 2'd1,
    SnpBackInv = 2'd2
  } snp_op_e;

  typedef enum logic [1:0] {
    CmpGrant  = 2'd0,
    CmpWbPull = 2'd1,
    CmpWbDone = 2'd2,
    CmpError  = 2'd3
  } cmp_op_e;

  typedef enum logic [1:0] {
    RspNoCopy  = 2'd0,
    RspShared  = 2'd1,
    RspData    = 2'd2,
    RspCompAck = 2'd3
  } rsp_op_e;

  typedef struct packed {
    req_op_e    op;
    line_addr_t addr;
    domain_id_t domain;
    core_id_t   core;
    txn_id_t    txn;
  } mesh_req_t;

  typedef struct packed {
    snp_op_e    op;
    line_addr_t addr;
    core_id_t   core;
    home_id_t   home_id;
  } mesh_snp_t;

  typedef struct packed {
    cmp_op_e  op;
    core_id_t core;
    txn_id_t  txn;
    mesi_e    state;
    home_id_t home_id;
  } mesh_cmp_out_t;

  typedef struct packed {
    rsp_op_e  op;
    core_id_t core;
    home_id_t home_id;
    logic     keep_shared;
  } mesh_cmp_in_t;

  typedef struct packed {
    home_id_t home_id;
    core_id_t core;
    logic     beat;
    beat_t    data;
  } mesh_dat_in_t;

  typedef struct packed {
    core_id_t core;
    txn_id_t  txn;
    mesi_e    state;
    home_id_t home_id;
    logic     beat;
    logic     poison;
    beat_t    data;
  } mesh_dat_out_t;

  // ---------------------------------------------------------------------------
  // AXI4 manager port
  // ---------------------------------------------------------------------------

  typedef logic [AxiIdWidth-1:0] axi_id_t;

  typedef struct packed {
    axi_id_t                 id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic                    lock;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [3:0]              qos;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t                 id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    logic   b_valid;
    axi_b_t b;
    logic   ar_ready;
    logic   r_valid;
    axi_r_t r;
  } axi_rsp_t;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize32B = 3'd5;
  localparam logic [7:0] AxiLenLine = 8'd1;
  localparam logic [1:0] AxiRespOkay = 2'b00;

  // ---------------------------------------------------------------------------
  // APB4 register port
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [ApbAddrWidth-1:0] paddr;
    logic [2:0]              pprot;
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [ApbDataWidth-1:0] pwdata;
    logic [3:0]              pstrb;
  } apb_req_t;

  typedef struct packed {
    logic                    pready;
    logic [ApbDataWidth-1:0] prdata;
    logic                    pslverr;
  } apb_rsp_t;

  // ---------------------------------------------------------------------------
  // Tag pipeline operations (home to pipeline at P0)
  // ---------------------------------------------------------------------------

  // Pass kinds: the pipeline only carries them, the action decode gives them meaning
  typedef enum logic [3:0] {
    PopNone      = 4'd0,
    PopRead      = 4'd1,
    PopUpgrade   = 4'd2,
    PopWriteback = 4'd3,
    PopWbData    = 4'd4,
    PopFill      = 4'd5,
    PopSnoopData = 4'd6,
    PopSfUpdate  = 4'd7,
    PopBinvData  = 4'd8,
    PopFlushData = 4'd9
  } pipe_kind_e;

  // Source of line data written by a pass
  typedef enum logic [1:0] {
    DataSrcNone    = 2'd0,
    DataSrcTracker = 2'd1,
    DataSrcBinv    = 2'd2
  } data_src_e;

  // A pass that can place a line over a dirty victim books a write-queue entry and a write-back
  // buffer entry at issue
  function automatic logic pass_books_room(pipe_kind_e kind, req_op_e req);
    return (kind inside {PopFill, PopWriteback}) || (kind == PopSnoopData && req == ReqRdShared);
  endfunction

  // General write-back buffer entries kept for booked passes, one for each stage from P1 to P7,
  // so the passes in flight never need more. Other writers take an entry only while more than
  // this many are free.
  localparam int unsigned WbVictimReserve = 7;

  // pipe_op_t.flags bits
  localparam int unsigned PopFlagPoison = 0;
  localparam int unsigned PopFlagSnoopDone = 1;
  localparam int unsigned PopFlagExclusive = 3;

  typedef struct packed {
    logic       valid;
    pipe_kind_e kind;
    home_id_t   id;
    req_op_e    req;
    line_addr_t addr;
    domain_id_t domain;
    core_id_t   core;
    txn_id_t    txn;
    logic       first;
    // A first pass whose line got a migration entry after its order check
    logic       recheck;
    logic       books_data;
    logic       books_room;
    logic       dirty;
    data_src_e  data_src;
    logic [7:0] flags;
  } pipe_op_t;

  // ---------------------------------------------------------------------------
  // Lookup results presented to the action decode at P4
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic       err_no_slot;
    logic       err_map;
    logic       llc_unowned;
    logic       sf_unowned;
    logic       llc_closed;
    logic       sf_closed;
    logic       domain_closed;
    logic       llc_marked;
    logic       sf_marked;
    group_t     group;
    slot_id_t   slot;
    // LLC
    logic       llc_hit;
    way_idx_t   llc_hit_way;
    logic       llc_hit_dirty;
    logic       llc_victim_ok;
    way_idx_t   llc_victim_way;
    logic       llc_victim_valid;
    logic       llc_victim_dirty;
    line_addr_t llc_victim_addr;
    // Filter
    logic       sf_hit;
    way_idx_t   sf_hit_way;
    logic       sf_hit_excl;
    sharers_t   sf_hit_sharers;
    logic       sf_victim_ok;
    way_idx_t   sf_victim_way;
    logic       sf_victim_valid;
    logic       sf_victim_excl;
    line_addr_t sf_victim_addr;
    sharers_t   sf_victim_sharers;
    // Back-invalidation entry that a filter victim may take at P5
    logic       binv_avail;
  } pipe_lookup_t;

  // ---------------------------------------------------------------------------
  // Actions decoded at P4 and carried out at P5
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    WaySelNone   = 2'd0,
    WaySelHit    = 2'd1,
    WaySelVictim = 2'd2
  } way_sel_e;

  typedef enum logic [3:0] {
    ResDone       = 4'd0,
    ResDataSent   = 4'd1,
    ResMiss       = 4'd2,
    ResSnoop      = 4'd3,
    ResRecheck    = 4'd4,
    ResStale      = 4'd5,
    ResClosed     = 4'd6,
    ResNoWay      = 4'd7,
    ResNoBuffer   = 4'd8,
    ResSfPending  = 4'd9,
    ResErrSlot    = 4'd10,
    ResErrMap     = 4'd11,
    ResErrOwner   = 4'd12,
    ResErrPoison  = 4'd13,
    ResErrClosing = 4'd14
  } res_status_e;

  // Statuses that turn a pass back, to be issued again with nothing written
  function automatic logic res_turned_back(res_status_e status);
    return status inside {ResClosed, ResNoWay, ResNoBuffer, ResRecheck};
  endfunction

  typedef struct packed {
    // LLC tag
    logic        llc_tag_we;
    way_sel_e    llc_way_sel;
    logic        llc_new_valid;
    logic        llc_new_dirty;
    // LLC data: at most one of read_core and victim_wb uses the P5 port, a write
    // that meets either goes to the write queue
    logic        data_read_core;
    mesi_e       grant;
    logic        data_write;
    logic        victim_wb;
    // Filter
    logic        sf_we;
    way_sel_e    sf_way_sel;
    logic        sf_new_valid;
    logic        sf_new_excl;
    sharers_t    sf_new_sharers;
    logic        sf_victim_binv;
    // Replacement
    logic        llc_touch;
    logic        sf_touch;
    logic        llc_lfsr_step;
    logic        sf_lfsr_step;
    // Link booking and profiling
    logic        release_booking;
    logic        count_access;
    logic        count_miss;
    res_status_e status;
  } pipe_action_t;

  // Result of a pass returned to its tracker at P5
  typedef struct packed {
    pipe_op_t                op;
    pipe_lookup_t            lookup;
    pipe_action_t            action;
    logic                    binv_pushed;
    logic [MaxBinvWidth-1:0] binv_id;
  } pipe_result_t;

  // ---------------------------------------------------------------------------
  // Translation tables and register-port table access
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    TblCam      = 3'd0,
    TblLlcMap   = 3'd1,
    TblSfMap    = 3'd2,
    TblLlcOwner = 3'd3,
    TblSfOwner  = 3'd4
  } tbl_sel_e;

  typedef struct packed {
    logic       valid;
    domain_id_t domain;
  } cam_entry_t;

  typedef struct packed {
    logic       valid;
    group_t     group;
    chunk_idx_t pchunk;
  } map_entry_t;

  typedef struct packed {
    logic       free;
    domain_id_t domain;
  } owner_entry_t;

  typedef struct packed {
    logic        valid;
    logic        write;
    tbl_sel_e    sel;
    slot_id_t    slot;
    chunk_idx_t  index;
    column_idx_t column;
    logic [15:0] wdata;
  } tbl_req_t;

  typedef struct packed {
    logic        valid;
    logic        error;
    logic [15:0] rdata;
  } tbl_rsp_t;

  // A block of one array
  typedef struct packed {
    logic        sf;
    chunk_idx_t  pchunk;
    column_idx_t column;
  } block_id_t;

  localparam int unsigned MaxColumns = 4;
  typedef logic [MaxColumns-1:0] column_mask_t;

  // Translation of one lookup, registered at P3
  typedef struct packed {
    logic         slot_hit;
    slot_id_t     slot;
    logic         llc_map_valid;
    logic         sf_map_valid;
    group_t       group;
    chunk_idx_t   llc_pchunk;
    chunk_idx_t   sf_pchunk;
    column_mask_t llc_columns;
    column_mask_t sf_columns;
    column_mask_t llc_closed;
    column_mask_t sf_closed;
    logic         domain_closed;
  } xlate_res_t;

  // Occupancy bit set by an allocating tag write at P5
  typedef struct packed {
    logic      valid;
    block_id_t block;
  } occ_set_t;

  // ---------------------------------------------------------------------------
  // Migration slot operations (migration engine to pipeline at P0 of slot 7)
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    MigNone        = 4'd0,
    MigClose       = 4'd1,
    MigOpen        = 4'd2,
    MigRowRead     = 4'd3,
    MigMoveRead    = 4'd4,
    MigMoveWrite   = 4'd5,
    MigRowWrite    = 4'd6,
    MigCommit      = 4'd7,
    MigOwnerWrite  = 4'd8,
    MigDomainClose = 4'd9,
    MigDomainClear = 4'd10
  } mig_kind_e;

  // One way of a row as seen by the migration engine, corrected
  typedef struct packed {
    logic       valid;
    logic       dirty;
    logic       excl;
    logic       uncorrectable;
    sharers_t   sharers;
    chunk_idx_t lchunk;
    tag_t       tag;
  } mig_entry_t;

  typedef mig_entry_t [MaxWays-1:0] mig_row_t;

  typedef struct packed {
    logic         valid;
    mig_kind_e    kind;
    logic         sf;
    set_idx_t     set;
    way_idx_t     way;
    way_mask_t    way_mask;
    mig_entry_t   entry;
    domain_id_t   domain;
    // Close, open and commit
    block_id_t    block_a;
    block_id_t    block_b;
    logic         block_b_valid;
    owner_entry_t owner_a;
    owner_entry_t owner_b;
    logic         clear_occ_a;
    logic         clear_occ_b;
    logic         map_write;
    slot_id_t     map_slot;
    chunk_idx_t   map_lchunk;
    map_entry_t   map_entry;
    // Register-port table access in the same slot
    tbl_req_t     tbl;
  } mig_op_t;

  // Line data written by a MigMoveWrite, sampled at P5
  typedef struct packed {
    logic  poison;
    line_t data;
  } mig_line_t;

  // ---------------------------------------------------------------------------
  // Migration commands (register file to migration engine)
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    CmdMigrate        = 2'd0,
    CmdMigrateRelease = 2'd1,
    CmdFlushDomain    = 2'd2
  } cmd_kind_e;

  typedef struct packed {
    cmd_kind_e   kind;
    logic        sf;
    domain_id_t  domain;
    chunk_idx_t  lchunk;
    chunk_idx_t  src_chunk;
    column_idx_t src_column;
    chunk_idx_t  dst_chunk;
    column_idx_t dst_column;
    group_t      group;
    logic        free_src;
    domain_id_t  src_new_owner;
  } mig_cmd_t;

  typedef enum logic [2:0] {
    CmdOk         = 3'd0,
    CmdErrRule    = 3'd1,
    CmdErrBudget  = 3'd2,
    CmdErrOwner   = 3'd3,
    CmdErrSlot    = 3'd4,
    CmdErrColumns = 3'd5
  } cmd_status_e;

  // ---------------------------------------------------------------------------
  // Memory interface requests
  // ---------------------------------------------------------------------------

  typedef struct packed {
    line_addr_t addr;
    logic [MaxTrackerWidth-1:0] tracker;
  } mem_rd_req_t;

  typedef struct packed {
    logic [MaxTrackerWidth-1:0] tracker;
    logic                       beat;
    logic                       error;
    beat_t                      data;
  } mem_rd_beat_t;

  typedef struct packed {
    line_addr_t addr;
    domain_id_t domain;
    logic       poison;
    line_t      data;
  } mem_wr_req_t;

  // Entry pushed into the back-invalidation buffer
  typedef struct packed {
    line_addr_t addr;
    domain_id_t domain;
    sharers_t   sharers;
    logic       reserve;
  } binv_push_t;

  // ---------------------------------------------------------------------------
  // Data-out requests to the mesh port
  // ---------------------------------------------------------------------------

  typedef struct packed {
    core_id_t core;
    txn_id_t  txn;
    mesi_e    state;
    home_id_t home_id;
    logic     poison;
    line_t    data;
  } dout_line_t;

  // ---------------------------------------------------------------------------
  // Profiling and error events
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic       valid;
    domain_id_t domain;
    group_t     group;
    logic       miss;
  } prof_event_t;

  typedef enum logic [3:0] {
    ErrTagCorrected    = 4'd0,
    ErrTagUncorrected  = 4'd1,
    ErrSfCorrected     = 4'd2,
    ErrSfUncorrected   = 4'd3,
    ErrDataCorrected   = 4'd4,
    ErrDataUncorrected = 4'd5,
    ErrPoisonToMemory  = 4'd6,
    ErrWbNonResident   = 4'd7,
    ErrRequest         = 4'd8,
    ErrAxiResponse     = 4'd9,
    ErrRegister        = 4'd10
  } err_kind_e;

  localparam int unsigned NumErrKinds = 11;

  typedef struct packed {
    logic       valid;
    err_kind_e  kind;
    domain_id_t domain;
    set_idx_t   set;
    way_idx_t   way;
    line_addr_t addr;
  } err_event_t;

  // ---------------------------------------------------------------------------
  // Observation port for verification and performance monitors
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic       issue_valid;
    logic       issue_first;
    pipe_kind_e issue_kind;
    req_op_e    issue_req;
    core_id_t   issue_core;
    txn_id_t    issue_txn;
    domain_id_t issue_domain;
    logic       llc_blocks_closed;
    logic       sf_blocks_closed;
    logic       llc_any_closed;
    logic       sf_any_closed;
  } obs_t;

endpackage
