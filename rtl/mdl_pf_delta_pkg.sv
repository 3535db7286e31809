// Types and helpers of the delta engine's update
package mdl_pf_delta_pkg;

  import mdl_pkg::*;
  import mdl_pf_pkg::*;

  // Moves of one to three steps along a locked pattern
  localparam int unsigned SKIPS = 3;
  localparam int unsigned TARGET_W = PF_PAGE_LINE_W + 3;

  typedef logic signed [TARGET_W-1:0] target_t;
  typedef logic signed [PF_LINE_W-1:0] line_delta_t;

  // Sums of the first one to three steps of the pattern after each place,
  // by place and step count
  typedef target_t [PF_DEGREE:1] step_sums_t;
  typedef step_sums_t [PF_PERIOD_MAX-1:0] place_sums_t;

  // Values that follow from an entry and travel beside it, so that no update
  // has to add them up: the step sums, the lines one to three steps ahead of
  // last, and the lines P1 to P6 that the pattern passed
  typedef struct packed {
    logic [PF_PERIOD_MAX:1]  period_is;
    place_sums_t             sums;
    pf_line_t [SKIPS:1]      ahead;
    pf_line_t [PF_HISTORY:1] passed;
  } derived_t;

  // Place in the history of the step j places after last, at period p, and a
  // value taken modulo p. Both are only called with constants.
  function automatic int place_after(int p, int j);
    int place;
    place = -j;
    for (int turn = 0; turn < 16; turn++) begin
      if (place < 0) begin
        place = place + p;
      end
    end
    return place;
  endfunction

  function automatic int wrap(int value, int p);
    int result;
    result = value;
    for (int turn = 0; turn < 16; turn++) begin
      if (result < 0) begin
        result = result + p;
      end else if (result >= p) begin
        result = result - p;
      end
    end
    return result;
  endfunction

  function automatic line_delta_t widen(pf_step_t step);
    return line_delta_t'(step);
  endfunction

  function automatic target_t to_target(pf_step_t step);
    return target_t'(step);
  endfunction

  // Adds on the update loop use a written-out parallel-prefix carry, because
  // the plain sums missed the clock there in full-size synthesis. Narrower
  // operands are sign-extended and the sum cut back.
  function automatic pf_line_t fast_add(pf_line_t a, pf_line_t b, logic carry_in);
    pf_line_t generate_bits;
    pf_line_t propagate_bits;
    pf_line_t carry;
    generate_bits    = a & b;
    propagate_bits   = a ^ b;
    generate_bits[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    for (int span = 1; span < PF_LINE_W; span = span * 2) begin
      for (int bit_index = PF_LINE_W - 1; bit_index >= span; bit_index--) begin
        generate_bits[bit_index] = generate_bits[bit_index] |
            (propagate_bits[bit_index] & generate_bits[bit_index-span]);
        propagate_bits[bit_index] = propagate_bits[bit_index] & propagate_bits[bit_index-span];
      end
    end
    carry = {generate_bits[PF_LINE_W-2:0], carry_in};
    return (a ^ b) ^ carry;
  endfunction

  // Carry-free test of a + b == k. The carry into each bit is what it must be
  // if the sum is k, so every bit is checked on its own.
  function automatic logic sum_equals(pf_line_t a, pf_line_t b, pf_line_t k);
    pf_line_t carry;
    carry = ((a & b) | ((a | b) & ~k)) << 1;
    return (a ^ b ^ k) == carry;
  endfunction

  // A start plus three steps, reduced to two terms in carry-save form and
  // added once
  function automatic target_t step_sum(target_t start, pf_step_t first, pf_step_t second,
                                       pf_step_t third);
    target_t a;
    target_t b;
    target_t c;
    target_t partial;
    target_t carry;
    target_t final_partial;
    target_t final_carry;
    a             = to_target(first);
    b             = to_target(second);
    c             = to_target(third);
    partial       = start ^ a ^ b;
    carry         = ((start & a) | (start & b) | (a & b)) <<< 1;
    final_partial = partial ^ carry ^ c;
    final_carry   = ((partial & carry) | (partial & c) | (carry & c)) <<< 1;
    return target_t'(fast_add(pf_line_t'(final_partial), pf_line_t'(final_carry), 1'b0));
  endfunction

  // A line plus up to three steps, in carry-save form and one add
  function automatic pf_line_t line_plus_steps(pf_line_t base, pf_step_t first, pf_step_t second,
                                               pf_step_t third);
    pf_line_t a;
    pf_line_t b;
    pf_line_t c;
    pf_line_t partial;
    pf_line_t carry;
    pf_line_t final_partial;
    pf_line_t final_carry;
    a             = pf_line_t'(widen(first));
    b             = pf_line_t'(widen(second));
    c             = pf_line_t'(widen(third));
    partial       = base ^ a ^ b;
    carry         = ((base & a) | (base & b) | (a & b)) << 1;
    final_partial = partial ^ carry ^ c;
    final_carry   = ((partial & carry) | (partial & c) | (carry & c)) << 1;
    return fast_add(final_partial, final_carry, 1'b0);
  endfunction

  // Step sums of a history locked on its own period
  function automatic place_sums_t sums_of(pf_history_t [PF_HISTORY-1:0] history,
                                          pf_period_t length);
    place_sums_t sums;
    sums = '0;
    for (int p = 1; p <= PF_PERIOD_MAX; p++) begin
      if (length == PF_PERIOD_W'(p)) begin
        for (int place = 0; place < p; place++) begin
          sums[place][1] = step_sum('0, history[place_after(p, place+1)].step, '0, '0);
          sums[place][2] = step_sum('0, history[place_after(p, place+1)].step,
                                    history[place_after(p, place+2)].step, '0);
          sums[place][3] = step_sum(
              '0,
              history[place_after(
                  p, place+1
              )].step,
              history[place_after(
                  p, place+2
              )].step,
              history[place_after(
                  p, place+3)].step
          );
        end
      end
    end
    return sums;
  endfunction

  // Step sums of the history with a delta of h(p-1) shifted in, which is what
  // a new lock on period p takes
  function automatic pf_step_t locked_step(pf_history_t [PF_HISTORY-1:0] history, int p, int place);
    return (place == 0) ? history[p-1].step : history[place-1].step;
  endfunction

  function automatic place_sums_t lock_sums(pf_history_t [PF_HISTORY-1:0] history, int p);
    place_sums_t sums;
    sums = '0;
    for (int place = 0; place < p; place++) begin
      sums[place][1] = step_sum('0, locked_step(history, p, place_after(p, place + 1)), '0, '0);
      sums[place][2] = step_sum(
          '0,
          locked_step(
              history, p, place_after(p, place + 1)
          ),
          locked_step(
              history, p, place_after(p, place + 2)
          ),
          '0
      );
      sums[place][3] = step_sum(
          '0,
          locked_step(
              history, p, place_after(p, place + 1)
          ),
          locked_step(
              history, p, place_after(p, place + 2)
          ),
          locked_step(
              history, p, place_after(p, place + 3))
      );
    end
    return sums;
  endfunction

  // Everything that travels beside a stored entry, formed from its last line,
  // history and period
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic derived_t derived_of(pf_delta_entry_t stored);
    derived_t    derived;
    line_delta_t back;
    for (int p = 1; p <= PF_PERIOD_MAX; p++) begin
      derived.period_is[p] = (stored.period == PF_PERIOD_W'(p));
    end
    derived.sums = sums_of(stored.history, stored.period);
    for (int k = 1; k <= SKIPS; k++) begin
      derived.ahead[k] = stored.last + pf_line_t'(line_delta_t'(derived.sums[0][k]));
    end
    back = '0;
    for (int place = 1; place <= PF_HISTORY; place++) begin
      back                  = back + widen(stored.history[place-1].step);
      derived.passed[place] = stored.last - pf_line_t'(back);
    end
    return derived;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
