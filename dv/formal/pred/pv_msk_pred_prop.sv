// Predicted words widen the demand mask and never narrow it
module pv_msk_pred_prop (
    clk,
    rst_n,
    pred_en,
    pred_look_idx,
    pred_look_demand,
    pred_ins_valid,
    pred_ins_line,
    pred_ins_idx,
    pred_ins_demand,
    pred_ins_dlv
);

  `include "pv_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire pred_en;
  input wire [PV_PRED_W-1:0] pred_look_idx;
  input wire [PV_MASK_W-1:0] pred_look_demand;
  input wire pred_ins_valid;
  input wire [PV_LINE_W-1:0] pred_ins_line;
  input wire [PV_PRED_W-1:0] pred_ins_idx;
  input wire [PV_MASK_W-1:0] pred_ins_demand;
  input wire [PV_MASK_W-1:0] pred_ins_dlv;

  wire [PV_MASK_W-1:0] pred_look_words;

  pv_msk_pred u_pred (
      .clk             (clk),
      .rst_n           (rst_n),
      .pred_en         (pred_en),
      .pred_look_idx   (pred_look_idx),
      .pred_look_demand(pred_look_demand),
      .pred_look_words (pred_look_words),
      .pred_ins_valid  (pred_ins_valid),
      .pred_ins_line   (pred_ins_line),
      .pred_ins_idx    (pred_ins_idx),
      .pred_ins_demand (pred_ins_demand),
      .pred_ins_dlv    (pred_ins_dlv)
  );

  // RESET FIRST
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // DELIVERED MASK
  // pv_que delivers the demand words and the predicted ones.
  wire [PV_MASK_W-1:0] delivered = pred_look_demand | pred_look_words;

  // Set in the cycle after a reset or after a cycle with the predictor off
  reg cleared_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= 1'b1;
    end else begin
      cleared_q <= !pred_en;
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      assert ((delivered & pred_look_demand) == pred_look_demand);
      assert ((pred_look_words & pred_look_demand) == {PV_MASK_W{1'b0}});
      assert (pred_en || (pred_look_words == {PV_MASK_W{1'b0}}));

      // The table is empty after reset and after the predictor is switched off
      assert (!cleared_q || (pred_look_words == {PV_MASK_W{1'b0}}));
    end
  end

endmodule
