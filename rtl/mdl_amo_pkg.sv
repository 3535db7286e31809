// Types of the AMO sequencer and of the ports that reach it
package mdl_amo_pkg;

  import mdl_pkg::*;

  // Byte enables an AMO, LR or SC may carry
  localparam logic [7:0] MASK_WORD_LOW = 8'h0F;
  localparam logic [7:0] MASK_WORD_HIGH = 8'hF0;
  localparam logic [7:0] MASK_DOUBLE = 8'hFF;

  localparam int unsigned HOLDOFF_W = 16;

  // Maintenance-lane passes of the sequencer
  typedef enum logic [1:0] {
    PASS_READ  = 2'd0,
    PASS_WRITE = 2'd1,
    PASS_CBO   = 2'd2
  } amo_pass_e;

  // A store lane reports in S4. A new op from the core (line_op clear) is an AMO, LR, SC or
  // CBO that the lane did not answer. A line request brought back by the retry queue
  // (line_op set, a STORE with no byte enabled) reports only how its pass ended.
  typedef struct packed {
    logic                valid;
    logic                line_op;
    st_op_e              op;
    amo_op_e             amo;
    logic [PORT_W-1:0]   port;
    logic [ST_TAG_W-1:0] tag;
    paddr_t              paddr;
    word_t               data;
    logic [7:0]          mask;
    logic                held;
    way_t                way;
    logic                pending;
    logic                failed;
  } amo_req_t;

  // Answer given at the store port of the op
  typedef struct packed {
    logic                valid;
    logic [PORT_W-1:0]   port;
    logic [ST_TAG_W-1:0] tag;
    status_e             status;
    word_t               data;
  } amo_resp_t;

  // Word access of a sequencer pass, applied with the pass's m_act from S4. Reads come
  // before writes on a bank.
  typedef struct packed {
    logic                 rd;
    logic [BANK_W-1:0]    rd_bank;
    logic [NUM_BANKS-1:0] wr_mask;
    way_t                 way;
    code_t                wdata;
  } amo_word_t;

  // Raw code word of a sequencer read, the cycle after its bank read
  typedef struct packed {
    logic  valid;
    code_t data;
  } amo_rd_t;

  // Snoops to this line wait in the snoop queue, and a snoop pass that meets it replays
  typedef line_event_t amo_lock_t;

  typedef struct packed {
    logic    valid;
    req_op_e op;
    line_t   line;
  } cmo_req_t;

  typedef struct packed {
    logic valid;
    logic error;
  } cmo_ack_t;

endpackage
