// Read queue entries with the write-after-read holds and the scheduler view
module pv_que_rq (
    clk,
    rst_n,
    que_rq_age_cap,
    que_rq_ins_valid,
    que_rq_ins_entry,
    que_rq_ins_line,
    que_rq_ins_mask,
    que_rq_ins_pred,
    que_rq_ins_slot,
    que_rq_ins_qos,
    que_rq_ins_war,
    que_rq_ins_war_entry,
    que_rq_ins_dlv,
    que_rq_rd_look_line,
    que_rq_rd_look_hit,
    que_rq_rd_look_entry,
    que_rq_join_entry,
    que_rq_join_live,
    que_rq_join_slot,
    que_rq_join_dlv,
    que_rq_join_dram,
    que_rq_join_cand_oh,
    que_rq_join_rest,
    que_rq_join_valid,
    que_rq_join_mask,
    que_rq_join_pred,
    que_rq_resv_valid,
    que_rq_resv_entry,
    que_rq_free_any,
    que_rq_free_entry,
    que_rq_look_line,
    que_rq_look_match,
    que_rq_war_set,
    que_rq_war_set_entry,
    que_rq_war_hold,
    que_rq_rank_busy,
    que_wq_capped,
    sch_col_valid,
    sch_col_kind,
    sch_col_entry,
    que_rq_valid,
    que_rq_out,
    que_rq_capped,
    que_rq_both,
    que_rq_bank,
    que_rq_row,
    que_rq_col,
    que_rq_mask,
    que_rq_pred,
    que_rq_slot,
    que_rq_qos
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"

  parameter RQ_DEPTH = PV_RQ_DEPTH;
  parameter WQ_DEPTH = PV_WQ_DEPTH;
  localparam RQ_W = $clog2(RQ_DEPTH);
  localparam WQ_W = $clog2(WQ_DEPTH);

  localparam N = RQ_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire [PV_AGE_W-1:0] que_rq_age_cap;
  input wire que_rq_ins_valid;  // insertion stage writes an entry
  input wire [RQ_W-1:0] que_rq_ins_entry;
  input wire [PV_LINE_W-1:0] que_rq_ins_line;
  input wire [PV_MASK_W-1:0] que_rq_ins_mask;  // demand words from DRAM
  input wire [PV_MASK_W-1:0] que_rq_ins_pred;  // predicted words from DRAM
  input wire [PV_SLOT_W-1:0] que_rq_ins_slot;
  input wire [PV_AXI_QOS_W-1:0] que_rq_ins_qos;
  input wire que_rq_ins_war;  // a write to the line is inserted in the same cycle
  input wire [WQ_W-1:0] que_rq_ins_war_entry;
  input wire [PV_MASK_W-1:0] que_rq_ins_dlv;  // the slot's delivered mask
  input wire [PV_LINE_W-1:0] que_rq_rd_look_line;
  output wire que_rq_rd_look_hit;
  output reg [RQ_W-1:0] que_rq_rd_look_entry;
  input wire [RQ_W-1:0] que_rq_join_entry;  // entry a read may join
  output wire que_rq_join_live;
  output wire [PV_SLOT_W-1:0] que_rq_join_slot;
  output wire [PV_MASK_W-1:0] que_rq_join_dlv;
  output wire [PV_MASK_W-1:0] que_rq_join_dram;  // DRAM words of the entry after the join
  input wire [N-1:0] que_rq_join_cand_oh;  // a read may join the entry in this cycle
  output wire que_rq_join_rest;
  input wire que_rq_join_valid;  // the read joins and widens the entry
  input wire [PV_MASK_W-1:0] que_rq_join_mask;  // demand words of the joining read
  input wire [PV_MASK_W-1:0] que_rq_join_pred;  // and its predicted words
  input wire que_rq_resv_valid;  // entry promised to the read in the insertion stage
  input wire [RQ_W-1:0] que_rq_resv_entry;
  output wire que_rq_free_any;
  output reg [RQ_W-1:0] que_rq_free_entry;
  input wire [PV_LINE_W-1:0] que_rq_look_line;
  output reg [N-1:0] que_rq_look_match;
  input wire [N-1:0] que_rq_war_set;  // these reads now hold a younger write
  input wire [WQ_W-1:0] que_rq_war_set_entry;
  output reg [WQ_DEPTH-1:0] que_rq_war_hold;  // value of the next cycle
  output reg [PV_RANKS-1:0] que_rq_rank_busy;
  input wire [WQ_DEPTH-1:0] que_wq_capped;
  input wire sch_col_valid;
  input wire [PV_KIND_W-1:0] sch_col_kind;
  input wire [RQ_W-1:0] sch_col_entry;
  output wire [N-1:0] que_rq_valid;
  output wire [N-1:0] que_rq_out;  // out of this cycle's pick
  output wire [N-1:0] que_rq_capped;
  output wire [N-1:0] que_rq_both;
  output reg [N*PV_BANK_W-1:0] que_rq_bank;
  output reg [N*PV_ROW_W-1:0] que_rq_row;
  output reg [N*PV_COL_W-1:0] que_rq_col;
  output wire [N*PV_MASK_W-1:0] que_rq_mask;
  output wire [N*PV_MASK_W-1:0] que_rq_pred;
  output wire [N*PV_SLOT_W-1:0] que_rq_slot;
  output wire [N*PV_AXI_QOS_W-1:0] que_rq_qos;

  // ENTRY STATE
  reg [N-1:0] que_rq_valid_q;
  reg [N*PV_LINE_W-1:0] que_rq_line_q;
  reg [N*PV_MASK_W-1:0] que_rq_mask_q;
  reg [N*PV_MASK_W-1:0] que_rq_pred_q;
  reg [N*PV_SLOT_W-1:0] que_rq_slot_q;
  reg [N*PV_AXI_QOS_W-1:0] que_rq_qos_q;
  reg [N-1:0] que_rq_war_q;  // a younger write waits for this read
  reg [N*WQ_W-1:0] que_rq_war_entry_q;
  reg [N*PV_AGE_W-1:0] que_rq_age_q;
  reg [N-1:0] que_rq_capped_q;
  reg [N-1:0] que_rq_both_q;
  reg [N*PV_MASK_W-1:0] que_rq_dlv_q;
  reg [N-1:0] que_rq_joined_q;  // widened in the previous cycle
  reg [N-1:0] que_rq_rest_q;  // out of the previous pick
  reg [N-1:0] que_rq_rd_match;

  wire que_rq_col_rd = sch_col_valid && (sch_col_kind == PV_KIND_RD);
  wire [N-1:0] que_rq_ins_dec = {{(N - 1) {1'b0}}, que_rq_ins_valid} << que_rq_ins_entry;
  wire [N-1:0] que_rq_rd_dec = {{(N - 1) {1'b0}}, que_rq_col_rd} << sch_col_entry;
  wire [N-1:0] que_rq_resv_dec = {{(N - 1) {1'b0}}, que_rq_resv_valid} << que_rq_resv_entry;
  wire [N-1:0] que_rq_join_dec = {{(N - 1) {1'b0}}, que_rq_join_valid} << que_rq_join_entry;
  wire [N-1:0] que_rq_war_keep = que_rq_valid_q & que_rq_war_q & ~que_rq_war_set;
  wire que_rq_war_ins = que_rq_ins_valid && que_rq_ins_war;
  wire que_rq_war_mark = ((que_rq_war_set & que_rq_valid_q) != {N{1'b0}});

  // JOIN MASKS
  // Only words not yet delivered to the slot are added to the burst. A demanded word
  // that the entry only predicted becomes a demand word, and words the slot gets by
  // copy stay out of the burst.
  wire [PV_MASK_W-1:0] que_rq_join_old = que_rq_mask_q[que_rq_join_entry*PV_MASK_W+:PV_MASK_W];
  wire [PV_MASK_W-1:0] que_rq_join_old_pred = que_rq_pred_q[que_rq_join_entry*PV_MASK_W+:PV_MASK_W];
  wire [PV_MASK_W-1:0] que_rq_join_copied = que_rq_join_dlv & ~que_rq_join_old &
      ~que_rq_join_old_pred;
  wire [PV_MASK_W-1:0] que_rq_join_new = que_rq_join_old | (que_rq_join_mask & ~que_rq_join_copied);
  wire [PV_MASK_W-1:0] que_rq_join_new_pred = (que_rq_join_old_pred |
      (que_rq_join_pred & ~que_rq_join_dlv)) & ~que_rq_join_new;

  assign que_rq_join_dram = que_rq_join_new | que_rq_join_new_pred;

  reg [N-1:0] que_rq_taken;
  reg [PV_LINE_W-1:0] que_rq_line;
  integer entry;

  // ENTRY UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      que_rq_valid_q     <= {N{1'b0}};
      que_rq_line_q      <= {(N * PV_LINE_W) {1'b0}};
      que_rq_mask_q      <= {(N * PV_MASK_W) {1'b0}};
      que_rq_pred_q      <= {(N * PV_MASK_W) {1'b0}};
      que_rq_slot_q      <= {(N * PV_SLOT_W) {1'b0}};
      que_rq_qos_q       <= {(N * PV_AXI_QOS_W) {1'b0}};
      que_rq_war_q       <= {N{1'b0}};
      que_rq_war_entry_q <= {(N * WQ_W) {1'b0}};
      que_rq_age_q       <= {(N * PV_AGE_W) {1'b0}};
      que_rq_capped_q    <= {N{1'b0}};
      que_rq_both_q      <= {N{1'b0}};
      que_rq_dlv_q       <= {(N * PV_MASK_W) {1'b0}};
      que_rq_joined_q    <= {N{1'b0}};
      que_rq_rest_q      <= {N{1'b0}};
    end else begin
      que_rq_joined_q <= que_rq_join_dec;
      que_rq_rest_q   <= que_rq_out | que_rq_joined_q;
      for (entry = 0; entry < N; entry = entry + 1) begin
        if (que_rq_ins_dec[entry]) begin
          que_rq_valid_q[entry] <= 1'b1;
          que_rq_line_q[entry*PV_LINE_W+:PV_LINE_W] <= que_rq_ins_line;
          que_rq_mask_q[entry*PV_MASK_W+:PV_MASK_W] <= que_rq_ins_mask;
          que_rq_pred_q[entry*PV_MASK_W+:PV_MASK_W] <= que_rq_ins_pred;
          que_rq_slot_q[entry*PV_SLOT_W+:PV_SLOT_W] <= que_rq_ins_slot;
          que_rq_qos_q[entry*PV_AXI_QOS_W+:PV_AXI_QOS_W] <= que_rq_ins_qos;
          que_rq_war_q[entry] <= que_rq_ins_war;
          que_rq_war_entry_q[entry*WQ_W+:WQ_W] <= que_rq_ins_war_entry;
          que_rq_dlv_q[entry*PV_MASK_W+:PV_MASK_W] <= que_rq_ins_dlv;
          que_rq_age_q[entry*PV_AGE_W+:PV_AGE_W] <= {PV_AGE_W{1'b0}};
        end else begin
          if (que_rq_rd_dec[entry]) begin
            que_rq_valid_q[entry] <= 1'b0;
          end
          if (que_rq_join_dec[entry]) begin
            que_rq_mask_q[entry*PV_MASK_W+:PV_MASK_W] <= que_rq_join_new;
            que_rq_pred_q[entry*PV_MASK_W+:PV_MASK_W] <= que_rq_join_new_pred;
            que_rq_dlv_q[entry*PV_MASK_W+:PV_MASK_W] <= que_rq_join_dlv | que_rq_join_mask |
                que_rq_join_pred;
          end
          if (que_rq_war_set[entry]) begin
            que_rq_war_q[entry] <= 1'b1;
            que_rq_war_entry_q[entry*WQ_W+:WQ_W] <= que_rq_war_set_entry;
          end
          if (que_rq_age_q[entry*PV_AGE_W+:PV_AGE_W] != {PV_AGE_W{1'b1}}) begin
            que_rq_age_q[entry*PV_AGE_W+:PV_AGE_W] <= que_rq_age_q[entry*PV_AGE_W+:PV_AGE_W] + 1'b1;
          end
        end
        que_rq_capped_q[entry] <= que_rq_valid_q[entry] &&
            (que_rq_age_q[entry*PV_AGE_W+:PV_AGE_W] >= que_rq_age_cap);
        que_rq_both_q[entry] <= que_rq_valid_q[entry] && que_rq_war_q[entry] &&
            que_wq_capped[que_rq_war_entry_q[entry*WQ_W+:WQ_W]];
      end
    end
  end

  // FREE ENTRY FOR THE CAM STAGE
  always @(*) begin
    que_rq_free_entry = {RQ_W{1'b0}};
    for (entry = 0; entry < N; entry = entry + 1) begin
      que_rq_taken[entry] = que_rq_valid_q[entry] || que_rq_resv_dec[entry];
    end
    for (entry = N - 1; entry >= 0; entry = entry - 1) begin
      if (!que_rq_taken[entry]) begin
        que_rq_free_entry = entry[RQ_W-1:0];
      end
    end
  end

  assign que_rq_free_any = ~&que_rq_taken;

  // LINE LOOKUPS AND WRITE HOLDS
  // The holds are formed from the next state of the read entries, for the view registers of the
  // write queue. A read written or marked in this cycle holds the write of the insertion stage.
  // A read issued in this cycle still holds its write in the next, which keeps the column
  // command off the path into the write queue view. A new read never lands on a valid entry.
  always @(*) begin
    que_rq_war_hold = {WQ_DEPTH{1'b0}};
    que_rq_war_hold[que_rq_ins_war_entry] = que_rq_war_ins;
    que_rq_war_hold[que_rq_war_set_entry] = que_rq_war_hold[que_rq_war_set_entry] | que_rq_war_mark;
    que_rq_rd_look_entry = {RQ_W{1'b0}};
    for (entry = N - 1; entry >= 0; entry = entry - 1) begin
      que_rq_rd_match[entry] = que_rq_valid_q[entry] &&
          (que_rq_line_q[entry*PV_LINE_W+:PV_LINE_W] == que_rq_rd_look_line);
      if (que_rq_rd_match[entry]) begin
        que_rq_rd_look_entry = entry[RQ_W-1:0];
      end
    end
    for (entry = 0; entry < N; entry = entry + 1) begin
      que_rq_look_match[entry] = que_rq_valid_q[entry] &&
          (que_rq_line_q[entry*PV_LINE_W+:PV_LINE_W] == que_rq_look_line);
      if (que_rq_war_keep[entry]) begin
        que_rq_war_hold[que_rq_war_entry_q[entry*WQ_W+:WQ_W]] = 1'b1;
      end
    end
  end

  assign que_rq_rd_look_hit = |que_rq_rd_match;

  // JOIN TARGET
  assign que_rq_join_live = que_rq_valid_q[que_rq_join_entry];
  assign que_rq_join_slot = que_rq_slot_q[que_rq_join_entry*PV_SLOT_W+:PV_SLOT_W];
  assign que_rq_join_dlv = que_rq_dlv_q[que_rq_join_entry*PV_MASK_W+:PV_MASK_W];

  // PICK EXCLUSION
  // A join changes the entry's mask at the end of its cycle, so the join candidate is out of
  // that cycle's pick, and pv_sch leaves it out of the next one by comparing the mask with its
  // readiness. An entry out of the previous pick takes no join, so a run of joins keeps it out
  // of at most two picks in a row.
  assign que_rq_out = que_rq_join_cand_oh & ~que_rq_rest_q;
  assign que_rq_join_rest = que_rq_rest_q[que_rq_join_entry];

  // SCHEDULER VIEW
  always @(*) begin
    que_rq_rank_busy = {PV_RANKS{1'b0}};
    for (entry = 0; entry < N; entry = entry + 1) begin
      que_rq_line = que_rq_line_q[entry*PV_LINE_W+:PV_LINE_W];
      que_rq_bank[entry*PV_BANK_W+:PV_BANK_W] = {
        que_rq_line[PV_LA_RANK_LSB+:PV_RANK_W],
        que_rq_line[PV_LA_BG_LSB+:PV_BG_W],
        que_rq_line[PV_LA_BA_LSB+:PV_BA_W]
      };
      que_rq_row[entry*PV_ROW_W+:PV_ROW_W] = que_rq_line[PV_LA_ROW_LSB+:PV_ROW_W];
      que_rq_col[entry*PV_COL_W+:PV_COL_W] = que_rq_line[PV_LA_COL_LSB+:PV_COL_W];
      if (que_rq_valid_q[entry]) begin
        que_rq_rank_busy[que_rq_line[PV_LA_RANK_LSB+:PV_RANK_W]] = 1'b1;
      end
    end
  end

  assign que_rq_valid  = que_rq_valid_q;
  assign que_rq_mask   = que_rq_mask_q;
  assign que_rq_pred   = que_rq_pred_q;
  assign que_rq_slot   = que_rq_slot_q;
  assign que_rq_qos    = que_rq_qos_q;
  assign que_rq_capped = que_rq_capped_q & que_rq_valid_q;
  assign que_rq_both   = que_rq_both_q & que_rq_valid_q;

endmodule
