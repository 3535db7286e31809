// Proof that the parallel miss decision (mdl_mshr_class and mdl_mshr_decide) decides every
// port as the serial reference does, for any searches, counts, lists and late cancels. The
// reference sees a cancelled port, and a port that a cancel on its line stops, as no miss.
module mdl_mshr_decide_equiv
  import mdl_pkg::*;
#(
    parameter  int unsigned MSHR_ENTRIES    = 4,
    parameter  int unsigned ONESHOT_ENTRIES = 4,
    localparam int unsigned ONESHOT_CNT_W   = $clog2(ONESHOT_ENTRIES + 1),
    localparam int unsigned BUSY_W          = $clog2(MSHR_ENTRIES + 1)
) (
    input logic clk_i,

    input miss_mode_e       mode_i,
    input logic       [4:0] watermark_i,

    // Misses in their S3, with lines taken from a few bits so that ports can share them
    input logic     [NUM_MISS_PORTS-1:0]      valid_i,
    input op_kind_e [NUM_MISS_PORTS-1:0]      kind_i,
    input logic     [NUM_MISS_PORTS-1:0]      retried_i,
    input logic     [NUM_MISS_PORTS-1:0]      write_i,
    input logic     [NUM_MISS_PORTS-1:0][1:0] line_i,
    input logic     [NUM_MISS_PORTS-1:0]      cancel_i,

    // Searches of each line
    input logic       [NUM_MISS_PORTS-1:0]                      hit_i,
    input mshr_idx_t  [NUM_MISS_PORTS-1:0]                      hit_idx_i,
    input logic       [NUM_MISS_PORTS-1:0][   MERGED_CNT_W-1:0] hit_loads_i,
    input logic       [NUM_MISS_PORTS-1:0]                      hit_waiting_i,
    input id_t        [NUM_MISS_PORTS-1:0]                      hit_id_i,
    input logic       [NUM_MISS_PORTS-1:0]                      hit_no_merge_i,
    input logic       [NUM_MISS_PORTS-1:0]                      fill_race_i,
    input logic       [NUM_MISS_PORTS-1:0][ONESHOT_ENTRIES-1:0] oneshot_hit_i,
    input id_search_t [NUM_MISS_PORTS-1:0]                      id_search_i,
    input logic       [NUM_MISS_PORTS-1:0]                      wb_hit_i,

    // Lists, victims and rooms
    input logic      [   MSHR_ENTRIES-1:0] free_open_i,
    input logic      [   MSHR_ENTRIES-1:0] free_reserved_i,
    input logic      [ NUM_MISS_PORTS-1:0] victim_early_i,
    input logic      [ NUM_MISS_PORTS-1:0] victim_found_i,
    input mshr_idx_t [ NUM_MISS_PORTS-1:0] victim_idx_i,
    input logic      [ NUM_MISS_PORTS-1:0] victim_sent_i,
    input id_t       [ NUM_MISS_PORTS-1:0] victim_id_i,
    input logic      [         BUSY_W-1:0] busy_i,
    input logic      [             ID_W:0] prefetch_ids_i,
    input logic      [             ID_W:0] untracked_ids_i,
    input logic      [ONESHOT_ENTRIES-1:0] oneshot_busy_i,
    input logic      [  ONESHOT_CNT_W-1:0] oneshot_free_i,
    input logic      [         RQ_IDX_W:0] rq_room_i
);

  // Requests as the pipe offers them, and as the reference sees them after the cancels
  miss_req_t [NUM_MISS_PORTS-1:0]                     miss_req;
  miss_req_t [NUM_MISS_PORTS-1:0]                     ref_req;
  logic      [NUM_MISS_PORTS-1:0]                     demand;
  logic      [NUM_MISS_PORTS-1:0][NUM_MISS_PORTS-1:0] same_line;

  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      miss_req[port]            = '0;
      miss_req[port].valid      = valid_i[port];
      miss_req[port].write      = write_i[port];
      miss_req[port].op.kind    = kind_i[port];
      miss_req[port].op.retried = retried_i[port];
      miss_req[port].op.paddr   = {LINE_W'(line_i[port]), LINE_OFF_W'(0)};
      demand[port]              = kind_i[port] inside {OP_LOAD, OP_STORE};
    end
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      for (int other = 0; other < NUM_MISS_PORTS; other++) begin
        same_line[port][other] = line_i[port] == line_i[other];
      end
    end
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      ref_req[port]       = miss_req[port];
      ref_req[port].valid = valid_i[port] && !cancel_i[port];
      for (int other = 0; other < port; other++) begin
        if (same_line[port][other] && valid_i[other] && demand[other] && cancel_i[other]) begin
          ref_req[port].valid = 1'b0;
        end
      end
    end
  end

  // What the environment guarantees: demands on the lower ports, one answer per line from
  // every search, at most eight loads in an entry, and victim lists used from the first place,
  // the late list within the early one
  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      assume (hit_loads_i[port] <= MERGED_CNT_W'(MAX_MERGED));
      for (int other = port + 1; other < NUM_MISS_PORTS; other++) begin
        assume (!(valid_i[port] && !demand[port] && valid_i[other] && demand[other]));
        if (same_line[port][other]) begin
          assume (hit_i[port] == hit_i[other]);
          assume (hit_idx_i[port] == hit_idx_i[other]);
          assume (hit_loads_i[port] == hit_loads_i[other]);
          assume (hit_waiting_i[port] == hit_waiting_i[other]);
          assume (hit_id_i[port] == hit_id_i[other]);
          assume (hit_no_merge_i[port] == hit_no_merge_i[other]);
          assume (fill_race_i[port] == fill_race_i[other]);
          assume (oneshot_hit_i[port] == oneshot_hit_i[other]);
          assume (id_search_i[port] == id_search_i[other]);
          assume (wb_hit_i[port] == wb_hit_i[other]);
        end
      end
    end
    for (int pick = 0; pick < NUM_MISS_PORTS; pick++) begin
      assume (!victim_found_i[pick] || victim_early_i[pick]);
      if (pick > 0) begin
        assume (!victim_found_i[pick] || victim_found_i[pick-1]);
        assume (!victim_early_i[pick] || victim_early_i[pick-1]);
      end
    end
  end

  // Parallel decision
  miss_class_e [ NUM_MISS_PORTS-1:0]                     miss_class;
  logic        [ NUM_MISS_PORTS-1:0]                     alive;
  logic        [ NUM_MISS_PORTS-1:0][NUM_MISS_PORTS-1:0] leader;
  logic        [ NUM_MISS_PORTS-1:0][  MERGED_CNT_W-1:0] class_slot;
  logic        [ NUM_MISS_PORTS-1:0]                     oneshot_waiting;
  miss_rsp_t   [ NUM_MISS_PORTS-1:0]                     rsp;
  logic        [ NUM_MISS_PORTS-1:0]                     take;
  logic        [ NUM_MISS_PORTS-1:0]                     adopt;
  logic        [ NUM_MISS_PORTS-1:0]                     reclaim;
  logic        [ NUM_MISS_PORTS-1:0]                     add_load;
  logic        [ NUM_MISS_PORTS-1:0][               2:0] load_slot;
  logic        [ NUM_MISS_PORTS-1:0]                     add_store;
  id_update_t  [ NUM_MISS_PORTS-1:0]                     id_update;
  rq_push_t    [ NUM_MISS_PORTS-1:0]                     rq_push;
  mshr_req_t   [ NUM_MISS_PORTS-1:0]                     oneshot_push;
  logic        [ONESHOT_ENTRIES-1:0]                     oneshot_cancel;
  logic                                                  release_request;
  logic        [                1:0]                     reclaim_cnt;
  logic        [                1:0]                     pf_drop_cnt;
  logic        [                1:0]                     rq_retry_cnt;
  logic        [ NUM_MISS_PORTS-1:0][  MSHR_ENTRIES-1:0] victim_mask;
  logic        [ NUM_MISS_PORTS-1:0][  MSHR_ENTRIES-1:0] take_mask;
  logic        [ NUM_MISS_PORTS-1:0][  MSHR_ENTRIES-1:0] merge_mask;
  logic        [ NUM_MISS_PORTS-1:0]                     adopt_plan;

  always_comb begin
    for (int pick = 0; pick < NUM_MISS_PORTS; pick++) begin
      victim_mask[pick] = victim_found_i[pick] ? MSHR_ENTRIES'(1) << victim_idx_i[pick] : '0;
    end
  end

  mdl_mshr_class #(
      .ONESHOT_ENTRIES(ONESHOT_ENTRIES)
  ) u_class (
      .clk_i            (clk_i),
      .rst_ni           (1'b1),
      .miss_req_i       (miss_req),
      .hit_i            (hit_i),
      .hit_loads_i      (hit_loads_i),
      .hit_waiting_i    (hit_waiting_i),
      .hit_no_merge_i   (hit_no_merge_i),
      .fill_race_i      (fill_race_i),
      .same_line_i      (same_line),
      .oneshot_hit_i    (oneshot_hit_i),
      .oneshot_busy_i   (oneshot_busy_i),
      .id_search_i      (id_search_i),
      .wb_hit_i         (wb_hit_i),
      .cancel_i         (cancel_i),
      .class_o          (miss_class),
      .alive_o          (alive),
      .leader_o         (leader),
      .load_slot_o      (class_slot),
      .oneshot_waiting_o(oneshot_waiting)
  );

  mdl_mshr_decide #(
      .MSHR_ENTRIES   (MSHR_ENTRIES),
      .ONESHOT_ENTRIES(ONESHOT_ENTRIES)
  ) u_decide (
      .clk_i            (clk_i),
      .rst_ni           (1'b1),
      .mode_i           (mode_i),
      .watermark_i      (watermark_i),
      .miss_req_i       (miss_req),
      .alive_i          (alive),
      .class_i          (miss_class),
      .leader_i         (leader),
      .load_slot_i      (class_slot),
      .oneshot_waiting_i(oneshot_waiting),
      .hit_idx_i        (hit_idx_i),
      .hit_id_i         (hit_id_i),
      .oneshot_hit_i    (oneshot_hit_i),
      .id_search_i      (id_search_i),
      .free_open_i      (free_open_i),
      .free_reserved_i  (free_reserved_i),
      .victim_early_i   (victim_early_i),
      .victim_found_i   (victim_found_i),
      .victim_idx_i     (victim_idx_i),
      .victim_mask_i    (victim_mask),
      .victim_sent_i    (victim_sent_i),
      .victim_id_i      (victim_id_i),
      .busy_i           (busy_i),
      .prefetch_ids_i   (prefetch_ids_i),
      .untracked_ids_i  (untracked_ids_i),
      .oneshot_free_i   (oneshot_free_i),
      .rq_room_i        (rq_room_i),
      .rsp_o            (rsp),
      .take_o           (take),
      .adopt_o          (adopt),
      .reclaim_o        (reclaim),
      .add_load_o       (add_load),
      .load_slot_o      (load_slot),
      .add_store_o      (add_store),
      .id_update_o      (id_update),
      .rq_push_o        (rq_push),
      .oneshot_push_o   (oneshot_push),
      .oneshot_cancel_o (oneshot_cancel),
      .release_o        (release_request),
      .take_mask_o      (take_mask),
      .merge_mask_o     (merge_mask),
      .adopt_plan_o     (adopt_plan),
      .reclaim_cnt_o    (reclaim_cnt),
      .pf_drop_cnt_o    (pf_drop_cnt),
      .rq_retry_cnt_o   (rq_retry_cnt)
  );

  // Serial reference
  miss_rsp_t  [ NUM_MISS_PORTS-1:0]      ref_rsp;
  logic       [ NUM_MISS_PORTS-1:0]      ref_take;
  logic       [ NUM_MISS_PORTS-1:0]      ref_adopt;
  logic       [ NUM_MISS_PORTS-1:0]      ref_reclaim;
  logic       [ NUM_MISS_PORTS-1:0]      ref_add_load;
  logic       [ NUM_MISS_PORTS-1:0][2:0] ref_load_slot;
  logic       [ NUM_MISS_PORTS-1:0]      ref_add_store;
  id_update_t [ NUM_MISS_PORTS-1:0]      ref_id_update;
  rq_push_t   [ NUM_MISS_PORTS-1:0]      ref_rq_push;
  mshr_req_t  [ NUM_MISS_PORTS-1:0]      ref_oneshot_push;
  logic       [ONESHOT_ENTRIES-1:0]      ref_oneshot_cancel;
  logic                                  ref_release;
  logic       [                1:0]      ref_reclaim_cnt;
  logic       [                1:0]      ref_pf_drop_cnt;
  logic       [                1:0]      ref_rq_retry_cnt;

  mdl_mshr_decide_ref #(
      .MSHR_ENTRIES   (MSHR_ENTRIES),
      .ONESHOT_ENTRIES(ONESHOT_ENTRIES)
  ) u_ref (
      .mode_i          (mode_i),
      .watermark_i     (watermark_i),
      .miss_req_i      (ref_req),
      .hit_i           (hit_i),
      .hit_idx_i       (hit_idx_i),
      .hit_loads_i     (hit_loads_i),
      .hit_waiting_i   (hit_waiting_i),
      .hit_id_i        (hit_id_i),
      .hit_no_merge_i  (hit_no_merge_i),
      .fill_race_i     (fill_race_i),
      .same_line_i     (same_line),
      .oneshot_hit_i   (oneshot_hit_i),
      .id_search_i     (id_search_i),
      .wb_hit_i        (wb_hit_i),
      .free_open_i     (free_open_i),
      .free_reserved_i (free_reserved_i),
      .victim_found_i  (victim_found_i),
      .victim_idx_i    (victim_idx_i),
      .victim_sent_i   (victim_sent_i),
      .victim_id_i     (victim_id_i),
      .busy_i          (busy_i),
      .prefetch_ids_i  (prefetch_ids_i),
      .untracked_ids_i (untracked_ids_i),
      .oneshot_busy_i  (oneshot_busy_i),
      .oneshot_free_i  (oneshot_free_i),
      .rq_room_i       (rq_room_i),
      .rsp_o           (ref_rsp),
      .take_o          (ref_take),
      .adopt_o         (ref_adopt),
      .reclaim_o       (ref_reclaim),
      .add_load_o      (ref_add_load),
      .load_slot_o     (ref_load_slot),
      .add_store_o     (ref_add_store),
      .id_update_o     (ref_id_update),
      .rq_push_o       (ref_rq_push),
      .oneshot_push_o  (ref_oneshot_push),
      .oneshot_cancel_o(ref_oneshot_cancel),
      .release_o       (ref_release),
      .reclaim_cnt_o   (ref_reclaim_cnt),
      .pf_drop_cnt_o   (ref_pf_drop_cnt),
      .rq_retry_cnt_o  (ref_rq_retry_cnt)
  );

  // The parallel decision gives one-shot pushes by port, the reference by place
  mshr_req_t [NUM_MISS_PORTS-1:0] packed_push;

  always_comb begin
    int unsigned place;
    place       = 0;
    packed_push = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (oneshot_push[port].valid) begin
        packed_push[place] = oneshot_push[port];
        place              = place + 1;
      end
    end
  end

  // The lists as the file forms them: open and reserved entries apart, and the victims found
  // on distinct entries that are in neither list
  logic lists_apart;

  always_comb begin
    lists_apart = (free_open_i & free_reserved_i) == '0;
    for (int pick = 0; pick < NUM_MISS_PORTS; pick++) begin
      if (victim_found_i[pick] && ((victim_mask[pick] & (free_open_i | free_reserved_i)) != '0)) begin
        lists_apart = 1'b0;
      end
      for (int other = 0; other < pick; other++) begin
        if ((victim_mask[pick] & victim_mask[other]) != '0) begin
          lists_apart = 1'b0;
        end
      end
    end
  end

  // A cancelled port answers MISS_REPLAY, where the reference has no miss
  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      assert (rsp[port].valid == valid_i[port]);
      if (valid_i[port] && !ref_req[port].valid) begin
        assert (rsp[port].act == MISS_REPLAY);
      end
      if (ref_req[port].valid) begin
        assert (rsp[port].act == ref_rsp[port].act);
        if (rsp[port].act inside {MISS_MERGED, MISS_ALLOCATED}) begin
          assert (rsp[port].entry == ref_rsp[port].entry);
        end
      end
      assert (take[port] == ref_take[port]);
      assert (adopt[port] == ref_adopt[port]);
      assert (reclaim[port] == ref_reclaim[port]);
      assert (add_load[port] == ref_add_load[port]);
      assert (add_store[port] == ref_add_store[port]);
      if (add_load[port]) begin
        assert (load_slot[port] == ref_load_slot[port]);
      end
      assert (id_update[port] == ref_id_update[port]);
      assert (rq_push[port] == ref_rq_push[port]);
      assert (packed_push[port] == ref_oneshot_push[port]);

      // The entry writes select their fields by the masks and gate them by the take alone.
      // That is sound when a take's mask names its entry and the take masks never meet.
      if (ref_take[port]) begin
        assert (take_mask[port] == MSHR_ENTRIES'(1) << ref_rsp[port].entry);
        assert (adopt_plan[port] == ref_adopt[port]);
      end
      if (ref_add_load[port] || ref_add_store[port]) begin
        assert (merge_mask[port] == MSHR_ENTRIES'(1) << ref_rsp[port].entry);
      end
      for (int other = port + 1; other < NUM_MISS_PORTS; other++) begin
        if (lists_apart) begin
          assert ((take_mask[port] & take_mask[other]) == '0);
        end
      end
    end
    assert (oneshot_cancel == ref_oneshot_cancel);
    assert (release_request == ref_release);
    assert (reclaim_cnt == ref_reclaim_cnt);
    assert (pf_drop_cnt == ref_pf_drop_cnt);
    assert (rq_retry_cnt == ref_rq_retry_cnt);
  end

endmodule
