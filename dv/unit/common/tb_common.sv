// FIFO, round-robin arbiter and RAM wrappers against queue, pointer and array models
module tb_common #(
    parameter int unsigned NUM_CYCLES = 20000
);

  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned WIDTH = 16;
  localparam int unsigned NUM_FIFOS = 4;
  localparam int unsigned DEPTHS[NUM_FIFOS] = '{1, 3, 4, 16};
  localparam int unsigned ARB_N = 5;

  // One RAM on a single macro of its own depth, one small enough for flops
  localparam int unsigned NUM_RAMS = 2;
  localparam int unsigned RAM_W = 72;
  localparam int unsigned RAM_DEPTHS[NUM_RAMS] = '{256, 24};
  localparam int unsigned RAM_WIDTHS[NUM_RAMS] = '{64, 72};

  logic clk;
  logic rst_n;

  int unsigned errors;
  int unsigned pops;
  int unsigned grants;
  int unsigned ram_reads;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("%s", what);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // FIFOs
  // ---------------------------------------------------------------------------

  logic        [NUM_FIFOS-1:0]            push_valid;
  logic        [NUM_FIFOS-1:0]            push_ready;
  logic        [NUM_FIFOS-1:0][WIDTH-1:0] push_data;
  logic        [NUM_FIFOS-1:0]            pop_valid;
  logic        [NUM_FIFOS-1:0]            pop_ready;
  logic        [NUM_FIFOS-1:0][WIDTH-1:0] pop_data;
  int unsigned                            count      [NUM_FIFOS];
  logic        [    WIDTH-1:0]            queue      [NUM_FIFOS] [$];

  for (genvar fifo = 0; fifo < NUM_FIFOS; fifo++) begin : g_fifo
    localparam int unsigned COUNT_W = $clog2(DEPTHS[fifo] + 1);
    logic [COUNT_W-1:0] fifo_count;

    mdl_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTHS[fifo])
    ) u_fifo (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .push_valid_i(push_valid[fifo]),
        .push_ready_o(push_ready[fifo]),
        .push_data_i (push_data[fifo]),
        .pop_valid_o (pop_valid[fifo]),
        .pop_ready_i (pop_ready[fifo]),
        .pop_data_o  (pop_data[fifo]),
        .count_o     (fifo_count)
    );

    assign count[fifo] = int'(fifo_count);
  end

  task automatic check_fifos();
    for (int fifo = 0; fifo < NUM_FIFOS; fifo++) begin
      int unsigned size;
      size = queue[fifo].size();
      if (count[fifo] != size || push_ready[fifo] !== (size < DEPTHS[fifo]) ||
          pop_valid[fifo] !== (size > 0)) begin
        fail($sformatf(
             "fifo %0d: count %0d ready %b valid %b, model holds %0d",
             fifo,
             count[fifo],
             push_ready[fifo],
             pop_valid[fifo],
             size
             ));
      end else if (size > 0 && pop_data[fifo] !== queue[fifo][0]) begin
        fail($sformatf("fifo %0d: head %h, expected %h", fifo, pop_data[fifo], queue[fifo][0]));
      end
    end
  endtask

  task automatic update_fifos();
    for (int fifo = 0; fifo < NUM_FIFOS; fifo++) begin
      logic popped;
      popped = pop_valid[fifo] && pop_ready[fifo];
      if (popped) begin
        void'(queue[fifo].pop_front());
        pops++;
      end
      if (push_valid[fifo] && push_ready[fifo]) begin
        queue[fifo].push_back(push_data[fifo]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Arbiter
  // ---------------------------------------------------------------------------

  logic        [ARB_N-1:0] req;
  logic                    take;
  logic        [ARB_N-1:0] gnt;
  int unsigned             last_taken;

  mdl_arb_rr #(
      .N(ARB_N)
  ) u_arb (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (req),
      .take_i(take),
      .gnt_o (gnt)
  );

  // The first requester after the last one taken, counting round from it
  function automatic logic [ARB_N-1:0] expected_grant();
    for (int step = 1; step <= ARB_N; step++) begin
      int unsigned candidate;
      candidate = (last_taken + step) % ARB_N;
      if (req[candidate]) begin
        return ARB_N'(1) << candidate;
      end
    end
    return '0;
  endfunction

  task automatic check_arbiter();
    if (gnt !== expected_grant()) begin
      fail($sformatf(
           "arbiter: req %b gnt %b, expected %b (last taken %0d)",
           req,
           gnt,
           expected_grant(),
           last_taken
           ));
    end
  endtask

  task automatic update_arbiter();
    if (take && req != '0) begin
      for (int index = 0; index < ARB_N; index++) begin
        if (gnt[index]) begin
          last_taken = index;
        end
      end
      grants++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // RAM wrappers
  // ---------------------------------------------------------------------------

  logic        [NUM_RAMS-1:0]            ram_en;
  logic        [NUM_RAMS-1:0]            ram_we;
  logic        [NUM_RAMS-1:0][     15:0] ram_addr;
  logic        [NUM_RAMS-1:0][RAM_W-1:0] ram_wdata;
  logic        [NUM_RAMS-1:0][RAM_W-1:0] ram_rdata;
  logic        [   RAM_W-1:0]            ram_model   [NUM_RAMS] [int unsigned];
  logic        [   RAM_W-1:0]            ram_expected[NUM_RAMS];
  logic        [NUM_RAMS-1:0]            ram_known;

  for (genvar ram = 0; ram < NUM_RAMS; ram++) begin : g_ram
    localparam int unsigned ADDR_W = $clog2(RAM_DEPTHS[ram]);
    logic [RAM_WIDTHS[ram]-1:0] rdata;

    mdl_ram_1p #(
        .DEPTH(RAM_DEPTHS[ram]),
        .WIDTH(RAM_WIDTHS[ram])
    ) u_ram (
        .clk_i  (clk),
        .en_i   (ram_en[ram]),
        .we_i   (ram_we[ram]),
        .addr_i (ram_addr[ram][ADDR_W-1:0]),
        .wdata_i(ram_wdata[ram][RAM_WIDTHS[ram]-1:0]),
        .rdata_o(rdata)
    );

    assign ram_rdata[ram] = RAM_W'(rdata);
  end

  // Read data stay from one read to the next, and rows never written are not compared
  task automatic check_rams();
    for (int ram = 0; ram < NUM_RAMS; ram++) begin
      if (ram_known[ram] && ram_rdata[ram] !== ram_expected[ram]) begin
        fail($sformatf("ram %0d: read %h, expected %h", ram, ram_rdata[ram], ram_expected[ram]));
      end
    end
  endtask

  task automatic update_rams();
    for (int ram = 0; ram < NUM_RAMS; ram++) begin
      int unsigned row;
      row = int'(ram_addr[ram]);
      if (ram_en[ram] && ram_we[ram]) begin
        ram_model[ram][row] = ram_wdata[ram] & ((RAM_W'(1) << RAM_WIDTHS[ram]) - 1'b1);
      end else if (ram_en[ram]) begin
        ram_known[ram] = ram_model[ram].exists(row);
        if (ram_known[ram]) begin
          ram_expected[ram] = ram_model[ram][row];
          ram_reads++;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic model_reset();
    for (int fifo = 0; fifo < NUM_FIFOS; fifo++) begin
      queue[fifo].delete();
    end
    last_taken = ARB_N - 1;
  endtask

  task automatic drive();
    int unsigned push_bias;
    push_bias = $urandom_range(1, 3);
    for (int fifo = 0; fifo < NUM_FIFOS; fifo++) begin
      push_valid[fifo] = $urandom_range(3) < push_bias;
      push_data[fifo]  = WIDTH'($urandom());
      pop_ready[fifo]  = $urandom_range(3) >= push_bias;
    end
    req  = ARB_N'($urandom());
    take = $urandom_range(3) != 0;
    for (int ram = 0; ram < NUM_RAMS; ram++) begin
      ram_en[ram]    = $urandom_range(3) != 0;
      ram_we[ram]    = $urandom_range(1) == 0;
      ram_addr[ram]  = 16'($urandom_range(RAM_DEPTHS[ram] - 1));
      ram_wdata[ram] = {$urandom(), $urandom(), $urandom()};
    end
  endtask

  initial begin
    errors     = 0;
    pops       = 0;
    grants     = 0;
    ram_reads  = 0;
    ram_en     = '0;
    ram_known  = '0;
    rst_n      = 1'b0;
    push_valid = '0;
    push_data  = '0;
    pop_ready  = '0;
    req        = '0;
    take       = 1'b0;
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < NUM_CYCLES; cycle++) begin
      @(negedge clk);
      drive();
      #1;
      check_fifos();
      check_arbiter();
      check_rams();
      @(posedge clk);
      update_fifos();
      update_arbiter();
      update_rams();

      if (cycle == NUM_CYCLES / 2) begin
        @(negedge clk);
        rst_n      = 1'b0;
        push_valid = '0;
        pop_ready  = '0;
        take       = 1'b0;
        ram_en     = '0;
        model_reset();
        @(negedge clk);
        rst_n = 1'b1;
      end
    end

    if (pops == 0 || grants == 0 || ram_reads == 0) begin
      fail("no traffic");
    end
    if (errors == 0) begin
      $display("tb_common: %0d pops, %0d grants and %0d RAM reads checked", pops, grants, ram_reads);
      $display("1 passed, 0 failed");
    end else begin
      $display("tb_common: %0d failures", errors);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
