// AMO arithmetic on a 64-bit word or on one 32-bit half of it
module mdl_amo_alu
  import mdl_pkg::*;
(
    input  amo_op_e op_i,
    input  logic    double_i,
    input  logic    high_i,
    input  word_t   old_i,
    input  word_t   a_i,
    input  word_t   b_i,
    output word_t   result_o
);

  localparam int unsigned HALF_W = WORD_W / 2;
  localparam int unsigned CARRY_W = WORD_W + 1;
  localparam int unsigned LEVELS = $clog2(CARRY_W);

  // Carry into each bit of a + b + carry_in and out of the top bit, from a Kogge-Stone
  // prefix over the generate and propagate terms. Position 0 stands for the carry in.
  // The prefix is written out because synthesis builds the add and the compare of a
  // plain + and < as ripple chains, which miss the clock.
  function automatic logic [CARRY_W-1:0] carries(word_t a, word_t b, logic carry_in);
    logic [CARRY_W-1:0] gen_terms;
    logic [CARRY_W-1:0] prop_terms;
    logic [CARRY_W-1:0] gen_next;
    logic [CARRY_W-1:0] prop_next;
    gen_terms  = {a & b, carry_in};
    prop_terms = {a ^ b, 1'b0};
    for (int level = 0; level < LEVELS; level++) begin
      gen_next  = gen_terms;
      prop_next = prop_terms;
      for (int position = 2 ** level; position < CARRY_W; position++) begin
        gen_next[position] = gen_terms[position]
                          || (prop_terms[position] && gen_terms[position-2**level]);
        prop_next[position] = prop_terms[position] && prop_terms[position-2**level];
      end
      gen_terms  = gen_next;
      prop_terms = prop_next;
    end
    return gen_terms;
  endfunction

  // The sum needs the carries into its bits, and the compare only the carry out
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [CARRY_W-1:0] sum_carries;
  logic  [CARRY_W-1:0] difference_carries;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t               sum;
  logic                a_less_signed;
  logic                a_less_unsigned;
  word_t               value;

  // The operands come widened from registers: a 32-bit half is extended to 64 bits, so one
  // add and one compare serve both sizes. The compare is the borrow of a - b, and operands
  // of opposite sign order by the sign alone.
  assign sum_carries        = carries(a_i, b_i, 1'b0);
  assign difference_carries = carries(a_i, ~b_i, 1'b1);
  assign sum                = a_i ^ b_i ^ sum_carries[WORD_W-1:0];
  assign a_less_unsigned    = !difference_carries[WORD_W];
  assign a_less_signed      = (a_i[WORD_W-1] != b_i[WORD_W-1]) ? a_i[WORD_W-1] : a_less_unsigned;

  always_comb begin
    case (op_i)
      AMO_SWAP: value = b_i;
      AMO_ADD:  value = sum;
      AMO_XOR:  value = a_i ^ b_i;
      AMO_AND:  value = a_i & b_i;
      AMO_OR:   value = a_i | b_i;
      AMO_MIN:  value = a_less_signed ? a_i : b_i;
      AMO_MAX:  value = a_less_signed ? b_i : a_i;
      AMO_MINU: value = a_less_unsigned ? a_i : b_i;
      AMO_MAXU: value = a_less_unsigned ? b_i : a_i;
      default:  value = b_i;
    endcase
  end

  // The other half of the word is written back unchanged
  always_comb begin
    if (double_i) begin
      result_o = value;
    end else if (high_i) begin
      result_o = {value[HALF_W-1:0], old_i[HALF_W-1:0]};
    end else begin
      result_o = {old_i[WORD_W-1:HALF_W], value[HALF_W-1:0]};
    end
  end

endmodule
