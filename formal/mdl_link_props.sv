// Properties of the request and response channels, bound into mdl_link
module mdl_link_props
  import mdl_pkg::*;
#(
    // The formal top watches one symbolic ID, the simulation every ID
    parameter bit ALL_IDS = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // ID under watch, held constant in the formal top
    input id_t watch_id_i,

    // Only the IDs, opcodes and valid bits of the flits are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                     req_valid_o,
    input logic                     req_ready_i,
    input req_flit_t                req_o,
    input logic                     req_credit_i,
    input logic                     rsp_valid_i,
    input logic                     rsp_ready_o,
    input rsp_flit_t                rsp_i,
    input id_event_t                wd_release_i,
    input logic                     hdr_take,
    input id_t                      alloc_id,
    input logic                     rsp_take,
    input rsp_flit_t                rsp_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     ack_take,
    input id_t                      ack_pop_id,
    input logic      [CREDIT_W-1:0] credit_q,

    // Late responses of retired IDs
    input logic                  rsp_valid_q,
    input logic                  rsp_retired_q,
    input logic                  beat1_expected_q,
    input logic                  route_late_q,
    input id_t                   rsp_beat1_id_q,
    input logic                  late_ack_valid_q,
    input id_t                   late_ack_id_q,
    input logic [WB_ID_BASE-1:0] retired_q
);

  `include "mdl_assert.svh"

  localparam int unsigned COUNT_W = 8;

  logic req_fire;
  logic rsp_fire;

  assign req_fire = req_valid_o && req_ready_i;
  assign rsp_fire = rsp_valid_i && rsp_ready_o;

  localparam int unsigned NUM_WATCH = ALL_IDS ? NUM_IDS : 1;

  logic [NUM_WATCH-1:0] reissue;
  logic [NUM_WATCH-1:0] alloc_live;
  logic [NUM_WATCH-1:0] answer_twice;

  for (genvar watch = 0; watch < NUM_WATCH; watch++) begin : g_watch
    id_t watch_id;

    assign watch_id = ALL_IDS ? id_t'(watch) : watch_id_i;

    // Life of the watched ID as the home node sees it. A flit's CompAck is taken before its
    // header, so an ID acknowledged and sent again in one flit is legal. Software may release
    // a retired ID whose late response never came, and the ID's life ends there.
    logic home_live_q;
    logic acked_now;
    logic issued_now;

    assign acked_now = req_fire && req_o.ack_valid && (req_o.ack_id == watch_id);
    assign issued_now = req_fire && req_o.hdr_valid && (req_o.hdr_id == watch_id);
    assign reissue[watch] = issued_now && home_live_q && !acked_now;

    // Responses handed on by the link for the watched ID since it was allocated
    logic link_live_q;
    logic answered_q;
    logic first_flit;
    logic answer_now;

    assign first_flit = rsp_take && !((rsp_q.op == RSP_DATA) && rsp_q.beat);
    assign answer_now = first_flit && (rsp_q.id == watch_id);
    assign answer_twice[watch] = answer_now && (answered_q || !link_live_q);
    assign alloc_live[watch] = hdr_take && (alloc_id == watch_id) && link_live_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        home_live_q <= 1'b0;
        link_live_q <= 1'b0;
        answered_q  <= 1'b0;
      end else begin
        if (acked_now || (wd_release_i.valid && (wd_release_i.id == watch_id))) begin
          home_live_q <= 1'b0;
        end
        if (rsp_fire && (rsp_i.id == watch_id) && (rsp_i.op != RSP_DATA)) begin
          home_live_q <= 1'b0;
        end
        if (issued_now) begin
          home_live_q <= 1'b1;
        end

        if (answer_now) begin
          answered_q <= 1'b1;
          if (rsp_q.op != RSP_DATA) begin
            link_live_q <= 1'b0;
          end
        end
        if (ack_take && (ack_pop_id == watch_id)) begin
          link_live_q <= 1'b0;
        end
        if (hdr_take && (alloc_id == watch_id)) begin
          link_live_q <= 1'b1;
          answered_q  <= 1'b0;
        end
      end
    end

  end

  // Credits granted by the home node less headers taken
  logic [COUNT_W-1:0] credit_balance_q;
  logic [COUNT_W-1:0] credit_balance_d;
  logic               credit_negative;

  always_comb begin
    credit_balance_d = credit_balance_q + COUNT_W'(req_credit_i) - COUNT_W'(hdr_take);
    credit_negative  = credit_balance_d[COUNT_W-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_balance_q <= '0;
    end else begin
      credit_balance_q <= credit_balance_d;
    end
  end

  // Write-back beats: beat 0 rides with its WRITE_BACK or WRITE_CLEAN header, beat 1 in the
  // next flit
  logic beat1_due_q;
  logic hdr_with_data;

  assign hdr_with_data = req_o.hdr_valid
                      && ((req_o.hdr_op == REQ_WRITE_BACK) || (req_o.hdr_op == REQ_WRITE_CLEAN));

  id_t  beat1_id_q;
  logic beat_out_of_order;

  always_comb begin
    beat_out_of_order = 1'b0;
    if (req_fire) begin
      if (beat1_due_q) begin
        beat_out_of_order = !req_o.wb_valid || !req_o.wb_beat || (req_o.wb_id != beat1_id_q)
                         || hdr_with_data;
      end else if (req_o.wb_valid) begin
        beat_out_of_order = req_o.wb_beat || !hdr_with_data || (req_o.hdr_id != req_o.wb_id);
      end else begin
        beat_out_of_order = hdr_with_data;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat1_due_q <= 1'b0;
      beat1_id_q  <= '0;
    end else if (req_fire) begin
      beat1_due_q <= hdr_with_data;
      beat1_id_q  <= req_o.hdr_id;
    end
  end

  // A response is handled as late, and a late CompAck is owed, only for an ID that is still
  // retired
  function automatic logic is_retired(logic [WB_ID_BASE-1:0] retired, id_t id);
    logic found;
    found = 1'b0;
    for (int read_id = 0; read_id < WB_ID_BASE; read_id++) begin
      if (id == id_t'(read_id)) begin
        found = retired[read_id];
      end
    end
    return found;
  endfunction

  logic late_bad;

  assign late_bad = (rsp_retired_q && !(rsp_valid_q && is_retired(
      retired_q, rsp_q.id
  ))) || (beat1_expected_q && route_late_q && !is_retired(
      retired_q, rsp_beat1_id_q
  )) || (late_ack_valid_q && !is_retired(
      retired_q, late_ack_id_q
  ));

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      id_not_reissued : assert (reissue == '0);
      id_not_reallocated : assert (alloc_live == '0);
      one_response_per_id : assert (answer_twice == '0);
      credits_not_negative : assert (!credit_negative);
      credit_count_matches : assert (credit_balance_q == COUNT_W'(credit_q));
      write_back_beats_in_order : assert (!beat_out_of_order);
      late_only_for_retired : assert (!late_bad);
    end
  end
`else
  `MDL_ASSERT(id_not_reissued, reissue == '0)
  `MDL_ASSERT(id_not_reallocated, alloc_live == '0)
  `MDL_ASSERT(one_response_per_id, answer_twice == '0)
  `MDL_ASSERT(credits_not_negative, !credit_negative)
  `MDL_ASSERT(credit_count_matches, credit_balance_q == COUNT_W'(credit_q))
  `MDL_ASSERT(write_back_beats_in_order, !beat_out_of_order)
  `MDL_ASSERT(late_only_for_retired, !late_bad)
`endif

endmodule
