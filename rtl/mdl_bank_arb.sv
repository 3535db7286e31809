// Bank slots of the next cycle. Store writes go first, then reads that have
// replayed often, then the line mover, then the remaining reads in lane order.
module mdl_bank_arb
  import mdl_pkg::*;
  import mdl_pipe_pkg::*;
#(
    parameter int unsigned NUM_READERS = NUM_CORE_LANES
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  bank_rd_req_t [ NUM_READERS-1:0] rd_req_i,
    output logic         [ NUM_READERS-1:0] rd_gnt_o,
    input  bank_wr_req_t [NUM_ST_PORTS-1:0] wr_req_i,
    output logic         [NUM_ST_PORTS-1:0] wr_gnt_o,
    input  logic         [   NUM_BANKS-1:0] mover_rd_i,
    input  logic         [   NUM_BANKS-1:0] mover_wr_i,
    output logic         [   NUM_BANKS-1:0] mover_rd_gnt_o,
    output logic         [   NUM_BANKS-1:0] mover_wr_gnt_o
);

  `include "mdl_assert.svh"

  always_comb begin
    rd_gnt_o       = '0;
    wr_gnt_o       = '0;
    mover_rd_gnt_o = '0;
    mover_wr_gnt_o = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic taken;
      taken = 1'b0;

      // Store writes
      for (int port = 0; port < NUM_ST_PORTS; port++) begin
        if (!taken && wr_req_i[port].valid && (wr_req_i[port].bank == BANK_W'(bank))) begin
          wr_gnt_o[port] = 1'b1;
          taken          = 1'b1;
        end
      end

      // Aged reads
      for (int lane = 0; lane < NUM_READERS; lane++) begin
        if (!taken && rd_req_i[lane].valid && rd_req_i[lane].aged &&
            (rd_req_i[lane].bank == BANK_W'(bank))) begin
          rd_gnt_o[lane] = 1'b1;
          taken          = 1'b1;
        end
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

      // Other reads
      for (int lane = 0; lane < NUM_READERS; lane++) begin
        if (!taken && rd_req_i[lane].valid && !rd_req_i[lane].aged &&
            (rd_req_i[lane].bank == BANK_W'(bank))) begin
          rd_gnt_o[lane] = 1'b1;
          taken          = 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < NUM_READERS; lane++) begin : g_rd_check
    `MDL_ASSERT(read_grant_requested, rd_gnt_o[lane] |-> rd_req_i[lane].valid)
  end
  for (genvar port = 0; port < NUM_ST_PORTS; port++) begin : g_wr_check
    `MDL_ASSERT(write_grant_requested, wr_gnt_o[port] |-> wr_req_i[port].valid)
  end
  `MDL_ASSERT(mover_grant_requested,
              ((mover_rd_gnt_o & ~mover_rd_i) == '0) && ((mover_wr_gnt_o & ~mover_wr_i) == '0))
  // Port 0 writes never lose their slot, which the store order relies on
  `MDL_ASSERT(port0_write_granted, wr_req_i[0].valid |-> wr_gnt_o[0])
`endif

endmodule
