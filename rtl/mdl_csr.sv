// APB4 register block of the cache: configuration, interrupt, error injection
// and the event counters. Transfers complete with no wait state. The read data
// and the error response are decoded in the setup phase and registered, so the
// APB outputs come straight from flops in the access phase. The error unit
// decodes its own window, whose read data and decode we merge here.
module mdl_csr
  import mdl_pkg::*;
  import mdl_ras_pkg::RAS_IRQ_W;
#(
    parameter int unsigned MSHR_ENTRIES = MSHR_ENTRIES_DEF
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         psel_i,
    input  logic                         penable_i,
    input  logic                         pwrite_i,
    input  logic      [  APB_ADDR_W-1:0] paddr_i,
    input  logic      [  APB_DATA_W-1:0] pwdata_i,
    input  logic      [APB_DATA_W/8-1:0] pstrb_i,
    input  logic      [             2:0] pprot_i,
    output logic                         pready_o,
    output logic      [  APB_DATA_W-1:0] prdata_o,
    output logic                         pslverr_o,
    output logic                         irq_o,
    output cfg_t                         cfg_o,
    input  perf_evt_t                    perf_i,
    output inj_t                         inj_o,
    input  logic                         inj_done_i,

    // Error unit
    input logic [ RAS_IRQ_W-1:0] ras_irq_i,
    input logic                  ras_mapped_i,
    input logic [APB_DATA_W-1:0] ras_rdata_i
);

  `include "mdl_assert.svh"

  typedef logic [APB_DATA_W-1:0] data_t;
  typedef logic [APB_DATA_W-1:0] counter_t;

  // Field widths and reset values
  localparam int unsigned WATERMARK_W = $bits(cfg_o.watermark);
  localparam int unsigned HOLDOFF_W = $bits(cfg_o.lr_holdoff);
  localparam int unsigned WD_LIMIT_W = $bits(cfg_o.wd_limit);
  localparam int unsigned DISTANCE_W = $bits(cfg_o.pf_distance);
  localparam int unsigned IRQ_W = 7;
  localparam int unsigned CNT_INC_W = 4;
  localparam int unsigned CNT_IDX_W = $clog2(NUM_COUNTERS);

  localparam logic [WATERMARK_W-1:0] WATERMARK_MAX = WATERMARK_W'(MSHR_ENTRIES);
  localparam logic [WATERMARK_W-1:0] WATERMARK_RESET = WATERMARK_W'((MSHR_ENTRIES * 7) / 10);
  localparam logic [HOLDOFF_W-1:0] HOLDOFF_RESET = HOLDOFF_W'(64);
  localparam logic [WD_LIMIT_W-1:0] WD_LIMIT_RESET = WD_LIMIT_W'(1024);
  localparam logic [DISTANCE_W-1:0] DISTANCE_RESET = DISTANCE_W'(32);
  localparam logic [APB_ADDR_W-1:0] CNT_END = REG_CNT_BASE + APB_ADDR_W'(4 * NUM_COUNTERS);

  // PF_CTRL fields
  localparam int unsigned PF_DISTANCE_LSB = 8;
  localparam int unsigned PF_ENGINE_LSB = 16;
  localparam int unsigned ENGINE_W = $bits(pf_engine_e);

  // INJ_CTRL fields
  localparam int unsigned INJ_ARM_BIT = 0;
  localparam int unsigned INJ_TARGET_LSB = 1;
  localparam int unsigned INJ_BANK_LSB = 3;
  localparam int unsigned INJ_DOUBLE_BIT = 6;
  localparam int unsigned INJ_QUEUE_LSB = 8;

  // IRQ_STATUS causes. Bits 1 to 6 are the error unit's.
  localparam int unsigned IRQ_INJ_DONE = 0;
  localparam int unsigned IRQ_RAS_LSB = 1;

  // ---------------------------------------------------------------------------
  // APB phases
  // ---------------------------------------------------------------------------

  logic  setup;
  logic  access_write;
  data_t write_mask;

  assign setup        = psel_i && !penable_i;
  assign access_write = psel_i && penable_i && pwrite_i;

  for (genvar lane = 0; lane < APB_DATA_W / 8; lane++) begin : g_write_mask
    assign write_mask[lane*8+:8] = {8{pstrb_i[lane]}};
  end

  function automatic data_t merge(data_t old_value, data_t new_value, data_t mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  function automatic data_t inj_to_data(inj_t inj);
    data_t value;
    value                                    = '0;
    value[INJ_ARM_BIT]                       = inj.arm;
    value[INJ_DOUBLE_BIT]                    = inj.double_bit;
    value[INJ_TARGET_LSB+:$bits(inj.target)] = inj.target;
    value[INJ_BANK_LSB+:BANK_W]              = inj.bank;
    value[INJ_QUEUE_LSB+:$bits(inj.target_queue)]   = inj.target_queue;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  logic                 sel_mode;
  logic                 sel_watermark;
  logic                 sel_pf_ctrl;
  logic                 sel_holdoff;
  logic                 sel_wd_limit;
  logic                 sel_irq_status;
  logic                 sel_irq_enable;
  logic                 sel_inj_ctrl;
  logic                 sel_cnt_clear;
  logic                 sel_counter;
  logic                 own_mapped;
  logic                 mapped;
  logic [CNT_IDX_W-1:0] cnt_index;

  assign cnt_index = CNT_IDX_W'((paddr_i - REG_CNT_BASE) >> 2);

  assign sel_mode = (paddr_i == REG_MODE);
  assign sel_watermark = (paddr_i == REG_WATERMARK);
  assign sel_pf_ctrl = (paddr_i == REG_PF_CTRL);
  assign sel_holdoff = (paddr_i == REG_LR_HOLDOFF);
  assign sel_wd_limit = (paddr_i == REG_WD_LIMIT);
  assign sel_irq_status = (paddr_i == REG_IRQ_STATUS);
  assign sel_irq_enable = (paddr_i == REG_IRQ_ENABLE);
  assign sel_inj_ctrl = (paddr_i == REG_INJ_CTRL);
  assign sel_cnt_clear = (paddr_i == REG_CNT_CLEAR);
  assign sel_counter = (paddr_i >= REG_CNT_BASE) && (paddr_i < CNT_END) && (paddr_i[1:0] == 2'b00);

  assign own_mapped = (paddr_i == REG_ID) || sel_mode || sel_watermark || sel_pf_ctrl ||
      sel_holdoff || sel_wd_limit || sel_irq_status || sel_irq_enable || sel_inj_ctrl ||
      sel_cnt_clear || sel_counter;
  assign mapped = own_mapped || ras_mapped_i;

  // ---------------------------------------------------------------------------
  // Register values
  // ---------------------------------------------------------------------------

  miss_mode_e                                   mode_q;
  logic       [ WATERMARK_W-1:0]                watermark_q;
  logic       [ WATERMARK_W-1:0]                watermark_d;
  logic                                         pf_enable_q;
  logic       [  DISTANCE_W-1:0]                pf_distance_q;
  pf_engine_e                                   pf_engine_q;
  pf_engine_e                                   pf_engine_d;
  logic       [   HOLDOFF_W-1:0]                holdoff_q;
  logic       [  WD_LIMIT_W-1:0]                wd_limit_q;
  logic       [       IRQ_W-1:0]                irq_status_q;
  logic       [       IRQ_W-1:0]                irq_status_d;
  logic       [       IRQ_W-1:0]                irq_set;
  logic       [       IRQ_W-1:0]                irq_enable_q;
  inj_t                                         inj_q;
  inj_t                                         inj_d;
  logic       [NUM_COUNTERS-1:0][CNT_INC_W-1:0] cnt_inc;
  counter_t   [NUM_COUNTERS-1:0]                counter_q;
  logic                                         cnt_clear;
  data_t                                        read_data;
  counter_t                                     counter_read;
  data_t                                        written;
  logic       [       IRQ_W-1:0]                irq_clear;
  data_t                                        prdata_q;
  logic                                         pslverr_q;
  logic                                         pready_q;

  // A write merges its enabled bytes into the value that a read would return,
  // and each register takes its field from the result.
  assign written   = merge(read_data, pwdata_i, write_mask);
  assign irq_clear = IRQ_W'(pwdata_i & write_mask);

  // Counter pick by compare, since NUM_COUNTERS is not a power of two
  always_comb begin
    counter_read = '0;
    for (int index = 0; index < NUM_COUNTERS; index++) begin
      if (cnt_index == CNT_IDX_W'(index)) begin
        counter_read = counter_q[index];
      end
    end
  end

  always_comb begin
    read_data = '0;
    case (1'b1)
      (paddr_i == REG_ID): read_data = BLOCK_ID;
      sel_mode:            read_data = data_t'(mode_q);
      sel_watermark:       read_data = data_t'(watermark_q);
      sel_pf_ctrl:         read_data = data_t'({pf_engine_q, 2'b0, pf_distance_q, 7'b0, pf_enable_q});
      sel_holdoff:         read_data = data_t'(holdoff_q);
      sel_wd_limit:        read_data = data_t'(wd_limit_q);
      sel_irq_status:      read_data = data_t'(irq_status_q);
      sel_irq_enable:      read_data = data_t'(irq_enable_q);
      sel_inj_ctrl:        read_data = inj_to_data(inj_q);
      sel_counter:         read_data = counter_read;
      default:             read_data = ras_rdata_i;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------

  // Written values above the number of MSHR entries are stored as that number
  always_comb begin
    watermark_d = written[WATERMARK_W-1:0];
    if (watermark_d > WATERMARK_MAX) begin
      watermark_d = WATERMARK_MAX;
    end
  end

  // A written engine of 3 is stored as both
  always_comb begin
    if (written[PF_ENGINE_LSB+:ENGINE_W] == '1) begin
      pf_engine_d = PF_ENGINE_BOTH;
    end else begin
      pf_engine_d = pf_engine_e'(written[PF_ENGINE_LSB+:ENGINE_W]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q        <= MODE_RECLAIM;
      watermark_q   <= WATERMARK_RESET;
      pf_enable_q   <= 1'b1;
      pf_distance_q <= DISTANCE_RESET;
      pf_engine_q   <= PF_ENGINE_STRIDE;
      holdoff_q     <= HOLDOFF_RESET;
      wd_limit_q    <= WD_LIMIT_RESET;
      irq_enable_q  <= '0;
    end else if (access_write) begin
      if (sel_mode) begin
        mode_q <= miss_mode_e'(written[$bits(mode_q)-1:0]);
      end
      if (sel_watermark) begin
        watermark_q <= watermark_d;
      end
      if (sel_pf_ctrl) begin
        pf_enable_q   <= written[0];
        pf_distance_q <= written[PF_DISTANCE_LSB+:DISTANCE_W];
        pf_engine_q   <= pf_engine_d;
      end
      if (sel_holdoff) begin
        holdoff_q <= written[HOLDOFF_W-1:0];
      end
      if (sel_wd_limit) begin
        wd_limit_q <= written[WD_LIMIT_W-1:0];
      end
      if (sel_irq_enable) begin
        irq_enable_q <= written[IRQ_W-1:0];
      end
    end
  end

  assign cfg_o.mode        = mode_q;
  assign cfg_o.watermark   = watermark_q;
  assign cfg_o.pf_enable   = pf_enable_q;
  assign cfg_o.pf_distance = pf_distance_q;
  assign cfg_o.pf_engine   = pf_engine_q;
  assign cfg_o.lr_holdoff  = holdoff_q;
  assign cfg_o.wd_limit    = wd_limit_q;

  // Interrupt causes, a cause that coincides with its clear stays set
  always_comb begin
    irq_set                         = '0;
    irq_set[IRQ_INJ_DONE]           = inj_done_i;
    irq_set[IRQ_RAS_LSB+:RAS_IRQ_W] = ras_irq_i;
    irq_status_d                    = irq_status_q;
    if (access_write && sel_irq_status) begin
      irq_status_d = irq_status_d & ~irq_clear;
    end
    irq_status_d = irq_status_d | irq_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= irq_status_d;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // ---------------------------------------------------------------------------
  // Error injection
  // ---------------------------------------------------------------------------


  // The queue field sits in byte 1 and the others in byte 0. A write arms a new
  // injection even in the cycle the previous one lands.
  always_comb begin
    inj_d = inj_q;
    if (access_write && sel_inj_ctrl && pstrb_i[0]) begin
      inj_d.double_bit = written[INJ_DOUBLE_BIT];
      inj_d.target = inj_target_e'(written[INJ_TARGET_LSB+:$bits(inj_d.target)]);
      inj_d.target_queue = inj_queue_e'(written[INJ_QUEUE_LSB+:$bits(inj_d.target_queue)]);
      inj_d.bank = written[INJ_BANK_LSB+:BANK_W];
      inj_d.arm = written[INJ_ARM_BIT];
    end else if (inj_done_i) begin
      inj_d.arm = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_q <= '0;
    end else begin
      inj_q <= inj_d;
    end
  end

  assign inj_o                      = inj_q;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------


  assign cnt_inc[CNT_MSHR_FULL]     = CNT_INC_W'(perf_i.mshr_full);
  assign cnt_inc[CNT_UNTRACKED]     = CNT_INC_W'(perf_i.untracked_issue);
  assign cnt_inc[CNT_L2_ONLY]       = CNT_INC_W'(perf_i.l2_issue);
  assign cnt_inc[CNT_RECLAIM]       = CNT_INC_W'(perf_i.reclaim);
  assign cnt_inc[CNT_D2P]           = CNT_INC_W'(perf_i.d2p_issue);
  assign cnt_inc[CNT_PF_USEFUL]     = CNT_INC_W'(perf_i.pf_useful);
  assign cnt_inc[CNT_PF_LATE]       = CNT_INC_W'(perf_i.pf_late);
  assign cnt_inc[CNT_RQ_RETRY]      = CNT_INC_W'(perf_i.rq_retry);
  assign cnt_inc[CNT_PF_DROP]       = CNT_INC_W'(perf_i.pf_drop) + CNT_INC_W'(perf_i.pf_queue_drop) +
      CNT_INC_W'(perf_i.rfo_drop);
  assign cnt_inc[CNT_LD_HIT]        = CNT_INC_W'(perf_i.ld_hit);
  assign cnt_inc[CNT_LD_MISS]       = CNT_INC_W'(perf_i.ld_miss);
  assign cnt_inc[CNT_ST_HIT]        = CNT_INC_W'(perf_i.st_hit);
  assign cnt_inc[CNT_ST_MISS]       = CNT_INC_W'(perf_i.st_miss);
  assign cnt_inc[CNT_PF_TRAIN_DROP] = CNT_INC_W'(perf_i.pf_train_drop);
  assign cnt_inc[CNT_PF_STALE]      = CNT_INC_W'(perf_i.pf_stale);
  assign cnt_inc[CNT_PF_ISSUE]      = CNT_INC_W'(perf_i.pf_issue);
  assign cnt_inc[CNT_PF_FORCED]     = CNT_INC_W'(perf_i.pf_forced);
  assign cnt_inc[CNT_PF_STRIDE_LINES] = CNT_INC_W'(perf_i.pf_stride_lines);
  assign cnt_inc[CNT_PF_DELTA_LINES]  = CNT_INC_W'(perf_i.pf_delta_lines);

  assign cnt_clear                  = access_write && sel_cnt_clear && pstrb_i[0] && pwdata_i[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        if (cnt_clear) begin
          counter_q[index] <= '0;
        end else begin
          counter_q[index] <= counter_q[index] + counter_t'(cnt_inc[index]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------


  // Ready is held low until the first edge after reset so that no transfer
  // completes while the registers are in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
      pready_q  <= 1'b0;
    end else begin
      pready_q <= 1'b1;
      if (setup) begin
        prdata_q  <= pwrite_i ? '0 : read_data;
        pslverr_q <= !mapped;
      end
    end
  end

  assign pready_o  = pready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // Protection type is accepted and ignored
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

`ifndef SYNTHESIS
  // APB requester protocol
  `MDL_ASSERT_KNOWN(psel_known, psel_i)
  `MDL_ASSERT(enable_needs_select, penable_i |-> psel_i)
  `MDL_ASSERT(access_after_setup, psel_i && penable_i |-> $past(psel_i && !penable_i))
  `MDL_ASSERT(setup_then_access, psel_i && !penable_i |=> psel_i && penable_i)
  `MDL_ASSERT(access_ends, psel_i && penable_i && pready_o |=> !penable_i)
  `MDL_ASSERT(setup_stable, psel_i && !penable_i |=> $stable(paddr_i) && $stable(pwrite_i)
                            && $stable(pwdata_i) && $stable(pstrb_i))
  `MDL_ASSERT(read_strobe_zero, psel_i && !pwrite_i |-> pstrb_i == '0)

  // Completer side
  `MDL_ASSERT(ready_after_reset, $past(rst_ni) |-> pready_o)
  `MDL_ASSERT(watermark_in_range, watermark_q <= WATERMARK_MAX)
  `MDL_ASSERT(inj_done_clears,
              inj_done_i && !(access_write && sel_inj_ctrl && pstrb_i[0]) |=> !inj_q.arm)
  `MDL_ASSERT(windows_apart, !(own_mapped && ras_mapped_i))
  `MDL_ASSERT(ras_data_in_window, !ras_mapped_i |-> ras_rdata_i == '0)
  `MDL_ASSERT(one_register_selected, $onehot0({sel_mode, sel_watermark, sel_pf_ctrl, sel_holdoff,
                                               sel_wd_limit, sel_irq_status, sel_irq_enable,
                                               sel_inj_ctrl, sel_cnt_clear, sel_counter}))
`endif

endmodule
