// Register block against a register model kept in the testbench
module tb_csr #(
    parameter int unsigned MSHR_ENTRIES = 16,
    parameter int unsigned NUM_RANDOM   = 4000
);

  import mdl_pkg::*;

  localparam time CLK_PERIOD = 10ns;

  // Register map as the specification gives it
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_MODE = 12'h004;
  localparam logic [11:0] ADDR_WATERMARK = 12'h008;
  localparam logic [11:0] ADDR_PF_CTRL = 12'h00C;
  localparam logic [11:0] ADDR_LR_HOLDOFF = 12'h010;
  localparam logic [11:0] ADDR_WD_LIMIT = 12'h014;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h018;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h01C;
  localparam logic [11:0] ADDR_INJ_CTRL = 12'h020;
  localparam logic [11:0] ADDR_CNT_CLEAR = 12'h024;
  localparam logic [11:0] ADDR_CNT_BASE = 12'h100;
  localparam int unsigned COUNTERS = 19;
  localparam logic [31:0] ID_VALUE = 32'h4D4C_3144;

  logic                         clk;
  logic                         rst_n;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic      [  APB_ADDR_W-1:0] paddr;
  logic      [  APB_DATA_W-1:0] pwdata;
  logic      [APB_DATA_W/8-1:0] pstrb;
  logic      [             2:0] pprot;
  logic                         pready;
  logic      [  APB_DATA_W-1:0] prdata;
  logic                         pslverr;
  logic                         irq;
  cfg_t                         cfg;
  perf_evt_t                    perf;
  inj_t                         inj;
  logic                         inj_done;

  mdl_csr #(
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pprot_i     (pprot),
      .pready_o    (pready),
      .prdata_o    (prdata),
      .pslverr_o   (pslverr),
      .irq_o       (irq),
      .cfg_o       (cfg),
      .perf_i      (perf),
      .inj_o       (inj),
      .inj_done_i  (inj_done),
      // The error unit's window is left unmapped here
      .ras_irq_i   ('0),
      .ras_mapped_i(1'b0),
      .ras_rdata_i ('0)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [1:0]  mode;
    logic [4:0]  watermark;
    logic        pf_enable;
    logic [5:0]  pf_distance;
    logic [1:0]  pf_engine;
    logic [15:0] holdoff;
    logic [15:0] wd_limit;
    logic [6:0]  irq_status;
    logic [6:0]  irq_enable;
    logic        inj_arm;
    logic [1:0]  inj_target;
    logic [2:0]  inj_bank;
    logic        inj_double;
    logic [1:0]  inj_queue;
    logic [31:0] counter[COUNTERS];
  } model_t;

  model_t             model;
  logic               write_pending;
  logic        [11:0] write_addr;
  logic        [31:0] write_data;
  logic        [ 3:0] write_strb;
  int unsigned        errors;
  int unsigned        checks;
  int unsigned        reads;
  int unsigned        slverrs;
  int unsigned        inj_landed;
  int unsigned        clears;

  function automatic logic [4:0] watermark_reset();
    return 5'(int'($floor(0.7 * real'(MSHR_ENTRIES))));
  endfunction

  function automatic void model_reset();
    model.mode        = 2'd3;
    model.watermark   = watermark_reset();
    model.pf_enable   = 1'b1;
    model.pf_distance = 6'd32;
    model.pf_engine   = 2'd0;
    model.holdoff     = 16'd64;
    model.wd_limit    = 16'd1024;
    model.irq_status  = '0;
    model.irq_enable  = '0;
    model.inj_arm     = 1'b0;
    model.inj_target  = '0;
    model.inj_bank    = '0;
    model.inj_double  = 1'b0;
    model.inj_queue   = '0;
    foreach (model.counter[index]) model.counter[index] = '0;
  endfunction

  function automatic logic is_counter(logic [11:0] addr);
    return addr >= ADDR_CNT_BASE && addr < ADDR_CNT_BASE + 4 * COUNTERS && addr[1:0] == 2'b00;
  endfunction

  function automatic logic is_mapped(logic [11:0] addr);
    case (addr)
      ADDR_ID, ADDR_MODE, ADDR_WATERMARK, ADDR_PF_CTRL, ADDR_LR_HOLDOFF, ADDR_WD_LIMIT,
      ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_INJ_CTRL, ADDR_CNT_CLEAR:
      return 1'b1;
      default: return is_counter(addr);
    endcase
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    case (addr)
      ADDR_ID: return ID_VALUE;
      ADDR_MODE: return 32'(model.mode);
      ADDR_WATERMARK: return 32'(model.watermark);
      ADDR_PF_CTRL: return {14'b0, model.pf_engine, 2'b0, model.pf_distance, 7'b0, model.pf_enable};
      ADDR_LR_HOLDOFF: return 32'(model.holdoff);
      ADDR_WD_LIMIT: return 32'(model.wd_limit);
      ADDR_IRQ_STATUS: return 32'(model.irq_status);
      ADDR_IRQ_ENABLE: return 32'(model.irq_enable);
      ADDR_INJ_CTRL:
      return 32'({model.inj_queue, 1'b0, model.inj_double, model.inj_bank, model.inj_target,
                  model.inj_arm});
      default: begin
        if (is_counter(addr)) begin
          return model.counter[(addr-ADDR_CNT_BASE)/4];
        end
        return '0;
      end
    endcase
  endfunction

  function automatic void model_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] mask;
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      mask[lane*8+:8] = {8{strb[lane]}};
    end
    merged = (model_read(addr) & ~mask) | (data & mask);
    case (addr)
      ADDR_MODE: model.mode = merged[1:0];
      ADDR_WATERMARK: begin
        model.watermark = merged[4:0];
        if (merged[4:0] > MSHR_ENTRIES) begin
          model.watermark = 5'(MSHR_ENTRIES);
        end
      end
      ADDR_PF_CTRL: begin
        model.pf_enable   = merged[0];
        model.pf_distance = merged[13:8];
        model.pf_engine   = (merged[17:16] == 2'd3) ? 2'd2 : merged[17:16];
      end
      ADDR_LR_HOLDOFF: model.holdoff = merged[15:0];
      ADDR_WD_LIMIT:   model.wd_limit = merged[15:0];
      ADDR_IRQ_STATUS: model.irq_status &= ~(data[6:0] & mask[6:0]);
      ADDR_IRQ_ENABLE: model.irq_enable = merged[6:0];
      // Without byte 0 the write does nothing, even to the queue field in byte 1
      ADDR_INJ_CTRL: begin
        if (strb[0]) begin
          model.inj_target = merged[2:1];
          model.inj_bank   = merged[5:3];
          model.inj_double = merged[6];
          model.inj_queue  = merged[9:8];
          model.inj_arm    = merged[0];
        end
      end
      ADDR_CNT_CLEAR: begin
        if (strb[0] && data[0]) begin
          foreach (model.counter[index]) model.counter[index] = '0;
          clears++;
        end
      end
      default: ;
    endcase
  endfunction

  // Dropped prefetches are counted by the MSHR file, the prefetch queue and the store lanes
  function automatic logic [3:0] perf_field(perf_evt_t value, int unsigned index);
    case (index)
      0:       return 4'(value.mshr_full);
      1:       return 4'(value.untracked_issue);
      2:       return 4'(value.l2_issue);
      3:       return 4'(value.reclaim);
      4:       return 4'(value.d2p_issue);
      5:       return 4'(value.pf_useful);
      6:       return 4'(value.pf_late);
      7:       return 4'(value.rq_retry);
      8:       return 4'(value.pf_drop) + 4'(value.pf_queue_drop) + 4'(value.rfo_drop);
      9:       return 4'(value.ld_hit);
      10:      return 4'(value.ld_miss);
      11:      return 4'(value.st_hit);
      12:      return 4'(value.st_miss);
      13:      return 4'(value.pf_train_drop);
      14:      return 4'(value.pf_stale);
      15:      return 4'(value.pf_issue);
      16:      return 4'(value.pf_forced);
      17:      return 4'(value.pf_stride_lines);
      default: return 4'(value.pf_delta_lines);
    endcase
  endfunction

  // The model moves on each rising edge with the inputs of the cycle that ends
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      write_pending = 1'b0;
    end else begin
      for (int unsigned index = 0; index < COUNTERS; index++) begin
        model.counter[index] += 32'(perf_field(perf, index));
      end
      if (inj_done) begin
        model.inj_arm = 1'b0;
        inj_landed++;
      end
      if (write_pending) begin
        model_write(write_addr, write_data, write_strb);
        write_pending = 1'b0;
      end
      if (inj_done) begin
        model.irq_status[0] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("%s", what);
    end
  endtask

  // Outputs are compared with the model in the middle of every cycle
  always @(negedge clk) begin
    if (rst_n) begin
      checks++;
      if (cfg.mode !== miss_mode_e'(model.mode) || cfg.watermark !== model.watermark ||
          cfg.pf_enable !== model.pf_enable || cfg.pf_distance !== model.pf_distance ||
          cfg.pf_engine !== pf_engine_e'(model.pf_engine) ||
          cfg.lr_holdoff !== model.holdoff ||
          cfg.wd_limit !== model.wd_limit) begin
        fail($sformatf("cfg %p differs from the model", cfg));
      end
      if (inj.arm !== model.inj_arm || (model.inj_arm && (inj.target !== inj_target_e'(model.inj_target) ||
          inj.bank !== model.inj_bank || inj.double_bit !== model.inj_double ||
          inj.target_queue !== inj_queue_e'(model.inj_queue)))) begin
        fail($sformatf("injection %p differs from the model", inj));
      end
      if (irq !== |(model.irq_status & model.irq_enable)) begin
        fail($sformatf("irq %b, model status %b enable %b", irq, model.irq_status, model.irq_enable
             ));
      end
    end else if ($time > 0 && (pready !== 1'b0 || irq !== 1'b0)) begin
      fail("pready or irq high in reset");
    end
  end

  // ---------------------------------------------------------------------------
  // APB requester
  // ---------------------------------------------------------------------------

  task automatic apb_idle(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      pwdata  = 32'($urandom());
      paddr   = 12'($urandom());
    end
  endtask

  task automatic apb_transfer(logic write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] expected;

    // Setup
    @(negedge clk);
    psel     = 1'b1;
    penable  = 1'b0;
    pwrite   = write;
    paddr    = addr;
    pwdata   = data;
    pstrb    = write ? strb : 4'b0000;
    pprot    = 3'($urandom());
    expected = is_mapped(addr) ? model_read(addr) : '0;

    // Access
    @(negedge clk);
    penable = 1'b1;
    if (pready !== 1'b1) begin
      fail($sformatf("pready low in the access phase at %h", addr));
    end
    if (pslverr !== !is_mapped(addr)) begin
      fail($sformatf("pslverr %b at %h", pslverr, addr));
    end
    if (!write) begin
      reads++;
      if (prdata !== expected) begin
        fail($sformatf("read %h: %h, expected %h", addr, prdata, expected));
      end
    end
    if (!is_mapped(addr)) begin
      slverrs++;
    end
    if (write) begin
      write_pending = 1'b1;
      write_addr    = addr;
      write_data    = data;
      write_strb    = strb;
    end
  endtask

  function automatic logic [11:0] random_addr();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 55) begin
      return 12'(4 * $urandom_range(9));
    end else if (pick < 85) begin
      return ADDR_CNT_BASE + 12'(4 * $urandom_range(COUNTERS - 1));
    end else if (pick < 90) begin
      return ADDR_CNT_BASE + 12'(4 * COUNTERS);
    end else if (pick < 95) begin
      return 12'(4 * $urandom_range(10) + $urandom_range(1, 3));
    end
    return 12'($urandom());
  endfunction

  function automatic logic [31:0] random_data(logic [11:0] addr);
    logic [31:0] data;
    data = $urandom();
    if (addr == ADDR_WATERMARK && $urandom_range(1)) begin
      data = 32'($urandom_range(31));
    end
    if (addr == ADDR_CNT_CLEAR && $urandom_range(3) != 0) begin
      data[0] = 1'b0;
    end
    return data;
  endfunction

  task automatic random_traffic(int unsigned count);
    for (int unsigned index = 0; index < count; index++) begin
      logic [11:0] addr;
      addr = random_addr();
      apb_transfer($urandom_range(1), addr, random_data(addr), 4'($urandom()));
      if ($urandom_range(2) == 0) begin
        apb_idle($urandom_range(1, 3));
      end
    end
  endtask

  task automatic read_all();
    for (int unsigned offset = 0; offset <= 12'h024; offset += 4) begin
      apb_transfer(1'b0, 12'(offset), '0, '0);
    end
    for (int unsigned index = 0; index < COUNTERS; index++) begin
      apb_transfer(1'b0, ADDR_CNT_BASE + 12'(4 * index), '0, '0);
    end
  endtask

  // Events and injection completions
  initial begin
    perf     = '0;
    inj_done = 1'b0;
    forever begin
      @(negedge clk);
      perf     = perf_evt_t'({$urandom(), $urandom()});
      inj_done = inj.arm && $urandom_range(7) == 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    #1;
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  logic [COUNTERS-1:0][31:0] preset;

  initial begin
    errors        = 0;
    checks        = 0;
    reads         = 0;
    slverrs       = 0;
    inj_landed    = 0;
    clears        = 0;
    rst_n         = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    write_pending = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Reset values, first access in the first cycle after reset
    read_all();

    // Directed: saturation, strobes, arming, clearing
    apb_transfer(1'b1, ADDR_WATERMARK, 32'd31, 4'b0001);
    apb_transfer(1'b0, ADDR_WATERMARK, '0, '0);
    apb_transfer(1'b1, ADDR_LR_HOLDOFF, 32'hABCD_1234, 4'b0010);
    apb_transfer(1'b0, ADDR_LR_HOLDOFF, '0, '0);
    apb_transfer(1'b1, ADDR_INJ_CTRL, 32'h0000_006F, 4'b0001);
    apb_transfer(1'b0, ADDR_INJ_CTRL, '0, '0);
    apb_transfer(1'b1, ADDR_INJ_CTRL, 32'h0000_0007, 4'b0001);
    apb_idle(20);
    apb_transfer(1'b1, ADDR_IRQ_ENABLE, 32'h7F, 4'b0001);
    apb_transfer(1'b0, ADDR_IRQ_STATUS, '0, '0);
    apb_transfer(1'b1, ADDR_IRQ_STATUS, 32'h1, 4'b0001);
    apb_transfer(1'b1, ADDR_CNT_CLEAR, 32'h1, 4'b0001);
    read_all();

    // Counters wrap. The counters are preset through the hierarchy, because
    // reaching the top by counting would take 2^31 cycles.
    apb_idle(1);
    for (int unsigned index = 0; index < COUNTERS; index++) begin
      preset[index]        = 32'hFFFF_FFF0 + 32'(index);
      model.counter[index] = 32'hFFFF_FFF0 + 32'(index);
    end
    force u_dut.counter_q = preset;
    #1;
    release u_dut.counter_q;
    apb_idle(10);
    read_all();

    // Random traffic, then reset in the middle of it
    random_traffic(NUM_RANDOM);
    apply_reset(2);
    read_all();
    random_traffic(NUM_RANDOM / 4);
    apb_idle(2);

    if (inj_landed == 0 || clears == 0 || slverrs == 0) begin
      fail($sformatf("coverage: %0d injections, %0d clears, %0d errors", inj_landed, clears, slverrs
           ));
    end
    if (errors == 0) begin
      $display("tb_csr: %0d reads and %0d cycle checks passed (MSHR_ENTRIES %0d)", reads, checks,
               MSHR_ENTRIES);
      $display("1 passed, 0 failed");
    end else begin
      $display("tb_csr: %0d failures", errors);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
