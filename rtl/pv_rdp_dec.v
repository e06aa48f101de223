// Word assembly of one read burst from the decoded lanes of two DFI cycles
module pv_rdp_dec (
    dec_start,
    dec_mask,
    win_data,
    win_ce,
    win_ue,
    win_poison,
    win_syndrome,
    dec_line_data,
    dec_word_ce,
    dec_word_ue,
    dec_word_poison,
    dec_word_syndrome
);

  `include "pv_cfg.vh"

  localparam WIN_LANES = 2 * PV_DFI_BEATS;
  localparam POS_W = 4;

  input wire [POS_W-1:0] dec_start;  // window lane of beat 0
  input wire [PV_MASK_W-1:0] dec_mask;
  input wire [WIN_LANES*PV_WORD_W-1:0] win_data;
  input wire [WIN_LANES-1:0] win_ce;
  input wire [WIN_LANES-1:0] win_ue;
  input wire [WIN_LANES-1:0] win_poison;
  input wire [WIN_LANES*PV_CHECK_W-1:0] win_syndrome;
  output reg [PV_LINE_DATA_W-1:0] dec_line_data;  // zero outside the mask
  output reg [PV_MASK_W-1:0] dec_word_ce;
  output reg [PV_MASK_W-1:0] dec_word_ue;
  output reg [PV_MASK_W-1:0] dec_word_poison;
  output reg [PV_WORDS*PV_CHECK_W-1:0] dec_word_syndrome;

  // Word i takes beat k, the count of mask bits below i, from lane start + k.
  reg [POS_W-1:0] word_pos;
  integer word_idx;

  always @(*) begin
    dec_line_data     = {PV_LINE_DATA_W{1'b0}};
    dec_word_ce       = {PV_MASK_W{1'b0}};
    dec_word_ue       = {PV_MASK_W{1'b0}};
    dec_word_poison   = {PV_MASK_W{1'b0}};
    dec_word_syndrome = {(PV_WORDS * PV_CHECK_W) {1'b0}};
    word_pos          = dec_start;
    for (word_idx = 0; word_idx < PV_WORDS; word_idx = word_idx + 1) begin
      if (dec_mask[word_idx]) begin
        dec_line_data[word_idx*PV_WORD_W+:PV_WORD_W] = win_data[word_pos*PV_WORD_W+:PV_WORD_W];
        dec_word_ce[word_idx] = win_ce[word_pos];
        dec_word_ue[word_idx] = win_ue[word_pos];
        dec_word_poison[word_idx] = win_poison[word_pos];
        dec_word_syndrome[word_idx*PV_CHECK_W+:PV_CHECK_W] =
            win_syndrome[word_pos*PV_CHECK_W+:PV_CHECK_W];
      end
      word_pos = word_pos + {{(POS_W - 1) {1'b0}}, dec_mask[word_idx]};
    end
  end

endmodule
