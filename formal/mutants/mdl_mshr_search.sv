// Miter of the MSHR search and its mutated copy for make mutant-proofs
module mdl_mshr_search_miter
  import mdl_pkg::*;
#(
    parameter int unsigned MSHR_ENTRIES    = MSHR_ENTRIES_DEF,
    parameter int unsigned ONESHOT_ENTRIES = 4
) (
    input logic clk_i,

    input line_event_t [NUM_CORE_LANES-1:0] lane_line_i,
    input id_search_t  [NUM_CORE_LANES-1:0] lane_id_search_i,
    input logic        [NUM_CORE_LANES-1:0] lane_wb_hit_i,
    input id_event_t                        ack_queued_i,
    input line_event_t [NUM_CORE_LANES-1:0] lane_line_q_i,
    input req_sent_t                        req_sent_i,
    input mshr_req_t                        header_i,

    input logic  [   MSHR_ENTRIES-1:0]                   valid_i,
    input line_t [   MSHR_ENTRIES-1:0]                   line_i,
    input logic  [   MSHR_ENTRIES-1:0]                   write_i,
    input logic  [   MSHR_ENTRIES-1:0]                   no_merge_i,
    input logic  [   MSHR_ENTRIES-1:0][MERGED_CNT_W-1:0] loads_i,
    input logic  [   MSHR_ENTRIES-1:0]                   waiting_i,
    input id_t   [   MSHR_ENTRIES-1:0]                   id_i,
    input logic  [ONESHOT_ENTRIES-1:0]                   oneshot_valid_i,
    input line_t [ONESHOT_ENTRIES-1:0]                   oneshot_line_i,
    input logic  [ONESHOT_ENTRIES-1:0]                   oneshot_pushed_i,

    input logic  fill_in_s3_i,
    input line_t fill_line_i,

    input miss_req_t  [NUM_MISS_PORTS-1:0] miss_req_i,
    input logic       [NUM_MISS_PORTS-1:0] take_i,
    input logic       [NUM_MISS_PORTS-1:0] adopt_i,
    input logic       [NUM_MISS_PORTS-1:0] reclaim_i,
    input mshr_idx_t  [NUM_MISS_PORTS-1:0] entry_i,
    input id_update_t [NUM_MISS_PORTS-1:0] id_update_i
);

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // Outputs of both copies, in the order of the ports
  typedef struct packed {
    logic [NUM_MISS_PORTS-1:0][MSHR_ENTRIES-1:0]    port_entry_hit;
    logic [NUM_MISS_PORTS-1:0][ONESHOT_ENTRIES-1:0] port_oneshot_hit;
    logic [NUM_MISS_PORTS-1:0][NUM_MISS_PORTS-1:0]  port_same_line;
    logic [NUM_MISS_PORTS-1:0]                      port_fill_race;
    id_search_t [NUM_MISS_PORTS-1:0]                port_id_search;
    logic [NUM_MISS_PORTS-1:0]                      port_wb_hit;
    logic [NUM_MISS_PORTS-1:0]                      hit;
    mshr_idx_t [NUM_MISS_PORTS-1:0]                 hit_idx;
    logic [NUM_MISS_PORTS-1:0][MERGED_CNT_W-1:0]    hit_loads;
    logic [NUM_MISS_PORTS-1:0]                      hit_waiting;
    id_t [NUM_MISS_PORTS-1:0]                       hit_id;
    logic [NUM_MISS_PORTS-1:0]                      hit_no_merge;
    logic [NUM_MISS_PORTS-1:0]                      reclaimed_sent;
    logic [NUM_MISS_PORTS-1:0]                      adopted;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;

  mdl_mshr_search #(
      .MSHR_ENTRIES   (MSHR_ENTRIES),
      .ONESHOT_ENTRIES(ONESHOT_ENTRIES)
  ) u_original (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .lane_line_i       (lane_line_i),
      .lane_id_search_i  (lane_id_search_i),
      .lane_wb_hit_i     (lane_wb_hit_i),
      .ack_queued_i      (ack_queued_i),
      .lane_line_q_i     (lane_line_q_i),
      .req_sent_i        (req_sent_i),
      .header_i          (header_i),
      .valid_i           (valid_i),
      .line_i            (line_i),
      .write_i           (write_i),
      .no_merge_i        (no_merge_i),
      .loads_i           (loads_i),
      .waiting_i         (waiting_i),
      .id_i              (id_i),
      .oneshot_valid_i   (oneshot_valid_i),
      .oneshot_line_i    (oneshot_line_i),
      .oneshot_pushed_i  (oneshot_pushed_i),
      .fill_in_s3_i      (fill_in_s3_i),
      .fill_line_i       (fill_line_i),
      .miss_req_i        (miss_req_i),
      .take_i            (take_i),
      .adopt_i           (adopt_i),
      .reclaim_i         (reclaim_i),
      .entry_i           (entry_i),
      .id_update_i       (id_update_i),
      .port_entry_hit_o  (original.port_entry_hit),
      .port_oneshot_hit_o(original.port_oneshot_hit),
      .port_same_line_o  (original.port_same_line),
      .port_fill_race_o  (original.port_fill_race),
      .port_id_search_o  (original.port_id_search),
      .port_wb_hit_o     (original.port_wb_hit),
      .hit_o             (original.hit),
      .hit_idx_o         (original.hit_idx),
      .hit_loads_o       (original.hit_loads),
      .hit_waiting_o     (original.hit_waiting),
      .hit_id_o          (original.hit_id),
      .hit_no_merge_o    (original.hit_no_merge),
      .reclaimed_sent_o  (original.reclaimed_sent),
      .adopted_o         (original.adopted)
  );

  mdl_mshr_search_mutant #(
      .MSHR_ENTRIES   (MSHR_ENTRIES),
      .ONESHOT_ENTRIES(ONESHOT_ENTRIES)
  ) u_mutant (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .lane_line_i       (lane_line_i),
      .lane_id_search_i  (lane_id_search_i),
      .lane_wb_hit_i     (lane_wb_hit_i),
      .ack_queued_i      (ack_queued_i),
      .lane_line_q_i     (lane_line_q_i),
      .req_sent_i        (req_sent_i),
      .header_i          (header_i),
      .valid_i           (valid_i),
      .line_i            (line_i),
      .write_i           (write_i),
      .no_merge_i        (no_merge_i),
      .loads_i           (loads_i),
      .waiting_i         (waiting_i),
      .id_i              (id_i),
      .oneshot_valid_i   (oneshot_valid_i),
      .oneshot_line_i    (oneshot_line_i),
      .oneshot_pushed_i  (oneshot_pushed_i),
      .fill_in_s3_i      (fill_in_s3_i),
      .fill_line_i       (fill_line_i),
      .miss_req_i        (miss_req_i),
      .take_i            (take_i),
      .adopt_i           (adopt_i),
      .reclaim_i         (reclaim_i),
      .entry_i           (entry_i),
      .id_update_i       (id_update_i),
      .port_entry_hit_o  (mutant.port_entry_hit),
      .port_oneshot_hit_o(mutant.port_oneshot_hit),
      .port_same_line_o  (mutant.port_same_line),
      .port_fill_race_o  (mutant.port_fill_race),
      .port_id_search_o  (mutant.port_id_search),
      .port_wb_hit_o     (mutant.port_wb_hit),
      .hit_o             (mutant.hit),
      .hit_idx_o         (mutant.hit_idx),
      .hit_loads_o       (mutant.hit_loads),
      .hit_waiting_o     (mutant.hit_waiting),
      .hit_id_o          (mutant.hit_id),
      .hit_no_merge_o    (mutant.hit_no_merge),
      .reclaimed_sent_o  (mutant.reclaimed_sent),
      .adopted_o         (mutant.adopted)
  );

  // The module's own rules (no_outside_id_on_entry_line, answer_entry_in_range), taken as given
  logic [NUM_CORE_LANES-1:0] entry_on_line;
  logic [NUM_MISS_PORTS-1:0] entry_in_range;
  logic [NUM_CORE_LANES-1:0] outside_id_on_line;

  always_comb begin
    for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
      entry_on_line[lane] = 1'b0;
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        if (lane_line_i[lane].valid && valid_i[idx] && (line_i[idx] == lane_line_i[lane].line)) begin
          entry_on_line[lane] = 1'b1;
        end
      end
      outside_id_on_line[lane] = (lane_id_search_i[lane] != '0)
                              || (req_sent_i.valid && (header_i.owner != OWNER_MSHR)
                                  && (header_i.line == lane_line_i[lane].line));
    end
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      entry_in_range[port] = 32'(entry_i[port]) < MSHR_ENTRIES;
    end
  end

  always_comb begin
    if (rst_n) begin
      lanes_follow_rule : assume ((entry_on_line & outside_id_on_line) == '0);
      entries_in_range : assume (entry_in_range == '1);
      same_outputs : assert (original == mutant);
    end
  end

endmodule
