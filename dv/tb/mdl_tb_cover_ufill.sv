// Cover points of the fill unit that only its own testbench can reach
//
// A home node that keeps the interface's obligations never sends Data for a line while a snoop
// of that line waits in the cache, so the replay of a fill pass behind a queued snoop is seen
// only where the unit bench drives the pending-snoop input freely. The point is bound into the
// module, so both benches count it under one name.
module mdl_tb_cover_ufill
  import mdl_pkg::*;
  import mdl_ras_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input m_s3_t  m_s3_i,
    input m_act_t m_act_o,
    input logic   snp_pending_i
);

  `include "mdl_assert.svh"

  logic fill_s3;
  logic set_parity_bad;

  assign fill_s3 = m_s3_i.valid && (m_s3_i.kind == MOP_FILL);
  assign set_parity_bad = (tag_parity_bad(m_s3_i.ways) | state_parity_bad(m_s3_i.ways)) != '0;

  `MDL_COVER(cp_fill_waits_snoop, fill_s3 && m_act_o.replay && snp_pending_i && !set_parity_bad)

endmodule

bind mdl_ufill mdl_tb_cover_ufill u_cover_ufill (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .m_s3_i       (m_s3_i),
    .m_act_o      (m_act_o),
    .snp_pending_i(snp_pending_i)
);
