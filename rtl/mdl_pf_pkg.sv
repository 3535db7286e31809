// Types and table geometry of the stride and delta prefetchers
package mdl_pf_pkg;

  import mdl_pkg::*;

  // Stride table, indexed by a hash of the load PC. PC bit 0 is always zero,
  // so the index and the partial tag together hold every other PC bit and two
  // PCs never share an entry.
  localparam int unsigned PF_TABLE_ENTRIES = 1024;
  localparam int unsigned PF_INDEX_W = 10;
  localparam int unsigned PF_TAG_W = PC_W - 1 - PF_INDEX_W;
  localparam int unsigned PF_CONF_W = 2;
  localparam logic [PF_CONF_W-1:0] PF_CONF_MAX = '1;
  localparam logic [PF_CONF_W-1:0] PF_CONF_TRIGGER = 2'd2;

  // Prefetch degree, and the run of strides kept ahead of the last trigger
  localparam int unsigned PF_DEGREE = 3;
  localparam int unsigned PF_AHEAD_W = 6;

  // Training queue
  localparam int unsigned PF_TRAIN_ENTRIES = 8;

  // Forced slots. The head asks for one after waiting PF_FORCE_WAIT cycles,
  // forced cycles are PF_FORCE_PERIOD apart, and a head that has waited
  // PF_STALE_WAIT cycles is dropped.
  localparam int unsigned PF_FORCE_WAIT = 3;
  localparam int unsigned PF_FORCE_PERIOD = 2;
  localparam int unsigned PF_STALE_WAIT = 64;
  localparam int unsigned PF_WAIT_W = $clog2(PF_STALE_WAIT);

  // Strides are byte distances under half a page. The last training address
  // keeps four page bits as well, so that a load from the previous pages is
  // still seen as behind the stream.
  localparam int unsigned PF_STRIDE_W = PAGE_OFF_W;
  localparam int unsigned PF_LAST_W = PAGE_OFF_W + 4;

  // Delta table. Its tag is kept at the width of the smallest table, so the
  // entry type does not depend on the table size.
  localparam int unsigned PF_DELTA_ENTRIES_DEF = 128;
  localparam int unsigned PF_DELTA_ENTRIES_MIN = 64;
  localparam int unsigned PF_DELTA_ENTRIES_MAX = 256;
  localparam int unsigned PF_DELTA_TAG_W = PC_W - 1 - $clog2(PF_DELTA_ENTRIES_MIN);
  localparam int unsigned PF_LINE_W = PF_LAST_W - LINE_OFF_W;
  localparam int unsigned PF_PAGE_LINE_W = PAGE_OFF_W - LINE_OFF_W;
  localparam int unsigned PF_STEP_W = 7;
  localparam int unsigned PF_HISTORY = 6;
  localparam int unsigned PF_PERIOD_MAX = 4;
  localparam int unsigned PF_PERIOD_W = 3;
  localparam int unsigned PF_PHASE_W = 2;
  localparam logic [PF_PERIOD_W-1:0] PF_PERIOD_NONE = '0;

  // Prefetch history table
  localparam int unsigned PF_PHT_ENTRIES = 16;
  localparam int unsigned PF_PHT_IDX_W = 4;

  typedef logic [PF_INDEX_W-1:0] pf_index_t;
  typedef logic [PF_TAG_W-1:0] pf_tag_t;
  typedef logic [PAGE_OFF_W-1:0] pf_offset_t;
  typedef logic signed [PF_STRIDE_W-1:0] pf_stride_t;
  typedef logic [PF_LAST_W-1:0] pf_last_t;
  typedef logic signed [PF_LAST_W-1:0] pf_delta_t;
  typedef logic [PF_CONF_W-1:0] pf_conf_t;
  typedef logic [PF_AHEAD_W-1:0] pf_ahead_t;

  typedef logic [PF_DELTA_TAG_W-1:0] pf_delta_tag_t;
  typedef logic [PF_LINE_W-1:0] pf_line_t;
  typedef logic [PF_PAGE_LINE_W-1:0] pf_page_line_t;
  typedef logic signed [PF_STEP_W-1:0] pf_step_t;
  typedef logic [PF_PERIOD_W-1:0] pf_period_t;
  typedef logic [PF_PHASE_W-1:0] pf_phase_t;

  // One load lane in S2, offered for training
  typedef struct packed {
    logic            valid;
    logic [PC_W-1:0] pc;
    paddr_t          paddr;
  } pf_train_t;

  // One fill pass, from the fill unit. prefetch is set when the request
  // that the fill answers was sent for a prefetch-class op.
  typedef struct packed {
    logic  valid;
    line_t line;
    logic  prefetch;
  } pf_fill_t;

  // Stride table entry, held in the register-file macros
  typedef struct packed {
    pf_tag_t    tag;
    pf_last_t   last;
    pf_stride_t stride;
    pf_conf_t   conf;
    pf_ahead_t  ahead;
    pf_offset_t front;
  } pf_entry_t;

  localparam int unsigned PF_ENTRY_W = $bits(pf_entry_t);

  // One place of the delta history
  typedef struct packed {
    logic     valid;
    pf_step_t step;
  } pf_history_t;

  // Delta table entry, held in the register-file macros. history[0] is the
  // newest delta.
  typedef struct packed {
    pf_delta_tag_t                tag;
    pf_line_t                     last;
    pf_history_t [PF_HISTORY-1:0] history;
    pf_period_t                   period;
    pf_ahead_t                    ahead;
    pf_page_line_t                front;
    pf_phase_t                    phase;
  } pf_delta_entry_t;

  localparam int unsigned PF_DELTA_ENTRY_W = $bits(pf_delta_entry_t);

  // Up to PF_DEGREE line addresses from one trigger, nearest first
  typedef struct packed {
    logic [PF_DEGREE-1:0]  valid;
    line_t [PF_DEGREE-1:0] line;
  } pf_push_t;

  // Each helper takes the whole PC and uses only its own bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pf_index_t pf_index_of(logic [PC_W-1:0] pc);
    return pc[PF_INDEX_W:1] ^ PF_INDEX_W'(pc[PC_W-1:PF_INDEX_W+1]);
  endfunction

  function automatic pf_tag_t pf_tag_of(logic [PC_W-1:0] pc);
    return pc[PC_W-1:PF_INDEX_W+1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
