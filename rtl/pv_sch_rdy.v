// Registered readiness of every queued request against the bank state
module pv_sch_rdy (
    clk,
    rst_n,
    reg_cfg,
    cand_elig,
    cand_capped,
    cand_urgent,
    cand_write,
    cand_bank,
    cand_row,
    cand_mask,
    que_rq_pred,
    bnk_open,
    bnk_row,
    bnk_open_mask,
    bnk_lat_valid,
    bnk_lat_mask,
    bnk_lat_row,
    bnk_col_ahead,
    bnk_act_ahead,
    bnk_pre_ahead,
    bst_col_ahead,
    out_col_valid,
    out_col_index,
    out_col_bank,
    out_col_phase,
    out_col_write,
    out_col_mask,
    out_act_valid,
    out_act_bank,
    out_act_phase,
    out_act_row,
    out_pre_valid,
    out_pre_bank,
    out_pre_phase,
    out_pre_mask,
    out_pre_row,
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
  `include "pv_regs.vh"
  `include "pv_timer.vh"
  `include "pv_sch_cand.vh"

  localparam CLASS_W = 1 + PV_RANK_W + PV_BG_W;  // column class {write, rank, bg}
  localparam CLOCKS_W = 2;  // burst clocks minus one
  localparam PRE_KEYS = PV_PHASES << CLOCKS_W;  // {phase, clocks}
  localparam WTR_KEYS = 2 * PRE_KEYS;  // {same bg, phase, clocks}
  localparam BUS_KEYS = 8 * PRE_KEYS;  // {earlier write, next write, same rank, phase, clocks}
  localparam KEY_W = CLOCKS_W + PV_PHASE_W + 3;
  localparam SEL_KEYS = 8;  // {same rank, same bg, next write}

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  // Each unit reads only its own fields of the configuration bus.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_CFG_W-1:0] reg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // CANDIDATES
  input wire [PV_CANDS-1:0] cand_elig;  // may issue in the current mode
  input wire [PV_CANDS-1:0] cand_capped;
  input wire [PV_CANDS-1:0] cand_urgent;  // read eligible in both modes that writes may starve
  input wire [PV_CANDS-1:0] cand_write;
  input wire [PV_CANDS*PV_BANK_W-1:0] cand_bank;
  input wire [PV_CANDS*PV_ROW_W-1:0] cand_row;
  input wire [PV_CANDS*PV_MASK_W-1:0] cand_mask;  // demand words
  input wire [PV_RQ_DEPTH*PV_MASK_W-1:0] que_rq_pred;  // predicted words of each read

  // BANK STATE AND BUS RULES, TWO CYCLES ON
  input wire [PV_BANKS-1:0] bnk_open;
  input wire [PV_BANKS*PV_ROW_W-1:0] bnk_row;
  input wire [PV_BANKS*PV_MASK_W-1:0] bnk_open_mask;
  input wire [PV_BANKS-1:0] bnk_lat_valid;
  input wire [PV_BANKS*PV_MASK_W-1:0] bnk_lat_mask;
  input wire [PV_BANKS*PV_ROW_W-1:0] bnk_lat_row;
  input wire [PV_BANKS*PV_CODE_W-1:0] bnk_col_ahead;
  input wire [PV_BANKS*PV_CODE_W-1:0] bnk_act_ahead;
  input wire [PV_BANKS*PV_CODE_W-1:0] bnk_pre_ahead;
  input wire [PV_COL_CLASSES*PV_CODE_W-1:0] bst_col_ahead;

  // COMMANDS OF THIS CYCLE
  input wire out_col_valid;
  input wire [PV_CAND_W-1:0] out_col_index;
  input wire [PV_BANK_W-1:0] out_col_bank;
  input wire [PV_PHASE_W-1:0] out_col_phase;
  input wire out_col_write;
  input wire [PV_MASK_W-1:0] out_col_mask;
  input wire out_act_valid;
  input wire [PV_BANK_W-1:0] out_act_bank;
  input wire [PV_PHASE_W-1:0] out_act_phase;
  input wire [PV_ROW_W-1:0] out_act_row;
  input wire out_pre_valid;
  input wire [PV_BANK_W-1:0] out_pre_bank;
  input wire [PV_PHASE_W-1:0] out_pre_phase;
  input wire [PV_MASK_W-1:0] out_pre_mask;
  input wire [PV_ROW_W-1:0] out_pre_row;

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

  localparam [PV_CODE_W-1:0] CODE_FREE = {1'b1, {PV_PHASE_W{1'b0}}};

  // TIMING FIELDS
  wire [PV_TIMER_W-1:0] cfg_trcd = {2'b00, reg_cfg[PV_CFG_TRCD+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_tras = {2'b00, reg_cfg[PV_CFG_TRAS+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trp = {2'b00, reg_cfg[PV_CFG_TRP+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trtp = {2'b00, reg_cfg[PV_CFG_TRTP+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_twr = {2'b00, reg_cfg[PV_CFG_TWR+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_tccd_s = {2'b00, reg_cfg[PV_CFG_TCCD_S+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_tccd_l = {2'b00, reg_cfg[PV_CFG_TCCD_L+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_twtr_s = {2'b00, reg_cfg[PV_CFG_TWTR_S+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_twtr_l = {2'b00, reg_cfg[PV_CFG_TWTR_L+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trtw = {2'b00, reg_cfg[PV_CFG_TRTW+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trtrs = {2'b00, reg_cfg[PV_CFG_TRTRS+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_cl = {2'b00, reg_cfg[PV_CFG_CL+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_cwl = {2'b00, reg_cfg[PV_CFG_CWL+:PV_T_W]};

  // CODE TABLES
  // A command of this cycle at phase p moves the codes two cycles on to code_ahead(p + t). The
  // tables are computed a cycle early to keep the adders off the bundle path. Timing registers
  // change only while issue is stopped.
  reg [PV_CODE_W-1:0] rcd_table_q[PV_PHASES];
  reg [PV_CODE_W-1:0] ras_table_q[PV_PHASES];
  reg [PV_CODE_W-1:0] rp_table_q[PV_PHASES];
  reg [PV_CODE_W-1:0] rtp_table_q[PV_PHASES];
  reg [PV_CODE_W-1:0] wr_table_q[PRE_KEYS];  // WR to PRE, by {phase, clocks}
  reg [PV_CODE_W-1:0] ccd_table_q[2*PV_PHASES];  // by {same bg, phase}
  reg [PV_CODE_W-1:0] wtr_table_q[WTR_KEYS];
  reg [PV_CODE_W-1:0] bus_table_q[BUS_KEYS];

  reg [PV_CODE_W-1:0] rcd_table_d[PV_PHASES];
  reg [PV_CODE_W-1:0] ras_table_d[PV_PHASES];
  reg [PV_CODE_W-1:0] rp_table_d[PV_PHASES];
  reg [PV_CODE_W-1:0] rtp_table_d[PV_PHASES];
  reg [PV_CODE_W-1:0] wr_table_d[PRE_KEYS];
  reg [PV_CODE_W-1:0] ccd_table_d[2*PV_PHASES];
  reg [PV_CODE_W-1:0] wtr_table_d[WTR_KEYS];
  reg [PV_CODE_W-1:0] bus_table_d[BUS_KEYS];

  reg [KEY_W-1:0] key_bits;
  reg [PV_TIMER_W-1:0] key_phase;
  reg [PV_TIMER_W-1:0] key_clocks;
  reg [PV_TIMER_W-1:0] bus_gap;
  reg [PV_TIMER_W-1:0] bus_free;
  reg [PV_TIMER_W-1:0] next_latency;
  reg key_same_bg;
  reg key_earlier_write;
  reg key_next_write;
  reg key_same_rank;
  integer key;

  always @(*) begin
    for (key = 0; key < PV_PHASES; key = key + 1) begin
      key_bits = key[KEY_W-1:0];
      key_phase = {{(PV_TIMER_W - PV_PHASE_W) {1'b0}}, key_bits[0+:PV_PHASE_W]};
      rcd_table_d[key] = code_ahead(key_phase + cfg_trcd);
      ras_table_d[key] = code_ahead(key_phase + cfg_tras);
      rp_table_d[key] = code_ahead(key_phase + cfg_trp);
      rtp_table_d[key] = code_ahead(key_phase + cfg_trtp);
    end
    for (key = 0; key < PRE_KEYS; key = key + 1) begin
      key_bits = key[KEY_W-1:0];
      key_phase = {{(PV_TIMER_W - PV_PHASE_W) {1'b0}}, key_bits[CLOCKS_W+:PV_PHASE_W]};
      key_clocks = {{(PV_TIMER_W - CLOCKS_W) {1'b0}}, key_bits[0+:CLOCKS_W]} + 1'b1;
      wr_table_d[key] = code_ahead(key_phase + cfg_cwl + key_clocks + cfg_twr);
    end
    for (key = 0; key < 2 * PV_PHASES; key = key + 1) begin
      key_bits = key[KEY_W-1:0];
      key_phase = {{(PV_TIMER_W - PV_PHASE_W) {1'b0}}, key_bits[0+:PV_PHASE_W]};
      key_same_bg = key_bits[PV_PHASE_W];
      ccd_table_d[key] = code_ahead(key_phase + (key_same_bg ? cfg_tccd_l : cfg_tccd_s));
    end
    for (key = 0; key < WTR_KEYS; key = key + 1) begin
      key_bits = key[KEY_W-1:0];
      key_phase = {{(PV_TIMER_W - PV_PHASE_W) {1'b0}}, key_bits[CLOCKS_W+:PV_PHASE_W]};
      key_clocks = {{(PV_TIMER_W - CLOCKS_W) {1'b0}}, key_bits[0+:CLOCKS_W]} + 1'b1;
      key_same_bg = key_bits[CLOCKS_W+PV_PHASE_W];
      wtr_table_d[key] = code_ahead(key_phase + cfg_cwl + key_clocks +
                                    (key_same_bg ? cfg_twtr_l : cfg_twtr_s));
    end
    for (key = 0; key < BUS_KEYS; key = key + 1) begin
      key_bits = key[KEY_W-1:0];
      key_phase = {{(PV_TIMER_W - PV_PHASE_W) {1'b0}}, key_bits[CLOCKS_W+:PV_PHASE_W]};
      key_clocks = {{(PV_TIMER_W - CLOCKS_W) {1'b0}}, key_bits[0+:CLOCKS_W]} + 1'b1;
      key_same_rank = key_bits[CLOCKS_W+PV_PHASE_W];
      key_next_write = key_bits[CLOCKS_W+PV_PHASE_W+1];
      key_earlier_write = key_bits[CLOCKS_W+PV_PHASE_W+2];
      next_latency = key_next_write ? cfg_cwl : cfg_cl;
      bus_gap = key_same_rank ? {PV_TIMER_W{1'b0}} : cfg_trtrs;
      if (!key_earlier_write && key_next_write && (cfg_trtw > bus_gap)) begin
        bus_gap = cfg_trtw;
      end
      bus_free = key_phase + (key_earlier_write ? cfg_cwl : cfg_cl) + key_clocks + bus_gap;
      bus_table_d[key] = code_ahead((bus_free > next_latency) ? (bus_free - next_latency) :
                                    {PV_TIMER_W{1'b0}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (key = 0; key < PV_PHASES; key = key + 1) begin
        rcd_table_q[key] <= {PV_CODE_W{1'b0}};
        ras_table_q[key] <= {PV_CODE_W{1'b0}};
        rp_table_q[key]  <= {PV_CODE_W{1'b0}};
        rtp_table_q[key] <= {PV_CODE_W{1'b0}};
      end
      for (key = 0; key < PRE_KEYS; key = key + 1) begin
        wr_table_q[key] <= {PV_CODE_W{1'b0}};
      end
      for (key = 0; key < 2 * PV_PHASES; key = key + 1) begin
        ccd_table_q[key] <= {PV_CODE_W{1'b0}};
      end
      for (key = 0; key < WTR_KEYS; key = key + 1) begin
        wtr_table_q[key] <= {PV_CODE_W{1'b0}};
      end
      for (key = 0; key < BUS_KEYS; key = key + 1) begin
        bus_table_q[key] <= {PV_CODE_W{1'b0}};
      end
    end else begin
      for (key = 0; key < PV_PHASES; key = key + 1) begin
        rcd_table_q[key] <= rcd_table_d[key];
        ras_table_q[key] <= ras_table_d[key];
        rp_table_q[key]  <= rp_table_d[key];
        rtp_table_q[key] <= rtp_table_d[key];
      end
      for (key = 0; key < PRE_KEYS; key = key + 1) begin
        wr_table_q[key] <= wr_table_d[key];
      end
      for (key = 0; key < 2 * PV_PHASES; key = key + 1) begin
        ccd_table_q[key] <= ccd_table_d[key];
      end
      for (key = 0; key < WTR_KEYS; key = key + 1) begin
        wtr_table_q[key] <= wtr_table_d[key];
      end
      for (key = 0; key < BUS_KEYS; key = key + 1) begin
        bus_table_q[key] <= bus_table_d[key];
      end
    end
  end

  // COLUMN COMMAND OF THIS CYCLE
  // Its effect on every column class, by the class's relation to it, and on its own bank
  // A burst holds the bus for one to four clocks.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PV_TIMER_W-1:0] col_clocks_full = burst_clocks(out_col_mask);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CLOCKS_W-1:0] col_clocks = col_clocks_full[CLOCKS_W-1:0] - 1'b1;
  wire [PV_RANK_W-1:0] col_rank = out_col_bank[PV_BANK_W-1-:PV_RANK_W];
  wire [PV_BG_W-1:0] col_bg = out_col_bank[PV_BA_W+:PV_BG_W];
  wire [PV_CODE_W-1:0] col_pre_code = out_col_write ? wr_table_q[{out_col_phase, col_clocks}] :
      rtp_table_q[out_col_phase];
  reg [PV_CODE_W-1:0] col_effect[SEL_KEYS];
  reg [PV_CODE_W-1:0] effect;
  reg [2:0] sel_bits;
  reg sel_same_rank;
  reg sel_same_bg;
  reg sel_write;
  integer sel;

  always @(*) begin
    for (sel = 0; sel < SEL_KEYS; sel = sel + 1) begin
      sel_bits = sel[2:0];
      sel_same_rank = sel_bits[2];
      sel_same_bg = sel_bits[1];
      sel_write = sel_bits[0];
      effect = bus_table_q[{out_col_write, sel_write, sel_same_rank, out_col_phase, col_clocks}];
      if (sel_same_rank && (sel_write == out_col_write)) begin
        effect = code_join(effect, ccd_table_q[{sel_same_bg, out_col_phase}]);
      end
      if (sel_same_rank && out_col_write && !sel_write) begin
        effect = code_join(effect, wtr_table_q[{sel_same_bg, out_col_phase, col_clocks}]);
      end
      col_effect[sel] = out_col_valid ? effect : CODE_FREE;
    end
  end

  // PRE OF THIS CYCLE
  reg [PV_COST_W-1:0] pre_sectors;  // eight sectors wrap to zero, as the cost is minus one
  integer bit_idx;

  // Balanced popcount of the eight words
  reg [1:0] pre_pair[PV_MASK_W/2];
  reg [2:0] pre_half[2];

  always @(*) begin
    for (bit_idx = 0; bit_idx < PV_MASK_W / 2; bit_idx = bit_idx + 1) begin
      pre_pair[bit_idx] = {1'b0, out_pre_mask[2*bit_idx]} + {1'b0, out_pre_mask[2*bit_idx+1]};
    end
    for (bit_idx = 0; bit_idx < 2; bit_idx = bit_idx + 1) begin
      pre_half[bit_idx] = {1'b0, pre_pair[2*bit_idx]} + {1'b0, pre_pair[2*bit_idx+1]};
    end
    pre_sectors = pre_half[0] + pre_half[1];
  end

  wire [PV_COST_W-1:0] pre_cost = pre_sectors - 1'b1;

  // OPEN-ROW HITS PER BANK
  // A bank with a hit in the current mode keeps its row against conflicting requests. A bank
  // opened in this cycle counts as hit, because its ACT was issued for a request that hits.
  reg [PV_CANDS-1:0] hit_q;
  reg [PV_BANKS-1:0] bank_hit_q;
  reg [PV_BANKS-1:0] bank_hit_d;
  integer cand;

  // Every bank bit is one wide OR over the requests to that bank.
  reg [PV_BANKS*PV_CANDS-1:0] bank_hit_cand;  // bit b*PV_CANDS+c: request c hits in bank b
  integer bank_idx;

  always @(*) begin
    for (bank_idx = 0; bank_idx < PV_BANKS; bank_idx = bank_idx + 1) begin
      for (cand = 0; cand < PV_CANDS; cand = cand + 1) begin
        bank_hit_cand[bank_idx*PV_CANDS+cand] = hit_q[cand] &&
            (cand_bank[cand*PV_BANK_W+:PV_BANK_W] == bank_idx[PV_BANK_W-1:0]);
      end
      bank_hit_d[bank_idx] = (|bank_hit_cand[bank_idx*PV_CANDS+:PV_CANDS]) ||
          (out_act_valid && (out_act_bank == bank_idx[PV_BANK_W-1:0]));
    end
  end

  // WRITES HELD FOR A WAITING READ
  // Back-to-back writes reload the write-to-read turnaround of their rank before it runs
  // out, so an urgent read that is otherwise ready could wait forever. Its rank takes no
  // new write column commands until the read has issued.
  reg [ PV_CANDS-1:0] urgent_q;  // urgent read ready but for the bus rules
  reg [ PV_RANKS-1:0] write_hold_q;
  reg [ PV_RANKS-1:0] write_hold_d;
  reg [PV_RANKS*PV_CANDS-1:0] urgent_rank;  // bit r*PV_CANDS+c: urgent read c is on rank r
  integer rank_idx;

  always @(*) begin
    for (rank_idx = 0; rank_idx < PV_RANKS; rank_idx = rank_idx + 1) begin
      for (cand = 0; cand < PV_CANDS; cand = cand + 1) begin
        urgent_rank[rank_idx*PV_CANDS+cand] = urgent_q[cand] &&
            (cand_bank[cand*PV_BANK_W+PV_BANK_W-1-:PV_RANK_W] == rank_idx[PV_RANK_W-1:0]);
      end
      write_hold_d[rank_idx] = |urgent_rank[rank_idx*PV_CANDS+:PV_CANDS];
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
  reg [PV_MASK_W-1:0] pred;
  reg [CLASS_W-1:0] class_id;
  reg col_here;
  reg act_here;
  reg pre_here;
  reg open;
  reg [PV_MASK_W-1:0] open_mask;
  reg lat_valid;
  reg [PV_MASK_W-1:0] lat_mask;
  reg [PV_ROW_W-1:0] lat_row;
  reg [PV_MASK_W-1:0] cost_mask;
  reg [PV_CODE_W-1:0] col_code;
  reg [PV_CODE_W-1:0] bus_code;
  reg [PV_CODE_W-1:0] act_code;
  reg [PV_CODE_W-1:0] pre_code;
  reg row_match;
  reg hit;
  reg row_conflict;
  reg sector_miss;
  reg fits_latched;
  reg pred_fits;
  reg widen;
  reg need_act;
  reg row_guarded;
  reg bank_col_ok;
  reg own_col;
  reg [PV_COST_W:0] sectors;

  always @(*) begin
    for (cand = 0; cand < PV_CANDS; cand = cand + 1) begin
      bank = cand_bank[cand*PV_BANK_W+:PV_BANK_W];
      row = cand_row[cand*PV_ROW_W+:PV_ROW_W];
      mask = cand_mask[cand*PV_MASK_W+:PV_MASK_W];
      pred = {PV_MASK_W{1'b0}};
      if (cand < PV_RQ_DEPTH) begin
        pred = que_rq_pred[(cand%PV_RQ_DEPTH)*PV_MASK_W+:PV_MASK_W];
      end
      class_id = {cand_write[cand], bank[PV_BANK_W-1-:PV_RANK_W+PV_BG_W]};
      col_here = out_col_valid && (out_col_bank == bank);
      act_here = out_act_valid && (out_act_bank == bank);
      pre_here = out_pre_valid && (out_pre_bank == bank);
      own_col = out_col_valid && (out_col_index == cand[PV_CAND_W-1:0]);

      // Bank as the pick of the next cycle finds it, after this cycle's bundle
      lat_valid = bnk_lat_valid[bank];
      lat_mask = bnk_lat_mask[bank*PV_MASK_W+:PV_MASK_W];
      lat_row = bnk_lat_row[bank*PV_ROW_W+:PV_ROW_W];
      cost_mask = lat_valid ? lat_mask : {PV_MASK_W{1'b1}};
      open = bnk_open[bank];
      open_mask = bnk_open_mask[bank*PV_MASK_W+:PV_MASK_W];
      row_match = (bnk_row[bank*PV_ROW_W+:PV_ROW_W] == row);
      col_code = bnk_col_ahead[bank*PV_CODE_W+:PV_CODE_W];
      act_code = bnk_act_ahead[bank*PV_CODE_W+:PV_CODE_W];
      pre_code = bnk_pre_ahead[bank*PV_CODE_W+:PV_CODE_W];
      if (pre_here) begin
        if (open) begin
          act_code = code_join(act_code, rp_table_q[out_pre_phase]);
        end
        open = 1'b0;
        lat_valid = 1'b1;
        lat_mask = out_pre_mask;
        lat_row = out_pre_row;
      end

      // An ACT of this cycle comes after a widening PRE to its bank in the same bundle
      if (act_here) begin
        open = 1'b1;
        open_mask = lat_valid ? lat_mask : {PV_MASK_W{1'b1}};
        row_match = (out_act_row == row);
        col_code = code_join(col_code, rcd_table_q[out_act_phase]);
        pre_code = code_join(pre_code, ras_table_q[out_act_phase]);
      end
      if (col_here) begin
        pre_code = code_join(pre_code, col_pre_code);
      end

      // Data bus and column spacing, this cycle's column command included
      bank_col_ok = col_code[PV_CODE_OK];
      bus_code = code_join(
          bst_col_ahead[class_id*PV_CODE_W+:PV_CODE_W],
          col_effect[{
            (bank[PV_BANK_W-1-:PV_RANK_W] == col_rank), (bank[PV_BA_W+:PV_BG_W] == col_bg),
            cand_write[cand]
          }]
      );
      col_code = code_join(col_code, bus_code);

      // Sector classification on the demand words
      hit = open && row_match && ((mask & ~open_mask) == {PV_MASK_W{1'b0}});
      row_conflict = open && !row_match;
      sector_miss = open && row_match && !hit;
      fits_latched = !lat_valid || ((mask & ~lat_mask) == {PV_MASK_W{1'b0}});
      pred_fits = !lat_valid || ((pred & ~lat_mask) == {PV_MASK_W{1'b0}});
      need_act = !open && fits_latched;
      row_guarded = (bank_hit_q[bank] || act_here) && !cand_capped[cand];

      // Widen only for the row the mask was latched for, so that requests to other rows do
      // not spend PREs on sectors the next ACT will not open. A capped request may widen. A
      // read whose demand words already fit widens for its predicted words only while tRP
      // keeps its ACT back, so a prediction never delays an ACT that could issue.
      widen = !open && ((lat_row == row) || cand_capped[cand]) &&
          (!fits_latched || (!pred_fits && !act_code[PV_CODE_OK]));

      col_d[cand] = cand_elig[cand] && hit && col_code[PV_CODE_OK] && !own_col &&
          !(cand_write[cand] && write_hold_q[bank[PV_BANK_W-1-:PV_RANK_W]]);
      act_d[cand] = cand_elig[cand] && need_act && act_code[PV_CODE_OK] && !own_col;
      pre_d[cand] = cand_elig[cand] && !own_col &&
          (widen || ((sector_miss || (row_conflict && !row_guarded)) && pre_code[PV_CODE_OK]));
      hit_d[cand] = cand_elig[cand] && hit;
      urgent_d[cand] = cand_elig[cand] && cand_urgent[cand] && hit && bank_col_ok && !own_col;

      col_phase_d[cand*PV_PHASE_W+:PV_PHASE_W] = col_code[PV_PHASE_W-1:0];
      act_phase_d[cand*PV_PHASE_W+:PV_PHASE_W] = act_code[PV_PHASE_W-1:0];
      pre_phase_d[cand*PV_PHASE_W+:PV_PHASE_W] = widen ? {PV_PHASE_W{1'b0}} :
          pre_code[PV_PHASE_W-1:0];
      pre_closed_d[cand] = widen;

      // ACT cost, eight sectors with no mask latched
      sectors = {(PV_COST_W + 1) {1'b0}};
      for (bit_idx = 0; bit_idx < PV_MASK_W; bit_idx = bit_idx + 1) begin
        sectors = sectors + {{PV_COST_W{1'b0}}, cost_mask[bit_idx]};
      end
      cost_d[cand*PV_COST_W+:PV_COST_W] = pre_here ? pre_cost : sectors[PV_COST_W-1:0] - 1'b1;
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
