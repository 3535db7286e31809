// Formal top of the write-back buffer with models of the maintenance lane, the snoops and
// the link
module mdl_wb_formal
  import mdl_pkg::*;
#(
    localparam int unsigned LINE_SEL_W = 2,
    localparam int unsigned NUM_LINES  = 2 ** LINE_SEL_W
) (
    input logic clk_i,

    // Slot under watch, sampled in the reset cycle
    input wb_idx_t watch_slot_i,

    // Evictions and the words of the line mover
    input logic                         alloc_fire_i,
    input wb_idx_t                      alloc_slot_i,
    input logic    [    LINE_SEL_W-1:0] alloc_line_i,
    input wb_idx_t                      word_slot_i,
    input logic    [WORDS_PER_LINE-1:0] word_mask_i,

    // Snoop passes
    input logic                  snoop_fire_i,
    input logic [LINE_SEL_W-1:0] snoop_line_i,

    // Link
    input logic    hdr_ready_i,
    input logic    ack_fire_i,
    input wb_idx_t ack_slot_i
);

  // Slot states of the buffer
  localparam logic [2:0] SLOT_FREE = 3'd0;
  localparam logic [2:0] SLOT_FILL = 3'd1;
  localparam logic [2:0] SLOT_SENT = 3'd3;

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // Lines differ in PA[12] and the set bit PA[6]
  function automatic line_t line_of_sel(logic [LINE_SEL_W-1:0] sel);
    paddr_t addr;
    addr     = '0;
    addr[12] = sel[1];
    addr[6]  = sel[0];
    return line_of(addr);
  endfunction

  wb_idx_t watch_slot_q;

  always_ff @(posedge clk_i) begin
    if (init_q) begin
      watch_slot_q <= watch_slot_i;
    end
  end

  // Device under proof
  m_s3_t                            m_s3;
  victim_t                          victim;
  wb_alloc_t                        alloc;
  line_rd_t    [     NUM_BANKS-1:0] line_rd;
  logic        [NUM_CORE_LANES-1:0] lane_hit;
  logic                             hdr_clean;
  logic                             amo_hit;
  logic                             snp_hit;
  wb_idx_t                          snp_slot;
  logic                             snp_sent;
  code_t       [WORDS_PER_LINE-1:0] snp_rd_data;
  wb_event_t                        snp_mark;
  wb_hdr_req_t                      hdr;
  logic        [        BEAT_W-1:0] beat_data;
  logic        [    BEAT_WORDS-1:0] beat_poison;
  wb_event_t                        ack;
  line_event_t                      release_line;

  mdl_wb u_wb (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .m_s3_i       (m_s3),
      .busy_ways_i  ('0),
      .victim_o     (victim),
      .alloc_i      (alloc),
      .line_rd_i    (line_rd),
      .lane_line_i  ('0),
      .lane_hit_o   (lane_hit),
      .snp_hit_o    (snp_hit),
      .snp_slot_o   (snp_slot),
      .snp_sent_o   (snp_sent),
      .snp_rd_slot_i(snp_slot),
      .snp_rd_data_o(snp_rd_data),
      .snp_mark_i   (snp_mark),
      .hdr_o        (hdr),
      .hdr_clean_o  (hdr_clean),
      .hdr_ready_i  (hdr_ready_i),
      .beat_slot_i  ('0),
      .beat_sel_i   (1'b0),
      .beat_data_o  (beat_data),
      .beat_poison_o(beat_poison),
      .ack_i        (ack),
      .release_o    (release_line),
      .amo_hit_o    (amo_hit)
  );

  // A line is evicted again only after its release, because its miss waits for it
  logic [NUM_LINES-1:0] in_buffer_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      in_buffer_q <= '0;
    end else begin
      for (int sel = 0; sel < NUM_LINES; sel++) begin
        if (release_line.valid && (release_line.line == line_of_sel(LINE_SEL_W'(sel)))) begin
          in_buffer_q[sel] <= 1'b0;
        end
      end
      if (alloc.valid) begin
        in_buffer_q[alloc_line_i] <= 1'b1;
      end
    end
  end

  // Evictions go into a free slot. The line mover writes each word of a filling slot once.
  always_comb begin
    alloc = '0;
    alloc.valid = rst_n && alloc_fire_i && (u_wb.state_q[alloc_slot_i] == SLOT_FREE)
               && !in_buffer_q[alloc_line_i];
    alloc.slot = alloc_slot_i;
    alloc.line = line_of_sel(alloc_line_i);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      line_rd[bank] = '0;
      line_rd[bank].valid = rst_n && (u_wb.state_q[word_slot_i] == SLOT_FILL)
                         && word_mask_i[bank] && !u_wb.words_q[word_slot_i][bank];
      line_rd[bank].dest = RD_TO_WB;
      line_rd[bank].slot = word_slot_i;
    end
  end

  // A snoop pass never meets a slot that is still filling, because the maintenance lane
  // serializes passes on one set. It finds the line in the buffer and takes the data.
  logic snoop_blocked;

  always_comb begin
    snoop_blocked = 1'b0;
    for (int slot = 0; slot < WB_ENTRIES; slot++) begin
      if ((u_wb.state_q[slot] == SLOT_FILL) && (u_wb.line_q[slot] == line_of_sel(
              snoop_line_i
          ))) begin
        snoop_blocked = 1'b1;
      end
    end
    m_s3           = '0;
    m_s3.valid     = rst_n && snoop_fire_i && !snoop_blocked;
    m_s3.kind      = MOP_SNOOP;
    m_s3.line      = line_of_sel(snoop_line_i);
    snp_mark       = '0;
    snp_mark.valid = m_s3.valid && snp_hit;
    snp_mark.slot  = snp_slot;
  end

  // WbAck only for a WriteBack that the link has taken
  always_comb begin
    ack       = '0;
    ack.valid = rst_n && ack_fire_i && (u_wb.state_q[ack_slot_i] == SLOT_SENT);
    ack.slot  = ack_slot_i;
  end

  mdl_wb_props #(
      .ALL_SLOTS(1'b0)
  ) u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .watch_slot_i(watch_slot_q),
      .alloc_i     (alloc),
      .release_o   (release_line),
      .busy        (u_wb.busy),
      .release_gnt (u_wb.release_gnt),
      .line_q      (u_wb.line_q)
  );

endmodule
