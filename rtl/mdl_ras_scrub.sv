// Scrub queue of the error unit.
// Each correctable word read by a lane takes an entry with its corrected data,
// and events for a word already queued are merged. An entry asks for a MOP_SCRUB
// pass and writes its word in the pass's S4. We watch every bank write, and a
// write to the entry's row drops it, because the row then holds newer data.
module mdl_ras_scrub
  import mdl_pkg::*;
  import mdl_ras_pkg::*;
#(
    parameter  int unsigned NUM_SOURCES = NUM_CORE_LANES,
    localparam int unsigned IDX_W       = $clog2(SCRUB_ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Correctable words, EVENT_DELAY + 1 cycles after their bank read
    input  logic  [NUM_SOURCES-1:0]             ce_valid_i,
    input  logic  [NUM_SOURCES-1:0][BANK_W-1:0] ce_bank_i,
    input  row_t  [NUM_SOURCES-1:0]             ce_row_i,
    input  line_t [NUM_SOURCES-1:0]             ce_line_i,
    input  word_t [NUM_SOURCES-1:0]             ce_data_i,
    output logic  [NUM_SOURCES-1:0]             ce_new_o,

    input bank_req_t [NUM_BANKS-1:0] bank_req_i,

    // Pass request
    output logic                 req_valid_o,
    output logic  [FB_IDX_W-1:0] req_src_o,
    output line_t                req_line_o,
    input  logic                 req_take_i,

    // S3 of a MOP_SCRUB pass, which needs only the entry it names
    /* verilator lint_off UNUSEDSIGNAL */
    input  m_s3_t         m_s3_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ras_scrub_wr_t scrub_o,
    input  logic          scrub_gnt_i,
    output logic          replay_o,
    input  m_done_t       m_done_i
);

  `include "mdl_assert.svh"

  typedef struct packed {
    logic              valid;
    logic              issued;
    logic              stale;
    logic [BANK_W-1:0] bank;
    row_t              row;
    line_t             line;
    word_t             data;
  } entry_t;

  typedef struct packed {
    logic valid;
    row_t row;
  } bank_write_t;

  entry_t      [SCRUB_ENTRIES-1:0]                entry_q;
  entry_t      [SCRUB_ENTRIES-1:0]                entry_d;
  bank_write_t [  EVENT_DELAY-1:0][NUM_BANKS-1:0] history_q;
  bank_write_t [    NUM_BANKS-1:0]                write_now;

  // ---------------------------------------------------------------------------
  // Bank writes
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      write_now[bank].valid = bank_req_i[bank].en && bank_req_i[bank].we;
      write_now[bank].row   = bank_req_i[bank].row;
    end
  end

  function automatic logic written_now(bank_write_t [NUM_BANKS-1:0] writes, logic [BANK_W-1:0] bank,
                                       row_t row);
    return writes[bank].valid && (writes[bank].row == row);
  endfunction

  // Written after an event's own read: the history covers the cycles between
  // the read and this one
  function automatic logic written_since_read(bank_write_t [EVENT_DELAY-1:0][NUM_BANKS-1:0] history,
                                              bank_write_t [NUM_BANKS-1:0] writes,
                                              logic [BANK_W-1:0] bank, row_t row);
    logic found;
    found = written_now(writes, bank, row);
    for (int age = 0; age < EVENT_DELAY; age++) begin
      found = found || written_now(history[age], bank, row);
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // S3 and completion
  // ---------------------------------------------------------------------------

  logic               s3_mine;
  logic   [IDX_W-1:0] s3_idx;
  // The pass reads its entry by field
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t             s3_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               s3_request;
  logic               s3_skip;
  logic               s3_write;
  logic               done_mine;
  logic   [IDX_W-1:0] done_idx;

  assign s3_mine = m_s3_i.valid && (m_s3_i.kind == MOP_SCRUB);
  assign s3_idx = IDX_W'(m_s3_i.src);
  assign s3_entry = entry_q[s3_idx];
  assign s3_request = s3_mine && s3_entry.valid && !s3_entry.stale;
  assign s3_skip = written_now(write_now, s3_entry.bank, s3_entry.row);
  assign s3_write = s3_request && !s3_skip;
  assign done_mine = m_done_i.valid && (m_done_i.kind == MOP_SCRUB);
  assign done_idx = IDX_W'(m_done_i.src);

  mdl_secded_enc u_enc (
      .data_i(s3_entry.data),
      .code_o(scrub_o.code)
  );

  assign scrub_o.valid = s3_request;
  assign scrub_o.skip  = s3_skip;
  assign scrub_o.bank  = s3_entry.bank;
  assign scrub_o.row   = s3_entry.row;
  assign replay_o      = s3_write && !scrub_gnt_i;

  // ---------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------

  logic [IDX_W-1:0] req_idx;

  always_comb begin
    req_valid_o = 1'b0;
    req_idx     = '0;
    for (int index = SCRUB_ENTRIES - 1; index >= 0; index--) begin
      if (entry_q[index].valid && !entry_q[index].issued) begin
        req_valid_o = 1'b1;
        req_idx     = IDX_W'(index);
      end
    end
  end

  assign req_src_o  = FB_IDX_W'(req_idx);
  assign req_line_o = entry_q[req_idx].line;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  function automatic logic same_word(logic valid, logic stale, logic [BANK_W-1:0] entry_bank,
                                     row_t entry_row, logic [BANK_W-1:0] bank, row_t row);
    return valid && !stale && (entry_bank == bank) && (entry_row == row);
  endfunction

  always_comb begin
    logic [SCRUB_ENTRIES-1:0] taken;
    entry_d  = entry_q;
    taken    = '0;
    ce_new_o = '0;

    if (req_take_i) begin
      entry_d[req_idx].issued = 1'b1;
    end

    // Rows written this cycle. An entry already handed to the lane finishes its
    // pass without a write.
    for (int index = 0; index < SCRUB_ENTRIES; index++) begin
      if (entry_q[index].valid && written_now(
              write_now, entry_q[index].bank, entry_q[index].row
          )) begin
        if (entry_d[index].issued) begin
          entry_d[index].stale = 1'b1;
        end else begin
          entry_d[index].valid = 1'b0;
        end
      end
    end

    // Pass results
    if (s3_mine && replay_o) begin
      entry_d[s3_idx].issued = 1'b0;
    end
    if (done_mine) begin
      entry_d[done_idx] = '0;
    end

    // New words, merged with queued ones and with earlier sources of the cycle
    for (int source = 0; source < NUM_SOURCES; source++) begin
      logic merged;
      logic placed;
      merged = 1'b0;
      for (int index = 0; index < SCRUB_ENTRIES; index++) begin
        merged = merged || same_word(
          entry_q[index].valid,
          entry_q[index].stale,
          entry_q[index].bank,
          entry_q[index].row,
          ce_bank_i[source],
          ce_row_i[source]
        );
      end
      for (int earlier = 0; earlier < source; earlier++) begin
        merged = merged || (ce_valid_i[earlier] && (ce_bank_i[earlier] == ce_bank_i[source]) &&
                            (ce_row_i[earlier] == ce_row_i[source]));
      end
      ce_new_o[source] = ce_valid_i[source] && !merged;

      // A word rewritten since its read needs no scrub, and a full queue skips it
      placed = 1'b0;
      if (ce_new_o[source] && !written_since_read(
              history_q, write_now, ce_bank_i[source], ce_row_i[source]
          )) begin
        for (int index = 0; index < SCRUB_ENTRIES; index++) begin
          if (!placed && !entry_q[index].valid && !taken[index]) begin
            placed                = 1'b1;
            taken[index]          = 1'b1;
            entry_d[index].valid  = 1'b1;
            entry_d[index].issued = 1'b0;
            entry_d[index].stale  = 1'b0;
            entry_d[index].bank   = ce_bank_i[source];
            entry_d[index].row    = ce_row_i[source];
            entry_d[index].line   = ce_line_i[source];
            entry_d[index].data   = ce_data_i[source];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q   <= '0;
      history_q <= '0;
    end else begin
      entry_q <= entry_d;
      history_q[0] <= write_now;
      for (int age = 1; age < EVENT_DELAY; age++) begin
        history_q[age] <= history_q[age-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  `MDL_ASSERT(scrub_pass_of_entry, s3_mine |-> s3_entry.valid && s3_entry.issued)
  `MDL_ASSERT(scrub_done_of_entry,
              done_mine |-> entry_q[done_idx].valid && entry_q[done_idx].issued)
  `MDL_ASSERT(take_of_request, req_take_i |-> req_valid_o)
  `MDL_ASSERT(src_in_range, s3_mine |-> 32'(m_s3_i.src) < SCRUB_ENTRIES)
  for (genvar left = 0; left < SCRUB_ENTRIES; left++) begin : g_unique
    for (genvar right = left + 1; right < SCRUB_ENTRIES; right++) begin : g_pair
      `MDL_ASSERT(one_live_entry_per_word, !(same_word(
                  entry_q[left].valid,
                  entry_q[left].stale,
                  entry_q[left].bank,
                  entry_q[left].row,
                  entry_q[right].bank,
                  entry_q[right].row
                  ) && entry_q[right].valid && !entry_q[right].stale))
    end
  end
`endif

endmodule
