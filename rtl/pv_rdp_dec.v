// SECDED decode of one read burst and line assembly by mask
module pv_rdp_dec (
    dec_beats,
    dec_mask,
    dec_line_data,
    dec_word_ce,
    dec_word_ue,
    dec_word_poison,
    dec_word_syndrome
);

  `include "pv_cfg.vh"

  localparam BEAT_SEL_W = 3;

  input wire [PV_DFI_BEATS*PV_BEAT_W-1:0] dec_beats;
  input wire [PV_MASK_W-1:0] dec_mask;
  output reg [PV_LINE_DATA_W-1:0] dec_line_data;  // zero outside the mask
  output reg [PV_MASK_W-1:0] dec_word_ce;
  output reg [PV_MASK_W-1:0] dec_word_ue;  // poison included
  output reg [PV_MASK_W-1:0] dec_word_poison;
  output reg [PV_WORDS*PV_CHECK_W-1:0] dec_word_syndrome;

  integer word_idx;
  genvar beat_idx;

  // PER-BEAT DECODE
  wire [PV_DFI_BEATS*PV_WORD_W-1:0] beat_data;
  wire [PV_DFI_BEATS-1:0] beat_ce;
  wire [PV_DFI_BEATS-1:0] beat_ue;
  wire [PV_DFI_BEATS-1:0] beat_poison;
  wire [PV_DFI_BEATS*PV_CHECK_W-1:0] beat_syndrome;

  generate
    for (beat_idx = 0; beat_idx < PV_DFI_BEATS; beat_idx = beat_idx + 1) begin : g_beat
      pv_secded_dec u_dec (
          .dec_beat    (dec_beats[beat_idx*PV_BEAT_W+:PV_BEAT_W]),
          .dec_data    (beat_data[beat_idx*PV_WORD_W+:PV_WORD_W]),
          .dec_ce      (beat_ce[beat_idx]),
          .dec_ue      (beat_ue[beat_idx]),
          .dec_poison  (beat_poison[beat_idx]),
          .dec_syndrome(beat_syndrome[beat_idx*PV_CHECK_W+:PV_CHECK_W])
      );
    end
  endgenerate

  // WORD ASSEMBLY
  // Word i takes the beat numbered by the count of mask bits below it.
  reg [BEAT_SEL_W-1:0] word_beat;
  integer sel_idx;

  always @(*) begin
    dec_line_data     = {PV_LINE_DATA_W{1'b0}};
    dec_word_ce       = {PV_MASK_W{1'b0}};
    dec_word_ue       = {PV_MASK_W{1'b0}};
    dec_word_poison   = {PV_MASK_W{1'b0}};
    dec_word_syndrome = {(PV_WORDS * PV_CHECK_W) {1'b0}};
    word_beat         = {BEAT_SEL_W{1'b0}};
    for (word_idx = 0; word_idx < PV_WORDS; word_idx = word_idx + 1) begin
      for (sel_idx = 0; sel_idx < PV_DFI_BEATS; sel_idx = sel_idx + 1) begin
        if (dec_mask[word_idx] && word_beat == sel_idx[BEAT_SEL_W-1:0]) begin
          dec_line_data[word_idx*PV_WORD_W+:PV_WORD_W] = beat_data[sel_idx*PV_WORD_W+:PV_WORD_W];
          dec_word_ce[word_idx] = beat_ce[sel_idx];
          dec_word_ue[word_idx] = beat_ue[sel_idx];
          dec_word_poison[word_idx] = beat_poison[sel_idx];
          dec_word_syndrome[word_idx*PV_CHECK_W+:PV_CHECK_W] =
              beat_syndrome[sel_idx*PV_CHECK_W+:PV_CHECK_W];
        end
      end
      word_beat = word_beat + {{(BEAT_SEL_W - 1) {1'b0}}, dec_mask[word_idx]};
    end
  end

endmodule
