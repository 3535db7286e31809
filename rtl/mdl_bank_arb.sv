// Bank slots of the next cycle, in this order: store writes, store-lane scrub
// writes, maintenance-lane scrub writes, partial-store reads, loads that have
// replayed often, the line mover, and the other loads. Loads of one bank take
// turns, starting after the last winner.
module mdl_bank_arb
  import mdl_pkg::*;
  import mdl_pipe_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  bank_rd_req_t [NUM_CORE_LANES-1:0] rd_req_i,
    output logic         [NUM_CORE_LANES-1:0] rd_gnt_o,
    input  bank_wr_req_t [  NUM_ST_PORTS-1:0] wr_req_i,
    output logic         [  NUM_ST_PORTS-1:0] wr_gnt_o,
    input  bank_wr_req_t [  NUM_ST_PORTS-1:0] scrub_req_i,
    output logic         [  NUM_ST_PORTS-1:0] scrub_gnt_o,
    input  bank_wr_req_t                      m_scrub_req_i,
    output logic                              m_scrub_gnt_o,
    input  logic         [     NUM_BANKS-1:0] mover_rd_i,
    input  logic         [     NUM_BANKS-1:0] mover_wr_i,
    output logic         [     NUM_BANKS-1:0] mover_rd_gnt_o,
    output logic         [     NUM_BANKS-1:0] mover_wr_gnt_o
);

  `include "mdl_assert.svh"

  typedef logic [PORT_W-1:0] load_idx_t;

  localparam load_idx_t LAST_LOAD = load_idx_t'(NUM_LD_PORTS - 1);

  load_idx_t [NUM_BANKS-1:0] last_q;
  load_idx_t [NUM_BANKS-1:0] last_d;

  function automatic load_idx_t next_load(load_idx_t index);
    return (index == LAST_LOAD) ? '0 : index + load_idx_t'(1);
  endfunction

  always_comb begin
    rd_gnt_o       = '0;
    wr_gnt_o       = '0;
    scrub_gnt_o    = '0;
    m_scrub_gnt_o  = 1'b0;
    mover_rd_gnt_o = '0;
    mover_wr_gnt_o = '0;
    last_d         = last_q;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic      taken;
      load_idx_t load;
      taken = 1'b0;

      // Store writes
      for (int port = 0; port < NUM_ST_PORTS; port++) begin
        if (!taken && wr_req_i[port].valid && (wr_req_i[port].bank == BANK_W'(bank))) begin
          wr_gnt_o[port] = 1'b1;
          taken          = 1'b1;
        end
      end

      // Scrub writes
      for (int port = 0; port < NUM_ST_PORTS; port++) begin
        if (!taken && scrub_req_i[port].valid && (scrub_req_i[port].bank == BANK_W'(bank))) begin
          scrub_gnt_o[port] = 1'b1;
          taken             = 1'b1;
        end
      end

      if (!taken && m_scrub_req_i.valid && (m_scrub_req_i.bank == BANK_W'(bank))) begin
        m_scrub_gnt_o = 1'b1;
        taken         = 1'b1;
      end

      // Partial-store reads. A lost read costs a store its pass, a load only a replay.
      for (int port = 0; port < NUM_ST_PORTS; port++) begin
        if (!taken && rd_req_i[NUM_LD_PORTS+port].valid &&
            (rd_req_i[NUM_LD_PORTS+port].bank == BANK_W'(bank))) begin
          rd_gnt_o[NUM_LD_PORTS+port] = 1'b1;
          taken                       = 1'b1;
        end
      end

      // Aged loads
      load = next_load(last_q[bank]);
      for (int turn = 0; turn < NUM_LD_PORTS; turn++) begin
        if (!taken && rd_req_i[int'(load)].valid && rd_req_i[int'(load)].aged &&
            (rd_req_i[int'(load)].bank == BANK_W'(bank))) begin
          rd_gnt_o[int'(load)] = 1'b1;
          last_d[bank]         = load;
          taken                = 1'b1;
        end
        load = next_load(load);
      end

      // Line mover
      if (!taken && mover_rd_i[bank]) begin
        mover_rd_gnt_o[bank] = 1'b1;
        taken                = 1'b1;
      end
      if (!taken && mover_wr_i[bank]) begin
        mover_wr_gnt_o[bank] = 1'b1;
        taken                = 1'b1;
      end

      // Other loads
      load = next_load(last_q[bank]);
      for (int turn = 0; turn < NUM_LD_PORTS; turn++) begin
        if (!taken && rd_req_i[int'(load)].valid && !rd_req_i[int'(load)].aged &&
            (rd_req_i[int'(load)].bank == BANK_W'(bank))) begin
          rd_gnt_o[int'(load)] = 1'b1;
          last_d[bank]         = load;
          taken                = 1'b1;
        end
        load = next_load(load);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= {NUM_BANKS{LAST_LOAD}};
    end else begin
      last_q <= last_d;
    end
  end

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < NUM_CORE_LANES; lane++) begin : g_rd_check
    `MDL_ASSERT(read_grant_requested, rd_gnt_o[lane] |-> rd_req_i[lane].valid)
  end
  for (genvar port = 0; port < NUM_ST_PORTS; port++) begin : g_wr_check
    `MDL_ASSERT(write_grant_requested, wr_gnt_o[port] |-> wr_req_i[port].valid)
    `MDL_ASSERT(scrub_grant_requested, scrub_gnt_o[port] |-> scrub_req_i[port].valid)
  end
  `MDL_ASSERT(m_scrub_grant_requested, m_scrub_gnt_o |-> m_scrub_req_i.valid)
  `MDL_ASSERT(mover_grant_requested,
              ((mover_rd_gnt_o & ~mover_rd_i) == '0) && ((mover_wr_gnt_o & ~mover_wr_i) == '0))
  // Port 0 writes never lose their slot, which the store order relies on
  `MDL_ASSERT(port0_write_granted, wr_req_i[0].valid |-> wr_gnt_o[0])
  `MDL_ASSERT(last_in_range, last_q[0] <= LAST_LOAD)
`endif

endmodule
