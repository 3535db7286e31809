// Victim way for a maintenance-lane set.
// An invalid eligible way is taken first (lowest index), otherwise the tree-PLRU way.
// When the PLRU path leads into a subtree with no eligible way, the walk turns to the
// sibling subtree at that node, so the choice stays deterministic and close to PLRU order.
module mdl_victim
  import mdl_pkg::*;
(
    input  tag_entry_t [NUM_WAYS-1:0] ways_i,
    input  plru_t                     plru_i,
    input  set_t                      set_i,
    input  way_mask_t                 busy_ways_i,
    output logic                      found_o,
    output way_t                      way_o,
    output logic                      dirty_o,
    output line_t                     line_o,
    output logic                      clean_found_o,
    output way_t                      clean_way_o
);

  // Ways under each PLRU node, lower half and upper half
  localparam way_mask_t [PLRU_W-1:0] NODE_LOW = {
    12'h400,
    12'h100,
    12'h300,
    12'h040,
    12'h010,
    12'h004,
    12'h001,
    12'h030,
    12'h003,
    12'h00F,
    12'h0FF
  };
  localparam way_mask_t [PLRU_W-1:0] NODE_HIGH = {
    12'h800,
    12'h200,
    12'hC00,
    12'h080,
    12'h020,
    12'h008,
    12'h002,
    12'h0C0,
    12'h00C,
    12'h0F0,
    12'hF00
  };

  // Steer every node away from a half with no candidate
  function automatic plru_t plru_steer(plru_t plru, way_mask_t candidates);
    plru_t steered;
    for (int unsigned node = 0; node < PLRU_W; node++) begin
      if ((candidates & NODE_LOW[node]) == '0) begin
        steered[node] = 1'b1;
      end else if ((candidates & NODE_HIGH[node]) == '0) begin
        steered[node] = 1'b0;
      end else begin
        steered[node] = plru[node];
      end
    end
    return steered;
  endfunction

  function automatic way_t first_way(way_mask_t ways);
    way_t way;
    way = '0;
    for (int way_idx = NUM_WAYS - 1; way_idx >= 0; way_idx--) begin
      if (ways[way_idx]) begin
        way = way_t'(way_idx);
      end
    end
    return way;
  endfunction

  way_mask_t eligible;
  way_mask_t invalid;
  way_mask_t clean;
  way_t      plru_way;
  way_t      plru_clean_way;
  tag_t      victim_tag;
  logic      victim_dirty;

  // Candidate classes
  always_comb begin
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      eligible[way] = !ways_i[way].state.lost && !busy_ways_i[way];
      invalid[way]  = eligible[way] && !ways_i[way].state.valid;
      clean[way]    = eligible[way] && ways_i[way].state.valid && !ways_i[way].state.dirty;
    end
  end

  assign plru_way       = plru_victim(plru_steer(plru_i, eligible));
  assign plru_clean_way = plru_victim(plru_steer(plru_i, clean));

  // Way numbers 12 to 15 select nothing
  always_comb begin
    victim_tag   = '0;
    victim_dirty = 1'b0;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      if (way_o == way_t'(way)) begin
        victim_tag   = ways_i[way].tag;
        victim_dirty = ways_i[way].state.valid && ways_i[way].state.dirty;
      end
    end
  end

  // Any victim
  assign found_o       = eligible != '0;
  assign way_o         = (invalid != '0) ? first_way(invalid) : plru_way;
  assign dirty_o       = victim_dirty;
  assign line_o        = {victim_tag, set_i};

  // Victim that needs no write-back
  assign clean_found_o = (invalid | clean) != '0;
  assign clean_way_o   = (invalid != '0) ? first_way(invalid) : plru_clean_way;

endmodule
