// AMO sequencer against a model of its lanes, maintenance lane, write-back buffer and link
module tb_amo #(
    parameter int unsigned NUM_RANDOM = 3000
);

  import mdl_pkg::*;
  import mdl_amo_pkg::*;

  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned NUM_HOT = 8;
  localparam int unsigned NUM_TB_SETS = 2;
  localparam set_t SETS[NUM_TB_SETS] = '{6'd5, 6'd40};

  logic        clk;
  logic        rst_n;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  cfg_t        cfg;
  amo_req_t    req;
  logic        busy;
  amo_resp_t   resp;
  logic        resp_ready;
  st_done_t    st_done;
  logic        done_claim;
  m_req_t      m_req;
  logic        m_ready;
  m_s3_t       m_s3;
  m_act_t      m_act;
  amo_word_t   word;
  amo_rd_t     rd;
  m_done_t     m_done;
  m_act_t      fill_act;
  victim_t     victim;
  amo_lock_t   lock;
  way_mask_t   busy_ways;
  logic        rel_valid;
  line_t       rel_line;
  line_t       wb_line;
  logic        wb_hit;
  wb_event_t   wb_clean;
  line_event_t wb_release;
  cmo_req_t    cmo_req;
  logic        cmo_ready;
  line_event_t cmo_hold;
  logic        cmo_busy;
  cmo_ack_t    cmo_ack;

  mdl_amo u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .req_i          (req),
      .busy_o         (busy),
      .resp_o         (resp),
      .resp_ready_i   (resp_ready),
      .st_done_i      (st_done),
      .st_done_ready_i(1'b1),
      .done_claim_o   (done_claim),
      .m_req_o        (m_req),
      .m_ready_i      (m_ready),
      .m_s3_i         (m_s3),
      .m_act_o        (m_act),
      .word_o         (word),
      .rd_i           (rd),
      .m_done_i       (m_done),
      .m_fill_act_i   (fill_act),
      .victim_i       (victim),
      .lock_o         (lock),
      .busy_ways_o    (busy_ways),
      .rel_valid_i    (rel_valid),
      .rel_line_i     (rel_line),
      .wb_line_o      (wb_line),
      .wb_hit_i       (wb_hit),
      .wb_clean_o     (wb_clean),
      .wb_release_i   (wb_release),
      .cmo_req_o      (cmo_req),
      .cmo_ready_i    (cmo_ready),
      .cmo_hold_o     (cmo_hold),
      .cmo_busy_i     (cmo_busy),
      .cmo_ack_i      (cmo_ack)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // Hsiao (72,64) check bits: data columns are the weight-3 bytes in ascending order, then
  // 8'h1F rotated left by 0 to 7
  function automatic code_t tb_encode(word_t data);
    logic [7:0] columns[WORD_W];
    logic [7:0] check;
    int         column;
    column = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(value) == 3) begin
        columns[column] = 8'(value);
        column++;
      end
    end
    for (int rotation = 0; rotation < 8; rotation++) begin
      columns[56+rotation] = 8'((16'h1F1F >> (8 - rotation)) & 16'hFF);
    end
    check = '0;
    for (int bit_index = 0; bit_index < WORD_W; bit_index++) begin
      if (data[bit_index]) check ^= columns[bit_index];
    end
    return {check, data};
  endfunction

  // ---------------------------------------------------------------------------
  // Reference arithmetic, written apart from the design
  // ---------------------------------------------------------------------------

  function automatic word_t ref_old(word_t word, logic [7:0] mask);
    case (mask)
      8'h0F:   return word_t'(longint'(int'(word[31:0])));
      8'hF0:   return word_t'(longint'(int'(word[63:32])));
      default: return word;
    endcase
  endfunction

  function automatic longint unsigned ref_op(amo_op_e op, longint unsigned a, longint unsigned b,
                                             bit narrow);
    longint signed sa;
    longint signed sb;
    if (narrow) begin
      sa = longint'(int'(a[31:0]));
      sb = longint'(int'(b[31:0]));
      a  = {32'h0, a[31:0]};
      b  = {32'h0, b[31:0]};
    end else begin
      sa = longint'(a);
      sb = longint'(b);
    end
    case (op)
      AMO_SWAP: return b;
      AMO_ADD:  return a + b;
      AMO_XOR:  return a ^ b;
      AMO_AND:  return a & b;
      AMO_OR:   return a | b;
      AMO_MIN:  return (sa < sb) ? a : b;
      AMO_MAX:  return (sa > sb) ? a : b;
      AMO_MINU: return (a < b) ? a : b;
      default:  return (a > b) ? a : b;
    endcase
  endfunction

  function automatic word_t ref_new(amo_op_e op, logic [7:0] mask, word_t old, word_t src);
    longint unsigned value;
    case (mask)
      8'h0F: begin
        value = ref_op(op, {32'h0, old[31:0]}, {32'h0, src[31:0]}, 1'b1);
        return {old[63:32], value[31:0]};
      end
      8'hF0: begin
        value = ref_op(op, {32'h0, old[63:32]}, {32'h0, src[63:32]}, 1'b1);
        return {value[31:0], old[31:0]};
      end
      default: return word_t'(ref_op(op, old, src, 1'b0));
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Memory model: array, write-back buffer and home
  // ---------------------------------------------------------------------------

  tag_entry_t  arr_ways [NUM_TB_SETS] [      NUM_WAYS];
  word_t       arr_data [NUM_TB_SETS] [      NUM_WAYS] [WORDS_PER_LINE];
  word_t       home_data[    NUM_HOT] [WORDS_PER_LINE];
  line_t       hot_line [    NUM_HOT];

  logic        wbm_valid[ WB_ENTRIES];
  line_t       wbm_line [ WB_ENTRIES];
  word_t       wbm_data [ WB_ENTRIES] [WORDS_PER_LINE];
  int          wbm_timer[ WB_ENTRIES];
  logic        wb_full;

  int unsigned errors;
  int unsigned cycle;
  int unsigned seed;

  function automatic void fail(string text);
    errors++;
    $error("tb_amo: cycle %0d: %s", cycle, text);
  endfunction

  function automatic int set_index(line_t line);
    for (int index = 0; index < NUM_TB_SETS; index++) begin
      if (line[SET_W-1:0] == SETS[index]) return index;
    end
    return 0;
  endfunction

  function automatic int hot_index(line_t line);
    for (int index = 0; index < NUM_HOT; index++) begin
      if (hot_line[index] == line) return index;
    end
    return -1;
  endfunction

  function automatic int find_way(line_t line);
    int set;
    set = set_index(line);
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (arr_ways[set][way].state.valid && (arr_ways[set][way].tag == line[LINE_W-1:SET_W])) begin
        return way;
      end
    end
    return -1;
  endfunction

  function automatic int wb_slot_of(line_t line);
    for (int slot = 0; slot < WB_ENTRIES; slot++) begin
      if (wbm_valid[slot] && (wbm_line[slot] == line)) return slot;
    end
    return -1;
  endfunction

  function automatic int free_slot();
    for (int slot = 0; slot < WB_ENTRIES; slot++) begin
      if (!wbm_valid[slot]) return slot;
    end
    return -1;
  endfunction

  function automatic m_s3_t make_s3(mop_kind_e kind, line_t line);
    m_s3_t value;
    int    set;
    int    way;
    set           = set_index(line);
    way           = find_way(line);
    value         = '0;
    value.valid   = 1'b1;
    value.kind    = kind;
    value.line    = line;
    value.set     = line[SET_W-1:0];
    value.hit     = way >= 0;
    value.hit_way = (way >= 0) ? way_t'(way) : '0;
    for (int index = 0; index < NUM_WAYS; index++) value.ways[index] = arr_ways[set][index];
    return value;
  endfunction

  function automatic line_state_t state_of(logic writable, logic dirty);
    line_state_t state;
    state          = '0;
    state.valid    = 1'b1;
    state.writable = writable;
    state.dirty    = dirty;
    return state;
  endfunction

  // ---------------------------------------------------------------------------
  // Op script and expectations
  // ---------------------------------------------------------------------------

  // How a line that is not writable arrives
  typedef enum int {
    GET_FILL,
    GET_ERROR,
    GET_QUEUED_GRANT,
    GET_QUEUED_FAIL,
    GET_QUEUED_REFILL
  } get_e;

  typedef struct {
    st_op_e     op;
    amo_op_e    amo;
    int         hot;
    logic [2:0] word_index;
    logic [7:0] mask;
    word_t      data;
    get_e       get;
    int         flip;
  } op_spec_t;

  op_spec_t script      [$];
  int       snoop_script[$];
  logic     random_mode;
  int       ops_left;

  typedef enum int {
    PH_NONE,
    PH_LINE,
    PH_READ,
    PH_WRITE,
    PH_CBO,
    PH_CMO,
    PH_RESP,
    PH_GONE
  } phase_e;

  phase_e                  phase;
  op_spec_t                cur;
  line_t                   cur_line;
  logic     [  PORT_W-1:0] cur_port;
  logic     [ST_TAG_W-1:0] cur_tag;
  status_e                 exp_status;
  word_t                   exp_data;
  word_t                   exp_new;
  logic                    cmo_sent;
  int                      line_step;
  int                      line_timer;
  logic                    fill_dut_want;
  logic                    done_pending;

  // Lock window the design must cover, and the clean write-back's way
  logic                    win_active;
  line_t                   win_line;
  way_t                    win_way;
  int                      win_from;
  int                      win_to;
  logic                    win_holdoff;
  logic                    clean_active;
  line_t                   clean_line;
  way_t                    clean_way;

  // Reservation as the specification defines it
  logic                    res_valid;
  line_t                   res_line;

  // Error repair that takes the locked line away before the op's own pass
  typedef enum int {
    REPAIR_IDLE,
    REPAIR_ARMED,
    REPAIR_SCHEDULED,
    REPAIR_PASS
  } repair_e;

  repair_e                 repair_step;
  logic                    repair_want;
  int                      repair_gap;
  int                      repair_at;
  int                      ready_at;
  logic                    repair_answer;

  int unsigned
      n_amo,
      n_lr,
      n_sc_ok,
      n_sc_fail,
      n_cbo,
      n_zero,
      n_error,
      n_snoop_held,
      n_slot_replay,
      n_gone,
      n_grant,
      n_holdoff_checked,
      n_resets,
      n_done,
      n_evict,
      n_repair;

  function automatic logic spec_legal(op_spec_t spec);
    if (spec.op inside {ST_OP_AMO, ST_OP_LR, ST_OP_SC}) begin
      return spec.mask inside {8'h0F, 8'hF0, 8'hFF};
    end
    return 1'b1;
  endfunction

  // The lock is seen from the cycle after the sequencer takes the event, which is a cycle
  // later for a report driven at this edge than for a pass it watches in this cycle
  function automatic void open_window(line_t line, way_t way, int delay);
    win_active  = 1'b1;
    win_line    = line;
    win_way     = way;
    win_from    = int'(cycle) + delay;
    win_to      = 32'h7FFF_FFFF;
    win_holdoff = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Environment state, updated once per clock edge
  // ---------------------------------------------------------------------------

  typedef enum int {
    LANE_IDLE,
    LANE_DUT,
    LANE_FILL,
    LANE_SNOOP
  } lane_e;

  lane_e       lane;
  int          lane_cnt;
  line_t       lane_line;
  logic        lane_unique;
  logic        lane_dirty;
  logic        lane_for_dut;
  int          lane_way;
  logic        lane_evict;
  m_act_t      lane_act;
  amo_word_t   lane_word;
  int          lane_flip;
  int          snoop_want;
  int          env_fill_want;
  logic        snoop_unique;
  logic        snoop_counted;
  int          ack_timer;
  logic        ack_error;
  int          clean_cycle;
  logic        resp_seen;
  int          lane_quiet;

  // Next values of the DUT inputs, driven by nonblocking assignment at the end of each step
  amo_req_t    req_next;
  st_done_t    done_next;
  m_s3_t       s3_next;
  m_act_t      fill_next;
  amo_rd_t     rd_next;
  m_done_t     done_evt;
  cmo_ack_t    ack_next;
  logic        rel_next;
  line_t       rel_line_next;
  line_event_t wb_release_next;

  function automatic void release_line(line_t line);
    rel_next      = 1'b1;
    rel_line_next = line;
    if (res_valid && (res_line == line)) res_valid = 1'b0;
  endfunction

  function automatic void wb_push(line_t line, int set, int way, int slot);
    if (slot < 0 || wbm_valid[slot]) begin
      fail("write-back into a busy slot");
      return;
    end
    wbm_valid[slot] = 1'b1;
    wbm_line[slot]  = line;
    wbm_timer[slot] = 4 + $urandom_range(30);
    for (int index = 0; index < WORDS_PER_LINE; index++) begin
      wbm_data[slot][index] = arr_data[set][way][index];
    end
  endfunction

  // Ways a fill must not take: the locked line's and the clean write-back's
  function automatic logic way_locked(int set, int way);
    if (win_active && (set_index(win_line) == set) && (int'(win_way) == way)) return 1'b1;
    if (clean_active && (set_index(clean_line) == set) && (int'(clean_way) == way)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int pick_victim(int set);
    int start;
    start = $urandom_range(NUM_WAYS - 1);
    for (int pass = 0; pass < 3; pass++) begin
      for (int step = 0; step < NUM_WAYS; step++) begin
        int way;
        way = (start + step) % NUM_WAYS;
        if (!way_locked(set, way)) begin
          if ((pass == 0) && !arr_ways[set][way].state.valid) return way;
          if ((pass == 1) && !arr_ways[set][way].state.dirty) return way;
          if ((pass == 2) && victim.wb_free && (free_slot() >= 0)) return way;
        end
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // New ops from the store lane
  // ---------------------------------------------------------------------------

  function automatic op_spec_t random_spec();
    op_spec_t spec;
    int       pick;
    pick            = $urandom_range(99);
    spec.hot        = $urandom_range(NUM_HOT - 1);
    spec.word_index = 3'($urandom_range(7));
    spec.data       = {$urandom, $urandom};
    spec.amo        = amo_op_e'($urandom_range(8));
    spec.get        = get_e'($urandom_range(4));
    spec.flip       = ($urandom_range(19) == 0) ? 2 : (($urandom_range(9) == 0) ? 1 : 0);
    case ($urandom_range(
        2
    ))
      0:       spec.mask = 8'h0F;
      1:       spec.mask = 8'hF0;
      default: spec.mask = 8'hFF;
    endcase
    if ($urandom_range(49) == 0) spec.mask = 8'h3C;
    if (pick < 35) spec.op = ST_OP_AMO;
    else if (pick < 50) spec.op = ST_OP_LR;
    else if (pick < 65) spec.op = ST_OP_SC;
    else if (pick < 73) spec.op = ST_OP_CBO_CLEAN;
    else if (pick < 81) spec.op = ST_OP_CBO_FLUSH;
    else if (pick < 89) spec.op = ST_OP_CBO_INVAL;
    else spec.op = ST_OP_CBO_ZERO;
    // An SC is more useful on the line of the last LR
    if ((spec.op == ST_OP_SC) && res_valid && ($urandom_range(3) != 0)) begin
      spec.hot = hot_index(res_line);
    end
    return spec;
  endfunction

  // The S4 report of a new op, and what the sequencer must then do
  function automatic void issue(op_spec_t spec);
    int   way;
    logic writable;
    logic sc_ok;
    cur            = spec;
    cur_line       = hot_line[spec.hot];
    cur_port       = PORT_W'($urandom_range(1));
    cur_tag        = ST_TAG_W'($urandom);
    way            = find_way(cur_line);
    writable       = (way >= 0) && arr_ways[set_index(cur_line)][way].state.writable;
    exp_status     = STATUS_DONE;
    exp_data       = '0;
    cmo_sent       = 1'b0;
    win_active     = 1'b0;
    sc_ok          = res_valid && (res_line == cur_line) && writable && spec_legal(spec);

    req_next       = '0;
    req_next.valid = 1'b1;
    req_next.op    = spec.op;
    req_next.amo   = spec.amo;
    req_next.port  = cur_port;
    req_next.tag   = cur_tag;
    req_next.paddr = {cur_line, spec.word_index, 3'b000};
    req_next.data  = spec.data;
    req_next.mask  = spec.mask;
    req_next.held  = writable;
    req_next.way   = (way >= 0) ? way_t'(way) : '0;

    if (spec.op inside {ST_OP_LR, ST_OP_SC}) res_valid = 1'b0;

    if (spec.op inside {ST_OP_AMO, ST_OP_LR, ST_OP_CBO_ZERO}) begin
      if (!writable) begin
        req_next.pending = 1'b1;
        phase            = PH_LINE;
        line_step        = 0;
        line_timer       = 3 + $urandom_range(12);
      end else if (!spec_legal(spec)) begin
        phase      = PH_RESP;
        exp_status = STATUS_ERROR;
      end else begin
        open_window(cur_line, way_t'(way), 2);
        phase   = (spec.op == ST_OP_CBO_ZERO) ? PH_WRITE : PH_READ;
        exp_new = '0;
      end
    end else if (spec.op == ST_OP_SC) begin
      if (!spec_legal(spec)) begin
        phase      = PH_RESP;
        exp_status = STATUS_ERROR;
      end else if (sc_ok) begin
        open_window(cur_line, way_t'(way), 2);
        phase = PH_READ;
      end else begin
        phase    = PH_RESP;
        exp_data = word_t'(1);
        n_sc_fail++;
      end
    end else begin
      phase = PH_CBO;
      n_cbo++;
    end

    // A fetched line gets its bad state at the install, a held one here
    repair_answer = 1'b0;
    if (repair_want) begin
      repair_want = 1'b0;
      if ((phase == PH_LINE) && (spec.op inside {ST_OP_AMO, ST_OP_LR})) begin
        repair_step = REPAIR_ARMED;
      end else if ((phase == PH_READ) && (spec.op == ST_OP_SC)) begin
        repair_step = REPAIR_ARMED;
        arr_ways[set_index(cur_line)][way].state_par ^= 1'b1;
      end else begin
        fail($sformatf("%s for the repair case neither waits for its line nor holds it",
                       spec.op.name()));
      end
    end
  endfunction

  // The line is held: from a tracked fill's completion or a line request that found it
  function automatic void line_granted();
    int way;
    way = find_way(cur_line);
    if (way < 0) begin
      fail("line granted but missing from the array model");
      return;
    end
    if (!win_active || (win_line != cur_line)) open_window(cur_line, way_t'(way), 2);
    n_grant++;
    if (!spec_legal(cur)) begin
      phase      = PH_RESP;
      exp_status = STATUS_ERROR;
      win_active = 1'b0;
    end else if (cur.op == ST_OP_CBO_ZERO) begin
      phase   = PH_WRITE;
      exp_new = '0;
    end else begin
      phase = PH_READ;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Maintenance-lane passes
  // ---------------------------------------------------------------------------

  function automatic logic moves(m_act_t act, amo_word_t access);
    return !act.replay && (act.rd_line || access.rd || (access.wr_mask != '0));
  endfunction

  function automatic logic start_env_pass();
    if ((snoop_want >= 0) && !(lock.valid && (lock.line == hot_line[snoop_want]))) begin
      lane          = LANE_SNOOP;
      lane_line     = hot_line[snoop_want];
      snoop_want    = -1;
      snoop_counted = 1'b0;
      return 1'b1;
    end
    if (env_fill_want >= 0) begin
      lane          = LANE_FILL;
      lane_line     = hot_line[env_fill_want];
      lane_unique   = 1'b1;
      lane_dirty    = 1'b0;
      lane_for_dut  = 1'b0;
      env_fill_want = -1;
      return 1'b1;
    end
    if (fill_dut_want) begin
      lane          = LANE_FILL;
      lane_line     = cur_line;
      lane_unique   = 1'b1;
      lane_dirty    = cur.get != GET_QUEUED_GRANT;
      lane_for_dut  = 1'b1;
      fill_dut_want = 1'b0;
      return 1'b1;
    end
    if (random_mode && ($urandom_range(9) == 0)) begin
      int hot;
      hot = $urandom_range(NUM_HOT - 1);
      lane_for_dut = 1'b0;
      lane_dirty = 1'b0;
      lane_unique = $urandom_range(1);
      if ($urandom_range(1) == 0) begin
        // A line of our own core that is not hot, to force evictions
        lane      = LANE_FILL;
        lane_line = {36'($urandom), SETS[$urandom_range(NUM_TB_SETS-1)]};
        return 1'b1;
      end
      if (!((phase == PH_LINE) && (hot_line[hot] == cur_line)) && (find_way(
              hot_line[hot]
          ) < 0) && (wb_slot_of(
              hot_line[hot]
          ) < 0)) begin
        lane      = LANE_FILL;
        lane_line = hot_line[hot];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void fill_s3();
    int set;
    int way;
    set       = set_index(lane_line);
    way       = find_way(lane_line);
    s3_next   = make_s3(MOP_FILL, lane_line);
    fill_next = '0;
    if (way >= 0) begin
      // Upgrade in place
      lane_way          = way;
      lane_evict        = 1'b0;
      fill_next.tag_wr  = 1'b1;
      fill_next.tag_way = way_t'(way);
      fill_next.tag_val = make_tag_entry(arr_ways[set][way].tag, '0);
    end else begin
      lane_way   = pick_victim(set);
      lane_evict = 1'b1;
      if (lane_way < 0) begin
        fill_next.replay = 1'b1;
      end else if (arr_ways[set][lane_way].state.valid) begin
        fill_next.tag_wr       = 1'b1;
        fill_next.tag_way      = way_t'(lane_way);
        fill_next.tag_val      = make_tag_entry(arr_ways[set][lane_way].tag, '0);
        fill_next.release_line = 1'b1;
      end
    end
    fill_next.wr_line = !fill_next.replay;
    fill_next.wr_way = way_t'((lane_way < 0) ? 0 : lane_way);
    fill_next.wr_tag = make_tag_entry(lane_line[LINE_W-1:SET_W], state_of(lane_unique, lane_dirty));
  endfunction

  function automatic void fill_s4();
    int set;
    int hot;
    set = set_index(lane_line);
    hot = hot_index(lane_line);
    if (lane_way < 0) begin
      if (lane_for_dut) fill_dut_want = 1'b1;
      return;
    end
    if (lane_evict && arr_ways[set][lane_way].state.valid) begin
      line_t old_line;
      old_line = {arr_ways[set][lane_way].tag, SETS[set]};
      if (win_active && (old_line == win_line)) fail("locked line evicted");
      if (arr_ways[set][lane_way].state.dirty) wb_push(old_line, set, lane_way, free_slot());
      release_line(old_line);
      n_evict++;
    end
    arr_ways[set][lane_way] =
        make_tag_entry(lane_line[LINE_W-1:SET_W], state_of(lane_unique, lane_dirty));
    for (int index = 0; index < WORDS_PER_LINE; index++) begin
      arr_data[set][lane_way][index] = (hot >= 0) ? home_data[hot][index] : {$urandom, $urandom};
    end
    if (lane_for_dut && (repair_step == REPAIR_ARMED)) begin
      arr_ways[set][lane_way].state_par ^= 1'b1;
    end
    if (lane_for_dut) begin
      // The sequencer locks the line from this pass on
      open_window(lane_line, way_t'(lane_way), 1);
      if (cur.get != GET_QUEUED_GRANT) done_pending = 1'b1;
    end
  endfunction

  function automatic void snoop_s4();
    int set;
    int way;
    int hot;
    int slot;
    set  = set_index(lane_line);
    way  = find_way(lane_line);
    hot  = hot_index(lane_line);
    slot = wb_slot_of(lane_line);
    if (lock.valid && (lock.line == lane_line)) begin
      // The pass replays and the snoop waits in its queue
      n_snoop_held++;
      snoop_want = hot;
      return;
    end
    if (win_active && (win_line == lane_line) && (int'(cycle) >= win_from) &&
        (int'(cycle) <= win_to)) begin
      fail($sformatf("snoop performed on line %h inside its lock window", lane_line));
    end
    if (slot >= 0) begin
      for (int index = 0; index < WORDS_PER_LINE; index++) begin
        home_data[hot][index] = wbm_data[slot][index];
      end
      wbm_valid[slot] = 1'b0;
      wb_release_next = '{valid: 1'b1, line: lane_line};
    end
    if (way >= 0) begin
      if (arr_ways[set][way].state.dirty) begin
        for (int index = 0; index < WORDS_PER_LINE; index++) begin
          home_data[hot][index] = arr_data[set][way][index];
        end
      end
      if (snoop_unique) begin
        arr_ways[set][way] = '0;
        release_line(lane_line);
      end else if (arr_ways[set][way].state.writable) begin
        arr_ways[set][way] = make_tag_entry(arr_ways[set][way].tag, state_of(1'b0, 1'b0));
        release_line(lane_line);
      end
    end
    // Another cache that took the line may write it
    if (snoop_unique && ($urandom_range(1) == 0)) begin
      home_data[hot][$urandom_range(7)] = {$urandom, $urandom};
    end
  endfunction

  // Repair of a way whose state failed parity. A dirty-looking way is written back, and
  // the way is invalidated with a release.
  function automatic void repair_s4();
    int set;
    int way;
    set = set_index(cur_line);
    way = find_way(cur_line);
    if (way < 0) begin
      fail("repair finds no way to invalidate");
      return;
    end
    if (arr_ways[set][way].state.dirty) wb_push(cur_line, set, way, free_slot());
    arr_ways[set][way] = '0;
    release_line(cur_line);
  endfunction

  // Per Errors at the ports, an error found by the op's own pass after its line was held
  // is answered RETRY with nothing written
  function automatic void repaired_pass(m_act_t act, amo_word_t access, logic present);
    int gap;
    gap = int'(cycle) - 2 - repair_at;
    if ((repair_step != REPAIR_PASS) || present || (gap != repair_gap)) begin
      fail($sformatf("repair case set up wrongly: step %s, line present %0b, gap %0d not %0d",
                     repair_step.name(), present, gap, repair_gap));
    end
    if ((access.wr_mask != '0) || act.tag_wr || act.rd_line) begin
      fail($sformatf("%s pass after a repair, gap %0d: word write %h, tag write %0b, line read %0b",
                     cur.op.name(), repair_gap, access.wr_mask, act.tag_wr, act.rd_line));
    end
    repair_step   = REPAIR_IDLE;
    repair_answer = 1'b1;
    exp_status    = STATUS_RETRY;
    win_to        = int'(cycle);
    phase         = PH_RESP;
    n_repair++;
  endfunction

  // S4 of a sequencer pass: the answer is checked against the model and applied
  function automatic void dut_s4(m_act_t act, amo_word_t access);
    int   set;
    int   way;
    logic dirty;
    logic present;
    set     = set_index(lane_line);
    way     = find_way(lane_line);
    present = way >= 0;
    dirty   = present && arr_ways[set][way].state.dirty;
    case (phase)
      PH_READ: begin
        if (repair_step != REPAIR_IDLE) begin
          repaired_pass(act, access, present);
          return;
        end
        if (!present || !access.rd || (access.rd_bank != cur.word_index) ||
            (access.way != way_t'(way)) || (access.wr_mask != '0) || act.tag_wr ||
            act.rd_line || act.release_line || act.replay) begin
          fail("read pass does not read exactly the op's word");
          return;
        end
        lane_flip = cur.flip;
        if (cur.flip >= 2) begin
          exp_status = STATUS_ERROR;
          win_to     = int'(cycle) + 3;
          phase      = PH_RESP;
        end else begin
          word_t old;
          old      = arr_data[set][way][cur.word_index];
          exp_data = (cur.op == ST_OP_SC) ? '0 : ref_old(old, cur.mask);
          if (cur.op == ST_OP_LR) begin
            phase       = PH_RESP;
            win_holdoff = 1'b1;
            n_lr++;
          end else begin
            exp_new = ref_new((cur.op == ST_OP_SC) ? AMO_SWAP : cur.amo, cur.mask, old, cur.data);
            phase   = PH_WRITE;
          end
        end
      end

      PH_WRITE: begin
        logic [NUM_BANKS-1:0] want_mask;
        want_mask = (cur.op == ST_OP_CBO_ZERO) ? '1 : NUM_BANKS'(1) << cur.word_index;
        if (!present || (access.wr_mask != want_mask) || (access.way != way_t'(way)) ||
            access.rd) begin
          fail("write pass does not write exactly the op's words");
          return;
        end
        if (access.wdata != tb_encode(exp_new)) begin
          fail($sformatf(
               "%s %s mask %h: wrote %h, expected %h",
               cur.op.name(),
               cur.amo.name(),
               cur.mask,
               access.wdata,
               tb_encode(
                   exp_new
               )
               ));
        end
        if (!act.tag_wr || (act.tag_way != way_t'(way)) || !act.tag_val.state.valid ||
            !act.tag_val.state.dirty || !act.tag_val.state.writable || act.rd_line ||
            act.release_line || (act.tag_val.tag != arr_ways[set][way].tag)) begin
          fail("write pass does not leave the line in M");
        end
        arr_ways[set][way] = act.tag_val;
        win_to             = int'(cycle) + 3;
        phase              = PH_RESP;
        if (cur.op == ST_OP_AMO) n_amo++;
        if (cur.op == ST_OP_SC) n_sc_ok++;
        if (cur.op == ST_OP_CBO_ZERO) n_zero++;
      end

      PH_CBO: begin
        logic want_read;
        logic want_tag;
        logic want_release;
        logic want_replay;
        want_read    = dirty;
        want_replay  = want_read && !victim.wb_free;
        want_tag     = (cur.op == ST_OP_CBO_CLEAN) ? want_read : present;
        want_release = present && (cur.op != ST_OP_CBO_CLEAN);
        if (access.rd || (access.wr_mask != '0)) fail("CBO pass touches a word");
        if (want_replay) begin
          if (!act.replay) fail("CBO pass goes on without a write-back slot");
          n_slot_replay++;
          return;
        end
        if (act.replay || (act.rd_line != want_read) || (act.tag_wr != want_tag) ||
            (act.release_line != want_release)) begin
          fail($sformatf(
               "%s on a %s line: replay %0b read %0b tag %0b release %0b",
               cur.op.name(),
               !present ? "missing" : (dirty ? "dirty" : "clean"),
               act.replay,
               act.rd_line,
               act.tag_wr,
               act.release_line
               ));
          return;
        end
        if (act.rd_line) begin
          if ((act.rd_way != way_t'(way)) || (act.rd_dest != RD_TO_WB) ||
              (act.rd_slot != victim.wb_slot)) begin
            fail("CBO write-back read from the wrong way or into the wrong slot");
          end
          wb_push(lane_line, set, way, int'(act.rd_slot));
          if (cur.op == ST_OP_CBO_CLEAN) begin
            clean_cycle  = int'(cycle) + 1;
            clean_active = 1'b1;
            clean_line   = lane_line;
            clean_way    = way_t'(way);
          end
        end
        if (act.tag_wr) begin
          if (act.tag_way != way_t'(way)) fail("CBO tag write to the wrong way");
          if (cur.op == ST_OP_CBO_CLEAN) begin
            if (!act.tag_val.state.valid || !act.tag_val.state.writable ||
                act.tag_val.state.dirty) begin
              fail("CBO.CLEAN does not leave the line clean in E");
            end
          end else if (act.tag_val.state.valid) begin
            fail("CBO.FLUSH or CBO.INVAL leaves the line valid");
          end
          arr_ways[set][way] = act.tag_val;
        end
        if (act.release_line) begin
          if (act.rel_line != lane_line) fail("CBO releases the wrong line");
          release_line(lane_line);
        end
        phase = PH_CMO;
      end

      default: begin
        fail($sformatf("sequencer pass in phase %s", phase.name()));
      end
    endcase
  endfunction

  function automatic void check_response();
    if (phase != PH_RESP) fail($sformatf("response in phase %s", phase.name()));
    if ((resp.port != cur_port) || (resp.tag != cur_tag))
      fail("response for the wrong port or tag");
    if (resp.status != exp_status) begin
      fail($sformatf(
           "%s answered %s, expected %s", cur.op.name(), resp.status.name(), exp_status.name()));
    end else if ((exp_status == STATUS_DONE) && (cur.op inside {ST_OP_AMO, ST_OP_LR, ST_OP_SC}) &&
                 (resp.data != exp_data)) begin
      fail($sformatf(
           "%s %s mask %h answered %h, expected %h",
           cur.op.name(),
           cur.amo.name(),
           cur.mask,
           resp.data,
           exp_data
           ));
    end
    if ((cur.op inside {ST_OP_CBO_CLEAN, ST_OP_CBO_FLUSH, ST_OP_CBO_INVAL}) && !cmo_sent) begin
      fail("CBO answered without its CMO");
    end
    if (repair_answer && lock.valid) begin
      fail($sformatf("%s answered after a repair with its line still locked", cur.op.name()));
    end
    repair_answer = 1'b0;
    if (resp.status == STATUS_ERROR) n_error++;
    n_done++;
    phase = PH_NONE;
  endfunction

  // ---------------------------------------------------------------------------
  // One step per clock edge. Outputs are sampled as they were during the cycle that ends
  // here, and inputs change only by nonblocking assignment.
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    logic handshake;
    // This process draws most of the random numbers, so it takes the seed too
    if (cycle == 0) void'($urandom(seed + 1));
    cycle++;
    req_next        = '0;
    done_next       = st_done;
    s3_next         = '0;
    fill_next       = '0;
    rd_next         = '0;
    done_evt        = '0;
    ack_next        = '0;
    rel_next        = 1'b0;
    rel_line_next   = '0;
    wb_release_next = '0;

    if (!rst_n) begin
      for (int set = 0; set < NUM_TB_SETS; set++) begin
        for (int way = 0; way < NUM_WAYS; way++) arr_ways[set][way] = '0;
      end
      for (int slot = 0; slot < WB_ENTRIES; slot++) wbm_valid[slot] = 1'b0;
      phase         = PH_NONE;
      lane          = LANE_IDLE;
      win_active    = 1'b0;
      clean_active  = 1'b0;
      res_valid     = 1'b0;
      ack_timer     = 0;
      done_pending  = 1'b0;
      fill_dut_want = 1'b0;
      resp_seen     = 1'b0;
      snoop_want    = -1;
      snoop_counted = 1'b0;
      lane_quiet    = 0;
      repair_step   = REPAIR_IDLE;
      env_fill_want = -1;
      done_next     = '0;
    end else begin

      // The hold-off runs from the first cycle the LR's answer is offered
      if (resp.valid && !resp_seen) begin
        resp_seen = 1'b1;
        if (win_active && win_holdoff) win_to = int'(cycle) + int'(cfg.lr_holdoff) - 1;
        if ((cur.op == ST_OP_LR) && (exp_status == STATUS_DONE)) begin
          res_valid = 1'b1;
          res_line  = cur_line;
        end
      end

      // Lock checks
      if (clean_active && (wb_slot_of(clean_line) < 0)) clean_active = 1'b0;
      if (win_active && (int'(cycle) >= win_from) && (int'(cycle) <= win_to)) begin
        if (!(lock.valid && (lock.line == win_line))) begin
          fail($sformatf("line %h not locked against snoops", win_line));
        end
        if (m_s3.valid && (m_s3.set == win_line[SET_W-1:0]) && !busy_ways[win_way]) begin
          fail($sformatf("locked way %0d of line %h offered as a victim", win_way, win_line));
        end
      end
      if (win_active && win_holdoff && (int'(cycle) == win_to + 1)) begin
        if ((phase == PH_NONE) && !req.valid) begin
          n_holdoff_checked++;
          if (lock.valid && (lock.line == win_line)) fail("LR hold-off longer than LR_HOLDOFF");
        end
        win_active = 1'b0;
      end
      if (clean_active) begin
        if (m_s3.valid && (m_s3.set == clean_line[SET_W-1:0]) && !busy_ways[clean_way]) begin
          fail("way of a WRITE_CLEAN in flight offered as a victim");
        end
        if (lock.valid && (lock.line == clean_line)) fail("CBO.CLEAN holds off snoops");
      end
      if (wb_clean.valid != (int'(cycle) == clean_cycle)) begin
        fail("write-back slot marked clean outside S4 of a CBO.CLEAN read");
      end
      if (!req.valid && (busy != (phase != PH_NONE))) begin
        fail($sformatf("busy %0b in phase %s", busy, phase.name()));
      end
      if (st_done.valid && !done_claim) fail("line request completed while not claimed");
      if (cmo_req.valid && (wb_slot_of(cur_line) >= 0)) begin
        fail("CMO offered while the write-back buffer holds the line");
      end
      if (wb_line != cur_line && busy) fail("write-back search for the wrong line");

      // Responses
      if (resp.valid && resp_ready) begin
        check_response();
        resp_seen = 1'b0;
      end

      // Line request of the sequencer
      if (st_done.valid && done_claim) done_next = '0;
      if (phase == PH_GONE) phase = PH_NONE;
      if ((phase == PH_LINE) && !st_done.valid && !done_pending && !fill_dut_want &&
          (lane == LANE_IDLE)) begin
        line_timer--;
        if (line_timer <= 0) begin
          line_timer = 4 + $urandom_range(10);
          case (cur.get)
            GET_FILL: fill_dut_want = 1'b1;
            GET_QUEUED_REFILL: begin
              if (line_step == 0) begin
                req_next.valid   = 1'b1;
                req_next.line_op = 1'b1;
                req_next.pending = 1'b1;
                line_step        = 1;
              end else begin
                fill_dut_want = 1'b1;
              end
            end
            GET_ERROR: begin
              done_next.valid  = 1'b1;
              done_next.status = STATUS_ERROR;
              exp_status       = STATUS_ERROR;
              phase            = PH_RESP;
            end
            GET_QUEUED_GRANT: begin
              if (line_step == 0) begin
                fill_dut_want = 1'b1;
                line_step     = 1;
              end else if (lane_quiet < 4) begin
                line_timer = 1;
              end else if (find_way(cur_line) >= 0) begin
                req_next.valid   = 1'b1;
                req_next.line_op = 1'b1;
                req_next.held    = 1'b1;
                req_next.way     = way_t'(find_way(cur_line));
                line_granted();
              end else begin
                line_step = 0;
              end
            end
            default: begin
              req_next.valid   = 1'b1;
              req_next.line_op = 1'b1;
              req_next.failed  = 1'b1;
              phase            = PH_GONE;
              win_active       = 1'b0;
              n_gone++;
            end
          endcase
        end
      end
      if (done_pending && (lane == LANE_IDLE) && (phase == PH_LINE)) begin
        done_next.valid  = 1'b1;
        done_next.status = STATUS_DONE;
        done_pending     = 1'b0;
        line_granted();
      end

      // CMO
      if (cmo_req.valid && cmo_ready) begin
        req_op_e want;
        case (cur.op)
          ST_OP_CBO_CLEAN: want = REQ_CLEAN_SHARED;
          ST_OP_CBO_FLUSH: want = REQ_CLEAN_INV;
          default:         want = REQ_MAKE_INV;
        endcase
        if ((phase != PH_CMO) || cmo_sent) fail("CMO not expected now");
        if (cmo_req.op != want) fail($sformatf("CMO %s for %s", cmo_req.op.name(), cur.op.name()));
        if (cmo_req.line != cur_line) fail("CMO for the wrong line");
        ack_timer    = 2 + $urandom_range(10);
        ack_error    = $urandom_range(9) == 0;
        cmo_sent     = 1'b1;
        clean_active = 1'b0;
      end
      if (ack_timer > 0) begin
        ack_timer--;
        if (ack_timer == 0) begin
          ack_next.valid = 1'b1;
          ack_next.error = ack_error;
          exp_status     = ack_error ? STATUS_ERROR : STATUS_DONE;
          phase          = PH_RESP;
        end
      end

      // Write-back buffer
      for (int slot = 0; slot < WB_ENTRIES; slot++) begin
        if (wbm_valid[slot]) begin
          wbm_timer[slot]--;
          if ((wbm_timer[slot] <= 0) && !wb_release_next.valid) begin
            int hot;
            hot = hot_index(wbm_line[slot]);
            if (hot >= 0) begin
              for (int index = 0; index < WORDS_PER_LINE; index++) begin
                home_data[hot][index] = wbm_data[slot][index];
              end
            end
            wbm_valid[slot] = 1'b0;
            wb_release_next = '{valid: 1'b1, line: wbm_line[slot]};
          end
        end
      end
      if (wb_full && ($urandom_range(15) == 0)) begin
        wb_full = 1'b0;
        if (!wb_release_next.valid) wb_release_next = '{valid: 1'b1, line: '0};
      end
      if (random_mode && !wb_full && ($urandom_range(149) == 0)) wb_full = 1'b1;

      // Repair pass of the locked set, timed from the op's request so that its S3 comes
      // repair_gap cycles ahead of the op's own S3
      if ((repair_step == REPAIR_ARMED) && m_req.valid) begin
        repair_step = REPAIR_SCHEDULED;
        repair_at   = int'(cycle) + 5;
        ready_at    = repair_at + repair_gap - 2;
      end
      if ((repair_step inside {REPAIR_SCHEDULED, REPAIR_PASS}) &&
          (int'(cycle) == repair_at + 1)) begin
        repair_s4();
      end

      // Maintenance lane: the pass in flight
      if (lane != LANE_IDLE) begin
        case (lane_cnt)
          2: begin
            if (lane == LANE_DUT) s3_next = make_s3(MOP_CBO, lane_line);
            else if (lane == LANE_SNOOP) s3_next = make_s3(MOP_SNOOP, lane_line);
            else fill_s3();
          end
          3: begin
            if (lane == LANE_DUT) begin
              lane_act  = m_act;
              lane_word = word;
              dut_s4(m_act, word);
            end else if (lane == LANE_SNOOP) begin
              snoop_s4();
            end else begin
              fill_s4();
            end
            if ((lane != LANE_DUT) || !moves(m_act, word)) begin
              done_evt.valid = !((lane == LANE_DUT) && m_act.replay);
              done_evt.kind  = (lane == LANE_DUT) ? MOP_CBO :
                  ((lane == LANE_SNOOP) ? MOP_SNOOP : MOP_FILL);
              lane = LANE_IDLE;
            end
          end
          4: begin
            if (lane_word.rd) begin
              code_t code;
              code = tb_encode(arr_data[set_index(lane_line)][lane_word.way][lane_word.rd_bank]);
              if (lane_flip >= 1) code[5] = ~code[5];
              if (lane_flip >= 2) code[40] = ~code[40];
              rd_next.valid = 1'b1;
              rd_next.data  = code;
            end
            for (int bank = 0; bank < NUM_BANKS; bank++) begin
              if (lane_word.wr_mask[bank]) begin
                arr_data[set_index(lane_line)][lane_word.way][bank] = lane_word.wdata[WORD_W-1:0];
              end
            end
          end
          5: begin
            done_evt.valid = 1'b1;
            done_evt.kind  = MOP_CBO;
            lane           = LANE_IDLE;
          end
          default: ;
        endcase
        lane_cnt++;
      end

      // Maintenance lane: a new pass
      handshake = m_req.valid && m_ready;
      if (handshake) begin
        if (lane != LANE_IDLE) fail("pass accepted while the lane was busy");
        if (m_req.kind != MOP_CBO) fail("sequencer pass of the wrong kind");
        if (m_req.line != cur_line) fail("sequencer pass for the wrong line");
        if ((phase == PH_CBO) && (cmo_busy || !cmo_hold.valid || (cmo_hold.line != cur_line)))
          fail("CBO pass while a read of its line may be outstanding");
        lane      = LANE_DUT;
        lane_line = m_req.line;
        lane_cnt  = 1;
        if (repair_step == REPAIR_SCHEDULED) begin
          if (int'(cycle) != ready_at + 1) fail("sequencer pass taken off its repair schedule");
          repair_step = REPAIR_PASS;
        end
      end else if ((lane == LANE_IDLE) && !m_ready) begin
        if (start_env_pass()) lane_cnt = 1;
      end

      if ((repair_step inside {REPAIR_SCHEDULED, REPAIR_PASS}) && (int'(cycle) == repair_at)) begin
        if (s3_next.valid) fail("repair pass meets another pass in S3");
        s3_next = make_s3(MOP_REPAIR, cur_line);
      end

      // Snoops wanted
      if ((snoop_want >= 0) && lock.valid && (lock.line == hot_line[snoop_want]) &&
          !snoop_counted) begin
        n_snoop_held++;
        snoop_counted = 1'b1;
      end
      if (snoop_want < 0) begin
        if (random_mode && ($urandom_range(24) == 0)) begin
          snoop_want   = $urandom_range(NUM_HOT - 1);
          snoop_unique = $urandom_range(1);
        end else if (!random_mode && (snoop_script.size() != 0)) begin
          snoop_want   = snoop_script.pop_front();
          snoop_unique = 1'b1;
        end
      end

      // A store lane reports in S4 only when no pass held its set from its S1 on
      lane_quiet = (lane == LANE_IDLE) ? lane_quiet + 1 : 0;

      // New ops
      if ((phase == PH_NONE) && !busy && !req.valid && !req_next.valid && (lane_quiet > 4) &&
          ($urandom_range(
              3
          ) == 0)) begin
        if (!random_mode && (script.size() != 0)) begin
          issue(script.pop_front());
        end else if (random_mode && (ops_left > 0)) begin
          ops_left--;
          issue(random_spec());
        end
      end
    end

    // Inputs for the next cycle
    req <= req_next;
    st_done <= done_next;
    m_s3 <= s3_next;
    fill_act <= fill_next;
    rd <= rd_next;
    m_done <= done_evt;
    cmo_ack <= ack_next;
    rel_valid <= rel_next;
    rel_line <= rel_line_next;
    wb_release <= wb_release_next;
    // A snoop to the locked line waits in its queue and lets the sequencer's passes by
    m_ready    <= rst_n && (lane == LANE_IDLE) && ((snoop_want < 0) ||
                  (lock.valid && (lock.line == hot_line[snoop_want]))) && ($urandom_range(
        3
    ) != 0);
    // The op's pass is let in only at its place in the repair schedule
    if (repair_step inside {REPAIR_ARMED, REPAIR_SCHEDULED}) begin
      m_ready <= rst_n && (repair_step == REPAIR_SCHEDULED) && (int'(cycle) == ready_at);
    end
    resp_ready <= rst_n && ($urandom_range(3) != 0);
    cmo_ready <= rst_n && ($urandom_range(2) != 0);
    // Reads of the held line sent before the hold may still be outstanding for a few
    // cycles, and once they are gone no new one is sent until the hold ends
    if (!cmo_hold.valid) cmo_busy <= $urandom_range(1);
    else if ($urandom_range(3) == 0) cmo_busy <= 1'b0;
    begin
      victim_t value;
      value         = '0;
      value.wb_free = !wb_full && (free_slot() >= 0);
      value.wb_slot = wb_idx_t'((free_slot() >= 0) ? free_slot() : 0);
      victim <= value;
    end
    wb_hit <= wb_slot_of(cur_line) >= 0;
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  function automatic op_spec_t spec(st_op_e op, int hot, logic [7:0] mask, amo_op_e amo,
                                    word_t data, get_e get);
    op_spec_t value;
    value.op         = op;
    value.hot        = hot;
    value.word_index = 3'(hot + 1);
    value.mask       = mask;
    value.amo        = amo;
    value.data       = data;
    value.get        = get;
    value.flip       = 0;
    return value;
  endfunction

  task automatic wait_idle();
    int guard;
    guard = 0;
    while ((script.size() != 0) || (phase != PH_NONE) || (snoop_script.size() != 0) ||
           (snoop_want >= 0) || (random_mode && (ops_left > 0)) || req.valid) begin
      @(posedge clk);
      guard++;
      if (guard > 100000) begin
        fail($sformatf("no progress in phase %s", phase.name()));
        return;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic set_holdoff(int cycles);
    @(posedge clk);
    #1;
    cfg.lr_holdoff = 16'(cycles);
  endtask

  task automatic apply_reset(int cycles);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    n_resets++;
  endtask

  // Directed ops, then random traffic
  task automatic mixed_traffic();
    // Every AMO, on a line fetched by a tracked fill and then held
    for (int op = 0; op < 9; op++) begin
      script.push_back(spec(ST_OP_AMO, 0, 8'hFF, amo_op_e'(op), 64'h8000_0000_0000_0005, GET_FILL));
      script.push_back(spec(ST_OP_AMO, 0, 8'h0F, amo_op_e'(op), 64'h0000_0000_FFFF_FFF0, GET_FILL));
      script.push_back(spec(ST_OP_AMO, 0, 8'hF0, amo_op_e'(op), 64'h7FFF_FFFF_0000_0000, GET_FILL));
    end
    wait_idle();

    // LR and SC inside the hold-off succeed although a snoop waits for the line
    script.push_back(spec(ST_OP_LR, 1, 8'hFF, AMO_SWAP, '0, GET_FILL));
    wait_idle();
    snoop_script.push_back(1);
    script.push_back(spec(ST_OP_SC, 1, 8'hFF, AMO_SWAP, 64'h1234, GET_FILL));
    wait_idle();
    if ((n_sc_ok != 1) || (n_snoop_held == 0)) begin
      fail($sformatf("SC inside the hold-off: %0d won, %0d snoops held", n_sc_ok, n_snoop_held));
    end

    // A snoop between LR and SC, after the hold-off, makes the SC fail
    script.push_back(spec(ST_OP_LR, 2, 8'h0F, AMO_SWAP, '0, GET_FILL));
    wait_idle();
    repeat (30) @(posedge clk);
    snoop_script.push_back(2);
    wait_idle();
    script.push_back(spec(ST_OP_SC, 2, 8'h0F, AMO_SWAP, 64'h55, GET_FILL));
    wait_idle();
    if (n_sc_fail != 1) fail("SC after a snoop did not fail");

    // CBOs on a dirty line, a clean line and a missing line
    script.push_back(spec(ST_OP_CBO_ZERO, 3, 8'hFF, AMO_SWAP, '0, GET_FILL));
    script.push_back(spec(ST_OP_CBO_CLEAN, 3, 8'hFF, AMO_SWAP, '0, GET_FILL));
    script.push_back(spec(ST_OP_CBO_CLEAN, 3, 8'hFF, AMO_SWAP, '0, GET_FILL));
    script.push_back(spec(ST_OP_AMO, 3, 8'hFF, AMO_ADD, 64'd7, GET_FILL));
    script.push_back(spec(ST_OP_CBO_FLUSH, 3, 8'hFF, AMO_SWAP, '0, GET_FILL));
    script.push_back(spec(ST_OP_CBO_FLUSH, 3, 8'hFF, AMO_SWAP, '0, GET_FILL));
    script.push_back(spec(ST_OP_AMO, 3, 8'hFF, AMO_OR, 64'd8, GET_FILL));
    script.push_back(spec(ST_OP_CBO_INVAL, 3, 8'hFF, AMO_SWAP, '0, GET_FILL));
    wait_idle();

    // Line arrival variants, an error response and an illegal mask
    script.push_back(spec(ST_OP_AMO, 4, 8'hFF, AMO_MAX, 64'd9, GET_ERROR));
    script.push_back(spec(ST_OP_AMO, 4, 8'hFF, AMO_MAX, 64'd9, GET_QUEUED_GRANT));
    script.push_back(spec(ST_OP_CBO_INVAL, 4, 8'hFF, AMO_SWAP, '0, GET_FILL));
    script.push_back(spec(ST_OP_LR, 4, 8'hFF, AMO_SWAP, '0, GET_QUEUED_FAIL));
    script.push_back(spec(ST_OP_LR, 4, 8'hFF, AMO_SWAP, '0, GET_QUEUED_REFILL));
    script.push_back(spec(ST_OP_AMO, 4, 8'h33, AMO_ADD, 64'd1, GET_FILL));
    wait_idle();

    // Random traffic with snoops, evictions, a full write-back buffer, read errors, three
    // hold-off settings and a reset in the middle
    random_mode = 1'b1;
    ops_left    = NUM_RANDOM / 2;
    wait_idle();
    set_holdoff(0);
    ops_left = NUM_RANDOM / 4;
    wait_idle();
    set_holdoff(5);
    ops_left = NUM_RANDOM / 4;
    repeat (3000) @(posedge clk);
    apply_reset(3);
    wait_idle();

    if ((n_amo < 20) || (n_lr < 10) || (n_sc_ok < 3) || (n_sc_fail < 3) || (n_cbo < 20) ||
        (n_zero < 3) || (n_error < 5) || (n_snoop_held < 1) || (n_gone < 1) || (n_grant < 10) ||
        (n_holdoff_checked < 1) || (n_slot_replay < 1) || (n_evict < 1) || (n_resets < 1)) begin
      fail($sformatf(
           "coverage: amo %0d lr %0d sc %0d/%0d cbo %0d zero %0d error %0d snoops held %0d gone %0d grants %0d hold-offs %0d slot replays %0d evictions %0d",
           n_amo,
           n_lr,
           n_sc_ok,
           n_sc_fail,
           n_cbo,
           n_zero,
           n_error,
           n_snoop_held,
           n_gone,
           n_grant,
           n_holdoff_checked,
           n_slot_replay,
           n_evict
           ));
    end
  endtask

  // An LR, AMO and SC whose locked line is repaired away 0 to 4 cycles before its own pass,
  // each followed by an SC on the refetched line, which must fail
  task automatic repair_before_pass();
    st_op_e ops[3];
    ops = '{ST_OP_LR, ST_OP_AMO, ST_OP_SC};
    foreach (ops[index]) begin
      for (int gap = 0; gap <= 4; gap++) begin
        int hot;
        int guard;
        hot = 1 + index;
        if (ops[index] == ST_OP_SC) begin
          script.push_back(spec(ST_OP_LR, hot, 8'hFF, AMO_SWAP, '0, GET_FILL));
          wait_idle();
        end
        repair_gap  = gap;
        repair_want = 1'b1;
        script.push_back(spec(ops[index], hot, 8'hFF, AMO_ADD, 64'd3, GET_FILL));
        wait_idle();
        if (find_way(hot_line[hot]) >= 0) fail("line still valid after its repair");

        // No reservation left
        guard = 0;
        while ((wb_slot_of(hot_line[hot]) >= 0) && (guard < 1000)) begin
          @(posedge clk);
          guard++;
        end
        env_fill_want = hot;
        while (((find_way(hot_line[hot]) < 0) || (lane != LANE_IDLE)) && (guard < 1000)) begin
          @(posedge clk);
          guard++;
        end
        if (guard >= 1000) fail("repaired line never refetched");
        script.push_back(spec(ST_OP_SC, hot, 8'hFF, AMO_SWAP, 64'd9, GET_FILL));
        wait_idle();

        script.push_back(spec(ST_OP_CBO_INVAL, hot, 8'hFF, AMO_SWAP, '0, GET_FILL));
        wait_idle();
      end
    end
    if (n_repair != 15) fail($sformatf("%0d of 15 repair cases reached their pass", n_repair));
  endtask

  initial begin
    string test_name;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "mixed";
    void'($urandom(seed));

    errors         = 0;
    cycle          = 0;
    random_mode    = 1'b0;
    ops_left       = 0;
    wb_full        = 1'b0;
    snoop_want     = -1;
    env_fill_want  = -1;
    repair_want    = 1'b0;
    repair_gap     = 0;
    n_repair       = 0;
    cfg            = '0;
    cfg.lr_holdoff = 16'd24;
    for (int index = 0; index < NUM_HOT; index++) begin
      hot_line[index] = {36'({$urandom, 4'(index)}), SETS[index%NUM_TB_SETS]};
      for (int word_index = 0; word_index < WORDS_PER_LINE; word_index++) begin
        home_data[index][word_index] = {$urandom, $urandom};
      end
    end
    for (int slot = 0; slot < WB_ENTRIES; slot++) wbm_valid[slot] = 1'b0;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    if (test_name == "repair_before_pass") repair_before_pass();
    else if (test_name == "mixed") mixed_traffic();
    else fail($sformatf("no test %s", test_name));

    if (errors == 0) begin
      $display("tb_amo: %0d ops answered, seed %0d", n_done, seed);
      $display("tb_amo: amo %0d, lr %0d, sc %0d won and %0d lost, cbo %0d, zero %0d, errors %0d",
               n_amo, n_lr, n_sc_ok, n_sc_fail, n_cbo, n_zero, n_error);
      $display("tb_amo: %0d snoops held off, %0d hold-off ends checked, %0d slot replays",
               n_snoop_held, n_holdoff_checked, n_slot_replay);
      if (n_repair != 0) begin
        $display("tb_amo: %0d ops answered RETRY after a repair of their locked line", n_repair);
      end
      $display("1 passed, 0 failed");
    end else begin
      $display("tb_amo: %0d failures", errors);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
