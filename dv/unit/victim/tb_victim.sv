// Victim choice against the replacement rule: an eligible invalid way first,
// else the tree-PLRU way, which is taken whenever it is eligible itself
module tb_victim #(
    parameter int unsigned NUM_TRIALS = 20000
);

  import mdl_pkg::*;

  tag_entry_t [NUM_WAYS-1:0] ways;
  plru_t                     plru;
  set_t                      set;
  way_mask_t                 busy;
  logic                      found;
  way_t                      way;
  logic                      dirty;
  line_t                     line;
  logic                      clean_found;
  way_t                      clean_way;

  int unsigned               errors;
  int unsigned               checks;
  int unsigned               plru_picks;

  mdl_victim u_dut (
      .ways_i       (ways),
      .plru_i       (plru),
      .set_i        (set),
      .busy_ways_i  (busy),
      .found_o      (found),
      .way_o        (way),
      .dirty_o      (dirty),
      .line_o       (line),
      .clean_found_o(clean_found),
      .clean_way_o  (clean_way)
  );

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("%s", what);
    end
  endtask

  // Bit 0 picks ways 0-7 (0) or 8-11 (1). The 8-way tree is bits 1-7 breadth
  // first and the 4-way tree bits 8-10, and a bit of 1 leads to the upper half.
  function automatic int unsigned model_plru_way(plru_t bits);
    int unsigned upper;
    int unsigned pair;
    if (!bits[0]) begin
      upper = int'(bits[1]);
      pair  = int'(bits[2+upper]);
      return 4 * upper + 2 * pair + int'(bits[4+2*upper+pair]);
    end
    upper = int'(bits[8]);
    return 8 + 2 * upper + int'(bits[9+upper]);
  endfunction

  // One choice: any invalid candidate, else the PLRU way if it is a candidate,
  // else some candidate
  task automatic check_choice(string what, way_mask_t candidates, way_mask_t invalid,
                              logic got_found, way_t got_way);
    int unsigned plru_way;
    plru_way = model_plru_way(plru);
    checks++;
    if (got_found !== (candidates != '0)) begin
      fail($sformatf("%s: found %b with candidates %b", what, got_found, candidates));
    end else if (invalid != '0) begin
      if (int'(got_way) >= NUM_WAYS || !invalid[got_way]) begin
        fail($sformatf("%s: way %0d, expected one of the invalid candidates %b", what, got_way,
                       invalid));
      end
    end else if (candidates[plru_way]) begin
      plru_picks++;
      if (int'(got_way) != plru_way) begin
        fail($sformatf("%s: way %0d, expected the PLRU way %0d (plru %b)", what, got_way, plru_way,
                       plru));
      end
    end else if (candidates != '0 && (int'(got_way) >= NUM_WAYS || !candidates[got_way])) begin
      fail($sformatf("%s: way %0d is not a candidate (%b)", what, got_way, candidates));
    end
  endtask

  task automatic check();
    way_mask_t eligible;
    way_mask_t invalid;
    way_mask_t clean;
    for (int unsigned index = 0; index < NUM_WAYS; index++) begin
      eligible[index] = !ways[index].state.lost && !busy[index];
      invalid[index]  = eligible[index] && !ways[index].state.valid;
      clean[index]    = eligible[index] && ways[index].state.valid && !ways[index].state.dirty;
    end

    check_choice("victim", eligible, invalid, found, way);
    check_choice("clean victim", invalid | clean, invalid, clean_found, clean_way);

    if (found && int'(way) < NUM_WAYS) begin
      if (dirty !== (ways[way].state.valid && ways[way].state.dirty) ||
          line !== {ways[way].tag, set}) begin
        fail($sformatf("victim way %0d: dirty %b line %h, expected %b %h", way, dirty, line,
                       ways[way].state.valid && ways[way].state.dirty, {ways[way].tag, set}));
      end
    end
  endtask

  // Sets from empty to full, with few or many lost and busy ways
  task automatic drive();
    int unsigned fill;
    int unsigned blocked;
    fill    = $urandom_range(4);
    blocked = $urandom_range(3);
    for (int unsigned index = 0; index < NUM_WAYS; index++) begin
      ways[index]                = '0;
      ways[index].tag            = tag_t'({$urandom(), $urandom()});
      ways[index].state.valid    = $urandom_range(3) < fill;
      ways[index].state.writable = ways[index].state.valid && $urandom_range(1);
      ways[index].state.dirty    = ways[index].state.writable && $urandom_range(1);
      ways[index].state.lost     = $urandom_range(15) < blocked;
      busy[index]                = $urandom_range(7) < blocked;
    end
    plru = plru_t'($urandom());
    set  = set_t'($urandom());
  endtask

  initial begin
    errors     = 0;
    checks     = 0;
    plru_picks = 0;
    for (int unsigned trial = 0; trial < NUM_TRIALS; trial++) begin
      drive();
      #1;
      check();
    end

    if (plru_picks == 0) begin
      fail("no PLRU choice was checked");
    end
    if (errors == 0) begin
      $display("tb_victim: %0d choices checked, %0d of them PLRU ways", checks, plru_picks);
      $display("1 passed, 0 failed");
    end else begin
      $display("tb_victim: %0d of %0d checks failed", errors, checks);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
