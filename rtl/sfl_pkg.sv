// Sawfish-LSU shared types

// Store buffer and DTLB sizes of a reduced build, set from its build list
`ifndef SFL_SB_DEPTH
`define SFL_SB_DEPTH 16
`endif
`ifndef SFL_DTLB_ENTRIES
`define SFL_DTLB_ENTRIES 48
`endif

package sfl_pkg;

  // Architecture widths
  localparam int unsigned XLEN = 64;
  localparam int unsigned VA_W = 64;
  localparam int unsigned PA_W = 48;
  localparam int unsigned PAGE_OFF_W = 12;
  localparam int unsigned VPN_W = 36;
  localparam int unsigned PPN_W = PA_W - PAGE_OFF_W;
  localparam int unsigned PTE_PPN_W = 44;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned IMM_W = 12;
  localparam int unsigned ROB_IDX_W = 8;

  // Build limits
  localparam int unsigned DISPATCH_W = 3;
  localparam int unsigned LOAD_PIPES = 2;
  localparam int unsigned STORE_COMMIT_W = 2;
  localparam int unsigned LQ_DEPTH_MAX = 64;
  localparam int unsigned SQ_DEPTH_MAX = 48;
  localparam int unsigned SB_DEPTH = `SFL_SB_DEPTH;
  localparam int unsigned MSHR_COUNT_MAX = 12;
  localparam int unsigned WAYS_MAX = 8;
  localparam int unsigned WB_DEPTH = 4;
  localparam int unsigned WB_TRACK_DEPTH = 16;
  localparam int unsigned DTLB_ENTRIES = `SFL_DTLB_ENTRIES;
  localparam int unsigned WALK_SLOTS = 4;
  localparam int unsigned SNOOP_MAX = 4;
  localparam int unsigned PMP_ENTRIES = 16;
  localparam int unsigned PMA_REGIONS = 8;
  localparam int unsigned SSIT_ENTRIES = 1024;
  localparam int unsigned LFST_ENTRIES = 64;

  localparam int unsigned LQ_IDX_W = $clog2(LQ_DEPTH_MAX);
  localparam int unsigned SQ_IDX_W = $clog2(SQ_DEPTH_MAX);
  localparam int unsigned SB_IDX_W = $clog2(SB_DEPTH);
  localparam int unsigned MSHR_ID_W = $clog2(MSHR_COUNT_MAX);
  localparam int unsigned WAY_W = $clog2(WAYS_MAX);
  localparam int unsigned WB_IDX_W = $clog2(WB_DEPTH);
  localparam int unsigned WB_TRACK_IDX_W = $clog2(WB_TRACK_DEPTH);
  // Count of lines that may still be released into the writeback buffer
  localparam int unsigned RELEASE_CREDIT_W = $clog2(WB_TRACK_DEPTH + 1);
  localparam int unsigned WALK_ID_W = $clog2(WALK_SLOTS);
  localparam int unsigned SNOOP_ID_W = $clog2(SNOOP_MAX);
  // Lines whose store buffer entry the coherence port follows for held
  // snoops, one per snoop slot, so every held snoop has its own
  localparam int unsigned SB_SNOOP_WAITS = SNOOP_MAX;
  // Kinds of word write that can send a forced snoop back: a partly written
  // store buffer entry, a held merge and a locked AMO line
  localparam int unsigned WRITE_KINDS = 3;
  localparam int unsigned WRITE_SB_ENTRY = 0;
  localparam int unsigned WRITE_MERGE = 1;
  localparam int unsigned WRITE_ATOMIC = 2;
  localparam int unsigned SSID_W = $clog2(LFST_ENTRIES);

  // Cache geometry
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFF_W = $clog2(LINE_BYTES);
  localparam int unsigned WORD_BYTES = 8;
  localparam int unsigned WORD_OFF_W = $clog2(WORD_BYTES);
  localparam int unsigned LINE_WORDS = LINE_BYTES / WORD_BYTES;
  localparam int unsigned SETS = 128;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAG_W = PA_W - SET_W - LINE_OFF_W;
  localparam int unsigned LINE_ADDR_W = PA_W - LINE_OFF_W;
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_ROWS = 256;
  localparam int unsigned BANK_ROW_W = $clog2(BANK_ROWS);
  localparam int unsigned TAG_ROWS = 64;
  localparam int unsigned TAG_ROW_W = $clog2(TAG_ROWS);
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned BEATS = LINE_BYTES * 8 / BEAT_W;
  localparam int unsigned BEAT_WORDS = BEAT_W / XLEN;

  // L2 transaction identifiers: reads and upgrades use the MSHR number,
  // WriteBack and Evict use WB_TRACK_BASE plus the tracker entry
  localparam int unsigned L2_TXN_W = 5;
  localparam int unsigned WB_TRACK_BASE = 16;

  // Configuration register port
  localparam int unsigned CFG_ADDR_W = 8;
  localparam int unsigned CFG_DATA_W = 32;

  // Scalar types
  typedef logic [XLEN-1:0] xdata_t;
  typedef logic [VA_W-1:0] vaddr_t;
  typedef logic [PA_W-1:0] paddr_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SET_W-1:0] set_idx_t;
  typedef logic [BANK_W-1:0] bank_idx_t;
  typedef logic [BANK_ROW_W-1:0] bank_row_t;
  typedef logic [WORD_BYTES-1:0] byte_mask_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;
  typedef logic [LINE_BYTES*8-1:0] line_data_t;
  typedef logic [BEAT_W-1:0] beat_data_t;
  typedef logic [ASID_W-1:0] asid_t;
  typedef logic [IMM_W-1:0] imm_t;

  typedef logic [LQ_IDX_W-1:0] lq_idx_t;
  typedef logic [SQ_IDX_W-1:0] sq_idx_t;
  typedef logic [SB_IDX_W-1:0] sb_idx_t;
  typedef logic [MSHR_ID_W-1:0] mshr_id_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [WAYS_MAX-1:0] way_mask_t;
  typedef logic [WB_IDX_W-1:0] wb_idx_t;
  typedef logic [WALK_ID_W-1:0] walk_id_t;
  typedef logic [SNOOP_ID_W-1:0] snoop_id_t;
  typedef logic [L2_TXN_W-1:0] l2_txn_t;
  typedef logic [SSID_W-1:0] ssid_t;

  // Circular pointers carry a wrap bit because depths need not be powers of two
  typedef struct packed {
    logic    wrap;
    lq_idx_t idx;
  } lq_ptr_t;

  typedef struct packed {
    logic    wrap;
    sq_idx_t idx;
  } sq_ptr_t;

  typedef struct packed {
    logic                 wrap;
    logic [ROB_IDX_W-1:0] idx;
  } rob_idx_t;

  // Micro-op encoding
  typedef enum logic [3:0] {
    MOP_LOAD      = 4'd0,
    MOP_STORE     = 4'd1,
    MOP_AMO       = 4'd2,
    MOP_LR        = 4'd3,
    MOP_SC        = 4'd4,
    MOP_FENCE     = 4'd5,
    MOP_FENCE_TSO = 4'd6,
    MOP_CBO       = 4'd7,
    MOP_PREFETCH  = 4'd8
  } mop_type_e;

  typedef enum logic [1:0] {
    SIZE_B = 2'd0,
    SIZE_H = 2'd1,
    SIZE_W = 2'd2,
    SIZE_D = 2'd3
  } mem_size_e;

  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_XOR  = 4'd2,
    AMO_AND  = 4'd3,
    AMO_OR   = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } amo_op_e;

  typedef enum logic [1:0] {
    CBO_CLEAN = 2'd0,
    CBO_FLUSH = 2'd1,
    CBO_INVAL = 2'd2,
    CBO_ZERO  = 2'd3
  } cbo_op_e;

  typedef struct packed {
    logic i;
    logic o;
    logic r;
    logic w;
  } fence_set_t;

  // Queue usage of each micro-op type
  function automatic logic mop_uses_lq(mop_type_e mtype);
    return mtype inside {MOP_LOAD, MOP_AMO, MOP_LR, MOP_SC, MOP_PREFETCH};
  endfunction

  function automatic logic mop_uses_sq(mop_type_e mtype);
    return mtype inside {MOP_STORE, MOP_AMO, MOP_LR, MOP_SC, MOP_FENCE, MOP_FENCE_TSO, MOP_CBO};
  endfunction

  function automatic logic [WORD_BYTES:0] size_bytes(mem_size_e size);
    return (WORD_BYTES + 1)'(1) << size;
  endfunction

  // Age of two ROB indices: a is older than b
  function automatic logic rob_older(rob_idx_t a, rob_idx_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx > b.idx);
  endfunction

  function automatic logic lq_ptr_older(lq_ptr_t a, lq_ptr_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx > b.idx);
  endfunction

  function automatic logic sq_ptr_older(sq_ptr_t a, sq_ptr_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx > b.idx);
  endfunction

  // Dispatch slot
  typedef struct packed {
    rob_idx_t   rob;
    mop_type_e  mtype;
    mem_size_e  size;
    logic       is_unsigned;
    logic       aq;
    logic       rl;
    amo_op_e    amo_op;
    cbo_op_e    cbo_op;
    logic       prefetch_write;
    fence_set_t fence_pred;
    fence_set_t fence_succ;
    lq_ptr_t    lq_ptr;
    sq_ptr_t    sq_ptr;
    vaddr_t     pc;
  } dispatch_uop_t;

  // Issue ports
  typedef struct packed {
    lq_idx_t lq_idx;
    xdata_t  base;
    imm_t    imm;
  } load_issue_t;

  typedef struct packed {
    sq_idx_t sq_idx;
    xdata_t  base;
    imm_t    imm;
  } store_issue_t;

  typedef struct packed {
    sq_idx_t sq_idx;
    xdata_t  data;
  } store_data_t;

  typedef struct packed {
    rob_idx_t rob;
    logic     inclusive;
  } kill_t;

  // Exceptions, with the privileged specification's cause codes
  typedef enum logic [3:0] {
    EXC_LOAD_MISALIGNED  = 4'd4,
    EXC_LOAD_ACCESS      = 4'd5,
    EXC_STORE_MISALIGNED = 4'd6,
    EXC_STORE_ACCESS     = 4'd7,
    EXC_LOAD_PAGE        = 4'd13,
    EXC_STORE_PAGE       = 4'd15
  } exc_cause_e;

  typedef struct packed {
    logic       valid;
    exc_cause_e cause;
  } fault_t;

  // Results to the core
  typedef struct packed {
    rob_idx_t rob;
    xdata_t   data;
    fault_t   fault;
    vaddr_t   tval;
  } load_wb_t;

  typedef struct packed {
    rob_idx_t rob;
    fault_t   fault;
    vaddr_t   tval;
  } store_done_t;

  typedef struct packed {
    rob_idx_t rob;
    xdata_t   data;
    fault_t   fault;
    vaddr_t   tval;
  } amo_done_t;

  // Translation controls
  typedef enum logic [1:0] {
    SATP_BARE = 2'd0,
    SATP_SV39 = 2'd1,
    SATP_SV48 = 2'd2
  } satp_mode_e;

  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } priv_e;

  typedef struct packed {
    satp_mode_e mode;
    asid_t      asid;
    priv_e      priv;
    logic       sum;
    logic       mxr;
  } xlate_cfg_t;

  typedef enum logic [1:0] {
    PMP_OFF   = 2'd0,
    PMP_TOR   = 2'd1,
    PMP_NA4   = 2'd2,
    PMP_NAPOT = 2'd3
  } pmp_match_e;

  typedef struct packed {
    logic       lock;
    logic [1:0] reserved;
    pmp_match_e match_mode;
    logic       x;
    logic       w;
    logic       r;
  } pmp_cfg_t;

  typedef logic [PA_W-3:0] pmp_addr_t;

  typedef struct packed {
    logic                       valid;
    logic [PA_W-1:PAGE_OFF_W]   base;
    logic [PA_W-1:PAGE_OFF_W]   mask;
    logic                       readable;
    logic                       writable;
    logic                       cacheable;
    logic                       atomic;
  } pma_region_t;

  typedef struct packed {
    logic   by_addr;
    vaddr_t vaddr;
    logic   by_asid;
    asid_t  asid;
  } sfence_t;

  // Page-table walker
  typedef struct packed {
    logic d;
    logic a;
    logic g;
    logic u;
    logic x;
    logic w;
    logic r;
    logic v;
  } pte_flags_t;

  typedef enum logic [1:0] {
    LEVEL_4K   = 2'd0,
    LEVEL_2M   = 2'd1,
    LEVEL_1G   = 2'd2,
    LEVEL_512G = 2'd3
  } page_level_e;

  typedef struct packed {
    walk_id_t         id;
    logic [VPN_W-1:0] vpn;
    asid_t            asid;
    satp_mode_e       mode;
    priv_e            priv;
    logic             sum;
    logic             mxr;
    logic             is_store;
    logic             is_manage;
    logic             set_accessed;
    logic             set_dirty;
  } walk_req_t;

  typedef struct packed {
    walk_id_t             id;
    logic [PTE_PPN_W-1:0] ppn;
    pte_flags_t           flags;
    page_level_e          level;
    logic                 page_fault;
    logic                 access_fault;
  } walk_fill_t;

  // DTLB entry
  localparam int unsigned LEVEL_BITS = 9;
  localparam int unsigned LEVELS = 4;

  typedef enum logic [1:0] {
    TLB_FAULT_NONE   = 2'd0,
    TLB_FAULT_PAGE   = 2'd1,
    TLB_FAULT_ACCESS = 2'd2
  } tlb_fault_e;

  // Access kinds with their own PMP and PMA needs
  typedef enum logic [2:0] {
    ACC_LOAD  = 3'd0,
    ACC_LR    = 3'd1,
    ACC_STORE = 3'd2,
    ACC_SC    = 3'd3,
    ACC_AMO   = 3'd4
  } access_kind_e;

  localparam int unsigned ACC_KINDS = 5;

  typedef logic [ACC_KINDS-1:0] access_allow_t;

  typedef logic [VPN_W-1:0] vpn_t;
  typedef logic [PPN_W-1:0] ppn_t;

  typedef struct packed {
    vpn_t          vpn;
    asid_t         asid;
    logic          is_global;
    page_level_e   size;
    page_level_e   leaf_size;
    ppn_t          ppn;
    logic          r;
    logic          w;
    logic          x;
    logic          u;
    logic          a;
    logic          d;
    tlb_fault_e    fault;
    access_allow_t allow;
    logic          cacheable;
  } tlb_entry_t;

  function automatic access_kind_e access_kind(mop_type_e mtype);
    unique case (mtype)
      MOP_LR:             return ACC_LR;
      MOP_STORE, MOP_CBO: return ACC_STORE;
      MOP_SC:             return ACC_SC;
      MOP_AMO:            return ACC_AMO;
      default:            return ACC_LOAD;
    endcase
  endfunction

  function automatic logic access_writes(mop_type_e mtype);
    return mtype inside {MOP_STORE, MOP_AMO, MOP_SC, MOP_CBO};
  endfunction

  // Coherent L2 port
  typedef enum logic [1:0] {
    MESI_I = 2'd0,
    MESI_S = 2'd1,
    MESI_E = 2'd2,
    MESI_M = 2'd3
  } mesi_e;

  typedef enum logic [2:0] {
    L2_READ_SHARED = 3'd0,
    L2_READ_UNIQUE = 3'd1,
    L2_UPGRADE     = 3'd2,
    L2_WRITEBACK   = 3'd3,
    L2_EVICT       = 3'd4
  } l2_req_op_e;

  typedef struct packed {
    l2_req_op_e op;
    line_addr_t addr;
    l2_txn_t    txn;
    logic       beat;
    logic       last;
    beat_data_t data;
  } l2_req_t;

  typedef enum logic [1:0] {
    L2_RSP_DATA   = 2'd0,
    L2_RSP_GRANT  = 2'd1,
    L2_RSP_WB_ACK = 2'd2
  } l2_rsp_op_e;

  typedef struct packed {
    l2_rsp_op_e op;
    l2_txn_t    txn;
    mesi_e      grant;
    logic       error;
    logic       beat;
    logic       last;
    beat_data_t data;
  } l2_rsp_t;

  typedef enum logic {
    SNP_TO_SHARED  = 1'b0,
    SNP_TO_INVALID = 1'b1
  } l2_snp_op_e;

  typedef struct packed {
    l2_snp_op_e op;
    line_addr_t addr;
    snoop_id_t  id;
  } l2_snp_t;

  typedef struct packed {
    snoop_id_t  id;
    mesi_e      state;
    logic       has_data;
    logic       beat;
    logic       last;
    beat_data_t data;
  } l2_snp_rsp_t;

  // Configuration set
  typedef enum logic {
    MODEL_RVWMO = 1'b0,
    MODEL_TSO   = 1'b1
  } mem_model_e;

  localparam int unsigned LQ_LIMIT_W = $clog2(LQ_DEPTH_MAX + 1);
  localparam int unsigned SQ_LIMIT_W = $clog2(SQ_DEPTH_MAX + 1);
  localparam int unsigned MSHR_LIMIT_W = $clog2(MSHR_COUNT_MAX + 1);

  typedef struct packed {
    mem_model_e              model;
    logic                    fwd_disable;
    logic                    mdp_disable;
    logic [LQ_LIMIT_W-1:0]   lq_limit;
    logic [SQ_LIMIT_W-1:0]   sq_limit;
    logic [MSHR_LIMIT_W-1:0] mshr_limit;
    way_mask_t               way_enable;
  } lsu_cfg_t;

  typedef enum logic {
    APPLY_OK       = 1'b0,
    APPLY_REJECTED = 1'b1
  } apply_status_e;

  // Register map (byte addresses, 32-bit registers)
  localparam logic [CFG_ADDR_W-1:0] REG_MODEL = 8'h00;
  localparam logic [CFG_ADDR_W-1:0] REG_CTRL = 8'h04;
  localparam logic [CFG_ADDR_W-1:0] REG_LQ_LIMIT = 8'h08;
  localparam logic [CFG_ADDR_W-1:0] REG_SQ_LIMIT = 8'h0C;
  localparam logic [CFG_ADDR_W-1:0] REG_MSHR_LIMIT = 8'h10;
  localparam logic [CFG_ADDR_W-1:0] REG_WAY_ENABLE = 8'h14;
  localparam logic [CFG_ADDR_W-1:0] REG_ACTIVE_OFFSET = 8'h20;
  localparam logic [CFG_ADDR_W-1:0] REG_STATUS = 8'h40;
  localparam logic [CFG_ADDR_W-1:0] REG_BUILD = 8'h44;

  localparam int unsigned CTRL_FWD_DISABLE_BIT = 0;
  localparam int unsigned CTRL_MDP_DISABLE_BIT = 1;
  localparam int unsigned STATUS_BUSY_BIT = 0;
  localparam int unsigned STATUS_REJECTED_BIT = 1;
  localparam int unsigned BUILD_LQ_DEPTH_LSB = 0;
  localparam int unsigned BUILD_SQ_DEPTH_LSB = 8;
  localparam int unsigned BUILD_MSHR_COUNT_LSB = 16;
  localparam int unsigned BUILD_NUM_WAYS_LSB = 24;
  localparam int unsigned BUILD_FIELD_W = 8;

  typedef struct packed {
    logic                  write;
    logic [CFG_ADDR_W-1:0] addr;
    logic [CFG_DATA_W-1:0] wdata;
  } cfg_req_t;

  // ---------------------------------------------------------------------------
  // Unit-to-unit types
  // ---------------------------------------------------------------------------

  // Per-entry view that the queues give the address pipes in E1
  typedef struct packed {
    rob_idx_t  rob;
    mop_type_e mtype;
    mem_size_e size;
    logic      is_unsigned;
    logic      aq;
    logic      rl;
    amo_op_e   amo_op;
    cbo_op_e   cbo_op;
    lq_ptr_t   lq_ptr;
    sq_ptr_t   sq_ptr;
    logic      order_wait;
    logic      fwd_disable;
  } queue_info_t;

  // Replay into E1 from the LQ (load pipes) or the SQ (store pipe)
  typedef struct packed {
    lq_idx_t lq_idx;
    sq_idx_t sq_idx;
    logic    half;
    vaddr_t  va;
    logic    bus_error;
  } pipe_replay_t;

  // Address pipe payload, E1 to E2
  typedef struct packed {
    logic        valid;
    logic        replay;
    rob_idx_t    rob;
    mop_type_e   mtype;
    mem_size_e   size;
    logic        is_unsigned;
    amo_op_e     amo_op;
    cbo_op_e     cbo_op;
    lq_ptr_t     lq_ptr;
    sq_ptr_t     sq_ptr;
    logic        split;
    logic        half;
    vaddr_t      va;
    byte_mask_t  mask;
    logic        order_wait;
    logic        fwd_disable;
    fault_t      fault;
  } pipe_e2_t;

  // Translation result, E2 to E3
  typedef struct packed {
    pipe_e2_t   req;
    paddr_t     pa;
    logic       tlb_miss;
    walk_id_t   walk_id;
    logic       cacheable;
    fault_t     fault;
  } pipe_e3_t;

  // Forwarding search result, registered into E4
  typedef enum logic [2:0] {
    FWD_NONE       = 3'd0,
    FWD_HIT        = 3'd1,
    FWD_WAIT_DATA  = 3'd2,
    FWD_WAIT_DRAIN = 3'd3
  } fwd_status_e;

  typedef struct packed {
    fwd_status_e status;
    sq_ptr_t     sq_ptr;
    sb_idx_t     sb_idx;
    xdata_t      data;
  } fwd_result_t;

  // Load outcome reported to the LQ in E4
  typedef enum logic [3:0] {
    LD_DONE           = 4'd0,
    LD_FAULT          = 4'd1,
    LD_WAIT_FILL      = 4'd2,
    LD_WAIT_MSHR_FREE = 4'd3,
    LD_WAIT_SQ_DATA   = 4'd4,
    LD_WAIT_SQ_DRAIN  = 4'd5,
    LD_WAIT_SB_DRAIN  = 4'd6,
    LD_WAIT_WALK      = 4'd7,
    LD_WAIT_ORDER     = 4'd8,
    LD_REPLAY         = 4'd9
  } ld_outcome_e;

  typedef struct packed {
    logic        valid;
    lq_idx_t     lq_idx;
    logic        half;
    ld_outcome_e outcome;
    mshr_id_t    mshr_id;
    sq_ptr_t     sq_ptr;
    sb_idx_t     sb_idx;
    walk_id_t    walk_id;
    paddr_t      pa;
    byte_mask_t  mask;
    logic        forwarded;
    sq_ptr_t     fwd_sq_ptr;
    xdata_t      data;
  } ld_result_t;

  // Store pipe address write into the SQ, E3
  typedef struct packed {
    logic       valid;
    sq_idx_t    sq_idx;
    logic       half;
    logic       split;
    paddr_t     pa;
    vaddr_t     va;
    byte_mask_t mask;
    logic       tlb_miss;
    walk_id_t   walk_id;
    fault_t     fault;
  } sq_addr_wr_t;

  // Store-address CAM against loads, E3 of the store pipe or an AMO/SC address write
  typedef struct packed {
    logic       valid;
    lq_ptr_t    lq_ptr;
    sq_ptr_t    sq_ptr;
    paddr_t     pa;
    byte_mask_t mask;
  } st_cam_t;

  // Committed store moving from the SQ to the SB
  typedef struct packed {
    mop_type_e  mtype;
    cbo_op_e    cbo_op;
    logic       epoch_close;
    paddr_t     pa;
    byte_mask_t mask;
    xdata_t     data;
  } sb_write_t;

  // CBO line operation handed from the SB head to the atomics unit
  typedef struct packed {
    cbo_op_e    op;
    line_addr_t line;
  } cbo_req_t;

  // Miss, ownership and prefetch requests into the MSHRs
  typedef enum logic [1:0] {
    MISS_READ      = 2'd0,
    MISS_OWN       = 2'd1,
    MISS_PREFETCH  = 2'd2,
    MISS_PREFETCH_WRITE = 2'd3
  } miss_kind_e;

  typedef struct packed {
    miss_kind_e kind;
    line_addr_t line;
    logic       have_shared;
    way_t       way;
  } miss_req_t;

  typedef struct packed {
    logic     accepted;
    mshr_id_t mshr_id;
  } miss_rsp_t;

  // Line operations through the coherence port
  typedef enum logic [2:0] {
    COH_CLIENT_SNOOP  = 3'd0,
    COH_CLIENT_VICTIM = 3'd1,
    COH_CLIENT_SB     = 3'd2,
    COH_CLIENT_FLUSH  = 3'd3,
    COH_CLIENT_AMO    = 3'd4
  } coh_client_e;

  localparam int unsigned COH_CLIENTS = 5;

  typedef enum logic [2:0] {
    COH_SNOOP_SHARED  = 3'd0,
    COH_SNOOP_INVALID = 3'd1,
    COH_OWN_CHECK     = 3'd2,
    COH_EVICT         = 3'd3,
    COH_LOOKUP        = 3'd5,
    COH_ATOMIC        = 3'd6
  } coh_op_e;

  typedef struct packed {
    coh_op_e    op;
    logic       forced;
    line_addr_t line;
    logic       by_way;
    set_idx_t   set;
    way_t       way;
    logic       new_tag_valid;
    tag_t       new_tag;
  } coh_req_t;

  typedef struct packed {
    coh_client_e client;
    logic        hit;
    logic        retry;
    logic        released;
    way_t        way;
    mesi_e       state;
    logic        dirty;
    line_addr_t  line;
    line_data_t  data;
  } coh_rsp_t;

  // SB words offered to the data arrays, at most one per bank. Rank orders the
  // entries of one offer, and last marks the offer that completes its entry.
  typedef struct packed {
    logic                          valid;
    line_addr_t                    line;
    way_t                          way;
    logic [$clog2(LINE_WORDS)-1:0] word;
    logic [1:0]                    rank;
    logic                          last;
    xdata_t                        data;
    byte_mask_t                    mask;
  } drain_word_t;

  typedef struct packed {
    logic                    urgent;
    logic                    in_order;
    drain_word_t [BANKS-1:0] word;
  } drain_write_t;

  // Oldest SQ entry handed to the atomics unit when it is an AMO, LR or SC
  typedef struct packed {
    mop_type_e  mtype;
    amo_op_e    amo_op;
    mem_size_e  size;
    logic       committed;
    fault_t     fault;
    rob_idx_t   rob;
    sq_ptr_t    sq_ptr;
    paddr_t     pa;
    vaddr_t     va;
    xdata_t     data;
  } amo_head_t;

  // Reservation window and snoop hold of LR, in cycles
  localparam int unsigned RESV_WINDOW = 64;
  localparam int unsigned RESV_SNOOP_HOLD = 8;

  // Queue events that wake waiting loads
  typedef struct packed {
    logic    valid;
    sq_ptr_t sq_ptr;
  } sq_event_t;

  typedef struct packed {
    logic    valid;
    sb_idx_t sb_idx;
  } sb_event_t;

  typedef struct packed {
    logic     valid;
    mshr_id_t mshr_id;
  } mshr_event_t;

  typedef struct packed {
    logic     valid;
    walk_id_t walk_id;
  } walk_event_t;

  typedef struct packed {
    logic       valid;
    line_addr_t line;
  } line_event_t;

  // Store-set predictor
  localparam int unsigned SSIT_IDX_W = $clog2(SSIT_ENTRIES);
  localparam int unsigned SSIT_ROW_ENTRIES = 8;
  localparam int unsigned SSIT_ROWS = SSIT_ENTRIES / SSIT_ROW_ENTRIES;
  localparam int unsigned MDP_CLEAR_PERIOD = 65536;

  typedef logic [SSIT_IDX_W-1:0] ssit_idx_t;

  // Prediction for the load dispatched in the previous cycle into LQ entry lq_idx
  typedef struct packed {
    logic    valid;
    lq_idx_t lq_idx;
    sq_ptr_t store;
  } mdp_dep_t;

  typedef struct packed {
    vaddr_t load_pc;
    vaddr_t store_pc;
  } mdp_train_t;

  // Array writes of one fill beat: one 64-bit word in each bank of one way
  typedef struct packed {
    set_idx_t   set;
    way_t       way;
    logic       beat;
    beat_data_t data;
  } fill_write_t;

  // Line state installed by the MSHRs after the last fill beat
  typedef struct packed {
    set_idx_t set;
    way_t     way;
    tag_t     tag;
    mesi_e    state;
    logic     dirty;
  } line_install_t;

endpackage
