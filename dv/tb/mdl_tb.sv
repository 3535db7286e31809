// Top-level testbench of the cache: one or two caches on one home node
module mdl_tb
  import mdl_pkg::*;
  import mdl_tb_pkg::*;
  import mdl_tb_amo_pkg::*;
#(
    parameter int    NUM_CACHES       = 1,
    parameter int    NUM_SETS         = NUM_SETS_DEF,
    parameter int    MSHR_ENTRIES     = MSHR_ENTRIES_DEF,
    parameter int    RQ_ENTRIES       = RQ_ENTRIES_DEF,
    parameter int    PFQ_ENTRIES      = PFQ_ENTRIES_DEF,
    parameter int    PF_DELTA_ENTRIES = 128,
    // Names of the tests to build, separated by spaces, or every test when empty
    parameter string TESTS            = ""
);

  logic                          clk;
  logic                          rst_n;

  // Core side
  logic       [NUM_LD_PORTS-1:0] ld_req_valid [NUM_CACHES];
  logic       [NUM_LD_PORTS-1:0] ld_req_ready [NUM_CACHES];
  ld_req_t    [NUM_LD_PORTS-1:0] ld_req       [NUM_CACHES];
  logic       [NUM_LD_PORTS-1:0] ld_resp_valid[NUM_CACHES];
  ld_resp_t   [NUM_LD_PORTS-1:0] ld_resp      [NUM_CACHES];
  logic       [NUM_LD_PORTS-1:0] tlb_req_valid[NUM_CACHES];
  tlb_req_t   [NUM_LD_PORTS-1:0] tlb_req      [NUM_CACHES];
  tlb_resp_t  [NUM_LD_PORTS-1:0] tlb_resp     [NUM_CACHES];
  logic       [NUM_ST_PORTS-1:0] st_req_valid [NUM_CACHES];
  logic       [NUM_ST_PORTS-1:0] st_req_ready [NUM_CACHES];
  st_req_t    [NUM_ST_PORTS-1:0] st_req       [NUM_CACHES];
  logic       [NUM_ST_PORTS-1:0] st_resp_valid[NUM_CACHES];
  st_resp_t   [NUM_ST_PORTS-1:0] st_resp      [NUM_CACHES];

  // Link side
  logic       [  NUM_CACHES-1:0] rel_valid;
  line_t      [  NUM_CACHES-1:0] rel_line;
  logic       [  NUM_CACHES-1:0] req_valid;
  logic       [  NUM_CACHES-1:0] req_ready;
  req_flit_t  [  NUM_CACHES-1:0] req;
  logic       [  NUM_CACHES-1:0] req_credit;
  logic       [  NUM_CACHES-1:0] rsp_valid;
  logic       [  NUM_CACHES-1:0] rsp_ready;
  rsp_flit_t  [  NUM_CACHES-1:0] rsp;
  logic       [  NUM_CACHES-1:0] snp_valid;
  logic       [  NUM_CACHES-1:0] snp_ready;
  snp_flit_t  [  NUM_CACHES-1:0] snp;
  logic       [  NUM_CACHES-1:0] snp_credit;
  logic       [  NUM_CACHES-1:0] srsp_valid;
  logic       [  NUM_CACHES-1:0] srsp_ready;
  srsp_flit_t [  NUM_CACHES-1:0] srsp;

  // APB
  logic                          psel         [NUM_CACHES];
  logic                          penable      [NUM_CACHES];
  logic                          pwrite       [NUM_CACHES];
  logic       [  APB_ADDR_W-1:0] paddr        [NUM_CACHES];
  logic       [  APB_DATA_W-1:0] pwdata       [NUM_CACHES];
  logic                          pready       [NUM_CACHES];
  logic       [  APB_DATA_W-1:0] prdata       [NUM_CACHES];
  logic                          pslverr      [NUM_CACHES];
  logic       [  NUM_CACHES-1:0] irq;

  // Gate-level runs put a shell around the synthesized netlist here
`ifndef MDL_DUT
  `define MDL_DUT mdl_l1d
`endif

  for (genvar c = 0; c < NUM_CACHES; c++) begin : g_cache
    `MDL_DUT #(
        .NUM_SETS        (NUM_SETS),
        .MSHR_ENTRIES    (MSHR_ENTRIES),
        .RQ_ENTRIES      (RQ_ENTRIES),
        .PFQ_ENTRIES     (PFQ_ENTRIES),
        .PF_DELTA_ENTRIES(PF_DELTA_ENTRIES)
    ) u_dut (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .ld_req_valid_i (ld_req_valid[c]),
        .ld_req_ready_o (ld_req_ready[c]),
        .ld_req_i       (ld_req[c]),
        .ld_resp_valid_o(ld_resp_valid[c]),
        .ld_resp_o      (ld_resp[c]),
        .tlb_req_valid_o(tlb_req_valid[c]),
        .tlb_req_o      (tlb_req[c]),
        .tlb_resp_i     (tlb_resp[c]),
        .st_req_valid_i (st_req_valid[c]),
        .st_req_ready_o (st_req_ready[c]),
        .st_req_i       (st_req[c]),
        .st_resp_valid_o(st_resp_valid[c]),
        .st_resp_o      (st_resp[c]),
        .rel_valid_o    (rel_valid[c]),
        .rel_line_o     (rel_line[c]),
        .req_valid_o    (req_valid[c]),
        .req_ready_i    (req_ready[c]),
        .req_o          (req[c]),
        .req_credit_i   (req_credit[c]),
        .rsp_valid_i    (rsp_valid[c]),
        .rsp_ready_o    (rsp_ready[c]),
        .rsp_i          (rsp[c]),
        .snp_valid_i    (snp_valid[c]),
        .snp_ready_o    (snp_ready[c]),
        .snp_i          (snp[c]),
        .snp_credit_o   (snp_credit[c]),
        .srsp_valid_o   (srsp_valid[c]),
        .srsp_ready_i   (srsp_ready[c]),
        .srsp_o         (srsp[c]),
        .psel_i         (psel[c]),
        .penable_i      (penable[c]),
        .pwrite_i       (pwrite[c]),
        .paddr_i        (paddr[c]),
        .pwdata_i       (pwdata[c]),
        .pstrb_i        ({4{pwrite[c]}}),
        .pprot_i        (3'b000),
        .pready_o       (pready[c]),
        .prdata_o       (prdata[c]),
        .pslverr_o      (pslverr[c]),
        .irq_o          (irq[c])
    );

    mdl_tb_load_bfm #(
        .CACHE(c)
    ) u_load (
        .clk          (clk),
        .rst_n        (rst_n),
        .ld_req_valid (ld_req_valid[c]),
        .ld_req_ready (ld_req_ready[c]),
        .ld_req       (ld_req[c]),
        .ld_resp_valid(ld_resp_valid[c]),
        .ld_resp      (ld_resp[c]),
        .tlb_req_valid(tlb_req_valid[c]),
        .tlb_req      (tlb_req[c]),
        .tlb_resp     (tlb_resp[c])
    );

    mdl_tb_store_bfm #(
        .CACHE(c)
    ) u_store (
        .clk          (clk),
        .rst_n        (rst_n),
        .st_req_valid (st_req_valid[c]),
        .st_req_ready (st_req_ready[c]),
        .st_req       (st_req[c]),
        .st_resp_valid(st_resp_valid[c]),
        .st_resp      (st_resp[c])
    );
  end

  mdl_tb_home #(
      .NUM_CACHES(NUM_CACHES)
  ) u_home (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid),
      .req_ready (req_ready),
      .req       (req),
      .req_credit(req_credit),
      .rsp_valid (rsp_valid),
      .rsp_ready (rsp_ready),
      .rsp       (rsp),
      .snp_valid (snp_valid),
      .snp_ready (snp_ready),
      .snp       (snp),
      .snp_credit(snp_credit),
      .srsp_valid(srsp_valid),
      .srsp_ready(srsp_ready),
      .srsp      (srsp),
      .rel_valid (rel_valid),
      .rel_line  (rel_line)
  );

  // ---------------------------------------------------------------------------
  // Clock, reset, watchdog
  // ---------------------------------------------------------------------------

  string  test_name;
  int     seed;
  longint hang_limit;
  longint max_cycles;
  bit     test_over;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // While rst_n is low every valid and ready output must be low
  always @(posedge clk) begin
    if (!rst_n && !quiet_reset) begin
      for (int c = 0; c < NUM_CACHES; c++) begin
        if (ld_req_ready[c] !== '0 || st_req_ready[c] !== '0 || ld_resp_valid[c] !== '0 ||
            st_resp_valid[c] !== '0 || req_valid[c] !== 1'b0 || rsp_ready[c] !== 1'b0 ||
            snp_ready[c] !== 1'b0 || srsp_valid[c] !== 1'b0 || snp_credit[c] !== 1'b0 ||
            rel_valid[c] !== 1'b0)
          tb_error($sformatf("cache %0d drives a valid, ready or credit in reset", c));
      end
    end
  end

  function automatic bit work_pending();
    for (int c = 0; c < NUM_CACHES; c++) begin
      if (ld_outstanding[c] > 0 || st_outstanding[c] > 0) return 1'b1;
      for (int p = 0; p < NUM_LD_PORTS; p++) if (ld_q[c][p].size() > 0) return 1'b1;
    end
    return home_busy > 0 || ext_snoop_q.size() > 0;
  endfunction

  always @(posedge clk) begin
    if (!test_over && rst_n) begin
      if (!work_pending()) last_progress = cycle;
      if (cycle - last_progress > hang_limit) begin
        tb_error($sformatf("hang: no progress for %0d cycles with work outstanding", hang_limit));
        report_outstanding();
        report_now = 1'b1;
        @(posedge clk);
        end_test();
      end
      if (cycle > max_cycles) begin
        tb_error($sformatf("test ran past %0d cycles", max_cycles));
        end_test();
      end
    end
  end

  function automatic void report_outstanding();
    for (int c = 0; c < NUM_CACHES; c++) begin
      $display("  cache %0d: %0d loads and %0d stores outstanding, load ready %b, store ready %b",
               c, ld_outstanding[c], st_outstanding[c], ld_req_ready[c], st_req_ready[c]);
      $display("  cache %0d link: request valid %b, response ready %b, snoop ready %b", c,
               req_valid[c], rsp_ready[c], snp_ready[c]);
    end
    $display("  home: %0d transactions open", home_busy);
  endfunction

  function automatic void end_test();
    if (test_over) return;
    test_over = 1'b1;
    refm.final_checks();
    u_home.check_clean_data();
    for (int c = 0; c < NUM_CACHES; c++)
      $display("cache %0d: at most %0d read IDs outstanding at once", c, peak_read_ids[c]);
    $display(
        "TEST %s SEED %0d: %s (checks %0d, errors %0d, loads %0d, load retries %0d, stores %0d, store retries %0d, snoops %0d, requests %0d, cycles %0d)",
        test_name, seed, errors == 0 ? "PASS" : "FAIL", checks, errors, loads_done, loads_retried,
        stores_done, stores_retried, snoops_done, requests_seen, cycle);
    if (errors != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endfunction

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  task automatic reset_cycles(int n);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (n) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic int ld(int c, int p, paddr_t addr, size_e size = SIZE_D, bit sign = 1'b0,
                            longint at = 0);
    ld_item_t item;
    item.id = next_id++;
    item.vaddr = addr;
    item.size = size;
    item.sign = sign;
    item.pc = addr[PC_W-1:0];
    item.not_before = at;
    ld_q[c][p].push_back(item);
    return item.id;
  endfunction

  function automatic int st(int c, paddr_t addr, word_t data, logic [7:0] mask = 8'hff,
                            longint at = 0, st_op_e op = ST_OP_STORE);
    st_item_t item;
    item.id = next_id++;
    item.op = op;
    item.paddr = addr;
    item.data = data;
    item.mask = mask;
    item.not_before = at;
    st_q[c].push_back(item);
    return item.id;
  endfunction

  function automatic int rfo(int c, paddr_t addr, longint at = 0);
    st_item_t item;
    item.id = next_id++;
    item.op = ST_OP_RFO;
    item.paddr = addr;
    item.data = '0;
    item.mask = '0;
    item.not_before = at;
    rfo_q[c].push_back(item);
    return item.id;
  endfunction

  function automatic void snoop(int c, paddr_t addr, snp_op_e op, longint at = 0);
    ext_snoop_t req;
    req.cache = c;
    req.line = line_key(addr);
    req.op = op;
    req.not_before = at;
    ext_snoop_q.push_back(req);
  endfunction

  function automatic bit load_finished(int id);
    return ld_log.exists(id) && ld_log[id].status != STATUS_RETRY;
  endfunction

  task automatic wait_load(int id);
    while (!load_finished(id)) @(posedge clk);
  endtask

  task automatic wait_store(int id);
    while (!st_log.exists(id)) @(posedge clk);
  endtask

  // Waits until every queue is empty and nothing is in flight
  task automatic wait_quiet(int settle = 4);
    int idle;
    idle = 0;
    while (idle < settle) begin
      @(posedge clk);
      if (work_pending() || st_q[0].size() > 0 || rfo_q[0].size() > 0) idle = 0;
      else idle++;
    end
  endtask

  task automatic apb_access(int c, bit write, logic [APB_ADDR_W-1:0] addr,
                            logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                            output bit err);
    // Tests fork several threads that use the bus, so they take turns
    while (apb_busy[c] || apb_hold) @(posedge clk);
    apb_busy[c] = 1'b1;
    @(negedge clk);
    psel[c] = 1'b1;
    penable[c] = 1'b0;
    pwrite[c] = write;
    paddr[c] = addr;
    pwdata[c] = wdata;
    @(negedge clk);
    penable[c] = 1'b1;
    do @(posedge clk); while (pready[c] !== 1'b1);
    rdata = prdata[c];
    err   = pslverr[c];
    @(negedge clk);
    psel[c] = 1'b0;
    penable[c] = 1'b0;
    apb_busy[c] = 1'b0;
  endtask

  task automatic apb_write(int c, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] rdata;
    bit err;
    apb_access(c, 1'b1, addr, data, rdata, err);
    tb_check(!err, $sformatf("APB write to %h answered PSLVERR", addr));
  endtask

  task automatic apb_read(int c, logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    bit err;
    apb_access(c, 1'b0, addr, '0, data, err);
    tb_check(!err, $sformatf("APB read of %h answered PSLVERR", addr));
  endtask

  // Arms a flip in the next write to a data bank and waits until it was applied
  task automatic inject_data(int c, int bank, bit double_bit);
    logic [APB_DATA_W-1:0] value;
    apb_write(c, REG_INJ_CTRL, 32'(1 | (0 << 1) | (bank << 3) | (double_bit << 6)));
  endtask

  task automatic wait_injected(int c);
    logic [APB_DATA_W-1:0] value;
    int tries;
    tries = 0;
    do begin
      apb_read(c, REG_INJ_CTRL, value);
      tries++;
    end while (value[0] && tries < 200);
    tb_check(!value[0], "armed injection was never applied");
    apb_read(c, REG_IRQ_STATUS, value);
    tb_check(value[0], "IRQ_STATUS.INJ_DONE not set after an injection");
    apb_write(c, REG_IRQ_STATUS, 32'h1);
    apb_read(c, REG_IRQ_STATUS, value);
    tb_check(!value[0], "IRQ_STATUS.INJ_DONE not cleared by writing 1");
  endtask

  task automatic read_counter(int c, counter_e index, output int value);
    logic [APB_DATA_W-1:0] data;
    apb_read(c, REG_CNT_BASE + 12'(4 * int'(index)), data);
    value = int'(data);
  endtask

  function automatic int requests_for(int c, paddr_t addr, longint since = 0);
    int n;
    n = 0;
    foreach (req_log[i]) begin
      if (req_log[i].cache == c && req_log[i].line == line_of(
              addr
          ) && req_log[i].at >= since &&
              req_log[i].op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_L2})
        n++;
    end
    return n;
  endfunction

  // Brings a line into a cache: a load leaves it in E or S, a full store in M
  task automatic warm(int c, paddr_t addr, bit dirty = 1'b0);
    int id;
    if (dirty) begin
      id = st(c, addr, rand64());
      wait_store(id);
    end else begin
      id = ld(c, 0, addr);
      wait_load(id);
    end
  endtask

  function automatic longint unsigned fresh_tag();
    return 64'h100 + rand64() % 64'h7_ffff_ff00;
  endfunction

  // Lines that random tests draw from
  paddr_t pool[$];

  // Test dispatch
  //
  // Each test has an initial block of its own, and the one that +TEST names
  // runs it. Verilator inlines every task into the process that calls it, so
  // one process per test keeps its C++ in pieces that compile in parallel, and
  // a build of a few tests (TESTS) leaves out the rest. The test's own process
  // releases reset, so that it runs in the same order against the bus models as
  // when one process did both, and random draws come out the same.
  bit     test_ready;
  bit     test_claimed;

  function automatic bit test_built(string name);
    int length;
    if (TESTS == "") return 1'b1;
    length = name.len();
    for (int i = 0; i + length <= TESTS.len(); i++) begin
      if ((i == 0 || TESTS[i-1] == " ") && (i + length == TESTS.len() || TESTS[i+length] == " ") &&
          TESTS.substr(i, i + length - 1) == name)
        return 1'b1;
    end
    return 1'b0;
  endfunction

`define MDL_TEST(NAME, CALL) \
  if (test_built(NAME)) begin \
    initial begin \
      wait (test_ready); \
      if (test_name == NAME) begin \
        test_claimed = 1'b1; \
        repeat (4) @(negedge clk); \
        rst_n = 1'b1; \
        CALL; \
        wait_quiet(); \
        end_test(); \
      end \
    end \
  end

  `include "hit_tests.svh"
  `include "miss_tests.svh"
  `include "snoop_tests.svh"
  `include "random_tests.svh"
  `include "model_tests.svh"
  `include "error_tests.svh"
  `include "stream_tests.svh"
  `include "corner_tests.svh"
  `include "window_tests.svh"
  `include "decision_tests.svh"
  `include "amo_tests.svh"
  `include "cover_tests.svh"
  `include "meet_tests.svh"
  `include "lock_rule_tests.svh"
  `include "port_rule_tests.svh"

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  initial begin
    for (int c = 0; c < NUM_CACHES; c++) begin
      psel[c] = 1'b0;
      penable[c] = 1'b0;
      pwrite[c] = 1'b0;
      paddr[c] = '0;
      pwdata[c] = '0;
    end
    // Reset falls just after time zero, so that it is seen as an edge
    rst_n = 1'b1;
    cycle = 0;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "hit_latency";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("HANG=%d", hang_limit)) hang_limit = 20000;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2000000;
    verbose = $test$plusargs("VERBOSE");
    home_error_drops_holder = $test$plusargs("ERROR_DROPS_HOLDER");
    // Holds of the request channel now and then, in any test
    void'($value$plusargs("REQ_HOLD_PERIOD=%d", home_req_hold_period));
    void'($value$plusargs("REQ_HOLD_LEN=%d", home_req_hold_len));
    rng_seed(longint'(seed));
    refm = new(mix64(longint'(seed) + 64'h5eed));
    $display("TEST %s SEED %0d: caches %0d, sets %0d, MSHR entries %0d, retry queue %0d",
             test_name, seed, NUM_CACHES, NUM_SETS, MSHR_ENTRIES, RQ_ENTRIES);
    test_ready = 1'b1;

    // A name that no test claimed fails the run
    @(posedge clk);
    if (!test_claimed) begin
      tb_error($sformatf("no test named %s", test_name));
      end_test();
    end
  end

  `MDL_TEST("hit_latency", test_hit_latency())
  `MDL_TEST("hit_bandwidth", test_hit_bandwidth())
  `MDL_TEST("bank_conflict", test_bank_conflict())
  `MDL_TEST("store_forward", test_store_forward())
  `MDL_TEST("store_order_replay", test_store_order_replay())
  `MDL_TEST("load_meets_install", test_load_meets_install())
  `MDL_TEST("ecc_load_correctable", test_ecc_load_correctable())
  `MDL_TEST("ecc_full_store_correctable", test_ecc_full_store_correctable())
  `MDL_TEST("ecc_partial_store_correctable", test_ecc_partial_store_correctable())
  `MDL_TEST("ecc_double_bit", test_ecc_double_bit())
  `MDL_TEST("tlb_miss_fault", test_tlb_miss_fault())
  `MDL_TEST("apb_registers", test_apb_registers())

`undef MDL_TEST

endmodule
