// Word assembly of one read burst from a window of decoded lanes
module pv_rdp_dec #(
    parameter LANES = 16,
    parameter POS_W = 4
) (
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

  localparam LANE_W = PV_WORD_W + 3 + PV_CHECK_W;  // one decoded beat with its flags
  localparam CE_BIT = PV_WORD_W;
  localparam UE_BIT = PV_WORD_W + 1;
  localparam POISON_BIT = PV_WORD_W + 2;
  localparam SYN_LSB = PV_WORD_W + 3;
  localparam BEAT_POS_W = 3;

  input wire [POS_W-1:0] dec_start;  // window lane of beat 0
  input wire [PV_MASK_W-1:0] dec_mask;
  input wire [LANES*PV_WORD_W-1:0] win_data;
  input wire [LANES-1:0] win_ce;
  input wire [LANES-1:0] win_ue;
  input wire [LANES-1:0] win_poison;
  input wire [LANES*PV_CHECK_W-1:0] win_syndrome;
  output wire [PV_LINE_DATA_W-1:0] dec_line_data;  // undefined outside the mask
  output wire [PV_MASK_W-1:0] dec_word_ce;
  output wire [PV_MASK_W-1:0] dec_word_ue;
  output wire [PV_MASK_W-1:0] dec_word_poison;
  output wire [PV_WORDS*PV_CHECK_W-1:0] dec_word_syndrome;

  genvar lane;
  genvar level;
  genvar word;

  // LANE RECORDS
  wire [LANES*LANE_W-1:0] lane_rec;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign lane_rec[lane*LANE_W+:LANE_W] = {
        win_syndrome[lane*PV_CHECK_W+:PV_CHECK_W],
        win_poison[lane],
        win_ue[lane],
        win_ce[lane],
        win_data[lane*PV_WORD_W+:PV_WORD_W]
      };
    end
  endgenerate

  // BEAT ALIGNMENT
  // A shift by whole lanes, one level per start bit, puts beat k of the burst in slot k.
  // The largest shift goes first, which leaves the fewest lanes to carry down.
  wire [LANES*LANE_W-1:0] align_level[0:POS_W];

  assign align_level[POS_W] = lane_rec;

  generate
    for (level = POS_W - 1; level >= 0; level = level - 1) begin : g_align
      assign align_level[level] = dec_start[level] ?
          (align_level[level+1] >> (LANE_W << level)) : align_level[level+1];
    end
  endgenerate

  wire [PV_WORDS*LANE_W-1:0] beat_rec = align_level[0][PV_WORDS*LANE_W-1:0];

  // WORD SELECT
  // Word i takes beat k, the count of mask bits below i, so only beats 0 to i are candidates.
  wire [PV_WORDS*BEAT_POS_W-1:0] word_pos;

  assign word_pos[BEAT_POS_W-1:0] = {BEAT_POS_W{1'b0}};

  generate
    for (word = 1; word < PV_WORDS; word = word + 1) begin : g_pos
      assign word_pos[word*BEAT_POS_W+:BEAT_POS_W] = word_pos[(word-1)*BEAT_POS_W+:BEAT_POS_W] +
          {{(BEAT_POS_W - 1) {1'b0}}, dec_mask[word-1]};
    end

    for (word = 0; word < PV_WORDS; word = word + 1) begin : g_word
      localparam CAND_W = (word + 1) * LANE_W;
      wire [BEAT_POS_W-1:0] pos = word_pos[word*BEAT_POS_W+:BEAT_POS_W];
      wire [CAND_W-1:0] cand = beat_rec[CAND_W-1:0];
      wire [LANE_W-1:0] rec = cand[pos*LANE_W+:LANE_W];

      assign dec_line_data[word*PV_WORD_W+:PV_WORD_W] = rec[PV_WORD_W-1:0];
      assign dec_word_ce[word] = dec_mask[word] & rec[CE_BIT];
      assign dec_word_ue[word] = dec_mask[word] & rec[UE_BIT];
      assign dec_word_poison[word] = dec_mask[word] & rec[POISON_BIT];
      assign dec_word_syndrome[word*PV_CHECK_W+:PV_CHECK_W] = rec[SYN_LSB+:PV_CHECK_W];
    end
  endgenerate

endmodule
