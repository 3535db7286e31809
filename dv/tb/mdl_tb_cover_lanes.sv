// Cover points of the load lanes, the MSHR file, line releases and request credits

// One load lane. Covergroup bins of every lane add up, so the port is sampled as a value.
module mdl_tb_cover_load_lane
  import mdl_pkg::*;
  import mdl_pipe_pkg::*;
#(
    parameter int unsigned NUM_SETS = NUM_SETS_DEF,
    parameter int unsigned PORT     = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input tag_wr_t     [         1:0] tag_wr_i,
    input line_event_t [FB_ENTRIES-1:0] fill_busy_i,

    input logic         hit_done_i,
    input paddr_t       hit_paddr_i,
    input bank_rd_req_t bank_req_i,
    input logic         bank_gnt_i,
    input logic         slot_taken_i,

    input logic      s2_lookup_i,
    input logic      s2_hit_i,
    input way_t      s2_way_i,
    input paddr_t    s2_paddr_i,
    input way_mask_t s2_written_ways_i,

    input logic   s3_hit_i,
    input way_t   s3_way_i,
    input paddr_t s3_paddr_i,
    input logic   s3_busy_miss_i,

    input logic s4_released_i,
    input logic held_released_i
);

  `include "mdl_assert.svh"

  localparam set_t SET_MASK = set_t'(NUM_SETS - 1);

  function automatic set_t set_of(paddr_t addr);
    return addr[LINE_OFF_W+:SET_W] & SET_MASK;
  endfunction

  function automatic logic written_now(set_t set, way_t way);
    logic found;
    found = 1'b0;
    for (int port = 0; port < 2; port++) begin
      found = found || (tag_wr_i[port].valid && (tag_wr_i[port].set == set) &&
          (tag_wr_i[port].way == way));
    end
    return found;
  endfunction

  // Hits by port and bank
  covergroup cp_hit_every_port_bank with function sample (int unsigned port, logic [BANK_W-1:0] bank);
    port_seen: coverpoint port {bins port[] = {[0 : NUM_LD_PORTS - 1]};}
    bank_seen: coverpoint bank;
    port_bank: cross port_seen, bank_seen;
  endgroup

  cp_hit_every_port_bank hit_cover = new;

  always @(posedge clk_i) begin
    if (rst_ni && hit_done_i) begin
      hit_cover.sample(PORT, bank_of(hit_paddr_i));
    end
  end

  // Bank arbitration
  `MDL_COVER(cp_bank_fourth_replay, bank_req_i.valid && bank_req_i.aged && bank_gnt_i)
  `MDL_COVER(cp_ce_slot_taken, slot_taken_i)

  // Hits replayed by tag writes
  `MDL_COVER(cp_tag_write_replay_s1, s2_lookup_i && s2_hit_i && s2_written_ways_i[s2_way_i])
  `MDL_COVER(cp_tag_write_replay_s2,
             s2_lookup_i && s2_hit_i && written_now(set_of(s2_paddr_i), s2_way_i))
  `MDL_COVER(cp_tag_write_replay_s3, s3_hit_i && written_now(set_of(s3_paddr_i), s3_way_i))

  covergroup cp_tag_write_replay_s4 @(posedge clk_i);
    option.per_instance = 0;
    in_s4: coverpoint s4_released_i iff (rst_ni) {bins replayed = {1'b1};}
    held: coverpoint held_released_i iff (rst_ni) {bins replayed = {1'b1};}
  endgroup

  cp_tag_write_replay_s4 s4_cover = new;

  // Misses replayed by a busy fill slot
  //
  // A slot turns busy in the S1 of its pass, so its third busy cycle is the
  // pass's S3, where the fill decides. A pass that replays and keeps its slot
  // busy for its release is not seen again here, which only loses samples.
  logic [FB_ENTRIES-1:0][1:0] busy_age_q;
  logic [FB_ENTRIES-1:0]      installed_q;
  logic [FB_ENTRIES-1:0]      installs_now;
  logic                       busy_in_decision;
  logic                       busy_after_install;

  always_comb begin
    installs_now       = '0;
    busy_in_decision   = 1'b0;
    busy_after_install = 1'b0;
    for (int slot = 0; slot < FB_ENTRIES; slot++) begin
      for (int port = 0; port < 2; port++) begin
        if (fill_busy_i[slot].valid && tag_wr_i[port].valid &&
            tag_wr_i[port].entry.state.valid &&
            (tag_wr_i[port].set == (set_t'(fill_busy_i[slot].line) & SET_MASK)) &&
            (tag_wr_i[port].entry.tag == fill_busy_i[slot].line[LINE_W-1-:TAG_W])) begin
          installs_now[slot] = 1'b1;
        end
      end
      if (s3_busy_miss_i && fill_busy_i[slot].valid &&
          (fill_busy_i[slot].line == line_of(s3_paddr_i))) begin
        busy_in_decision   = busy_in_decision || (busy_age_q[slot] == 2'd2);
        busy_after_install = busy_after_install || installed_q[slot];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_age_q  <= '0;
      installed_q <= '0;
    end else begin
      for (int slot = 0; slot < FB_ENTRIES; slot++) begin
        if (!fill_busy_i[slot].valid) begin
          busy_age_q[slot]  <= '0;
          installed_q[slot] <= 1'b0;
        end else begin
          if (busy_age_q[slot] != 2'd3) begin
            busy_age_q[slot] <= busy_age_q[slot] + 2'd1;
          end
          if (installs_now[slot]) begin
            installed_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  covergroup cp_fill_busy_replay @(posedge clk_i);
    option.per_instance = 0;
    decision: coverpoint busy_in_decision iff (rst_ni) {bins replayed = {1'b1};}
    after_install: coverpoint busy_after_install iff (rst_ni) {bins replayed = {1'b1};}
  endgroup

  cp_fill_busy_replay busy_cover = new;

endmodule

// Miss decisions of the MSHR file, from its ports and those of its decision logic
module mdl_tb_cover_mshr
  import mdl_pkg::*;
#(
    parameter int unsigned MSHR_ENTRIES = MSHR_ENTRIES_DEF
) (
    input logic clk_i,
    input logic rst_ni,

    input miss_req_t  [NUM_MISS_PORTS-1:0]                     miss_req_i,
    input logic       [NUM_MISS_PORTS-1:0]                     hit_i,
    input logic       [NUM_MISS_PORTS-1:0][  MERGED_CNT_W-1:0] hit_loads_i,
    input logic       [NUM_MISS_PORTS-1:0]                     hit_no_merge_i,
    input logic       [NUM_MISS_PORTS-1:0]                     fill_race_i,
    input logic       [NUM_MISS_PORTS-1:0][NUM_MISS_PORTS-1:0] same_line_i,
    input miss_rsp_t  [NUM_MISS_PORTS-1:0]                     decide_rsp_i,
    input logic       [NUM_MISS_PORTS-1:0]                     adopt_i,
    input logic       [NUM_MISS_PORTS-1:0]                     reclaim_i,
    input id_update_t [NUM_MISS_PORTS-1:0]                     id_update_i,
    input logic       [  MSHR_ENTRIES-1:0]                     prefetch_i,
    input logic       [  MSHR_ENTRIES-1:0]                     arriving_i,
    input mshr_cmd_t                                           fill_reissue_i,
    input mshr_cmd_t                                           fill_retire_i
);

  `include "mdl_assert.svh"

  // Ninth load to a full entry whose read is not out yet, so it replays. Once
  // the read is out, a ninth load waits in the retry queue instead.
  logic [NUM_MISS_PORTS-1:0] ninth_load;

  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      ninth_load[port] = miss_req_i[port].valid && (miss_req_i[port].op.kind == OP_LOAD) &&
          hit_i[port] && !hit_no_merge_i[port] && !fill_race_i[port] &&
          (hit_loads_i[port] == MERGED_CNT_W'(MAX_MERGED)) &&
          (decide_rsp_i[port].act == MISS_REPLAY);
    end
  end

  `MDL_COVER(cp_merge_eight, ninth_load != '0)

  // Three misses to one new line share the first one's entry
  `MDL_COVER(cp_three_misses_one_line,
             (miss_req_i[0].valid && miss_req_i[1].valid && miss_req_i[2].valid) &&
             same_line_i[1][0] && same_line_i[2][0] && !hit_i[0] && !adopt_i[0] &&
             (decide_rsp_i[0].act == MISS_ALLOCATED) && (decide_rsp_i[1].act == MISS_MERGED) &&
             (decide_rsp_i[2].act == MISS_MERGED))

  // Reclaims
  logic [MSHR_ENTRIES-1:0] oldest_prefetch;
  logic [NUM_MISS_PORTS-1:0] reclaim_unsent;

  assign oldest_prefetch = prefetch_i & (~prefetch_i + 1'b1);

  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      reclaim_unsent[port] = reclaim_i[port] && !id_update_i[port].valid;
    end
  end

  `MDL_COVER(cp_three_reclaims, reclaim_i == '1)
  `MDL_COVER(cp_reclaim_beat_same_cycle, (reclaim_i != '0) && ((oldest_prefetch & arriving_i) != '0))
  `MDL_COVER(cp_reclaim_unsent, reclaim_unsent != '0)

  // Adoption of an untracked read, and its S grant under a store
  logic [MSHR_ENTRIES-1:0] adopted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adopted_q <= '0;
    end else begin
      if (fill_retire_i.valid) begin
        adopted_q[fill_retire_i.idx] <= 1'b0;
      end
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if (miss_req_i[port].valid && (decide_rsp_i[port].act == MISS_ALLOCATED)) begin
          adopted_q[decide_rsp_i[port].entry] <= adopt_i[port];
        end
      end
    end
  end

  `MDL_COVER(cp_adopt, adopt_i != '0)
  `MDL_COVER(cp_adopt_upgrade, fill_reissue_i.valid && adopted_q[fill_reissue_i.idx])

endmodule

// Line releases and request credits at the ports of the cache
module mdl_tb_cover_link
  import mdl_pkg::*;
#(
    parameter int unsigned NUM_SETS = NUM_SETS_DEF
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     [NUM_LD_PORTS-1:0] ld_resp_valid_i,
    input ld_resp_t [NUM_LD_PORTS-1:0] ld_resp_i,
    input lane_hit_t [NUM_LANES-1:0] lane_hit_i,
    input paddr_t   [NUM_LD_PORTS-1:0] hit_paddr_i,
    input logic     [NUM_LD_PORTS-1:0] data_error_i,
    input tag_wr_t  [           1:0] tag_wr_i,
    input logic                      rel_valid_i,
    input line_t                     rel_line_i,

    input logic                  req_valid_i,
    input logic                  req_ready_i,
    input req_flit_t             req_i,
    input logic [CREDIT_W-1:0]   credit_i,
    input logic                  header_waiting_i
);

  `include "mdl_assert.svh"

  // A hit in S4 is answered in the next cycle unless its word was corrected.
  // It is answered in the cycle of its line's release when its way is written
  // then, which rule 3 allows.
  lane_hit_t [NUM_LD_PORTS-1:0] hit_q;
  line_t     [NUM_LD_PORTS-1:0] hit_line_q;
  logic      [NUM_LD_PORTS-1:0] answered_at_release;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q      <= '0;
      hit_line_q <= '0;
    end else begin
      hit_q <= lane_hit_i[NUM_LD_PORTS-1:0];
      for (int port = 0; port < NUM_LD_PORTS; port++) begin
        hit_line_q[port] <= line_of(hit_paddr_i[port]);
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_LD_PORTS; port++) begin
      answered_at_release[port] = 1'b0;
      for (int write = 0; write < 2; write++) begin
        if (ld_resp_valid_i[port] && (ld_resp_i[port].status == STATUS_DONE) &&
            hit_q[port].valid && !data_error_i[port] && rel_valid_i &&
            (rel_line_i == hit_line_q[port]) && tag_wr_i[write].valid &&
            (tag_wr_i[write].set == hit_q[port].set) && (tag_wr_i[write].way == hit_q[port].way))
        begin
          answered_at_release[port] = 1'b1;
        end
      end
    end
  end

  `MDL_COVER(cp_release_same_cycle, answered_at_release != '0)

  // A header waits with no credit while CompAcks and write-back beats go out
  logic ack_sent;
  logic beat_sent;

  assign ack_sent  = req_valid_i && req_ready_i && req_i.ack_valid;
  assign beat_sent = req_valid_i && req_ready_i && req_i.wb_valid;

  covergroup cp_credits_zero @(posedge clk_i);
    option.per_instance = 0;
    ack: coverpoint ack_sent iff (rst_ni && header_waiting_i && (credit_i == '0)) {
      bins sent = {1'b1};
    }
    beat: coverpoint beat_sent iff (rst_ni && header_waiting_i && (credit_i == '0)) {
      bins sent = {1'b1};
    }
  endgroup

  cp_credits_zero credits_cover = new;

endmodule

bind mdl_pipe_load_lane mdl_tb_cover_load_lane #(
    .NUM_SETS(NUM_SETS),
    .PORT    (PORT)
) u_cover_lane (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .tag_wr_i         (tag_wr_i),
    .fill_busy_i      (fill_busy_i),
    .hit_done_i       (lane_hit_o.valid),
    .hit_paddr_i      (s4_q.op.op.paddr),
    .bank_req_i       (rd_req_o),
    .bank_gnt_i       (rd_gnt_i),
    .slot_taken_i     (s4_stolen),
    .s2_lookup_i      (s2_lookup && (s2_q.op.op.kind != OP_PREFETCH)),
    .s2_hit_i         (s2_cmp.hit),
    .s2_way_i         (s2_cmp.way),
    .s2_paddr_i       (s2_q.op.op.paddr),
    .s2_written_ways_i(s2_q.written_ways),
    .s3_hit_i         (s3_q.valid && !s3_q.op.from_fill && (s3_q.status == STATUS_DONE) &&
                       s3_q.hit && (s3_q.op.op.kind != OP_PREFETCH)),
    .s3_way_i         (s3_q.hit_way),
    .s3_paddr_i       (s3_q.op.op.paddr),
    .s3_busy_miss_i   (s3_miss && s3_q.fill_busy),
    .s4_released_i    (s4_released),
    .held_released_i  (held_released)
);

bind mdl_mshr mdl_tb_cover_mshr #(
    .MSHR_ENTRIES(MSHR_ENTRIES)
) u_cover_mshr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .miss_req_i    (miss_req_i),
    .hit_i         (hit),
    .hit_loads_i   (hit_loads),
    .hit_no_merge_i(hit_no_merge),
    .fill_race_i   (port_fill_race),
    .same_line_i   (port_same_line),
    .decide_rsp_i  (u_decide.rsp_o),
    .adopt_i       (u_decide.adopt_o),
    .reclaim_i     (u_decide.reclaim_o),
    .id_update_i   (id_update_o),
    .prefetch_i    (u_victim.valid_i & ~u_victim.demand_i),
    .arriving_i    (u_victim.arriving_i),
    .fill_reissue_i(fill_reissue_i),
    .fill_retire_i (fill_retire_i)
);

bind mdl_l1d mdl_tb_cover_link #(
    .NUM_SETS(NUM_SETS)
) u_cover_link (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ld_resp_valid_i (ld_resp_valid_o),
    .ld_resp_i       (ld_resp_o),
    .lane_hit_i      (lane_hit),
    .hit_paddr_i     ({
      u_pipe.g_load[2].u_lane.s4_q.op.op.paddr,
      u_pipe.g_load[1].u_lane.s4_q.op.op.paddr,
      u_pipe.g_load[0].u_lane.s4_q.op.op.paddr
    }),
    .data_error_i    ({ras_data_evt[2].valid, ras_data_evt[1].valid, ras_data_evt[0].valid}),
    .tag_wr_i        (tag_wr),
    .rel_valid_i     (rel_valid_o),
    .rel_line_i      (rel_line_o),
    .req_valid_i     (req_valid_o),
    .req_ready_i     (req_ready_i),
    .req_i           (req_o),
    .credit_i        (u_link.credit_q),
    .header_waiting_i(mshr_req.valid || wb_hdr.valid || link_cmo.valid)
);
