// Data path of the AMO sequencer.
// The word that a read pass returns is decoded and handed to the sequencer as the old
// value, sign-extended as the core sees it, and fed with the op's source operand to the
// ALU. The sequencer keeps the answer and the new word, which we encode and hold for the
// write pass. A read word with a nonzero syndrome is reported to the error unit from here.
module mdl_amo_data
  import mdl_pkg::*;
  import mdl_amo_pkg::*;
  import mdl_ras_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Op held by the sequencer
    input logic          capture_i,
    input word_t         src_i,
    input st_op_e        op_i,
    input amo_op_e       amo_i,
    input paddr_t        paddr_i,
    input logic    [7:0] mask_i,

    // Read pass and its word
    input logic    read_pass_i,
    input way_t    read_way_i,
    input logic    read_dirty_i,
    input amo_rd_t rd_i,

    // Decode, compute, encode
    input  logic  decode_i,
    input  logic  encode_i,
    input  word_t new_i,
    output logic  raw_ue_o,
    output word_t old_value_o,
    output word_t result_o,
    output code_t code_o,

    output ras_data_evt_t data_evt_o
);

  `include "mdl_assert.svh"

  localparam int unsigned HALF_W = WORD_W / 2;

  // Old value as the core sees it, a 32-bit half sign-extended
  function automatic word_t old_value(word_t word, logic [7:0] mask);
    logic [HALF_W-1:0] half;
    half = (mask == MASK_WORD_HIGH) ? word[WORD_W-1:HALF_W] : word[HALF_W-1:0];
    return (mask == MASK_DOUBLE) ? word : {{HALF_W{half[HALF_W-1]}}, half};
  endfunction

  // ALU operand: the whole word, or one 32-bit half widened, sign-extended for MIN and MAX
  function automatic word_t operand(word_t word, logic double, logic high, logic extend);
    logic [HALF_W-1:0] half;
    half = high ? word[WORD_W-1:HALF_W] : word[HALF_W-1:0];
    return double ? word : {{HALF_W{extend && half[HALF_W-1]}}, half};
  endfunction

  word_t src_q;
  code_t raw_q;
  word_t old_q;
  word_t a_q;
  word_t b_q;
  code_t code_q;

  // Decode, compute, encode
  word_t raw_data;
  logic  raw_ce;
  logic  raw_ue;
  word_t alu_result;
  code_t new_code;

  /* verilator lint_off PINCONNECTEMPTY */
  mdl_secded_dec u_dec (
      .code_i    (raw_q),
      .data_o    (raw_data),
      .syndrome_o(),
      .ce_o      (raw_ce),
      .ue_o      (raw_ue),
      .poison_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The ALU's op, size and operands are loaded with the old word, so that the ALU cycle
  // starts from registers and carries only the add or compare and the select
  amo_op_e alu_op;
  logic    alu_double;
  logic    alu_high;
  logic    alu_signed;
  amo_op_e alu_op_q;
  logic    alu_double_q;
  logic    alu_high_q;

  assign alu_op     = (op_i == ST_OP_AMO) ? amo_i : AMO_SWAP;
  assign alu_double = mask_i == MASK_DOUBLE;
  assign alu_high   = mask_i == MASK_WORD_HIGH;
  assign alu_signed = (alu_op == AMO_MIN) || (alu_op == AMO_MAX);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alu_op_q     <= AMO_SWAP;
      alu_double_q <= 1'b0;
      alu_high_q   <= 1'b0;
    end else if (decode_i) begin
      alu_op_q     <= alu_op;
      alu_double_q <= alu_double;
      alu_high_q   <= alu_high;
    end
  end

  mdl_amo_alu u_alu (
      .op_i    (alu_op_q),
      .double_i(alu_double_q),
      .high_i  (alu_high_q),
      .old_i   (old_q),
      .a_i     (a_q),
      .b_i     (b_q),
      .result_o(alu_result)
  );

  mdl_secded_enc u_enc (
      .data_i(new_i),
      .code_o(new_code)
  );

  assign raw_ue_o = raw_ue;
  assign old_value_o = (op_i == ST_OP_SC) ? '0 : old_value(raw_data, mask_i);
  assign result_o = alu_result;
  assign code_o = code_q;

  // Data registers, not reset
  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      src_q <= src_i;
    end
    if (rd_i.valid) begin
      raw_q <= rd_i.data;
    end
    if (decode_i) begin
      old_q <= raw_data;
      a_q   <= operand(raw_data, alu_double, alu_high, alu_signed);
      b_q   <= operand(src_q, alu_double, alu_high, alu_signed);
    end
    if (encode_i) begin
      code_q <= new_code;
    end
  end

  // The read word goes to the error unit a cycle after it is decoded, which is as many
  // cycles after its bank read as a lane's event
  way_t          read_way_q;
  logic          read_dirty_q;
  logic          raw_new_q;
  ras_data_evt_t data_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_way_q   <= '0;
      read_dirty_q <= 1'b0;
      raw_new_q    <= 1'b0;
      data_evt_q   <= '0;
    end else begin
      if (read_pass_i) begin
        read_way_q   <= read_way_i;
        read_dirty_q <= read_dirty_i;
      end
      raw_new_q        <= rd_i.valid;
      data_evt_q.valid <= raw_new_q && (raw_ce || raw_ue);
      if (raw_new_q) begin
        data_evt_q.paddr <= paddr_i;
        data_evt_q.way   <= read_way_q;
        data_evt_q.dirty <= read_dirty_q;
        data_evt_q.code  <= raw_q;
      end
    end
  end

  assign data_evt_o = data_evt_q;

  // Assertions
`ifndef SYNTHESIS
  `MDL_ASSERT(one_read_in_flight, rd_i.valid |-> !raw_new_q)
  `MDL_ASSERT(read_after_pass, rd_i.valid |-> !read_pass_i)
  `MDL_ASSERT_KNOWN(event_known, data_evt_o.valid)
`endif

endmodule
