// Arrays against a model of tags, states, tree-PLRU, banks and injection
module tb_arr #(
    parameter int unsigned NUM_SETS   = 64,
    parameter int unsigned NUM_CYCLES = 20000
);

  import mdl_pkg::*;

  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned NUM_ROWS = NUM_SETS * NUM_WAYS;

  logic                                     clk;
  logic                                     rst_n;
  set_t       [NUM_LANES-1:0]               tag_rd_set;
  tag_entry_t [NUM_LANES-1:0][NUM_WAYS-1:0] tag_rd_ways;
  set_t                                     plru_rd_set;
  plru_t                                    plru_rd;
  lane_hit_t  [NUM_LANES-1:0]               lane_hit;
  tag_wr_t    [          1:0]               tag_wr;
  bank_req_t  [NUM_BANKS-1:0]               bank_req;
  code_t      [NUM_BANKS-1:0]               bank_rdata;
  inj_t                                     inj;
  logic                                     inj_done;

  mdl_arr #(
      .NUM_SETS(NUM_SETS)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .tag_rd_set_i (tag_rd_set),
      .tag_rd_ways_o(tag_rd_ways),
      .plru_rd_set_i(plru_rd_set),
      .plru_rd_o    (plru_rd),
      .lane_hit_i   (lane_hit),
      .tag_wr_i     (tag_wr),
      .bank_req_i   (bank_req),
      .bank_rdata_o (bank_rdata),
      .inj_i        (inj),
      .inj_done_o   (inj_done)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  typedef logic [4:0] state_bits_t;

  logic        [35:0] model_tag      [ NUM_SETS] [NUM_WAYS];
  logic               model_tag_par  [ NUM_SETS] [NUM_WAYS];
  logic               model_tag_known[ NUM_SETS] [NUM_WAYS];
  state_bits_t        model_state    [ NUM_SETS] [NUM_WAYS];
  logic               model_state_par[ NUM_SETS] [NUM_WAYS];
  logic        [10:0] model_plru     [ NUM_SETS];
  code_t              model_bank     [NUM_BANKS] [NUM_ROWS];
  logic               model_row_known[NUM_BANKS] [NUM_ROWS];
  code_t              expect_rdata   [NUM_BANKS];
  logic               expect_known   [NUM_BANKS];

  int unsigned        errors;
  int unsigned        checks;
  int unsigned        injections     [        3];

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("%s", what);
    end
  endtask

  // Tree-PLRU: a node bit of 1 sends the victim search to the upper half
  function automatic logic [10:0] model_touch(logic [10:0] plru, int unsigned way);
    logic [10:0] next = plru;
    if (way < 8) begin
      next[0]       = 1'b1;
      next[1]       = !(way >= 4);
      next[2+way/4] = !((way % 4) >= 2);
      next[4+way/2] = !(way % 2);
    end else begin
      next[0]           = 1'b0;
      next[8]           = !((way - 8) >= 2);
      next[9+(way-8)/2] = !(way % 2);
    end
    return next;
  endfunction

  function automatic state_bits_t state_of(line_state_t state);
    return state_bits_t'(state);
  endfunction

  function automatic int unsigned sidx(set_t set);
    return int'(set) % NUM_SETS;
  endfunction

  task automatic model_reset();
    for (int set = 0; set < NUM_SETS; set++) begin
      model_plru[set] = '0;
      for (int way = 0; way < NUM_WAYS; way++) begin
        model_state[set][way]     = '0;
        model_state_par[set][way] = 1'b0;
        model_tag_known[set][way] = 1'b0;
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      expect_known[bank] = 1'b0;
    end
  endtask

  // Expected injection of this cycle, found from the stimulus alone
  logic expect_done;
  int   inj_tag_port;
  int   inj_state_port;
  int   inj_state_lane;
  int   inj_bank;

  task automatic model_injection();
    expect_done    = 1'b0;
    inj_tag_port   = -1;
    inj_state_port = -1;
    inj_state_lane = -1;
    inj_bank       = -1;
    if (!inj.arm) begin
      return;
    end
    case (inj.target)
      INJ_TAG: begin
        if (tag_wr[1].valid) inj_tag_port = 1;
        else if (tag_wr[0].valid) inj_tag_port = 0;
        expect_done = inj_tag_port >= 0;
      end
      INJ_STATE: begin
        if (tag_wr[1].valid) inj_state_port = 1;
        else if (tag_wr[0].valid) inj_state_port = 0;
        else begin
          for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
            if (lane_hit[lane].valid && (lane_hit[lane].set_dirty ||
                                         lane_hit[lane].clear_prefetch)) begin
              inj_state_lane = lane;
            end
          end
        end
        expect_done = inj_state_port >= 0 || inj_state_lane >= 0;
      end
      default: begin
        if (bank_req[inj.bank].en && bank_req[inj.bank].we) begin
          inj_bank = int'(inj.bank);
        end
        expect_done = inj_bank >= 0;
      end
    endcase
  endtask

  // Apply the cycle's writes to the model at the rising edge
  task automatic model_edge();
    state_bits_t        flip_state;
    logic        [35:0] flip_tag;
    code_t              flip_code;
    int                 flipped_set;
    int                 flipped_way;

    flip_state  = inj.double_bit ? 5'b00011 : 5'b00001;
    flip_tag    = inj.double_bit ? 36'h3 : 36'h1;
    flip_code   = inj.double_bit ? code_t'(3) : code_t'(1);
    flipped_set = -1;
    flipped_way = -1;

    // Lanes in order
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_hit[lane].valid) begin
        int          set;
        int          way;
        state_bits_t old_state;
        line_state_t new_state;
        set             = sidx(lane_hit[lane].set);
        way             = int'(lane_hit[lane].way);
        model_plru[set] = model_touch(model_plru[set], way);
        old_state       = model_state[set][way];
        new_state       = line_state_t'(old_state);
        if (lane_hit[lane].set_dirty) begin
          new_state.writable = 1'b1;
          new_state.dirty    = 1'b1;
        end
        if (lane_hit[lane].clear_prefetch) begin
          new_state.prefetch = 1'b0;
        end
        model_state_par[set][way] ^= (^old_state) ^ (^state_of(new_state));
        model_state[set][way] = state_of(new_state);
        if (lane == inj_state_lane) begin
          flipped_set = set;
          flipped_way = way;
        end
      end
    end
    if (flipped_set >= 0) begin
      model_state[flipped_set][flipped_way] ^= flip_state;
    end

    // Tag ports, port 1 last
    for (int port = 0; port < 2; port++) begin
      if (tag_wr[port].valid) begin
        int set;
        int way;
        set = sidx(tag_wr[port].set);
        way = int'(tag_wr[port].way);
        model_tag[set][way] = tag_wr[port].entry.tag ^ (port == inj_tag_port ? flip_tag : '0);
        model_tag_par[set][way] = tag_wr[port].entry.tag_par;
        model_tag_known[set][way] = 1'b1;
        model_state[set][way] = state_of(tag_wr[port].entry.state) ^
            (port == inj_state_port ? flip_state : '0);
        model_state_par[set][way] = tag_wr[port].entry.state_par;
      end
    end

    // Banks
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bank_req[bank].en) begin
        int row;
        row = int'(bank_req[bank].row);
        if (bank_req[bank].we) begin
          model_bank[bank][row]      = bank_req[bank].wdata ^ (bank == inj_bank ? flip_code : '0);
          model_row_known[bank][row] = 1'b1;
        end else begin
          expect_known[bank] = model_row_known[bank][row];
          expect_rdata[bank] = model_bank[bank][row];
        end
      end
    end

    if (inj_tag_port >= 0) injections[0]++;
    if (inj_state_port >= 0 || inj_state_lane >= 0) injections[1]++;
    if (inj_bank >= 0) injections[2]++;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic set_t random_set();
    return set_t'($urandom_range(NUM_SETS - 1));
  endfunction

  function automatic way_t random_way();
    return way_t'($urandom_range(NUM_WAYS - 1));
  endfunction

  function automatic line_state_t random_state();
    line_state_t state;
    state = line_state_t'($urandom());
    if ($urandom_range(3) != 0) begin
      state.lost = 1'b0;
    end
    return state;
  endfunction

  task automatic drive_cycle();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      tag_rd_set[lane] = random_set();
    end
    plru_rd_set = random_set();

    // Tag writes with fresh random tags, so no line is installed twice
    for (int port = 0; port < 2; port++) begin
      tag_wr[port]       = '0;
      tag_wr[port].valid = $urandom_range(3) == 0;
      tag_wr[port].set   = random_set();
      tag_wr[port].way   = random_way();
      tag_wr[port].entry = make_tag_entry(tag_t'({$urandom(), $urandom()}), random_state());
    end

    // Both ports on one way now and then, so that port 1 must win
    if ($urandom_range(7) == 0) begin
      tag_wr[0].set = tag_wr[1].set;
      tag_wr[0].way = tag_wr[1].way;
    end

    // Lane hits, never updating the state of a way under a tag write
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int set;
      int way;
      lane_hit[lane]       = '0;
      lane_hit[lane].valid = $urandom_range(1);
      lane_hit[lane].set   = random_set();
      lane_hit[lane].way   = random_way();
      set                  = sidx(lane_hit[lane].set);
      way                  = int'(lane_hit[lane].way);
      if ($urandom_range(3) == 0) begin
        lane_hit[lane].set = tag_rd_set[0];
        lane_hit[lane].way = way_t'($urandom_range(1));
      end
      lane_hit[lane].set_dirty = $urandom_range(3) == 0 &&
          model_state[sidx(lane_hit[lane].set)][lane_hit[lane].way][4];
      lane_hit[lane].clear_prefetch = $urandom_range(3) == 0;
      for (int port = 0; port < 2; port++) begin
        if (tag_wr[port].valid && tag_wr[port].set == lane_hit[lane].set &&
            tag_wr[port].way == lane_hit[lane].way) begin
          lane_hit[lane].set_dirty      = 1'b0;
          lane_hit[lane].clear_prefetch = 1'b0;
        end
      end
    end

    // Banks, with a small row range so that reads find written rows
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_req[bank].en    = $urandom_range(1);
      bank_req[bank].we    = $urandom_range(1);
      bank_req[bank].row   = row_t'($urandom_range(NUM_ROWS - 1));
      bank_req[bank].wdata = code_t'({$urandom(), $urandom(), $urandom()});
      if ($urandom_range(1)) begin
        bank_req[bank].row = row_t'($urandom_range(NUM_ROWS - 1) % 32 * NUM_ROWS / 32);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  task automatic check_outputs();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int set;
      set = sidx(tag_rd_set[lane]);
      for (int way = 0; way < NUM_WAYS; way++) begin
        tag_entry_t entry;
        entry = tag_rd_ways[lane][way];
        checks++;
        if (state_of(
                entry.state
            ) !== model_state[set][way] || entry.state_par !== model_state_par[set][way]) begin
          fail($sformatf(
               "lane %0d set %0d way %0d state %b/%b, expected %b/%b",
               lane,
               set,
               way,
               entry.state,
               entry.state_par,
               model_state[set][way],
               model_state_par[set][way]
               ));
        end
        if (model_tag_known[set][way] &&
            (entry.tag !== model_tag[set][way] || entry.tag_par !== model_tag_par[set][way])) begin
          fail($sformatf(
               "lane %0d set %0d way %0d tag %h, expected %h",
               lane,
               set,
               way,
               entry.tag,
               model_tag[set][way]
               ));
        end
      end
    end
    if (plru_rd !== model_plru[sidx(plru_rd_set)]) begin
      fail($sformatf(
           "plru of set %0d %b, expected %b",
           sidx(
               plru_rd_set
           ),
           plru_rd,
           model_plru[sidx(
               plru_rd_set
           )]
           ));
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (expect_known[bank] && bank_rdata[bank] !== expect_rdata[bank]) begin
        fail($sformatf("bank %0d read %h, expected %h", bank, bank_rdata[bank], expect_rdata[bank]
             ));
      end
    end
    if (inj_done !== expect_done) begin
      fail($sformatf("inj_done %b, expected %b", inj_done, expect_done));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    errors      = 0;
    checks      = 0;
    injections  = '{0, 0, 0};
    rst_n       = 1'b0;
    tag_rd_set  = '0;
    plru_rd_set = '0;
    lane_hit    = '0;
    tag_wr      = '0;
    bank_req    = '0;
    inj         = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int row = 0; row < NUM_ROWS; row++) begin
        model_row_known[bank][row] = 1'b0;
      end
    end
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < NUM_CYCLES; cycle++) begin
      @(negedge clk);

      // Injection requests behave like the register block
      if (inj_done) begin
        inj.arm = 1'b0;
      end
      if (!inj.arm && $urandom_range(15) == 0) begin
        inj.arm        = 1'b1;
        inj.target     = inj_target_e'($urandom_range(2));
        inj.bank       = 3'($urandom());
        inj.double_bit = $urandom_range(1);
      end

      drive_cycle();
      #1;
      model_injection();
      check_outputs();
      @(posedge clk);
      model_edge();

      // Reset in the middle of the traffic
      if (cycle == NUM_CYCLES / 2) begin
        @(negedge clk);
        rst_n    = 1'b0;
        lane_hit = '0;
        tag_wr   = '0;
        bank_req = '0;
        inj      = '0;
        model_reset();
        @(negedge clk);
        rst_n = 1'b1;
      end
    end

    if (injections[0] == 0 || injections[1] == 0 || injections[2] == 0) begin
      fail($sformatf(
           "injections tag %0d state %0d data %0d", injections[0], injections[1], injections[2]));
    end
    if (errors == 0) begin
      $display("tb_arr: %0d way checks passed (NUM_SETS %0d)", checks, NUM_SETS);
      $display("1 passed, 0 failed");
    end else begin
      $display("tb_arr: %0d failures", errors);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
