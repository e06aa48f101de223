// Registered readiness of every queued request against the bank state
module pv_sch_rdy (
    clk,
    rst_n,
    cand_elig,
    cand_capped,
    cand_urgent,
    cand_write,
    cand_bank,
    cand_row,
    cand_mask,
    bnk_open,
    bnk_row,
    bnk_open_mask,
    bnk_lat_valid,
    bnk_lat_mask,
    bnk_lat_row,
    bnk_col_ahead,
    bnk_act_ahead,
    bnk_pre_ahead,
    out_col_valid,
    out_col_index,
    out_col_bank,
    out_act_valid,
    out_act_bank,
    out_pre_valid,
    out_pre_bank,
    rdy_col,
    rdy_act,
    rdy_pre,
    rdy_col_phase,
    rdy_act_phase,
    rdy_pre_phase,
    rdy_pre_closed,
    rdy_cost,
    rdy_mask
);

  `include "pv_cfg.vh"
  `include "pv_timer.vh"
  `include "pv_sch_cand.vh"

  input wire clk;
  input wire rst_n;

  // CANDIDATES
  input wire [PV_CANDS-1:0] cand_elig;  // may issue in the current mode
  input wire [PV_CANDS-1:0] cand_capped;
  input wire [PV_CANDS-1:0] cand_urgent;  // read eligible in both modes that writes may starve
  input wire [PV_CANDS-1:0] cand_write;
  input wire [PV_CANDS*PV_BANK_W-1:0] cand_bank;
  input wire [PV_CANDS*PV_ROW_W-1:0] cand_row;
  input wire [PV_CANDS*PV_MASK_W-1:0] cand_mask;

  // BANK STATE
  input wire [PV_BANKS-1:0] bnk_open;
  input wire [PV_BANKS*PV_ROW_W-1:0] bnk_row;
  input wire [PV_BANKS*PV_MASK_W-1:0] bnk_open_mask;
  input wire [PV_BANKS-1:0] bnk_lat_valid;
  input wire [PV_BANKS*PV_MASK_W-1:0] bnk_lat_mask;
  input wire [PV_BANKS*PV_ROW_W-1:0] bnk_lat_row;
  input wire [PV_BANKS*PV_CODE_W-1:0] bnk_col_ahead;
  input wire [PV_BANKS*PV_CODE_W-1:0] bnk_act_ahead;
  input wire [PV_BANKS*PV_CODE_W-1:0] bnk_pre_ahead;

  // COMMANDS OF THIS CYCLE
  input wire out_col_valid;
  input wire [PV_CAND_W-1:0] out_col_index;
  input wire [PV_BANK_W-1:0] out_col_bank;
  input wire out_act_valid;
  input wire [PV_BANK_W-1:0] out_act_bank;
  input wire out_pre_valid;
  input wire [PV_BANK_W-1:0] out_pre_bank;

  // READINESS FOR THE PICK OF THE NEXT CYCLE
  output reg [PV_CANDS-1:0] rdy_col;
  output reg [PV_CANDS-1:0] rdy_act;
  output reg [PV_CANDS-1:0] rdy_pre;
  output reg [PV_CANDS*PV_PHASE_W-1:0] rdy_col_phase;
  output reg [PV_CANDS*PV_PHASE_W-1:0] rdy_act_phase;
  output reg [PV_CANDS*PV_PHASE_W-1:0] rdy_pre_phase;
  output reg [PV_CANDS-1:0] rdy_pre_closed;  // the PRE widens the latched mask of a closed bank
  output reg [PV_CANDS*PV_COST_W-1:0] rdy_cost;  // ACT cost minus one
  output reg [PV_CANDS*PV_MASK_W-1:0] rdy_mask;  // mask the readiness was computed with

  // OPEN-ROW HITS PER BANK
  // A bank with a hit in the current mode keeps its row against conflicting requests.
  reg [PV_CANDS-1:0] hit_q;
  reg [PV_BANKS-1:0] bank_hit_q;
  reg [PV_BANKS-1:0] bank_hit_d;
  integer cand;

  always @(*) begin
    bank_hit_d = {PV_BANKS{1'b0}};
    for (cand = 0; cand < PV_CANDS; cand = cand + 1) begin
      if (hit_q[cand]) begin
        bank_hit_d[cand_bank[cand*PV_BANK_W+:PV_BANK_W]] = 1'b1;
      end
    end
  end

  // WRITES HELD FOR A WAITING READ
  // Back-to-back writes reload the write-to-read turnaround of their rank before it runs
  // out, so an urgent read that is otherwise ready could wait forever. Its rank takes no
  // new write column commands until the read has issued.
  reg [ PV_CANDS-1:0] urgent_q;  // urgent read ready but for the bus rules
  reg [ PV_RANKS-1:0] write_hold_q;
  reg [ PV_RANKS-1:0] write_hold_d;
  reg [PV_RANK_W-1:0] urgent_rank;

  always @(*) begin
    write_hold_d = {PV_RANKS{1'b0}};
    for (cand = 0; cand < PV_CANDS; cand = cand + 1) begin
      urgent_rank = cand_bank[cand*PV_BANK_W+PV_BANK_W-1-:PV_RANK_W];
      if (urgent_q[cand]) begin
        write_hold_d[urgent_rank] = 1'b1;
      end
    end
  end

  // PER REQUEST
  reg [PV_CANDS-1:0] col_d;
  reg [PV_CANDS-1:0] act_d;
  reg [PV_CANDS-1:0] pre_d;
  reg [PV_CANDS*PV_PHASE_W-1:0] col_phase_d;
  reg [PV_CANDS*PV_PHASE_W-1:0] act_phase_d;
  reg [PV_CANDS*PV_PHASE_W-1:0] pre_phase_d;
  reg [PV_CANDS-1:0] pre_closed_d;
  reg [PV_CANDS*PV_COST_W-1:0] cost_d;
  reg [PV_CANDS-1:0] hit_d;
  reg [PV_CANDS-1:0] urgent_d;

  reg [PV_BANK_W-1:0] bank;
  reg [PV_ROW_W-1:0] row;
  reg [PV_MASK_W-1:0] mask;
  reg open;
  reg [PV_MASK_W-1:0] open_mask;
  reg lat_valid;
  reg [PV_MASK_W-1:0] lat_mask;
  reg [PV_CODE_W-1:0] col_code;
  reg [PV_CODE_W-1:0] act_code;
  reg [PV_CODE_W-1:0] pre_code;
  reg row_match;
  reg hit;
  reg row_conflict;
  reg sector_miss;
  reg fits_latched;
  reg widen;
  reg need_act;
  reg row_busy;
  reg bank_busy;
  reg own_col;
  reg [PV_MASK_W-1:0] act_mask;
  reg [PV_COST_W:0] sectors;
  integer bit_idx;

  always @(*) begin
    for (cand = 0; cand < PV_CANDS; cand = cand + 1) begin
      bank = cand_bank[cand*PV_BANK_W+:PV_BANK_W];
      row = cand_row[cand*PV_ROW_W+:PV_ROW_W];
      mask = cand_mask[cand*PV_MASK_W+:PV_MASK_W];
      open = bnk_open[bank];
      open_mask = bnk_open_mask[bank*PV_MASK_W+:PV_MASK_W];
      lat_valid = bnk_lat_valid[bank];
      lat_mask = bnk_lat_mask[bank*PV_MASK_W+:PV_MASK_W];
      col_code = bnk_col_ahead[bank*PV_CODE_W+:PV_CODE_W];
      act_code = bnk_act_ahead[bank*PV_CODE_W+:PV_CODE_W];
      pre_code = bnk_pre_ahead[bank*PV_CODE_W+:PV_CODE_W];

      // Sector classification
      row_match = (bnk_row[bank*PV_ROW_W+:PV_ROW_W] == row);
      hit = open && row_match && ((mask & ~open_mask) == {PV_MASK_W{1'b0}});
      row_conflict = open && !row_match;
      sector_miss = open && row_match && !hit;
      fits_latched = !lat_valid || ((mask & ~lat_mask) == {PV_MASK_W{1'b0}});
      need_act = !open && fits_latched;

      // Widen only for the row the mask was latched for, so that requests to other rows do
      // not spend PREs on sectors the next ACT will not open. A capped request may widen.
      widen = !open && !fits_latched &&
          ((bnk_lat_row[bank*PV_ROW_W+:PV_ROW_W] == row) || cand_capped[cand]);

      // This cycle's commands change the bank before the next pick sees it
      row_busy = (out_act_valid && (out_act_bank == bank)) ||
          (out_pre_valid && (out_pre_bank == bank));
      bank_busy = row_busy || (out_col_valid && (out_col_bank == bank));
      own_col = out_col_valid && (out_col_index == cand[PV_CAND_W-1:0]);

      col_d[cand] = cand_elig[cand] && hit && col_code[PV_CODE_OK] && !row_busy && !own_col &&
          !(cand_write[cand] && write_hold_q[bank[PV_BANK_W-1-:PV_RANK_W]]);
      act_d[cand] = cand_elig[cand] && need_act && act_code[PV_CODE_OK] && !bank_busy && !own_col;
      pre_d[cand] = cand_elig[cand] && !bank_busy && !own_col &&
          (widen || ((sector_miss || (row_conflict && (!bank_hit_q[bank] || cand_capped[cand]))) &&
                     pre_code[PV_CODE_OK]));
      hit_d[cand] = cand_elig[cand] && hit;
      urgent_d[cand] = cand_elig[cand] && cand_urgent[cand] && hit && col_code[PV_CODE_OK] &&
          !own_col;

      col_phase_d[cand*PV_PHASE_W+:PV_PHASE_W] = col_code[PV_PHASE_W-1:0];
      act_phase_d[cand*PV_PHASE_W+:PV_PHASE_W] = act_code[PV_PHASE_W-1:0];
      pre_phase_d[cand*PV_PHASE_W+:PV_PHASE_W] = widen ? {PV_PHASE_W{1'b0}} :
          pre_code[PV_PHASE_W-1:0];
      pre_closed_d[cand] = widen;

      // ACT cost, eight sectors with no mask latched
      act_mask = lat_valid ? lat_mask : {PV_MASK_W{1'b1}};
      sectors = {(PV_COST_W + 1) {1'b0}};
      for (bit_idx = 0; bit_idx < PV_MASK_W; bit_idx = bit_idx + 1) begin
        sectors = sectors + {{PV_COST_W{1'b0}}, act_mask[bit_idx]};
      end
      cost_d[cand*PV_COST_W+:PV_COST_W] = sectors[PV_COST_W-1:0] - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdy_col        <= {PV_CANDS{1'b0}};
      rdy_act        <= {PV_CANDS{1'b0}};
      rdy_pre        <= {PV_CANDS{1'b0}};
      rdy_col_phase  <= {(PV_CANDS * PV_PHASE_W) {1'b0}};
      rdy_act_phase  <= {(PV_CANDS * PV_PHASE_W) {1'b0}};
      rdy_pre_phase  <= {(PV_CANDS * PV_PHASE_W) {1'b0}};
      rdy_pre_closed <= {PV_CANDS{1'b0}};
      rdy_cost       <= {(PV_CANDS * PV_COST_W) {1'b0}};
      rdy_mask       <= {(PV_CANDS * PV_MASK_W) {1'b0}};
      hit_q          <= {PV_CANDS{1'b0}};
      bank_hit_q     <= {PV_BANKS{1'b0}};
      urgent_q       <= {PV_CANDS{1'b0}};
      write_hold_q   <= {PV_RANKS{1'b0}};
    end else begin
      rdy_col        <= col_d;
      rdy_act        <= act_d;
      rdy_pre        <= pre_d;
      rdy_col_phase  <= col_phase_d;
      rdy_act_phase  <= act_phase_d;
      rdy_pre_phase  <= pre_phase_d;
      rdy_pre_closed <= pre_closed_d;
      rdy_cost       <= cost_d;
      rdy_mask       <= cand_mask;
      hit_q          <= hit_d;
      bank_hit_q     <= bank_hit_d;
      urgent_q       <= urgent_d;
      write_hold_q   <= write_hold_d;
    end
  end

endmodule
