// AMO arithmetic on a 64-bit word or on one 32-bit half of it
module mdl_amo_alu
  import mdl_pkg::*;
(
    input  amo_op_e op_i,
    input  logic    double_i,
    input  logic    high_i,
    input  word_t   old_i,
    input  word_t   src_i,
    output word_t   result_o
);

  localparam int unsigned HALF_W = WORD_W / 2;

  logic  [HALF_W-1:0] old_half;
  logic  [HALF_W-1:0] src_half;
  logic               signed_op;
  word_t              a;
  word_t              b;
  word_t              sum;
  logic               a_less_signed;
  logic               a_less_unsigned;
  word_t              value;

  // A 32-bit operand is widened so that one 64-bit add and compare serve both sizes
  assign old_half  = high_i ? old_i[WORD_W-1:HALF_W] : old_i[HALF_W-1:0];
  assign src_half  = high_i ? src_i[WORD_W-1:HALF_W] : src_i[HALF_W-1:0];
  assign signed_op = (op_i == AMO_MIN) || (op_i == AMO_MAX);

  always_comb begin
    if (double_i) begin
      a = old_i;
      b = src_i;
    end else begin
      a = {{HALF_W{signed_op && old_half[HALF_W-1]}}, old_half};
      b = {{HALF_W{signed_op && src_half[HALF_W-1]}}, src_half};
    end
  end

  assign sum             = a + b;
  assign a_less_signed   = $signed(a) < $signed(b);
  assign a_less_unsigned = a < b;

  always_comb begin
    case (op_i)
      AMO_SWAP: value = b;
      AMO_ADD:  value = sum;
      AMO_XOR:  value = a ^ b;
      AMO_AND:  value = a & b;
      AMO_OR:   value = a | b;
      AMO_MIN:  value = a_less_signed ? a : b;
      AMO_MAX:  value = a_less_signed ? b : a;
      AMO_MINU: value = a_less_unsigned ? a : b;
      AMO_MAXU: value = a_less_unsigned ? b : a;
      default:  value = b;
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
