// Fill buffer storage: eight lines of SECDED code words in flops.
// Beats are encoded as they arrive, and a word the home node marked poisoned gets the poison
// code. The pending store is merged into one word of a slot before the line mover reads it.
// The line mover reads a whole slot and the merged-load returns read up to three words.
module mdl_fill_buffer
  import mdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Beat write
    input logic                     beat_valid_i,
    input fb_idx_t                  beat_slot_i,
    input logic                     beat_sel_i,
    input logic    [    BEAT_W-1:0] beat_data_i,
    input logic    [BEAT_WORDS-1:0] beat_poison_i,

    // Error injection into one word of the next beat that carries it
    input  logic                inj_valid_i,
    input  logic   [BANK_W-1:0] inj_word_i,
    input  logic                inj_double_i,
    output logic                inj_done_o,

    // Store merge
    input logic                 merge_valid_i,
    input fb_idx_t              merge_slot_i,
    input logic    [BANK_W-1:0] merge_word_i,
    input word_t                merge_data_i,
    input logic    [       7:0] merge_mask_i,

    // Old word of the store merge, as decoded
    output logic [CHECK_W-1:0] merge_syndrome_o,
    output logic               merge_corrected_o,

    // Line read for the line mover
    input  fb_idx_t                      line_slot_i,
    output code_t   [WORDS_PER_LINE-1:0] line_data_o,

    // Word reads for merged loads
    input  fb_idx_t [NUM_LD_PORTS-1:0]             word_slot_i,
    input  logic    [NUM_LD_PORTS-1:0][BANK_W-1:0] word_idx_i,
    output code_t   [NUM_LD_PORTS-1:0]             word_data_o
);

  `include "mdl_assert.svh"

  localparam logic [CODE_W-1:0] POISON_MASK = {POISON_FLIP, {WORD_W{1'b0}}};

  // Each word of the line has its own column of slots, which keeps every flop array small
  code_t [WORDS_PER_LINE-1:0]                     merge_column;
  code_t [  NUM_LD_PORTS-1:0][WORDS_PER_LINE-1:0] lane_column;

  // Beat encode
  code_t [    BEAT_WORDS-1:0]                     beat_code;
  logic                                           inj_beat;
  code_t                                          inj_flip;

  assign inj_beat   = inj_valid_i && beat_valid_i && (beat_sel_i == inj_word_i[BANK_W-1]);
  assign inj_flip   = inj_double_i ? code_t'(3) : code_t'(1);
  assign inj_done_o = inj_beat;

  for (genvar word = 0; word < BEAT_WORDS; word++) begin : g_beat
    code_t code;
    code_t flip;

    mdl_secded_enc u_enc (
        .data_i(beat_data_i[word*WORD_W+:WORD_W]),
        .code_o(code)
    );

    assign flip = (inj_beat && (inj_word_i[BANK_W-2:0] == (BANK_W - 1)'(word))) ? inj_flip : '0;
    assign beat_code[word] = (beat_poison_i[word] ? (code ^ POISON_MASK) : code) ^ flip;
  end

  // Store merge over two cycles: the old word is read and corrected, then merged, encoded
  // and written. A partial store into an uncorrectable or poisoned word keeps the word
  // poisoned, and a full store clears it.
  code_t                old_code;
  word_t                old_data;
  logic                 old_bad;
  logic                 merge2_valid_q;
  fb_idx_t              merge2_slot_q;
  logic    [BANK_W-1:0] merge2_word_q;
  word_t                merge2_data_q;
  logic    [       7:0] merge2_mask_q;
  word_t                merge2_old_q;
  logic                 merge2_bad_q;
  word_t                merged_data;
  code_t                merged_code;
  code_t                merge_code;

  assign old_code = merge_column[merge_word_i];

  /* verilator lint_off PINCONNECTEMPTY */
  mdl_secded_dec u_merge_dec (
      .code_i    (old_code),
      .data_o    (old_data),
      .syndrome_o(merge_syndrome_o),
      .ce_o      (merge_corrected_o),
      .ue_o      (old_bad),
      .poison_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge2_valid_q <= 1'b0;
    end else begin
      merge2_valid_q <= merge_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_valid_i) begin
      merge2_slot_q <= merge_slot_i;
      merge2_word_q <= merge_word_i;
      merge2_data_q <= merge_data_i;
      merge2_mask_q <= merge_mask_i;
      merge2_old_q  <= old_data;
      merge2_bad_q  <= old_bad;
    end
  end

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < 8; byte_idx++) begin
      merged_data[byte_idx*8+:8] = merge2_mask_q[byte_idx] ? merge2_data_q[byte_idx*8+:8]
                                                           : merge2_old_q[byte_idx*8+:8];
    end
  end

  mdl_secded_enc u_merge_enc (
      .data_i(merged_data),
      .code_o(merged_code)
  );

  assign merge_code = (merge2_bad_q && (merge2_mask_q != 8'hff)) ? (merged_code ^ POISON_MASK)
                                                                 : merged_code;

  // Storage and reads
  for (genvar word = 0; word < WORDS_PER_LINE; word++) begin : g_column
    localparam logic BEAT_OF_WORD = 1'(word / BEAT_WORDS);

    code_t column_q[FB_ENTRIES];

    always_ff @(posedge clk_i) begin
      if (beat_valid_i && (beat_sel_i == BEAT_OF_WORD)) begin
        column_q[beat_slot_i] <= beat_code[word%BEAT_WORDS];
      end
      if (merge2_valid_q && (merge2_word_q == BANK_W'(word))) begin
        column_q[merge2_slot_q] <= merge_code;
      end
    end

    assign line_data_o[word]  = column_q[line_slot_i];
    assign merge_column[word] = column_q[merge_slot_i];
    for (genvar lane = 0; lane < NUM_LD_PORTS; lane++) begin : g_lane
      assign lane_column[lane][word] = column_q[word_slot_i[lane]];
    end
  end

  for (genvar lane = 0; lane < NUM_LD_PORTS; lane++) begin : g_word
    assign word_data_o[lane] = lane_column[lane][word_idx_i[lane]];
  end

  `MDL_ASSERT(merge_and_beat_apart,
              !(beat_valid_i && merge2_valid_q && (beat_slot_i == merge2_slot_q)))
  `MDL_ASSERT(merges_apart, !(merge_valid_i && merge2_valid_q))

endmodule
