// Lane decode, burst assembly and the hold stage of the read return
module pv_rdp_ret (
    clk,
    rst_n,
    phy_rd_valid,
    phy_rd_kind,
    phy_rd_dest,
    phy_rd_mask,
    phy_rd_line,
    phy_rd_start,
    phy_rd_err,
    phy_rd_lanes,
    ret_valid_s2,
    ret_fresh_s2,
    ret_kind_s2,
    ret_dest_s2,
    ret_mask_s2,
    ret_line_s2,
    ret_err_s2,
    ret_data_s2,
    ret_ce_s2,
    ret_ue_s2,
    ret_poison_s2,
    ret_syndrome_s2,
    ent_valid_s2,
    ent_kind_s2,
    ent_dest_s2,
    ent_mask_s2,
    ent_err_s2,
    ent_ue_s2,
    hold_valid_q,
    hold_kind_q,
    hold_dest_q,
    hold_data_q
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"

  localparam RET_BURSTS = 2;  // read bursts handed over in one cycle
  localparam HOLD_DEPTH = 2;  // bursts waiting for the write port
  localparam RET_POS_W = 4;
  localparam WIN_LANES = 2 * PV_DFI_BEATS;
  localparam CUR_POS_W = 3;  // lane within the current cycle

  // Burst item fields, from the bottom
  localparam POISON_LSB = PV_WORDS * PV_CHECK_W;
  localparam UE_LSB = POISON_LSB + PV_MASK_W;
  localparam CE_LSB = UE_LSB + PV_MASK_W;
  localparam DATA_LSB = CE_LSB + PV_MASK_W;
  localparam ERR_BIT = DATA_LSB + PV_LINE_DATA_W;
  localparam LINE_LSB = ERR_BIT + 1;
  localparam MASK_LSB = LINE_LSB + PV_LINE_W;
  localparam DEST_LSB = MASK_LSB + PV_MASK_W;
  localparam KIND_LSB = DEST_LSB + PV_DEST_W;
  localparam ITEM_W = KIND_LSB + PV_KIND_W;

  input wire clk;
  input wire rst_n;

  // READ BURSTS FROM PHY
  input wire [RET_BURSTS-1:0] phy_rd_valid;
  input wire [RET_BURSTS*PV_KIND_W-1:0] phy_rd_kind;
  input wire [RET_BURSTS*PV_DEST_W-1:0] phy_rd_dest;
  input wire [RET_BURSTS*PV_MASK_W-1:0] phy_rd_mask;
  input wire [RET_BURSTS*PV_LINE_W-1:0] phy_rd_line;
  // A burst starts on an even lane, and the second burst always starts in the current
  // cycle, so those start bits are only checked by assertions.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RET_BURSTS*RET_POS_W-1:0] phy_rd_start;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [RET_BURSTS-1:0] phy_rd_err;
  input wire [PV_DFI_BEATS*PV_BEAT_W-1:0] phy_rd_lanes;

  // BURST AT THE WRITE PORT
  output wire ret_valid_s2;
  output wire ret_fresh_s2;  // arrived in this cycle, not from the hold stage
  output wire [PV_KIND_W-1:0] ret_kind_s2;
  output wire [PV_DEST_W-1:0] ret_dest_s2;
  output wire [PV_MASK_W-1:0] ret_mask_s2;
  output wire [PV_LINE_W-1:0] ret_line_s2;
  output wire ret_err_s2;
  output wire [PV_LINE_DATA_W-1:0] ret_data_s2;
  output wire [PV_MASK_W-1:0] ret_ce_s2;
  output wire [PV_MASK_W-1:0] ret_ue_s2;
  output wire [PV_MASK_W-1:0] ret_poison_s2;
  output wire [PV_WORDS*PV_CHECK_W-1:0] ret_syndrome_s2;

  // BURSTS ENTERING THE HOLD STAGE, ONE PER ENTRY
  output wire [HOLD_DEPTH-1:0] ent_valid_s2;
  output wire [HOLD_DEPTH*PV_KIND_W-1:0] ent_kind_s2;
  output wire [HOLD_DEPTH*PV_DEST_W-1:0] ent_dest_s2;
  output wire [HOLD_DEPTH*PV_MASK_W-1:0] ent_mask_s2;
  output wire [HOLD_DEPTH-1:0] ent_err_s2;
  output wire [HOLD_DEPTH*PV_MASK_W-1:0] ent_ue_s2;
  output reg [HOLD_DEPTH-1:0] hold_valid_q;
  output wire [HOLD_DEPTH*PV_KIND_W-1:0] hold_kind_q;
  output wire [HOLD_DEPTH*PV_DEST_W-1:0] hold_dest_q;
  output wire [HOLD_DEPTH*PV_LINE_DATA_W-1:0] hold_data_q;

  genvar lane_idx;

  // LANE DECODE, CYCLE T+1
  // Every captured cycle is decoded once, whatever bursts it holds.
  wire [PV_DFI_BEATS*PV_WORD_W-1:0] lane_data;
  wire [PV_DFI_BEATS-1:0] lane_ce;
  wire [PV_DFI_BEATS-1:0] lane_ue;
  wire [PV_DFI_BEATS-1:0] lane_poison;
  wire [PV_DFI_BEATS*PV_CHECK_W-1:0] lane_syndrome;

  generate
    for (lane_idx = 0; lane_idx < PV_DFI_BEATS; lane_idx = lane_idx + 1) begin : g_dec
      pv_secded_dec u_secded (
          .dec_beat    (phy_rd_lanes[lane_idx*PV_BEAT_W+:PV_BEAT_W]),
          .dec_data    (lane_data[lane_idx*PV_WORD_W+:PV_WORD_W]),
          .dec_ce      (lane_ce[lane_idx]),
          .dec_ue      (lane_ue[lane_idx]),
          .dec_poison  (lane_poison[lane_idx]),
          .dec_syndrome(lane_syndrome[lane_idx*PV_CHECK_W+:PV_CHECK_W])
      );
    end
  endgenerate

  // DECODED WINDOW, CYCLE T+2
  // Lanes 0 to 7 hold the previous DFI cycle and lanes 8 to 15 the current one.
  reg [WIN_LANES*PV_WORD_W-1:0] win_data_s2;
  reg [WIN_LANES-1:0] win_ce_s2;
  reg [WIN_LANES-1:0] win_ue_s2;
  reg [WIN_LANES-1:0] win_poison_s2;
  reg [WIN_LANES*PV_CHECK_W-1:0] win_syndrome_s2;

  always @(posedge clk) begin
    win_data_s2 <= {lane_data, win_data_s2[WIN_LANES*PV_WORD_W-1:PV_DFI_BEATS*PV_WORD_W]};
    win_ce_s2 <= {lane_ce, win_ce_s2[WIN_LANES-1:PV_DFI_BEATS]};
    win_ue_s2 <= {lane_ue, win_ue_s2[WIN_LANES-1:PV_DFI_BEATS]};
    win_poison_s2 <= {lane_poison, win_poison_s2[WIN_LANES-1:PV_DFI_BEATS]};
    win_syndrome_s2 <= {
      lane_syndrome, win_syndrome_s2[WIN_LANES*PV_CHECK_W-1:PV_DFI_BEATS*PV_CHECK_W]
    };
  end

  // ARRIVALS, CYCLE T+2
  reg [RET_BURSTS-1:0] arr_valid_s2;
  reg [RET_BURSTS*PV_KIND_W-1:0] arr_kind_s2;
  reg [RET_BURSTS*PV_DEST_W-1:0] arr_dest_s2;
  reg [RET_BURSTS*PV_MASK_W-1:0] arr_mask_s2;
  reg [RET_BURSTS*PV_LINE_W-1:0] arr_line_s2;
  reg [RET_POS_W-1:1] arr_first_start_s2;
  reg [CUR_POS_W-1:1] arr_second_start_s2;
  reg [RET_BURSTS-1:0] arr_err_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_valid_s2 <= {RET_BURSTS{1'b0}};
    end else begin
      arr_valid_s2 <= phy_rd_valid;
    end
  end

  always @(posedge clk) begin
    if (phy_rd_valid != {RET_BURSTS{1'b0}}) begin
      arr_kind_s2         <= phy_rd_kind;
      arr_dest_s2         <= phy_rd_dest;
      arr_mask_s2         <= phy_rd_mask;
      arr_line_s2         <= phy_rd_line;
      arr_first_start_s2  <= phy_rd_start[RET_POS_W-1:1];
      arr_second_start_s2 <= phy_rd_start[RET_POS_W+1+:CUR_POS_W-1];
      arr_err_s2          <= phy_rd_err;
    end
  end

  // WORD ASSEMBLY
  // The first burst may start in the previous cycle. The second starts after the
  // first one's last beat, which is in the current cycle, so it needs only lanes 8 to 15.
  wire [RET_BURSTS*PV_LINE_DATA_W-1:0] arr_data;
  wire [RET_BURSTS*PV_MASK_W-1:0] arr_ce;
  wire [RET_BURSTS*PV_MASK_W-1:0] arr_ue;
  wire [RET_BURSTS*PV_MASK_W-1:0] arr_poison;
  wire [RET_BURSTS*PV_WORDS*PV_CHECK_W-1:0] arr_syndrome;

  pv_rdp_dec #(
      .LANES(WIN_LANES),
      .POS_W(RET_POS_W)
  ) u_first (
      .dec_start        ({arr_first_start_s2, 1'b0}),
      .dec_mask         (arr_mask_s2[PV_MASK_W-1:0]),
      .win_data         (win_data_s2),
      .win_ce           (win_ce_s2),
      .win_ue           (win_ue_s2),
      .win_poison       (win_poison_s2),
      .win_syndrome     (win_syndrome_s2),
      .dec_line_data    (arr_data[PV_LINE_DATA_W-1:0]),
      .dec_word_ce      (arr_ce[PV_MASK_W-1:0]),
      .dec_word_ue      (arr_ue[PV_MASK_W-1:0]),
      .dec_word_poison  (arr_poison[PV_MASK_W-1:0]),
      .dec_word_syndrome(arr_syndrome[PV_WORDS*PV_CHECK_W-1:0])
  );

  pv_rdp_dec #(
      .LANES(PV_DFI_BEATS),
      .POS_W(CUR_POS_W)
  ) u_second (
      .dec_start        ({arr_second_start_s2, 1'b0}),
      .dec_mask         (arr_mask_s2[PV_MASK_W+:PV_MASK_W]),
      .win_data         (win_data_s2[PV_DFI_BEATS*PV_WORD_W+:PV_DFI_BEATS*PV_WORD_W]),
      .win_ce           (win_ce_s2[PV_DFI_BEATS+:PV_DFI_BEATS]),
      .win_ue           (win_ue_s2[PV_DFI_BEATS+:PV_DFI_BEATS]),
      .win_poison       (win_poison_s2[PV_DFI_BEATS+:PV_DFI_BEATS]),
      .win_syndrome     (win_syndrome_s2[PV_DFI_BEATS*PV_CHECK_W+:PV_DFI_BEATS*PV_CHECK_W]),
      .dec_line_data    (arr_data[PV_LINE_DATA_W+:PV_LINE_DATA_W]),
      .dec_word_ce      (arr_ce[PV_MASK_W+:PV_MASK_W]),
      .dec_word_ue      (arr_ue[PV_MASK_W+:PV_MASK_W]),
      .dec_word_poison  (arr_poison[PV_MASK_W+:PV_MASK_W]),
      .dec_word_syndrome(arr_syndrome[PV_WORDS*PV_CHECK_W+:PV_WORDS*PV_CHECK_W])
  );

  wire [RET_BURSTS*ITEM_W-1:0] arr_item;
  genvar burst_idx;

  generate
    for (burst_idx = 0; burst_idx < RET_BURSTS; burst_idx = burst_idx + 1) begin : g_item
      assign arr_item[burst_idx*ITEM_W+:ITEM_W] = {
        arr_kind_s2[burst_idx*PV_KIND_W+:PV_KIND_W],
        arr_dest_s2[burst_idx*PV_DEST_W+:PV_DEST_W],
        arr_mask_s2[burst_idx*PV_MASK_W+:PV_MASK_W],
        arr_line_s2[burst_idx*PV_LINE_W+:PV_LINE_W],
        arr_err_s2[burst_idx],
        arr_data[burst_idx*PV_LINE_DATA_W+:PV_LINE_DATA_W],
        arr_ce[burst_idx*PV_MASK_W+:PV_MASK_W],
        arr_ue[burst_idx*PV_MASK_W+:PV_MASK_W],
        arr_poison[burst_idx*PV_MASK_W+:PV_MASK_W],
        arr_syndrome[burst_idx*PV_WORDS*PV_CHECK_W+:PV_WORDS*PV_CHECK_W]
      };
    end
  endgenerate

  // HOLD STAGE
  // The buffer write port, the slot state, the ECC events, the fill and the scrub take
  // one burst a cycle, oldest first, and the bursts behind it wait here. One column
  // command a cycle lets at most w + 2 bursts arrive in any w cycles, so the backlog
  // never exceeds two and a third entry is never needed. Entry 0 is the older one.
  // Each line is a register of its own, because it drives a completion channel directly.
  reg [ITEM_W-1:ERR_BIT] hold_top_q[0:HOLD_DEPTH-1];  // fields above the line
  reg [DATA_LSB-1:0] hold_low_q[0:HOLD_DEPTH-1];  // fields below the line
  reg [PV_LINE_DATA_W-1:0] hold_line_q[0:HOLD_DEPTH-1];

  wire [ITEM_W-1:0] hold_item_0 = {hold_top_q[0], hold_line_q[0], hold_low_q[0]};
  wire hold_none = ~hold_valid_q[0];
  wire hold_one = hold_valid_q[0] & ~hold_valid_q[1];
  wire hold_two = hold_valid_q[1];

  // Entry 0 takes the first burst behind the write port, entry 1 the second.
  wire ent0_take = (hold_none & arr_valid_s2[1]) | (hold_one & arr_valid_s2[0]);
  wire ent1_take = (hold_one & arr_valid_s2[1]) | (hold_two & arr_valid_s2[0]);
  wire [ITEM_W-1:0] ent0_item = hold_none ? arr_item[ITEM_W+:ITEM_W] : arr_item[ITEM_W-1:0];
  wire [ITEM_W-1:0] ent1_item = hold_one ? arr_item[ITEM_W+:ITEM_W] : arr_item[ITEM_W-1:0];
  wire shift_take = hold_two & ~ent0_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= {HOLD_DEPTH{1'b0}};
    end else begin
      hold_valid_q[0] <= ent0_take | hold_two;
      hold_valid_q[1] <= ent1_take;
    end
  end

  always @(posedge clk) begin
    if (ent0_take) begin
      hold_top_q[0]  <= ent0_item[ITEM_W-1:ERR_BIT];
      hold_line_q[0] <= ent0_item[DATA_LSB+:PV_LINE_DATA_W];
      hold_low_q[0]  <= ent0_item[DATA_LSB-1:0];
    end else if (shift_take) begin
      hold_top_q[0]  <= hold_top_q[1];
      hold_line_q[0] <= hold_line_q[1];
      hold_low_q[0]  <= hold_low_q[1];
    end
    if (ent1_take) begin
      hold_top_q[1]  <= ent1_item[ITEM_W-1:ERR_BIT];
      hold_line_q[1] <= ent1_item[DATA_LSB+:PV_LINE_DATA_W];
      hold_low_q[1]  <= ent1_item[DATA_LSB-1:0];
    end
  end

  // Fields of the entering bursts for their completion channels
  assign ent_valid_s2 = {ent1_take, ent0_take};
  assign ent_kind_s2 = {ent1_item[KIND_LSB+:PV_KIND_W], ent0_item[KIND_LSB+:PV_KIND_W]};
  assign ent_dest_s2 = {ent1_item[DEST_LSB+:PV_DEST_W], ent0_item[DEST_LSB+:PV_DEST_W]};
  assign ent_mask_s2 = {ent1_item[MASK_LSB+:PV_MASK_W], ent0_item[MASK_LSB+:PV_MASK_W]};
  assign ent_err_s2 = {ent1_item[ERR_BIT], ent0_item[ERR_BIT]};
  assign ent_ue_s2 = {ent1_item[UE_LSB+:PV_MASK_W], ent0_item[UE_LSB+:PV_MASK_W]};

  assign hold_kind_q = {hold_top_q[1][KIND_LSB+:PV_KIND_W], hold_item_0[KIND_LSB+:PV_KIND_W]};
  assign hold_dest_q = {hold_top_q[1][DEST_LSB+:PV_DEST_W], hold_item_0[DEST_LSB+:PV_DEST_W]};
  assign hold_data_q = {hold_line_q[1], hold_line_q[0]};

  // WRITE-STAGE BURST
  wire [ITEM_W-1:0] ret_item = hold_valid_q[0] ? hold_item_0 : arr_item[ITEM_W-1:0];

  assign ret_valid_s2 = hold_valid_q[0] | arr_valid_s2[0];
  assign ret_fresh_s2 = hold_none & arr_valid_s2[0];
  assign {ret_kind_s2, ret_dest_s2, ret_mask_s2, ret_line_s2, ret_err_s2, ret_data_s2, ret_ce_s2,
          ret_ue_s2, ret_poison_s2, ret_syndrome_s2} = ret_item;

endmodule
