// Table, training and history checks of the sector predictor, bound into pv_msk_pred
module pv_pred_chk (
    clk,
    rst_n,
    pred_en,
    look_demand,
    look_words,
    train_valid,
    train_idx,
    train_mask,
    decay_valid,
    decay_idx,
    decay_mask,
    table_q,
    hist_valid,
    hist_line
);

  `include "pv_cfg.vh"

  localparam N = PV_PRED_DEPTH;

  input logic clk;
  input logic rst_n;
  input logic pred_en;
  input logic [PV_MASK_W-1:0] look_demand;
  input logic [PV_MASK_W-1:0] look_words;
  input logic train_valid;
  input logic [PV_PRED_W-1:0] train_idx;
  input logic [PV_MASK_W-1:0] train_mask;
  input logic decay_valid;
  input logic [PV_PRED_W-1:0] decay_idx;
  input logic [PV_MASK_W-1:0] decay_mask;
  input logic [N*PV_MASK_W-1:0] table_q;
  input logic [PV_PRED_HIST-1:0] hist_valid;
  input logic [PV_PRED_HIST*PV_LINE_W-1:0] hist_line;

  // Checks start at the first reset, because the state before it is random.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  logic [PV_MASK_W-1:0] train_old;
  logic [PV_MASK_W-1:0] decay_old;
  logic same_entry;
  logic [N*PV_MASK_W-1:0] table_prev_q;
  logic train_prev_q;
  logic decay_prev_q;
  logic en_prev_q;
  logic [PV_PRED_W-1:0] train_idx_prev_q;
  logic [PV_PRED_W-1:0] decay_idx_prev_q;
  logic other_change;
  logic line_twice;

  assign train_old  = table_q[train_idx*PV_MASK_W+:PV_MASK_W];
  assign decay_old  = table_q[decay_idx*PV_MASK_W+:PV_MASK_W];
  assign same_entry = train_valid && decay_valid && (train_idx == decay_idx);

  // ENTRIES THAT NO WRITE NAMED
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_prev_q     <= '0;
      train_prev_q     <= 1'b0;
      decay_prev_q     <= 1'b0;
      en_prev_q        <= 1'b0;
      train_idx_prev_q <= '0;
      decay_idx_prev_q <= '0;
    end else begin
      table_prev_q     <= table_q;
      train_prev_q     <= train_valid;
      decay_prev_q     <= decay_valid;
      en_prev_q        <= pred_en;
      train_idx_prev_q <= train_idx;
      decay_idx_prev_q <= decay_idx;
    end
  end

  always_comb begin
    other_change = 1'b0;
    for (int entry = 0; entry < N; entry++) begin
      if ((table_q[entry*PV_MASK_W+:PV_MASK_W] != table_prev_q[entry*PV_MASK_W+:PV_MASK_W]) &&
          en_prev_q && !(train_prev_q && (train_idx_prev_q == PV_PRED_W'(entry))) &&
          !(decay_prev_q && (decay_idx_prev_q == PV_PRED_W'(entry)))) begin
        other_change = 1'b1;
      end
    end
  end

  // HISTORY LINES
  always_comb begin
    line_twice = 1'b0;
    for (int first = 0; first < PV_PRED_HIST; first++) begin
      for (int second = first + 1; second < PV_PRED_HIST; second++) begin
        if (hist_valid[first] && hist_valid[second] &&
            (hist_line[first*PV_LINE_W+:PV_LINE_W] == hist_line[second*PV_LINE_W+:PV_LINE_W])) begin
          line_twice = 1'b1;
        end
      end
    end
  end

  // LOOKUP
  a_words_outside_demand :
  assert property ((look_words & look_demand) == '0);
  a_no_words_when_off :
  assert property (!pred_en |-> look_words == '0);

  // TRAINING AND DECAY
  a_no_training_when_off :
  assert property (!pred_en |-> !train_valid && !decay_valid);
  a_train_only_adds :
  assert property (pred_en && train_valid && !same_entry |=> table_q[$past(
      train_idx
  )*PV_MASK_W+:PV_MASK_W] == ($past(
      train_old
  ) | $past(
      train_mask
  )));
  a_decay_only_clears :
  assert property (pred_en && decay_valid && !same_entry |=> table_q[$past(
      decay_idx
  )*PV_MASK_W+:PV_MASK_W] == ($past(
      decay_old
  ) & ~$past(
      decay_mask
  )));
  a_train_wins_over_decay :
  assert property (pred_en && same_entry |=> table_q[$past(
      train_idx
  )*PV_MASK_W+:PV_MASK_W] == (($past(
      train_old
  ) & ~$past(
      decay_mask
  )) | $past(
      train_mask
  )));
  a_no_other_change :
  assert property (!other_change);
  a_empty_when_off :
  assert property (!pred_en |=> table_q == '0 && hist_valid == '0);
  a_empty_after_reset :
  assert property ($rose(rst_n) |-> table_q == '0 && hist_valid == '0);

  // One history line per line address
  a_one_line :
  assert property (!line_twice);

endmodule

bind pv_msk_pred pv_pred_chk u_pred_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .pred_en    (pred_en),
    .look_demand(pred_look_demand),
    .look_words (pred_look_words),
    .train_valid(pred_train_valid),
    .train_idx  (pred_train_idx),
    .train_mask (pred_train_mask),
    .decay_valid(pred_decay_valid),
    .decay_idx  (pred_decay_idx),
    .decay_mask (pred_decay_mask),
    .table_q    (pred_table_q),
    .hist_valid (u_hist.hist_valid_q),
    .hist_line  (u_hist.hist_line_q)
);
