// Sector predictor table with its lookup, training and decay
module pv_msk_pred (
    clk,
    rst_n,
    pred_en,
    pred_look_idx,
    pred_look_demand,
    pred_look_words,
    pred_ins_valid,
    pred_ins_line,
    pred_ins_idx,
    pred_ins_demand,
    pred_ins_dlv
);

  `include "pv_cfg.vh"

  localparam N = PV_PRED_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire pred_en;  // CTRL.PRED_EN, the table is held empty while it is clear
  input wire [PV_PRED_W-1:0] pred_look_idx;
  input wire [PV_MASK_W-1:0] pred_look_demand;
  output wire [PV_MASK_W-1:0] pred_look_words;  // predicted words outside the demand
  input wire pred_ins_valid;  // a read line is inserted into the queue in this cycle
  input wire [PV_LINE_W-1:0] pred_ins_line;
  input wire [PV_PRED_W-1:0] pred_ins_idx;
  input wire [PV_MASK_W-1:0] pred_ins_demand;
  input wire [PV_MASK_W-1:0] pred_ins_dlv;

  reg [N*PV_MASK_W-1:0] pred_table_q;

  wire pred_train_valid;
  wire [PV_PRED_W-1:0] pred_train_idx;
  wire [PV_MASK_W-1:0] pred_train_mask;
  wire pred_decay_valid;
  wire [PV_PRED_W-1:0] pred_decay_idx;
  wire [PV_MASK_W-1:0] pred_decay_mask;
  integer entry;

  // LOOKUP
  assign pred_look_words = pred_table_q[pred_look_idx*PV_MASK_W+:PV_MASK_W] & ~pred_look_demand &
      {PV_MASK_W{pred_en}};

  // HISTORY
  pv_msk_hist u_hist (
      .clk             (clk),
      .rst_n           (rst_n),
      .hist_en         (pred_en),
      .hist_ins_valid  (pred_ins_valid),
      .hist_ins_line   (pred_ins_line),
      .hist_ins_idx    (pred_ins_idx),
      .hist_ins_demand (pred_ins_demand),
      .hist_ins_dlv    (pred_ins_dlv),
      .hist_train_valid(pred_train_valid),
      .hist_train_idx  (pred_train_idx),
      .hist_train_mask (pred_train_mask),
      .hist_decay_valid(pred_decay_valid),
      .hist_decay_idx  (pred_decay_idx),
      .hist_decay_mask (pred_decay_mask)
  );

  // TABLE WRITE
  // A word that training sets and decay clears in one cycle stays set.
  reg [N-1:0] pred_train_hit;
  reg [N-1:0] pred_decay_hit;

  always @(*) begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      pred_train_hit[entry] = pred_train_valid && (pred_train_idx == entry[PV_PRED_W-1:0]);
      pred_decay_hit[entry] = pred_decay_valid && (pred_decay_idx == entry[PV_PRED_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_table_q <= {(N * PV_MASK_W) {1'b0}};
    end else if (!pred_en) begin
      pred_table_q <= {(N * PV_MASK_W) {1'b0}};
    end else begin
      for (entry = 0; entry < N; entry = entry + 1) begin
        if (pred_train_hit[entry] || pred_decay_hit[entry]) begin
          pred_table_q[entry*PV_MASK_W+:PV_MASK_W] <=
              (pred_table_q[entry*PV_MASK_W+:PV_MASK_W] &
               ~(pred_decay_mask & {PV_MASK_W{pred_decay_hit[entry]}})) |
              (pred_train_mask & {PV_MASK_W{pred_train_hit[entry]}});
        end
      end
    end
  end

endmodule
