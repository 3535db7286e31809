// Synthesized netlist from an unknown start: control outputs through and after reset
module tb_gate_reset;

  timeunit 1ns; timeprecision 10ps;

  import mdl_pkg::*;

  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned PRE_RESET_CYCLES = 3;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned INITIAL_CREDITS = 8;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4D4C_3144;
  localparam logic [PPN_W-1:0] TLB_PPN = 36'h0_1234_5;
  localparam logic [SNP_ID_W-1:0] SNOOP_ID = 3'd5;

  logic                          clk;
  logic                          rst_n;

  logic       [NUM_LD_PORTS-1:0] ld_req_valid;
  logic       [NUM_LD_PORTS-1:0] ld_req_ready;
  ld_req_t    [NUM_LD_PORTS-1:0] ld_req;
  logic       [NUM_LD_PORTS-1:0] ld_resp_valid;
  ld_resp_t   [NUM_LD_PORTS-1:0] ld_resp;
  logic       [NUM_LD_PORTS-1:0] tlb_req_valid;
  tlb_req_t   [NUM_LD_PORTS-1:0] tlb_req;
  tlb_resp_t  [NUM_LD_PORTS-1:0] tlb_resp;
  logic       [NUM_ST_PORTS-1:0] st_req_valid;
  logic       [NUM_ST_PORTS-1:0] st_req_ready;
  st_req_t    [NUM_ST_PORTS-1:0] st_req;
  logic       [NUM_ST_PORTS-1:0] st_resp_valid;
  st_resp_t   [NUM_ST_PORTS-1:0] st_resp;
  logic                          rel_valid;
  line_t                         rel_line;
  logic                          req_valid;
  logic                          req_ready;
  req_flit_t                     req;
  logic                          req_credit;
  logic                          rsp_valid;
  logic                          rsp_ready;
  rsp_flit_t                     rsp;
  logic                          snp_valid;
  logic                          snp_ready;
  snp_flit_t                     snp;
  logic                          snp_credit;
  logic                          srsp_valid;
  logic                          srsp_ready;
  srsp_flit_t                    srsp;
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic       [  APB_ADDR_W-1:0] paddr;
  logic       [  APB_DATA_W-1:0] pwdata;
  logic       [APB_DATA_W/8-1:0] pstrb;
  logic                          pready;
  logic       [  APB_DATA_W-1:0] prdata;
  logic                          pslverr;
  logic                          irq;

  mdl_l1d u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ld_req_valid_i (ld_req_valid),
      .ld_req_ready_o (ld_req_ready),
      .ld_req_i       (ld_req),
      .ld_resp_valid_o(ld_resp_valid),
      .ld_resp_o      (ld_resp),
      .tlb_req_valid_o(tlb_req_valid),
      .tlb_req_o      (tlb_req),
      .tlb_resp_i     (tlb_resp),
      .st_req_valid_i (st_req_valid),
      .st_req_ready_o (st_req_ready),
      .st_req_i       (st_req),
      .st_resp_valid_o(st_resp_valid),
      .st_resp_o      (st_resp),
      .rel_valid_o    (rel_valid),
      .rel_line_o     (rel_line),
      .req_valid_o    (req_valid),
      .req_ready_i    (req_ready),
      .req_o          (req),
      .req_credit_i   (req_credit),
      .rsp_valid_i    (rsp_valid),
      .rsp_ready_o    (rsp_ready),
      .rsp_i          (rsp),
      .snp_valid_i    (snp_valid),
      .snp_ready_o    (snp_ready),
      .snp_i          (snp),
      .snp_credit_o   (snp_credit),
      .srsp_valid_o   (srsp_valid),
      .srsp_ready_i   (srsp_ready),
      .srsp_o         (srsp),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (3'b000),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  int unsigned check_cycles;
  int unsigned cycle;
  int unsigned checks;
  int unsigned errors;
  bit          in_reset;
  bit          after_reset;
  bit          load_taken;
  bit          store_taken;
  bit          id_read;
  int unsigned headers_seen;
  int unsigned snoop_credits;
  bit          snoop_sent;
  bit          snoop_answered;

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic void expect_known(string name, logic unknown);
    checks++;
    if (unknown !== 1'b0) fail($sformatf("%s is unknown", name));
  endfunction

  function automatic void expect_low(string name, logic value);
    checks++;
    if (value !== 1'b0) fail($sformatf("%s is %b in reset, not 0", name, value));
  endfunction

  // Core, home and APB idle: valids low, every payload unknown
  task automatic idle_inputs();
    ld_req_valid = '0;
    ld_req       = 'x;
    st_req_valid = '0;
    st_req       = 'x;
    req_ready    = 1'b1;
    req_credit   = 1'b0;
    rsp_valid    = 1'b0;
    rsp          = 'x;
    snp_valid    = 1'b0;
    snp          = 'x;
    srsp_ready   = 1'b1;
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'bx;
    paddr        = 'x;
    pwdata       = 'x;
    pstrb        = 'x;
  endtask

  // The TLB answers a request in the next cycle and nothing otherwise
  always @(posedge clk) begin
    for (int port = 0; port < NUM_LD_PORTS; port++) begin
      if (tlb_req_valid[port] === 1'b1) begin
        tlb_resp[port].hit   <= 1'b1;
        tlb_resp[port].fault <= 1'b0;
        tlb_resp[port].ppn   <= TLB_PPN;
      end else begin
        tlb_resp[port] <= 'x;
      end
    end
  end

  // Output checks, half a cycle after each rising edge
  always @(negedge clk) begin
    if (in_reset) begin
      for (int port = 0; port < NUM_LD_PORTS; port++) begin
        expect_low($sformatf("ld_req_ready_o[%0d]", port), ld_req_ready[port]);
        expect_low($sformatf("ld_resp_valid_o[%0d]", port), ld_resp_valid[port]);
        expect_low($sformatf("tlb_req_valid_o[%0d]", port), tlb_req_valid[port]);
      end
      for (int port = 0; port < NUM_ST_PORTS; port++) begin
        expect_low($sformatf("st_req_ready_o[%0d]", port), st_req_ready[port]);
        expect_low($sformatf("st_resp_valid_o[%0d]", port), st_resp_valid[port]);
      end
      expect_low("rel_valid_o", rel_valid);
      expect_low("req_valid_o", req_valid);
      expect_low("rsp_ready_o", rsp_ready);
      expect_low("snp_ready_o", snp_ready);
      expect_low("snp_credit_o", snp_credit);
      expect_low("srsp_valid_o", srsp_valid);
      expect_low("irq_o", irq);
    end
    if (after_reset) check_outputs();
  end

  function automatic void check_outputs();
    for (int port = 0; port < NUM_LD_PORTS; port++) begin
      expect_known($sformatf("ld_req_ready_o[%0d]", port), $isunknown(ld_req_ready[port]));
      expect_known($sformatf("ld_resp_valid_o[%0d]", port), $isunknown(ld_resp_valid[port]));
      expect_known($sformatf("tlb_req_valid_o[%0d]", port), $isunknown(tlb_req_valid[port]));
      if (ld_resp_valid[port] === 1'b1) begin
        expect_known($sformatf("ld_resp_o[%0d].tag", port), $isunknown(ld_resp[port].tag));
        expect_known($sformatf("ld_resp_o[%0d].status", port), $isunknown(ld_resp[port].status));
        if (ld_resp[port].status === STATUS_DONE) begin
          expect_known($sformatf("ld_resp_o[%0d].data", port), $isunknown(ld_resp[port].data));
        end
      end
      if (tlb_req_valid[port] === 1'b1) begin
        expect_known($sformatf("tlb_req_o[%0d].vpn", port), $isunknown(tlb_req[port].vpn));
      end
    end
    for (int port = 0; port < NUM_ST_PORTS; port++) begin
      expect_known($sformatf("st_req_ready_o[%0d]", port), $isunknown(st_req_ready[port]));
      expect_known($sformatf("st_resp_valid_o[%0d]", port), $isunknown(st_resp_valid[port]));
      if (st_resp_valid[port] === 1'b1) begin
        expect_known($sformatf("st_resp_o[%0d].tag", port), $isunknown(st_resp[port].tag));
        expect_known($sformatf("st_resp_o[%0d].status", port), $isunknown(st_resp[port].status));
      end
    end

    expect_known("rel_valid_o", $isunknown(rel_valid));
    if (rel_valid === 1'b1) expect_known("rel_line_o", $isunknown(rel_line));

    // Each part of a request flit has its own valid
    expect_known("req_valid_o", $isunknown(req_valid));
    if (req_valid === 1'b1) begin
      expect_known("req_o.hdr_valid", $isunknown(req.hdr_valid));
      expect_known("req_o.ack_valid", $isunknown(req.ack_valid));
      expect_known("req_o.wb_valid", $isunknown(req.wb_valid));
      if (req.hdr_valid === 1'b1) begin
        expect_known("req_o.hdr_id", $isunknown(req.hdr_id));
        expect_known("req_o.hdr_op", $isunknown(req.hdr_op));
        expect_known("req_o.hdr_line", $isunknown(req.hdr_line));
      end
      if (req.ack_valid === 1'b1) expect_known("req_o.ack_id", $isunknown(req.ack_id));
      if (req.wb_valid === 1'b1) begin
        expect_known("req_o.wb_id", $isunknown(req.wb_id));
        expect_known("req_o.wb_beat", $isunknown(req.wb_beat));
        expect_known("req_o.wb_data", $isunknown(req.wb_data));
        expect_known("req_o.wb_poison", $isunknown(req.wb_poison));
      end
    end

    expect_known("rsp_ready_o", $isunknown(rsp_ready));
    expect_known("snp_ready_o", $isunknown(snp_ready));
    expect_known("snp_credit_o", $isunknown(snp_credit));

    expect_known("srsp_valid_o", $isunknown(srsp_valid));
    if (srsp_valid === 1'b1) begin
      expect_known("srsp_o.sid", $isunknown(srsp.sid));
      expect_known("srsp_o.shared", $isunknown(srsp.shared));
      expect_known("srsp_o.has_data", $isunknown(srsp.has_data));
      expect_known("srsp_o.beat", $isunknown(srsp.beat));
      if (srsp.has_data === 1'b1) begin
        expect_known("srsp_o.data", $isunknown(srsp.data));
        expect_known("srsp_o.poison", $isunknown(srsp.poison));
      end
    end

    expect_known("pready_o", $isunknown(pready));
    expect_known("pslverr_o", $isunknown(pslverr));
    expect_known("irq_o", $isunknown(irq));
  endfunction

  // Request headers leaving the cache, sampled half a cycle before the edge
  // that takes them
  always @(negedge clk) begin
    if (after_reset && req_valid === 1'b1 && req_ready === 1'b1 && req.hdr_valid === 1'b1) begin
      headers_seen++;
    end
    if (after_reset && snp_credit === 1'b1) snoop_credits++;
    if (snoop_sent && srsp_valid === 1'b1 && srsp_ready === 1'b1) begin
      checks++;
      if (snoop_answered) fail("the snoop was answered twice");
      else if (srsp.sid !== SNOOP_ID || srsp.has_data !== 1'b0 || srsp.shared !== 1'b0) begin
        fail($sformatf(
             "snoop of an absent line answered sid %0d, has_data %b, shared %b",
             srsp.sid,
             srsp.has_data,
             srsp.shared
             ));
      end
      snoop_answered = 1'b1;
    end
  end

  task automatic apb_read_id();
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = REG_ID;
    pstrb   = '0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    checks++;
    if (pready !== 1'b1) fail("APB read of ID not completed in its access phase");
    else if (prdata !== ID_VALUE) fail($sformatf("ID reads %h, not %h", prdata, ID_VALUE));
    else if (pslverr !== 1'b0) fail("APB read of ID answered with an error");
    id_read = 1'b1;
    @(posedge clk);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'bx;
    paddr   = 'x;
  endtask

  initial begin
    if (!$value$plusargs("CHECK_CYCLES=%d", check_cycles)) check_cycles = 64;
    idle_inputs();
    tlb_resp = 'x;

    // The netlist starts unknown, and the clock runs before reset
    rst_n = 1'b1;
    repeat (PRE_RESET_CYCLES) @(negedge clk);
    rst_n = 1'b0;
    #1 in_reset = 1'b1;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;

    // A load and a store presented in the first cycle after reset, and the
    // header credits the home node hands out
    fork
      begin
        @(posedge clk);
        after_reset = 1'b1;
      end
      begin
        ld_req_valid[0] = 1'b1;
        ld_req[0].tag   = 8'h5A;
        ld_req[0].vaddr = 48'h0000_7654_3040;
        ld_req[0].size  = SIZE_D;
        ld_req[0].sign  = 1'b0;
        ld_req[0].pc    = 16'h1234;
        forever begin
          #1;
          if (ld_req_ready[0] === 1'b1) break;
          @(negedge clk);
        end
        @(posedge clk);
        load_taken = 1'b1;
        #1 ld_req_valid[0] = 1'b0;
        ld_req[0] = 'x;
      end
      begin
        st_req_valid[0]   = 1'b1;
        st_req[0].tag     = 8'hA5;
        st_req[0].op      = ST_OP_STORE;
        st_req[0].amo     = AMO_SWAP;
        st_req[0].paddr   = 48'h0000_8765_4080;
        st_req[0].data    = 64'h0123_4567_89AB_CDEF;
        st_req[0].mask    = 8'hFF;
        st_req[0].restart = 1'b0;
        forever begin
          #1;
          if (st_req_ready[0] === 1'b1) break;
          @(negedge clk);
        end
        @(posedge clk);
        store_taken = 1'b1;
        #1 st_req_valid[0] = 1'b0;
        st_req[0] = 'x;
      end
      begin
        repeat (INITIAL_CREDITS) begin
          req_credit = 1'b1;
          @(negedge clk);
        end
        req_credit = 1'b0;
      end
      begin
        repeat (4) @(negedge clk);
        apb_read_id();
      end
      begin
        // A snoop of a line the cache never held, once a credit has come
        wait (snoop_credits > 0);
        @(negedge clk);
        snp_valid = 1'b1;
        snp.sid   = SNOOP_ID;
        snp.op    = SNP_UNIQUE;
        snp.line  = 42'h3_0000_0123;
        forever begin
          #1;
          if (snp_ready === 1'b1) break;
          @(negedge clk);
        end
        @(posedge clk);
        snoop_sent = 1'b1;
        #1 snp_valid = 1'b0;
        snp = 'x;
      end
    join_none

    repeat (check_cycles) begin
      @(posedge clk);
      cycle++;
    end
    @(negedge clk);

    // The accesses must have gone somewhere for the run to count
    checks++;
    if (!load_taken || !store_taken) fail("the load or the store was never accepted");
    checks++;
    if (headers_seen == 0) fail("no request header left the cache after the two misses");
    checks++;
    if (!id_read) fail("the APB read of ID did not finish");
    checks++;
    if (!snoop_answered) fail("the snoop was never answered");

    $display(
        "GATE RESET %s: %0d cycles checked after reset, %0d checks, %0d errors, %0d headers sent",
        errors == 0 ? "PASS" : "FAIL", check_cycles, checks, errors, headers_seen);
    if (errors != 0) $error("netlist outputs unknown or wrong after reset");
    $finish;
  end

endmodule
