// Shared widths, enums and payloads of Meadowlands-L1D
package mdl_pkg;

  // Address geometry
  localparam int unsigned PA_W = 48;
  localparam int unsigned VA_W = 48;
  localparam int unsigned PAGE_OFF_W = 12;
  localparam int unsigned LINE_OFF_W = 6;
  localparam int unsigned WORD_OFF_W = 3;
  localparam int unsigned SET_W = 6;
  localparam int unsigned TAG_W = PA_W - PAGE_OFF_W;
  localparam int unsigned PPN_W = PA_W - PAGE_OFF_W;
  localparam int unsigned VPN_W = VA_W - PAGE_OFF_W;
  localparam int unsigned LINE_W = PA_W - LINE_OFF_W;

  // Array geometry
  localparam int unsigned NUM_SETS_DEF = 64;
  localparam int unsigned NUM_WAYS = 12;
  localparam int unsigned WAY_W = 4;
  localparam int unsigned PLRU_W = NUM_WAYS - 1;
  localparam int unsigned NUM_BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned WORDS_PER_LINE = 8;
  localparam int unsigned ROW_W = 10;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned CHECK_W = 8;
  localparam int unsigned CODE_W = WORD_W + CHECK_W;
  localparam int unsigned LINE_DATA_W = WORD_W * WORDS_PER_LINE;
  localparam int unsigned LINE_CODE_W = CODE_W * WORDS_PER_LINE;

  // A poisoned word is encoded normally and then has these check bits inverted.
  // The pattern has odd weight and is no column of the check matrix, so it is at
  // least three flips from every code word and one more flip never makes it correctable.
  localparam logic [CHECK_W-1:0] POISON_FLIP = 8'b0111_1111;

  // Ports and lanes
  localparam int unsigned NUM_LD_PORTS = 3;
  localparam int unsigned NUM_ST_PORTS = 2;
  localparam int unsigned NUM_LANES = 6;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned LANE_M = 5;
  localparam int unsigned NUM_CORE_LANES = NUM_LD_PORTS + NUM_ST_PORTS;
  localparam int unsigned LD_TAG_W = 8;
  localparam int unsigned ST_TAG_W = 8;
  localparam int unsigned PC_W = 16;

  // Miss handling
  localparam int unsigned MSHR_ENTRIES_DEF = 16;
  localparam int unsigned MSHR_ENTRIES_MIN = 8;
  localparam int unsigned MSHR_ENTRIES_MAX = 24;
  localparam int unsigned MSHR_IDX_W = 5;
  localparam int unsigned MAX_MERGED = 8;
  localparam int unsigned MERGED_CNT_W = 4;
  localparam int unsigned NUM_MISS_PORTS = 3;
  localparam int unsigned RQ_ENTRIES_DEF = 32;
  localparam int unsigned RQ_ENTRIES_MIN = 16;
  localparam int unsigned RQ_ENTRIES_MAX = 32;
  localparam int unsigned RQ_IDX_W = 5;
  localparam int unsigned PFQ_ENTRIES_DEF = 16;
  localparam int unsigned PFQ_ENTRIES_MIN = 8;
  localparam int unsigned PFQ_ENTRIES_MAX = 16;
  localparam int unsigned FB_ENTRIES = 8;
  localparam int unsigned FB_IDX_W = 3;
  localparam int unsigned WB_ENTRIES = 8;
  localparam int unsigned WB_IDX_W = 3;
  localparam int unsigned SNPQ_ENTRIES = 8;
  localparam int unsigned SNPQ_IDX_W = 3;

  // Link
  localparam int unsigned NUM_IDS = 64;
  localparam int unsigned ID_W = 6;
  localparam int unsigned WB_ID_BASE = NUM_IDS - WB_ENTRIES;
  localparam int unsigned UNTRACKED_MAX = 32;
  localparam int unsigned SNP_ID_W = 3;
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned BEAT_WORDS = BEAT_W / WORD_W;
  localparam int unsigned CREDIT_W = 6;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  typedef logic [PA_W-1:0] paddr_t;
  typedef logic [VA_W-1:0] vaddr_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [ID_W-1:0] id_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [CODE_W-1:0] code_t;
  typedef logic [NUM_WAYS-1:0] way_mask_t;
  typedef logic [PLRU_W-1:0] plru_t;
  typedef logic [MSHR_IDX_W-1:0] mshr_idx_t;
  typedef logic [RQ_IDX_W-1:0] rq_idx_t;
  typedef logic [FB_IDX_W-1:0] fb_idx_t;
  typedef logic [WB_IDX_W-1:0] wb_idx_t;

  // ---------------------------------------------------------------------------
  // Core ports
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    SIZE_B = 2'd0,
    SIZE_H = 2'd1,
    SIZE_W = 2'd2,
    SIZE_D = 2'd3
  } size_e;

  typedef enum logic [2:0] {
    STATUS_DONE      = 3'd0,
    STATUS_RETRY     = 3'd1,
    STATUS_ERROR     = 3'd2,
    STATUS_TLB_MISS  = 3'd3,
    STATUS_TLB_FAULT = 3'd4
  } status_e;

  typedef struct packed {
    logic [LD_TAG_W-1:0] tag;
    vaddr_t              vaddr;
    size_e               size;
    logic                sign;
    logic [PC_W-1:0]     pc;
  } ld_req_t;

  typedef struct packed {
    logic [LD_TAG_W-1:0] tag;
    status_e             status;
    word_t               data;
  } ld_resp_t;

  typedef struct packed {
    logic [VPN_W-1:0] vpn;
  } tlb_req_t;

  // Valid in the cycle after the request
  typedef struct packed {
    logic             hit;
    logic             fault;
    logic [PPN_W-1:0] ppn;
  } tlb_resp_t;

  typedef enum logic [3:0] {
    ST_OP_STORE     = 4'd0,
    ST_OP_RFO       = 4'd1,
    ST_OP_AMO       = 4'd2,
    ST_OP_LR        = 4'd3,
    ST_OP_SC        = 4'd4,
    ST_OP_CBO_CLEAN = 4'd5,
    ST_OP_CBO_FLUSH = 4'd6,
    ST_OP_CBO_INVAL = 4'd7,
    ST_OP_CBO_ZERO  = 4'd8
  } st_op_e;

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

  // Stores come translated. mask selects bytes of the aligned 8-byte word.
  typedef struct packed {
    logic [ST_TAG_W-1:0] tag;
    st_op_e              op;
    amo_op_e             amo;
    paddr_t              paddr;
    word_t               data;
    logic [7:0]          mask;
    logic                restart;
  } st_req_t;

  typedef struct packed {
    logic [ST_TAG_W-1:0] tag;
    status_e             status;
    word_t               data;
  } st_resp_t;

  // ---------------------------------------------------------------------------
  // Coherent link
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    REQ_READ_SHARED  = 3'd0,
    REQ_READ_UNIQUE  = 3'd1,
    REQ_READ_L2      = 3'd2,
    REQ_WRITE_BACK   = 3'd3,
    REQ_WRITE_CLEAN  = 3'd4,
    REQ_CLEAN_SHARED = 3'd5,
    REQ_CLEAN_INV    = 3'd6,
    REQ_MAKE_INV     = 3'd7
  } req_op_e;

  typedef enum logic [1:0] {
    RSP_DATA    = 2'd0,
    RSP_WB_ACK  = 2'd1,
    RSP_CMO_ACK = 2'd2,
    RSP_L2_ACK  = 2'd3
  } rsp_op_e;

  typedef enum logic {
    SNP_SHARED = 1'b0,
    SNP_UNIQUE = 1'b1
  } snp_op_e;

  // One request flit carries a header, a CompAck and a write-back beat, each
  // with its own valid. Only the header part consumes a request credit.
  typedef struct packed {
    logic                       hdr_valid;
    id_t                        hdr_id;
    req_op_e                    hdr_op;
    line_t                      hdr_line;
    logic                       ack_valid;
    id_t                        ack_id;
    logic                       wb_valid;
    id_t                        wb_id;
    logic                       wb_beat;
    logic [BEAT_W-1:0]          wb_data;
    logic [BEAT_WORDS-1:0]      wb_poison;
  } req_flit_t;

  // Data responses are two flits, beat 0 then beat 1. Every other response,
  // and a Data response with error set, is a single flit.
  typedef struct packed {
    id_t                   id;
    rsp_op_e               op;
    line_t                 line;
    logic                  grant_unique;
    logic                  error;
    logic                  beat;
    logic [BEAT_W-1:0]     data;
    logic [BEAT_WORDS-1:0] poison;
  } rsp_flit_t;

  typedef struct packed {
    logic [SNP_ID_W-1:0] sid;
    snp_op_e             op;
    line_t               line;
  } snp_flit_t;

  // Dirty data follow as beat 0 and beat 1 with has_data set on both
  typedef struct packed {
    logic [SNP_ID_W-1:0]   sid;
    logic                  shared;
    logic                  has_data;
    logic                  beat;
    logic [BEAT_W-1:0]     data;
    logic [BEAT_WORDS-1:0] poison;
  } srsp_flit_t;

  // ---------------------------------------------------------------------------
  // Line state
  // ---------------------------------------------------------------------------

  // I: !valid. S: valid. E: valid writable. M: valid writable dirty.
  typedef struct packed {
    logic valid;
    logic writable;
    logic dirty;
    logic prefetch;
    logic lost;
  } line_state_t;

  typedef struct packed {
    tag_t        tag;
    logic        tag_par;
    line_state_t state;
    logic        state_par;
  } tag_entry_t;

  // Per core lane, S4: hit bookkeeping for the array
  typedef struct packed {
    logic valid;
    set_t set;
    way_t way;
    logic set_dirty;
    logic clear_prefetch;
  } lane_hit_t;

  typedef struct packed {
    logic       valid;
    set_t       set;
    way_t       way;
    tag_entry_t entry;
  } tag_wr_t;

  typedef struct packed {
    logic  en;
    logic  we;
    row_t  row;
    code_t wdata;
  } bank_req_t;

  // ---------------------------------------------------------------------------
  // Operations in the lanes, the MSHR file and the retry queue
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    OP_LOAD     = 2'd0,
    OP_STORE    = 2'd1,
    OP_PREFETCH = 2'd2,
    OP_RFO      = 2'd3
  } op_kind_e;

  typedef struct packed {
    op_kind_e            kind;
    logic [PORT_W-1:0]   port;
    logic [LD_TAG_W-1:0] tag;
    paddr_t              paddr;
    size_e               size;
    logic                sign;
    word_t               data;
    logic [7:0]          mask;
    logic                retried;
  } mem_op_t;

  // One merged load in an MSHR entry
  typedef struct packed {
    logic [PORT_W-1:0]     port;
    logic [LD_TAG_W-1:0]   tag;
    logic [WORD_OFF_W-1:0] word;
    logic [2:0]            offset;
    size_e                 size;
    logic                  sign;
  } merged_ld_t;

  // S3: up to three misses decided per cycle
  typedef struct packed {
    logic               valid;
    logic [LANE_W-1:0]  lane;
    logic               write;
    logic               upgrade;
    way_t               upgrade_way;
    mem_op_t            op;
  } miss_req_t;

  typedef enum logic [2:0] {
    MISS_MERGED    = 3'd0,
    MISS_ALLOCATED = 3'd1,
    MISS_QUEUED    = 3'd2,
    MISS_RETRY     = 3'd3,
    MISS_REPLAY    = 3'd4,
    MISS_DROPPED   = 3'd5
  } miss_act_e;

  // Class of a miss in S3, from its own request and searches
  typedef enum logic [3:0] {
    CLASS_NONE         = 4'd0,
    CLASS_DROP         = 4'd1,
    CLASS_REPLAY       = 4'd2,
    CLASS_MERGE        = 4'd3,
    CLASS_WAIT_HIT     = 4'd4,
    CLASS_FOLLOW       = 4'd5,
    CLASS_WAIT_LINE    = 4'd6,
    CLASS_WAIT_ID      = 4'd7,
    CLASS_ADOPT        = 4'd8,
    CLASS_NEW_PREFETCH = 4'd9,
    CLASS_NEW_DEMAND   = 4'd10
  } miss_class_e;

  // S4: registered decision of the miss in S3
  typedef struct packed {
    logic      valid;
    miss_act_e act;
    mshr_idx_t entry;
  } miss_rsp_t;

  typedef enum logic [1:0] {
    WAIT_ENTRY = 2'd0,
    WAIT_ID    = 2'd1,
    WAIT_LINE  = 2'd2,
    WAIT_NONE  = 2'd3
  } rq_wait_e;

  typedef struct packed {
    mem_op_t  op;
    rq_wait_e wait_kind;
    id_t      wait_id;
    logic     par;
  } rq_entry_t;

  typedef struct packed {
    logic              valid;
    logic [LANE_W-1:0] lane;
    mem_op_t           op;
  } rq_inj_t;

  typedef struct packed {
    logic      valid;
    rq_entry_t entry;
  } rq_push_t;

  // Command or event naming one MSHR entry
  typedef struct packed {
    logic      valid;
    mshr_idx_t idx;
  } mshr_cmd_t;

  typedef enum logic [1:0] {
    PHASE_UNSENT = 2'd0,
    PHASE_SENT   = 2'd1,
    PHASE_ARRIVE = 2'd2,
    PHASE_FILL   = 2'd3
  } mshr_phase_e;

  // Read view of one MSHR entry for the fill unit
  typedef struct packed {
    logic                                valid;
    line_t                               line;
    logic                                demand;
    logic                                write;
    logic                                upgrade;
    way_t                                upgrade_way;
    mshr_phase_e                         phase;
    id_t                                 id;
    logic [MERGED_CNT_W-1:0]             num_loads;
    merged_ld_t [MAX_MERGED-1:0]         loads;
    logic                                has_store;
  } mshr_view_t;

  // The single pending store miss
  typedef struct packed {
    logic                valid;
    mshr_idx_t           entry;
    logic [PORT_W-1:0]   port;
    logic [ST_TAG_W-1:0] tag;
    paddr_t              paddr;
    word_t               data;
    logic [7:0]          mask;
  } pend_st_t;

  // MSHR file to link: one header request a cycle
  typedef enum logic [1:0] {
    OWNER_MSHR      = 2'd0,
    OWNER_UNTRACKED = 2'd1,
    OWNER_L2        = 2'd2,
    OWNER_WB        = 2'd3
  } owner_e;

  typedef struct packed {
    logic      valid;
    req_op_e   op;
    line_t     line;
    logic      demand;
    owner_e    owner;
    mshr_idx_t entry;
  } mshr_req_t;

  typedef struct packed {
    logic      valid;
    mshr_idx_t entry;
    id_t       id;
  } req_sent_t;

  // Change of an outstanding ID's owner (adopt or reclaim)
  typedef struct packed {
    logic      valid;
    id_t       id;
    owner_e    owner;
    mshr_idx_t entry;
  } id_update_t;

  // ID table search result for one line
  typedef struct packed {
    logic   hit;
    id_t    id;
    owner_e owner;
    logic   grant_unique;
  } id_search_t;

  // Response routed by the link with its ID table entry
  typedef struct packed {
    rsp_flit_t flit;
    owner_e    owner;
    mshr_idx_t entry;
    logic      demand;
  } fill_beat_t;

  typedef struct packed {
    logic valid;
    id_t  id;
  } id_event_t;

  // ---------------------------------------------------------------------------
  // Maintenance lane
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    MOP_FILL   = 3'd0,
    MOP_SNOOP  = 3'd1,
    MOP_SCRUB  = 3'd2,
    MOP_CBO    = 3'd3,
    MOP_REPAIR = 3'd4
  } mop_kind_e;

  typedef struct packed {
    logic               valid;
    mop_kind_e          kind;
    logic [FB_IDX_W-1:0] src;
    line_t              line;
  } m_req_t;

  // S3 of an M-lane pass, offered to the unit that owns the operation
  typedef struct packed {
    logic                          valid;
    mop_kind_e                     kind;
    logic [FB_IDX_W-1:0]           src;
    line_t                         line;
    set_t                          set;
    logic                          hit;
    way_t                          hit_way;
    tag_entry_t [NUM_WAYS-1:0]     ways;
    plru_t                         plru;
  } m_s3_t;

  typedef enum logic {
    RD_TO_WB  = 1'b0,
    RD_TO_SNP = 1'b1
  } rd_dest_e;

  // The owner's answer in S3, applied by the lane from S4
  typedef struct packed {
    logic       replay;
    logic       tag_wr;
    way_t       tag_way;
    tag_entry_t tag_val;
    logic       rd_line;
    way_t       rd_way;
    rd_dest_e   rd_dest;
    wb_idx_t    rd_slot;
    logic       wr_line;
    fb_idx_t    wr_slot;
    way_t       wr_way;
    tag_entry_t wr_tag;
    logic       release_line;
    line_t      rel_line;
    logic       plru_touch;
  } m_act_t;

  typedef struct packed {
    logic                valid;
    mop_kind_e           kind;
    logic [FB_IDX_W-1:0] src;
  } m_done_t;

  // One word read by the line mover, per bank
  typedef struct packed {
    logic     valid;
    rd_dest_e dest;
    wb_idx_t  slot;
    code_t    data;
  } line_rd_t;

  // Victim chosen for an M-lane set
  typedef struct packed {
    logic    found;
    way_t    way;
    logic    dirty;
    line_t   line;
    logic    clean_found;
    way_t    clean_way;
    logic    wb_free;
    wb_idx_t wb_slot;
  } victim_t;

  // A merged load returned from the fill buffer into S0 of its lane
  typedef struct packed {
    logic       valid;
    merged_ld_t ld;
    word_t      data;
    logic       error;
    fb_idx_t    slot;
  } fill_ret_t;

  // A merged load answered at its port in the next cycle, with the fill-buffer slot that
  // returned it
  typedef struct packed {
    logic    valid;
    fb_idx_t slot;
  } ret_done_t;

  // A word with a nonzero syndrome that leaves the fill buffer for a merged load, or the
  // write-back buffer or the snoop queue for the link, given by its line and its index in
  // the line (the first such word of a beat when there are several), with the ID of the
  // Data response, write-back or snoop that carries it
  typedef struct packed {
    logic               valid;
    logic               uncorrectable;
    line_t              line;
    logic [BANK_W-1:0]  word;
    logic [CHECK_W-1:0] syndrome;
    id_t                id;
  } word_err_t;

  typedef struct packed {
    logic                valid;
    logic [PORT_W-1:0]   port;
    logic [ST_TAG_W-1:0] tag;
    status_e             status;
  } st_done_t;

  // Write-back buffer entry allocation from an M-lane pass
  typedef struct packed {
    logic    valid;
    wb_idx_t slot;
    line_t   line;
  } wb_alloc_t;

  typedef struct packed {
    logic    valid;
    wb_idx_t slot;
    line_t   line;
  } wb_hdr_req_t;

  typedef struct packed {
    logic  valid;
    line_t line;
  } line_event_t;

  typedef struct packed {
    logic    valid;
    wb_idx_t slot;
  } wb_event_t;

  // ---------------------------------------------------------------------------
  // Configuration, events and registers
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    MODE_STANDARD     = 2'd0,
    MODE_HOMELESS     = 2'd1,
    MODE_HOMELESS_D2P = 2'd2,
    MODE_RECLAIM      = 2'd3
  } miss_mode_e;

  // Prefetch engines of PF_CTRL.ENGINE. A write of 3 is stored as both.
  typedef enum logic [1:0] {
    PF_ENGINE_STRIDE = 2'd0,
    PF_ENGINE_DELTA  = 2'd1,
    PF_ENGINE_BOTH   = 2'd2
  } pf_engine_e;

  typedef struct packed {
    miss_mode_e  mode;
    logic [4:0]  watermark;
    logic        pf_enable;
    logic [5:0]  pf_distance;
    pf_engine_e  pf_engine;
    logic [15:0] lr_holdoff;
    logic [15:0] wd_limit;
  } cfg_t;

  // Per-cycle event counts for the counters
  typedef struct packed {
    logic       mshr_full;
    logic [1:0] untracked_issue;
    logic [1:0] l2_issue;
    logic [1:0] reclaim;
    logic [1:0] d2p_issue;
    logic [1:0] pf_useful;
    logic       pf_late;
    logic [1:0] rq_retry;
    logic [1:0] pf_drop;
    logic [1:0] rfo_drop;
    logic [1:0] ld_hit;
    logic [1:0] ld_miss;
    logic [1:0] st_hit;
    logic [1:0] st_miss;
    logic [1:0] pf_queue_drop;
    logic [1:0] pf_train_drop;
    logic       pf_stale;
    logic       pf_issue;
    logic       pf_forced;
    logic [1:0] pf_stride_lines;
    logic [1:0] pf_delta_lines;
  } perf_evt_t;

  typedef enum logic [1:0] {
    INJ_DATA  = 2'd0,
    INJ_TAG   = 2'd1,
    INJ_STATE = 2'd2,
    INJ_QUEUE = 2'd3
  } inj_target_e;

  typedef enum logic [1:0] {
    INJ_MSHR        = 2'd0,
    INJ_RQ          = 2'd1,
    INJ_FILL_BUFFER = 2'd2,
    INJ_WB_BUFFER   = 2'd3
  } inj_queue_e;

  // Flip one or two bits in the next write to the target. The bank is also the
  // word of the line for the fill and write-back buffers.
  typedef struct packed {
    logic             arm;
    inj_target_e      target;
    inj_queue_e       target_queue;
    logic [BANK_W-1:0] bank;
    logic             double_bit;
  } inj_t;

  // Register offsets (byte addresses on APB)
  localparam logic [APB_ADDR_W-1:0] REG_ID         = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_MODE       = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_WATERMARK  = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_PF_CTRL    = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_LR_HOLDOFF = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_WD_LIMIT   = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_INJ_CTRL   = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CLEAR  = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_BASE   = 12'h100;

  localparam int unsigned NUM_COUNTERS = 19;
  localparam logic [31:0] BLOCK_ID = 32'h4d4c_3144;

  typedef enum logic [4:0] {
    CNT_MSHR_FULL       = 5'd0,
    CNT_UNTRACKED       = 5'd1,
    CNT_L2_ONLY         = 5'd2,
    CNT_RECLAIM         = 5'd3,
    CNT_D2P             = 5'd4,
    CNT_PF_USEFUL       = 5'd5,
    CNT_PF_LATE         = 5'd6,
    CNT_RQ_RETRY        = 5'd7,
    CNT_PF_DROP         = 5'd8,
    CNT_LD_HIT          = 5'd9,
    CNT_LD_MISS         = 5'd10,
    CNT_ST_HIT          = 5'd11,
    CNT_ST_MISS         = 5'd12,
    CNT_PF_TRAIN_DROP   = 5'd13,
    CNT_PF_STALE        = 5'd14,
    CNT_PF_ISSUE        = 5'd15,
    CNT_PF_FORCED       = 5'd16,
    CNT_PF_STRIDE_LINES = 5'd17,
    CNT_PF_DELTA_LINES  = 5'd18
  } counter_e;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic line_t line_of(paddr_t addr);
    return addr[PA_W-1:LINE_OFF_W];
  endfunction

  function automatic tag_t tag_of(paddr_t addr);
    return addr[PA_W-1:PAGE_OFF_W];
  endfunction

  function automatic logic [BANK_W-1:0] bank_of(paddr_t addr);
    return addr[LINE_OFF_W-1:WORD_OFF_W];
  endfunction

  function automatic logic tag_parity(tag_t tag);
    return ^tag;
  endfunction

  function automatic logic state_parity(line_state_t state);
    return ^state;
  endfunction

  function automatic tag_entry_t make_tag_entry(tag_t tag, line_state_t state);
    tag_entry_t entry;
    entry.tag = tag;
    entry.tag_par = tag_parity(tag);
    entry.state = state;
    entry.state_par = state_parity(state);
    return entry;
  endfunction

  // Tree-PLRU over 12 ways. Bit 0 picks ways 0-7 (0) or 8-11 (1). Bits 1-7 form the
  // left 8-way tree breadth first (bit 1 root, bits 2-3, bits 4-7 over way pairs), bits 8-10
  // the right 4-way tree (bit 8 root, bit 9 ways 8-9, bit 10 ways 10-11). A bit names the
  // half holding the victim, and a touch points every bit on the way's path away from it.
  function automatic plru_t plru_touch(plru_t plru, way_t way);
    plru_t next;
    next = plru;
    if (way < 4'd8) begin
      next[0] = 1'b1;
      next[1] = ~way[2];
      next[2 + way[2]] = ~way[1];
      next[4 + way[2:1]] = ~way[0];
    end else begin
      next[0] = 1'b0;
      next[8] = ~way[1];
      next[9 + way[1]] = ~way[0];
    end
    return next;
  endfunction

  function automatic way_t plru_victim(plru_t plru);
    way_t way;
    if (!plru[0]) begin
      way[3] = 1'b0;
      way[2] = plru[1];
      way[1] = plru[2 + plru[1]];
      way[0] = plru[4 + {plru[1], plru[2 + plru[1]]}];
    end else begin
      way[3] = 1'b1;
      way[2] = 1'b0;
      way[1] = plru[8];
      way[0] = plru[9 + plru[8]];
    end
    return way;
  endfunction

endpackage
