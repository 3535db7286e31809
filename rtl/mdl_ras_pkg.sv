// Error events, records and register map of the error unit
package mdl_ras_pkg;

  import mdl_pkg::*;

  // Queues and tables
  localparam int unsigned SCRUB_ENTRIES = 4;
  localparam int unsigned REPAIR_ENTRIES = 4;
  localparam int unsigned LOST_ENTRIES = 4;
  localparam int unsigned RECORD_DEPTH = 8;
  localparam int unsigned READ_IDS = WB_ID_BASE;

  // Watchdog stamps are one bit wider than WD_LIMIT, so an ID that waits for
  // the scan past its limit still shows its true age
  localparam int unsigned STAMP_W = 17;

  // Cycles from a lane's bank read to its data event, which is registered in S5
  localparam int unsigned EVENT_DELAY = 3;

  localparam int unsigned INFO_W = 6;
  localparam int unsigned CNT_INC_W = 3;
  localparam int unsigned RAS_IRQ_W = 6;

  // Source index of a lost-way release among the repair passes
  localparam int unsigned RELEASE_SRC = REPAIR_ENTRIES;

  typedef enum logic [3:0] {
    ERR_CORRECTABLE   = 4'd0,
    ERR_UNCORRECTABLE = 4'd1,
    ERR_UE_CLEAN      = 4'd2,
    ERR_TAG_PARITY    = 4'd3,
    ERR_STATE_PARITY  = 4'd4,
    ERR_MSHR_PARITY   = 4'd5,
    ERR_RQ_PARITY     = 4'd6,
    ERR_LOST_WAY      = 4'd7,
    ERR_RESPONSE      = 4'd8,
    ERR_WATCHDOG      = 4'd9,
    ERR_POISON_OUT    = 4'd10
  } err_class_e;

  localparam int unsigned NUM_CLASSES = 11;

  typedef enum logic [3:0] {
    UNIT_LOAD0    = 4'd0,
    UNIT_LOAD1    = 4'd1,
    UNIT_LOAD2    = 4'd2,
    UNIT_STORE0   = 4'd3,
    UNIT_STORE1   = 4'd4,
    UNIT_MLANE    = 4'd5,
    UNIT_MSHR     = 4'd6,
    UNIT_RQ       = 4'd7,
    UNIT_LINK     = 4'd8,
    UNIT_WB       = 4'd9,
    UNIT_SNOOP    = 4'd10,
    UNIT_WATCHDOG = 4'd11,
    UNIT_FILL     = 4'd12
  } err_unit_e;

  // A word with a nonzero syndrome read by a load or a partial store. The lane
  // registers it in S5 with the raw code word it read.
  typedef struct packed {
    logic   valid;
    paddr_t paddr;
    way_t   way;
    logic   dirty;
    code_t  code;
  } ras_data_evt_t;

  // Ways of one set that failed their parity check in S2
  typedef struct packed {
    logic      valid;
    set_t      set;
    way_mask_t tag_bad;
    way_mask_t state_bad;
  } ras_par_evt_t;

  // An MSHR or retry-queue entry that failed its parity check on read
  typedef struct packed {
    logic              valid;
    logic [INFO_W-1:0] index;
    line_t             line;
  } ras_entry_evt_t;

  // Corrected word written by a scrub pass in its S4. The bank slot is asked
  // for without waiting on the bank writes of S3, and a word written in that
  // cycle is skipped, leaving the granted slot unused.
  typedef struct packed {
    logic              valid;
    logic              skip;
    logic [BANK_W-1:0] bank;
    row_t              row;
    code_t             code;
  } ras_scrub_wr_t;

  typedef struct packed {
    err_class_e         cls;
    err_unit_e          unit;
    paddr_t             addr;
    set_t               set;
    way_t               way;
    logic [CHECK_W-1:0] syndrome;
    logic               dirty;
    logic [INFO_W-1:0]  info;
  } ras_record_t;

  typedef enum logic [1:0] {
    REPAIR_PARITY     = 2'd0,
    REPAIR_INVALIDATE = 2'd1,
    REPAIR_RELEASE    = 2'd2
  } repair_kind_e;

  // A lost way is invalid to every tag compare and is skipped as a victim
  localparam line_state_t LOST_STATE = '{
      valid: 1'b0,
      writable: 1'b0,
      dirty: 1'b1,
      prefetch: 1'b0,
      lost: 1'b1
  };

  // IRQ_STATUS causes of the error unit, bit n of the cause vector is status bit n + 1
  localparam int unsigned CAUSE_CORRECTABLE = 0;
  localparam int unsigned CAUSE_UNCORRECTABLE = 1;
  localparam int unsigned CAUSE_PARITY = 2;
  localparam int unsigned CAUSE_FATAL = 3;
  localparam int unsigned CAUSE_WATCHDOG = 4;
  localparam int unsigned CAUSE_ERROR_RESPONSE = 5;

  function automatic int unsigned cause_of(err_class_e cls);
    case (cls)
      ERR_CORRECTABLE: return CAUSE_CORRECTABLE;
      ERR_UNCORRECTABLE, ERR_UE_CLEAN, ERR_POISON_OUT: return CAUSE_UNCORRECTABLE;
      ERR_LOST_WAY: return CAUSE_FATAL;
      ERR_WATCHDOG: return CAUSE_WATCHDOG;
      ERR_RESPONSE: return CAUSE_ERROR_RESPONSE;
      default: return CAUSE_PARITY;
    endcase
  endfunction

  // Register window, decoded by the error unit from the APB inputs
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INFO = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_LO = 12'h204;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_HI = 12'h208;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_LEVEL = 12'h20C;
  localparam logic [APB_ADDR_W-1:0] REG_WD_RELEASE = 12'h210;
  localparam logic [APB_ADDR_W-1:0] REG_LOST_RELEASE = 12'h214;
  localparam logic [APB_ADDR_W-1:0] REG_WD_QUARANTINE_LO = 12'h218;
  localparam logic [APB_ADDR_W-1:0] REG_WD_QUARANTINE_HI = 12'h21C;
  localparam logic [APB_ADDR_W-1:0] REG_LOST_COUNT = 12'h220;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_CNT_BASE = 12'h240;

  // Tags that differ in at most one bit
  function automatic logic tag_near(tag_t left, tag_t right);
    tag_t diff;
    diff = left ^ right;
    return (diff & (diff - tag_t'(1))) == '0;
  endfunction

  // Lost ways of a set whose tag is within one bit of an access tag. Lanes,
  // snoops and fills answer ERROR or poison for a nonzero result.
  function automatic way_mask_t lost_near(tag_entry_t [NUM_WAYS-1:0] ways, tag_t tag);
    way_mask_t near;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      near[way] = ways[way].state.lost && tag_near(ways[way].tag, tag);
    end
    return near;
  endfunction

  function automatic way_mask_t tag_parity_bad(tag_entry_t [NUM_WAYS-1:0] ways);
    way_mask_t bad;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      bad[way] = ways[way].state.valid && (ways[way].tag_par != tag_parity(ways[way].tag));
    end
    return bad;
  endfunction

  function automatic way_mask_t state_parity_bad(tag_entry_t [NUM_WAYS-1:0] ways);
    way_mask_t bad;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      bad[way] = ways[way].state_par != state_parity(ways[way].state);
    end
    return bad;
  endfunction

  function automatic way_t first_way(way_mask_t ways);
    way_t way;
    way = '0;
    for (int index = NUM_WAYS - 1; index >= 0; index--) begin
      if (ways[index]) begin
        way = way_t'(index);
      end
    end
    return way;
  endfunction

endpackage
