// Error records, per-class counters and interrupt causes.
// Every counted event bumps its class counter and raises its cause. At most one
// record a cycle enters the record queue, the lowest candidate index first. A
// record that finds the queue full, or loses to another candidate, is dropped
// and sets the overflow flag, which the next pop clears.
module mdl_ras_records
  import mdl_pkg::*;
  import mdl_ras_pkg::*;
#(
    parameter  int unsigned NUM_CANDIDATES = 18,
    localparam int unsigned LEVEL_W        = $clog2(RECORD_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        [NUM_CANDIDATES-1:0] cand_valid_i,
    input ras_record_t [NUM_CANDIDATES-1:0] cand_i,

    input logic [NUM_CLASSES-1:0][CNT_INC_W-1:0] count_inc_i,
    input logic [NUM_CLASSES-1:0][CNT_INC_W-1:0] word_inc_i,
    input logic                                  count_clear_i,

    // Head of the record queue
    output logic                      head_valid_o,
    output ras_record_t               head_o,
    input  logic                      pop_i,
    output logic                      overflow_o,
    output logic        [LEVEL_W-1:0] level_o,

    output logic [NUM_CLASSES-1:0][APB_DATA_W-1:0] counter_o,
    output logic [  RAS_IRQ_W-1:0]                 cause_o
);

  `include "mdl_assert.svh"

  // ---------------------------------------------------------------------------
  // Record queue
  // ---------------------------------------------------------------------------

  logic        push_valid;
  logic        push_ready;
  ras_record_t push_record;
  logic        dropped;
  logic        overflow_q;

  always_comb begin
    push_valid  = 1'b0;
    push_record = '0;
    dropped     = 1'b0;
    for (int index = 0; index < NUM_CANDIDATES; index++) begin
      if (cand_valid_i[index]) begin
        if (push_valid) begin
          dropped = 1'b1;
        end else begin
          push_valid  = 1'b1;
          push_record = cand_i[index];
        end
      end
    end
    dropped = dropped || (push_valid && !push_ready);
  end

  mdl_fifo #(
      .WIDTH($bits(ras_record_t)),
      .DEPTH(RECORD_DEPTH)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_record),
      .pop_valid_o (head_valid_o),
      .pop_ready_i (pop_i),
      .pop_data_o  (head_o),
      .count_o     (level_o)
  );

  // A drop in the cycle of a pop still shows on the next record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
    end else begin
      overflow_q <= dropped || (overflow_q && !pop_i);
    end
  end

  assign overflow_o = overflow_q;

  // ---------------------------------------------------------------------------
  // Counters and causes
  // ---------------------------------------------------------------------------

  // Increments and the clear act a cycle after their events, which keeps the
  // candidate count and the APB decode off the counters' adders. An increment
  // from the cycle of a clear is dropped with it, and the counters read 0 while
  // the clear is on its way.
  logic [NUM_CLASSES-1:0][APB_DATA_W-1:0] counter_q;
  logic [NUM_CLASSES-1:0][ CNT_INC_W-1:0] count_inc_q;
  logic [NUM_CLASSES-1:0][ CNT_INC_W-1:0] word_inc_q;
  logic                                   count_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_inc_q   <= '0;
      word_inc_q    <= '0;
      count_clear_q <= 1'b0;
    end else begin
      count_inc_q   <= count_inc_i;
      word_inc_q    <= word_inc_i;
      count_clear_q <= count_clear_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (count_clear_q) begin
          counter_q[cls] <= '0;
        end else begin
          counter_q[cls] <= counter_q[cls] + APB_DATA_W'(count_inc_q[cls]) +
              APB_DATA_W'(word_inc_q[cls]);
        end
      end
    end
  end

  assign counter_o = count_clear_q ? '0 : counter_q;

  always_comb begin
    cause_o = '0;
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      if ((count_inc_i[cls] != '0) || (word_inc_i[cls] != '0)) begin
        cause_o[cause_of(err_class_e'(cls))] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  `MDL_ASSERT(pop_of_record, pop_i |-> head_valid_o)
  for (genvar index = 0; index < NUM_CANDIDATES; index++) begin : g_cand_check
    `MDL_ASSERT(record_is_counted,
                cand_valid_i[index] |->
                (count_inc_i[cand_i[index].cls] != '0) || (word_inc_i[cand_i[index].cls] != '0))
  end
`endif

endmodule
