// Training history of the sector predictor, the last lines read with prediction on
module pv_msk_hist (
    clk,
    rst_n,
    hist_en,
    hist_ins_valid,
    hist_ins_line,
    hist_ins_idx,
    hist_ins_demand,
    hist_ins_dlv,
    hist_train_valid,
    hist_train_idx,
    hist_train_mask,
    hist_decay_valid,
    hist_decay_idx,
    hist_decay_mask
);

  `include "pv_cfg.vh"

  localparam N = PV_PRED_HIST;

  input wire clk;
  input wire rst_n;
  input wire hist_en;  // CTRL.PRED_EN, the history is held empty while it is clear
  input wire hist_ins_valid;  // a read line is inserted in this cycle
  input wire [PV_LINE_W-1:0] hist_ins_line;
  input wire [PV_PRED_W-1:0] hist_ins_idx;
  input wire [PV_MASK_W-1:0] hist_ins_demand;
  input wire [PV_MASK_W-1:0] hist_ins_dlv;  // delivered mask decided at insertion
  output wire hist_train_valid;
  output wire [PV_PRED_W-1:0] hist_train_idx;
  output wire [PV_MASK_W-1:0] hist_train_mask;  // words to set
  output wire hist_decay_valid;
  output wire [PV_PRED_W-1:0] hist_decay_idx;
  output wire [PV_MASK_W-1:0] hist_decay_mask;  // words to clear

  // HISTORY LINES
  reg [N-1:0] hist_valid_q;
  reg [N*PV_LINE_W-1:0] hist_line_q;
  reg [N*PV_PRED_W-1:0] hist_idx_q;
  reg [N*PV_MASK_W-1:0] hist_fetched_q;
  reg [N*PV_MASK_W-1:0] hist_used_q;
  reg [PV_PRED_HIST_W-1:0] hist_tail_q;  // next line to write, the oldest once full

  // LOOKUP STAGE REGISTERS
  reg hist_valid_s4;
  reg [PV_LINE_W-1:0] hist_line_s4;
  reg [PV_PRED_W-1:0] hist_idx_s4;
  reg [PV_MASK_W-1:0] hist_demand_s4;
  reg [PV_MASK_W-1:0] hist_dlv_s4;

  // UPDATE STAGE REGISTERS
  reg hist_valid_s5;
  reg hist_hit_s5;
  reg [PV_PRED_HIST_W-1:0] hist_pos_s5;
  reg [PV_LINE_W-1:0] hist_line_s5;
  reg [PV_PRED_W-1:0] hist_idx_s5;
  reg [PV_MASK_W-1:0] hist_demand_s5;
  reg [PV_MASK_W-1:0] hist_dlv_s5;

  reg [N-1:0] hist_match;
  reg [PV_PRED_HIST_W-1:0] hist_match_pos;
  integer line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_s4  <= 1'b0;
      hist_line_s4   <= {PV_LINE_W{1'b0}};
      hist_idx_s4    <= {PV_PRED_W{1'b0}};
      hist_demand_s4 <= {PV_MASK_W{1'b0}};
      hist_dlv_s4    <= {PV_MASK_W{1'b0}};
    end else begin
      hist_valid_s4  <= hist_ins_valid && hist_en;
      hist_line_s4   <= hist_ins_line;
      hist_idx_s4    <= hist_ins_idx;
      hist_demand_s4 <= hist_ins_demand;
      hist_dlv_s4    <= hist_ins_dlv;
    end
  end

  // LINE CAM
  // The line that the update stage writes in this cycle replaces the oldest one, so a
  // match on the oldest line no longer counts while a new line enters.
  wire hist_enter_s5 = hist_valid_s5 && !hist_hit_s5;
  wire [N-1:0] hist_leave = {{(N - 1) {1'b0}}, hist_enter_s5} << hist_tail_q;

  always @(*) begin
    hist_match_pos = {PV_PRED_HIST_W{1'b0}};
    for (line = 0; line < N; line = line + 1) begin
      hist_match[line] = hist_valid_q[line] && !hist_leave[line] &&
          (hist_line_q[line*PV_LINE_W+:PV_LINE_W] == hist_line_s4);
      if (hist_match[line]) begin
        hist_match_pos = line[PV_PRED_HIST_W-1:0];
      end
    end
  end

  // A read of the line in the update stage is not in the lines yet, so it is matched here
  // and takes the position that the update stage writes.
  wire hist_same_s5 = hist_valid_s5 && (hist_line_s5 == hist_line_s4);
  wire hist_hit_s4 = hist_same_s5 || (|hist_match);
  wire [PV_PRED_HIST_W-1:0] hist_pos_s4 = !hist_same_s5 ? hist_match_pos :
      (hist_hit_s5 ? hist_pos_s5 : hist_tail_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_s5  <= 1'b0;
      hist_hit_s5    <= 1'b0;
      hist_pos_s5    <= {PV_PRED_HIST_W{1'b0}};
      hist_line_s5   <= {PV_LINE_W{1'b0}};
      hist_idx_s5    <= {PV_PRED_W{1'b0}};
      hist_demand_s5 <= {PV_MASK_W{1'b0}};
      hist_dlv_s5    <= {PV_MASK_W{1'b0}};
    end else begin
      hist_valid_s5  <= hist_valid_s4 && hist_en;
      hist_hit_s5    <= hist_hit_s4;
      hist_pos_s5    <= hist_pos_s4;
      hist_line_s5   <= hist_line_s4;
      hist_idx_s5    <= hist_idx_s4;
      hist_demand_s5 <= hist_demand_s4;
      hist_dlv_s5    <= hist_dlv_s4;
    end
  end

  // TRAINING AND DECAY
  // A follow-up teaches the earlier read's entry the words it had to ask for again.
  // A new line pushes out the oldest, whose fetched words that were never used decay.
  wire hist_go_s5 = hist_valid_s5 && hist_en;
  wire [PV_MASK_W-1:0] hist_hit_fetched = hist_fetched_q[hist_pos_s5*PV_MASK_W+:PV_MASK_W];
  wire [PV_MASK_W-1:0] hist_old_fetched = hist_fetched_q[hist_tail_q*PV_MASK_W+:PV_MASK_W];
  wire [PV_MASK_W-1:0] hist_old_used = hist_used_q[hist_tail_q*PV_MASK_W+:PV_MASK_W];

  assign hist_train_valid = hist_go_s5 && hist_hit_s5;
  assign hist_train_idx   = hist_idx_q[hist_pos_s5*PV_PRED_W+:PV_PRED_W];
  assign hist_train_mask  = hist_demand_s5 & ~hist_hit_fetched;
  assign hist_decay_valid = hist_go_s5 && !hist_hit_s5 && hist_valid_q[hist_tail_q];
  assign hist_decay_idx   = hist_idx_q[hist_tail_q*PV_PRED_W+:PV_PRED_W];
  assign hist_decay_mask  = hist_old_fetched & ~hist_old_used;

  // LINE UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_q   <= {N{1'b0}};
      hist_line_q    <= {(N * PV_LINE_W) {1'b0}};
      hist_idx_q     <= {(N * PV_PRED_W) {1'b0}};
      hist_fetched_q <= {(N * PV_MASK_W) {1'b0}};
      hist_used_q    <= {(N * PV_MASK_W) {1'b0}};
      hist_tail_q    <= {PV_PRED_HIST_W{1'b0}};
    end else if (!hist_en) begin
      hist_valid_q <= {N{1'b0}};
      hist_tail_q  <= {PV_PRED_HIST_W{1'b0}};
    end else if (hist_go_s5 && hist_hit_s5) begin
      hist_fetched_q[hist_pos_s5*PV_MASK_W+:PV_MASK_W] <= hist_hit_fetched | hist_dlv_s5;
      hist_used_q[hist_pos_s5*PV_MASK_W+:PV_MASK_W] <=
          hist_used_q[hist_pos_s5*PV_MASK_W+:PV_MASK_W] | hist_demand_s5;
    end else if (hist_go_s5) begin
      hist_valid_q[hist_tail_q] <= 1'b1;
      hist_line_q[hist_tail_q*PV_LINE_W+:PV_LINE_W] <= hist_line_s5;
      hist_idx_q[hist_tail_q*PV_PRED_W+:PV_PRED_W] <= hist_idx_s5;
      hist_fetched_q[hist_tail_q*PV_MASK_W+:PV_MASK_W] <= hist_dlv_s5;
      hist_used_q[hist_tail_q*PV_MASK_W+:PV_MASK_W] <= hist_demand_s5;
      hist_tail_q <= hist_tail_q + 1'b1;
    end
  end

endmodule
