// Per-bank open row, sector state and intra-bank timers
module pv_bnk (
    clk,
    rst_n,
    reg_cfg,
    sch_cmd_valid,
    sch_cmd_rank,
    sch_cmd_addr,
    sch_pre_row,
    bnk_open,
    bnk_row,
    bnk_open_mask,
    bnk_lat_valid,
    bnk_lat_mask,
    bnk_lat_row,
    bnk_col_ahead,
    bnk_act_ahead,
    bnk_pre_ahead,
    bnk_col_now,
    bnk_act_now,
    bnk_pre_now,
    bnk_rank_closed,
    bnk_rank_prea_ok
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"
  `include "pv_timer.vh"

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  // Each unit reads only its own fields of the configuration bus.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_CFG_W-1:0] reg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // ISSUED BUNDLE
  input wire [PV_PHASES-1:0] sch_cmd_valid;
  input wire [PV_PHASES*PV_RANK_W-1:0] sch_cmd_rank;
  input wire [PV_PHASES*PV_DFI_ADDR_W-1:0] sch_cmd_addr;
  input wire [PV_ROW_W-1:0] sch_pre_row;  // row the PRE of this cycle was issued for

  // BANK STATE, FLAT BANK b IN SLICE b
  output wire [PV_BANKS-1:0] bnk_open;
  output wire [PV_BANKS*PV_ROW_W-1:0] bnk_row;
  output wire [PV_BANKS*PV_MASK_W-1:0] bnk_open_mask;
  output wire [PV_BANKS-1:0] bnk_lat_valid;
  output wire [PV_BANKS*PV_MASK_W-1:0] bnk_lat_mask;
  output wire [PV_BANKS*PV_ROW_W-1:0] bnk_lat_row;
  output wire [PV_BANKS*PV_CODE_W-1:0] bnk_col_ahead;  // two cycles ahead
  output wire [PV_BANKS*PV_CODE_W-1:0] bnk_act_ahead;
  output wire [PV_BANKS*PV_CODE_W-1:0] bnk_pre_ahead;
  output wire [PV_BANKS*PV_CODE_W-1:0] bnk_col_now;  // this cycle
  output wire [PV_BANKS*PV_CODE_W-1:0] bnk_act_now;
  output wire [PV_BANKS*PV_CODE_W-1:0] bnk_pre_now;

  // RANK SUMMARY FOR PV_PWR
  output reg [PV_RANKS-1:0] bnk_rank_closed;
  output reg [PV_RANKS-1:0] bnk_rank_prea_ok;

  localparam CLOCKS_W = 2;  // burst clocks less one, 1 to 4 clocks
  localparam WR_CLOCKS = 1 << CLOCKS_W;
  localparam WR_KEYS = PV_PHASES * WR_CLOCKS;  // {phase, clocks}
  localparam COL_KEYS = PV_PHASES + WR_KEYS;  // RD by phase, then WR by key
  localparam RANK_BANKS = PV_BANKS / PV_RANKS;

  // TIMING FIELDS
  wire [PV_TIMER_W-1:0] cfg_trcd = {2'b00, reg_cfg[PV_CFG_TRCD+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trp = {2'b00, reg_cfg[PV_CFG_TRP+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_tras = {2'b00, reg_cfg[PV_CFG_TRAS+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trc = {2'b00, reg_cfg[PV_CFG_TRC+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trtp = {2'b00, reg_cfg[PV_CFG_TRTP+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_twr = {2'b00, reg_cfg[PV_CFG_TWR+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_cwl = {2'b00, reg_cfg[PV_CFG_CWL+:PV_T_W]};

  // LOAD TABLES
  // A command at phase p sets its timer to p + t, which reads p + t - 4 a cycle later. Every
  // table holds that stepped value per phase, summed a cycle ahead of its use. The timing
  // registers change only in a shadow update, when nothing issues, so no command meets a
  // stale entry.
  reg [PV_TIMER_W-1:0] rcd_table_q[PV_PHASES];
  reg [PV_TIMER_W-1:0] ras_table_q[PV_PHASES];
  reg [PV_TIMER_W-1:0] rc_table_q[PV_PHASES];
  reg [PV_TIMER_W-1:0] rp_table_q[PV_PHASES];
  reg [PV_TIMER_W-1:0] col_table_q[COL_KEYS];  // column to PRE

  reg [PV_TIMER_W-1:0] rcd_table_d[PV_PHASES];
  reg [PV_TIMER_W-1:0] ras_table_d[PV_PHASES];
  reg [PV_TIMER_W-1:0] rc_table_d[PV_PHASES];
  reg [PV_TIMER_W-1:0] rp_table_d[PV_PHASES];
  reg [PV_TIMER_W-1:0] col_table_d[COL_KEYS];

  reg [PV_TIMER_W-1:0] key_phase;
  reg [PV_TIMER_W-1:0] key_clocks;
  integer key;

  always @(*) begin
    for (key = 0; key < PV_PHASES; key = key + 1) begin
      key_phase = key[PV_TIMER_W-1:0];
      rcd_table_d[key] = timer_step(key_phase + cfg_trcd);
      ras_table_d[key] = timer_step(key_phase + cfg_tras);
      rc_table_d[key] = timer_step(key_phase + cfg_trc);
      rp_table_d[key] = timer_step(key_phase + cfg_trp);
      col_table_d[key] = timer_step(key_phase + cfg_trtp);
    end
    for (key = 0; key < WR_KEYS; key = key + 1) begin
      key_phase = {{(PV_TIMER_W - PV_PHASE_W) {1'b0}}, key[CLOCKS_W+:PV_PHASE_W]};
      key_clocks = {{(PV_TIMER_W - CLOCKS_W) {1'b0}}, key[0+:CLOCKS_W]} + 1'b1;
      col_table_d[PV_PHASES+key] = timer_step(key_phase + cfg_cwl + key_clocks + cfg_twr);
    end
  end

  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < PV_PHASES; entry = entry + 1) begin
        rcd_table_q[entry] <= {PV_TIMER_W{1'b0}};
        ras_table_q[entry] <= {PV_TIMER_W{1'b0}};
        rc_table_q[entry]  <= {PV_TIMER_W{1'b0}};
        rp_table_q[entry]  <= {PV_TIMER_W{1'b0}};
      end
      for (entry = 0; entry < COL_KEYS; entry = entry + 1) begin
        col_table_q[entry] <= {PV_TIMER_W{1'b0}};
      end
    end else begin
      for (entry = 0; entry < PV_PHASES; entry = entry + 1) begin
        rcd_table_q[entry] <= rcd_table_d[entry];
        ras_table_q[entry] <= ras_table_d[entry];
        rc_table_q[entry]  <= rc_table_d[entry];
        rp_table_q[entry]  <= rp_table_d[entry];
      end
      for (entry = 0; entry < COL_KEYS; entry = entry + 1) begin
        col_table_q[entry] <= col_table_d[entry];
      end
    end
  end

  // Beats in one half of a burst mask, one-hot
  function automatic [4:0] half_beats;
    input [3:0] half;
    integer pattern;
    reg [2:0] beats;
    begin
      half_beats = 5'd0;
      for (pattern = 0; pattern < 16; pattern = pattern + 1) begin
        beats = ({2'd0, pattern[0]} + {2'd0, pattern[1]}) + ({2'd0, pattern[2]} + {2'd0, pattern[3]});
        if (half == pattern[3:0]) begin
          half_beats[beats] = 1'b1;
        end
      end
    end
  endfunction

  // Table key of a burst, ceil(popcount / 2) - 1, one-hot
  // The key is taken from the one-hot counts of both halves rather than from their sum, which
  // keeps an adder off the column load. A zero mask wraps to the longest burst.
  function automatic [WR_CLOCKS-1:0] burst_key;
    input [PV_MASK_W-1:0] mask;
    reg [4:0] low;
    reg [4:0] high;
    integer low_count;
    integer high_count;
    begin
      low = half_beats(mask[3:0]);
      high = half_beats(mask[7:4]);
      burst_key = {WR_CLOCKS{1'b0}};
      for (low_count = 0; low_count < 5; low_count = low_count + 1) begin
        for (high_count = 0; high_count < 5; high_count = high_count + 1) begin
          burst_key[((low_count + high_count + 7) % 8) / 2] =
              burst_key[((low_count + high_count + 7) % 8) / 2] |
              (low[low_count] & high[high_count]);
        end
      end
    end
  endfunction

  // PHASE DECODE
  reg [PV_PHASES-1:0] is_act;
  reg [PV_PHASES-1:0] is_pre;
  reg [PV_PHASES-1:0] is_rd;
  reg [PV_PHASES-1:0] is_wr;
  reg [PV_PHASES-1:0] is_prea;
  reg [PV_PHASES-1:0] is_clear;
  reg [PV_BANK_W-1:0] cmd_bank[PV_PHASES];
  reg [PV_RANK_W-1:0] cmd_rank[PV_PHASES];
  reg [PV_ROW_W-1:0] cmd_row[PV_PHASES];
  reg [PV_MASK_W-1:0] cmd_pmask[PV_PHASES];
  reg [WR_CLOCKS-1:0] cmd_burst[PV_PHASES];
  reg [PV_OP_W-1:0] cmd_op;
  integer ph;

  always @(*) begin
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      cmd_op = sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_OP_LSB+:PV_OP_W];
      cmd_rank[ph] = sch_cmd_rank[ph*PV_RANK_W+:PV_RANK_W];
      cmd_bank[ph] = {
        cmd_rank[ph],
        sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_BG_LSB+:PV_BG_W],
        sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_BA_LSB+:PV_BA_W]
      };
      cmd_row[ph] = sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_ROW_LSB+:PV_ROW_W];
      cmd_pmask[ph] = sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_PMASK_LSB+:PV_MASK_W];
      cmd_burst[ph] = burst_key(sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_CMASK_LSB+:PV_MASK_W]);
      is_act[ph] = sch_cmd_valid[ph] && (cmd_op == PV_OP_ACT);
      is_pre[ph] = sch_cmd_valid[ph] && (cmd_op == PV_OP_PRE);
      is_rd[ph] = sch_cmd_valid[ph] && (cmd_op == PV_OP_RD);
      is_wr[ph] = sch_cmd_valid[ph] && (cmd_op == PV_OP_WR);
      is_prea[ph] = sch_cmd_valid[ph] && (cmd_op == PV_OP_PREA);
      is_clear[ph] = sch_cmd_valid[ph] &&
          ((cmd_op == PV_OP_PREA) || (cmd_op == PV_OP_REF) || (cmd_op == PV_OP_SRE));
    end
  end

  // BUNDLE COMMANDS
  // A bundle holds at most one ACT, one PRE and one column command, or one pv_pwr command
  // alone, so the fields of each kind are an OR over the phases. A PRE to the ACT's bank comes
  // only in an earlier phase, for a closed bank.
  reg [PV_BANK_W*PV_PHASES-1:0] act_bank_terms;
  reg [PV_ROW_W*PV_PHASES-1:0] act_row_terms;
  reg [PV_BANK_W*PV_PHASES-1:0] pre_bank_terms;
  reg [PV_MASK_W*PV_PHASES-1:0] pre_mask_terms;
  reg [PV_BANK_W*PV_PHASES-1:0] col_bank_terms;
  reg [PV_RANK_W*PV_PHASES-1:0] rank_terms;
  reg [PV_TIMER_W*PV_PHASES-1:0] rcd_terms;
  reg [PV_TIMER_W*PV_PHASES-1:0] ras_terms;
  reg [PV_TIMER_W*PV_PHASES-1:0] rc_terms;
  reg [PV_TIMER_W*PV_PHASES-1:0] rp_terms;
  reg [PV_TIMER_W*COL_KEYS-1:0] col_terms;
  reg [PV_PHASES-1:0] is_close;  // PRE or PREA, whichever the bundle holds
  reg [PV_PHASES-1:0] ras_live_terms;
  reg [PV_PHASES-1:0] rp_live_terms;
  reg [COL_KEYS-1:0] col_key_hit;
  reg [COL_KEYS-1:0] col_live_terms;
  reg [PV_PHASES-1:0] pre_early_terms;
  integer sel_ph;
  integer sel_key;
  integer sel_bit;

  always @(*) begin
    is_close = is_pre | is_prea;
    for (sel_ph = 0; sel_ph < PV_PHASES; sel_ph = sel_ph + 1) begin
      col_key_hit[sel_ph] = is_rd[sel_ph];
      ras_live_terms[sel_ph] = is_act[sel_ph] && (ras_table_q[sel_ph] != {PV_TIMER_W{1'b0}});
      rp_live_terms[sel_ph] = is_close[sel_ph] && (rp_table_q[sel_ph] != {PV_TIMER_W{1'b0}});
      pre_early_terms[sel_ph] = is_pre[sel_ph] && |(is_act >> (sel_ph + 1));
      for (sel_bit = 0; sel_bit < PV_BANK_W; sel_bit = sel_bit + 1) begin
        act_bank_terms[sel_bit*PV_PHASES+sel_ph] = is_act[sel_ph] && cmd_bank[sel_ph][sel_bit];
        pre_bank_terms[sel_bit*PV_PHASES+sel_ph] = is_pre[sel_ph] && cmd_bank[sel_ph][sel_bit];
        col_bank_terms[sel_bit*PV_PHASES+sel_ph] = (is_rd[sel_ph] || is_wr[sel_ph]) &&
            cmd_bank[sel_ph][sel_bit];
      end
      for (sel_bit = 0; sel_bit < PV_ROW_W; sel_bit = sel_bit + 1) begin
        act_row_terms[sel_bit*PV_PHASES+sel_ph] = is_act[sel_ph] && cmd_row[sel_ph][sel_bit];
      end
      for (sel_bit = 0; sel_bit < PV_MASK_W; sel_bit = sel_bit + 1) begin
        pre_mask_terms[sel_bit*PV_PHASES+sel_ph] = is_pre[sel_ph] && cmd_pmask[sel_ph][sel_bit];
      end
      for (sel_bit = 0; sel_bit < PV_RANK_W; sel_bit = sel_bit + 1) begin
        rank_terms[sel_bit*PV_PHASES+sel_ph] = is_clear[sel_ph] && cmd_rank[sel_ph][sel_bit];
      end
      for (sel_bit = 0; sel_bit < PV_TIMER_W; sel_bit = sel_bit + 1) begin
        rcd_terms[sel_bit*PV_PHASES+sel_ph] = is_act[sel_ph] && rcd_table_q[sel_ph][sel_bit];
        ras_terms[sel_bit*PV_PHASES+sel_ph] = is_act[sel_ph] && ras_table_q[sel_ph][sel_bit];
        rc_terms[sel_bit*PV_PHASES+sel_ph]  = is_act[sel_ph] && rc_table_q[sel_ph][sel_bit];
        rp_terms[sel_bit*PV_PHASES+sel_ph]  = is_close[sel_ph] && rp_table_q[sel_ph][sel_bit];
      end
    end
    for (sel_key = 0; sel_key < WR_KEYS; sel_key = sel_key + 1) begin
      col_key_hit[PV_PHASES+sel_key] = is_wr[sel_key>>CLOCKS_W] &&
          cmd_burst[sel_key>>CLOCKS_W][sel_key[CLOCKS_W-1:0]];
    end
    for (sel_key = 0; sel_key < COL_KEYS; sel_key = sel_key + 1) begin
      col_live_terms[sel_key] = col_key_hit[sel_key] &&
          (col_table_q[sel_key] != {PV_TIMER_W{1'b0}});
      for (sel_bit = 0; sel_bit < PV_TIMER_W; sel_bit = sel_bit + 1) begin
        col_terms[sel_bit*COL_KEYS+sel_key] = col_key_hit[sel_key] && col_table_q[sel_key][sel_bit];
      end
    end
  end

  reg act_any;
  reg pre_any;
  reg col_any;
  reg pre_early;  // the PRE is in an earlier phase than the ACT
  reg [PV_BANK_W-1:0] act_bank;
  reg [PV_ROW_W-1:0] act_row;
  reg [PV_BANK_W-1:0] pre_bank;
  reg [PV_MASK_W-1:0] pre_mask;
  reg [PV_BANK_W-1:0] col_bank;
  reg [PV_RANK_W-1:0] clear_rank;
  reg [PV_RANKS-1:0] rank_prea;
  reg [PV_RANKS-1:0] rank_clear;
  reg [PV_TIMER_W-1:0] rcd_load;
  reg [PV_TIMER_W-1:0] ras_load;
  reg [PV_TIMER_W-1:0] rc_load;
  reg [PV_TIMER_W-1:0] rp_load;
  reg [PV_TIMER_W-1:0] col_load;
  reg ras_live;
  reg rp_live;
  reg col_live;
  integer red_bit;
  integer red_rank;

  always @(*) begin
    act_any   = |is_act;
    pre_any   = |is_pre;
    col_any   = |(is_rd | is_wr);
    pre_early = |pre_early_terms;
    ras_live  = |ras_live_terms;
    rp_live   = |rp_live_terms;
    col_live  = |col_live_terms;
    for (red_bit = 0; red_bit < PV_BANK_W; red_bit = red_bit + 1) begin
      act_bank[red_bit] = |act_bank_terms[red_bit*PV_PHASES+:PV_PHASES];
      pre_bank[red_bit] = |pre_bank_terms[red_bit*PV_PHASES+:PV_PHASES];
      col_bank[red_bit] = |col_bank_terms[red_bit*PV_PHASES+:PV_PHASES];
    end
    for (red_bit = 0; red_bit < PV_ROW_W; red_bit = red_bit + 1) begin
      act_row[red_bit] = |act_row_terms[red_bit*PV_PHASES+:PV_PHASES];
    end
    for (red_bit = 0; red_bit < PV_MASK_W; red_bit = red_bit + 1) begin
      pre_mask[red_bit] = |pre_mask_terms[red_bit*PV_PHASES+:PV_PHASES];
    end
    for (red_bit = 0; red_bit < PV_RANK_W; red_bit = red_bit + 1) begin
      clear_rank[red_bit] = |rank_terms[red_bit*PV_PHASES+:PV_PHASES];
    end
    for (red_bit = 0; red_bit < PV_TIMER_W; red_bit = red_bit + 1) begin
      rcd_load[red_bit] = |rcd_terms[red_bit*PV_PHASES+:PV_PHASES];
      ras_load[red_bit] = |ras_terms[red_bit*PV_PHASES+:PV_PHASES];
      rc_load[red_bit]  = |rc_terms[red_bit*PV_PHASES+:PV_PHASES];
      rp_load[red_bit]  = |rp_terms[red_bit*PV_PHASES+:PV_PHASES];
      col_load[red_bit] = |col_terms[red_bit*COL_KEYS+:COL_KEYS];
    end
    for (red_rank = 0; red_rank < PV_RANKS; red_rank = red_rank + 1) begin
      rank_prea[red_rank]  = |is_prea && (clear_rank == red_rank[PV_RANK_W-1:0]);
      rank_clear[red_rank] = |is_clear && (clear_rank == red_rank[PV_RANK_W-1:0]);
    end
  end

  // BANK STATE
  reg [PV_BANKS-1:0] open_q;
  reg [PV_ROW_W-1:0] row_q[PV_BANKS];
  reg [PV_MASK_W-1:0] open_mask_q[PV_BANKS];
  reg [PV_BANKS-1:0] lat_valid_q;
  reg [PV_MASK_W-1:0] lat_mask_q[PV_BANKS];
  reg [PV_ROW_W-1:0] lat_row_q[PV_BANKS];
  reg [PV_TIMER_W-1:0] col_t_q[PV_BANKS];  // earliest RD or WR
  reg [PV_TIMER_W-1:0] act_t_q[PV_BANKS];  // earliest ACT
  reg [PV_TIMER_W-1:0] pre_t_q[PV_BANKS];  // earliest PRE to the open bank

  // Commands of the bundle per bank
  reg [PV_BANKS-1:0] act_hit;
  reg [PV_BANKS-1:0] pre_hit;
  reg [PV_BANKS-1:0] col_hit;
  reg [PV_BANKS-1:0] close_hit;  // PRE or PREA to the open bank
  reg [PV_BANKS-1:0] clear_hit;
  integer hit_bank;

  always @(*) begin
    for (hit_bank = 0; hit_bank < PV_BANKS; hit_bank = hit_bank + 1) begin
      act_hit[hit_bank] = act_any && (act_bank == hit_bank[PV_BANK_W-1:0]);
      pre_hit[hit_bank] = pre_any && (pre_bank == hit_bank[PV_BANK_W-1:0]);
      col_hit[hit_bank] = col_any && (col_bank == hit_bank[PV_BANK_W-1:0]);
      close_hit[hit_bank] = open_q[hit_bank] &&
          (pre_hit[hit_bank] || rank_prea[hit_bank[PV_BANK_W-1-:PV_RANK_W]]);
      clear_hit[hit_bank] = rank_clear[hit_bank[PV_BANK_W-1-:PV_RANK_W]];
    end
  end

  // Next state
  reg [PV_BANKS-1:0] open_d;
  reg [PV_ROW_W-1:0] row_d[PV_BANKS];
  reg [PV_MASK_W-1:0] open_mask_d[PV_BANKS];
  reg [PV_BANKS-1:0] lat_valid_d;
  reg [PV_MASK_W-1:0] lat_mask_d[PV_BANKS];
  reg [PV_ROW_W-1:0] lat_row_d[PV_BANKS];
  reg [PV_MASK_W-1:0] act_mask;
  reg [PV_BANKS*(PV_MASK_W+1)-1:0] act_latch_terms;
  reg [PV_MASK_W:0] act_latch;  // {valid, mask} of the ACT's bank
  integer bank;
  integer latch_bit;

  always @(*) begin
    for (bank = 0; bank < PV_BANKS; bank = bank + 1) begin
      for (latch_bit = 0; latch_bit < PV_MASK_W; latch_bit = latch_bit + 1) begin
        act_latch_terms[latch_bit*PV_BANKS+bank] = act_hit[bank] && lat_mask_q[bank][latch_bit];
      end
      act_latch_terms[PV_MASK_W*PV_BANKS+bank] = act_hit[bank] && lat_valid_q[bank];
    end
    for (latch_bit = 0; latch_bit <= PV_MASK_W; latch_bit = latch_bit + 1) begin
      act_latch[latch_bit] = |act_latch_terms[latch_bit*PV_BANKS+:PV_BANKS];
    end

    // An ACT after a PRE to its bank in the same bundle opens the newly latched mask
    if (pre_any && pre_early && (pre_bank == act_bank)) begin
      act_mask = pre_mask;
    end else if (act_latch[PV_MASK_W]) begin
      act_mask = act_latch[PV_MASK_W-1:0];
    end else begin
      act_mask = {PV_MASK_W{1'b1}};
    end

    for (bank = 0; bank < PV_BANKS; bank = bank + 1) begin
      open_d[bank]      = act_hit[bank] || (open_q[bank] && !close_hit[bank]);
      row_d[bank]       = act_hit[bank] ? act_row : row_q[bank];
      open_mask_d[bank] = act_hit[bank] ? act_mask : open_mask_q[bank];
      lat_valid_d[bank] = pre_hit[bank] || (lat_valid_q[bank] && !clear_hit[bank]);
      lat_mask_d[bank]  = pre_hit[bank] ? pre_mask : lat_mask_q[bank];
      lat_row_d[bank]   = pre_hit[bank] ? sch_pre_row : lat_row_q[bank];
    end
  end

  // TIMERS ONE CYCLE ON
  // A legal ACT finds its bank's ACT and PRE timers run out, and the column timer it replaces
  // was set by an earlier ACT, so the ACT loads all three without a compare. A PRE, PREA or
  // column command can meet a later time already in its timer, and takes the later one.
  reg [PV_TIMER_W-1:0] col_step[PV_BANKS];
  reg [PV_TIMER_W-1:0] act_step[PV_BANKS];
  reg [PV_TIMER_W-1:0] pre_step[PV_BANKS];
  reg [PV_TIMER_W-1:0] col_t_n[PV_BANKS];
  reg [PV_TIMER_W-1:0] act_t_n[PV_BANKS];
  reg [PV_TIMER_W-1:0] pre_t_n[PV_BANKS];
  reg [PV_BANKS-1:0] rp_later;
  reg [PV_BANKS-1:0] col_later;
  integer timer_bank;

  // The tRP and column loads are compared with the timer of every bank, and the bank decode of
  // a command only gates the result.
  always @(*) begin
    for (timer_bank = 0; timer_bank < PV_BANKS; timer_bank = timer_bank + 1) begin
      col_step[timer_bank] = timer_step(col_t_q[timer_bank]);
      act_step[timer_bank] = timer_step(act_t_q[timer_bank]);
      pre_step[timer_bank] = timer_step(pre_t_q[timer_bank]);
      rp_later[timer_bank] = rp_load > act_step[timer_bank];
      col_later[timer_bank] = col_load > pre_step[timer_bank];
    end

    for (timer_bank = 0; timer_bank < PV_BANKS; timer_bank = timer_bank + 1) begin
      if (act_hit[timer_bank]) begin
        col_t_n[timer_bank] = rcd_load;
      end else begin
        col_t_n[timer_bank] = col_step[timer_bank];
      end

      if (act_hit[timer_bank]) begin
        act_t_n[timer_bank] = rc_load;
      end else if (close_hit[timer_bank] && rp_later[timer_bank]) begin
        act_t_n[timer_bank] = rp_load;
      end else begin
        act_t_n[timer_bank] = act_step[timer_bank];
      end

      if (act_hit[timer_bank]) begin
        pre_t_n[timer_bank] = ras_load;
      end else if (col_hit[timer_bank] && col_later[timer_bank]) begin
        pre_t_n[timer_bank] = col_load;
      end else begin
        pre_t_n[timer_bank] = pre_step[timer_bank];
      end
    end
  end

  integer reg_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= {PV_BANKS{1'b0}};
      lat_valid_q <= {PV_BANKS{1'b0}};
      for (reg_bank = 0; reg_bank < PV_BANKS; reg_bank = reg_bank + 1) begin
        row_q[reg_bank]       <= {PV_ROW_W{1'b0}};
        open_mask_q[reg_bank] <= {PV_MASK_W{1'b0}};
        lat_mask_q[reg_bank]  <= {PV_MASK_W{1'b0}};
        lat_row_q[reg_bank]   <= {PV_ROW_W{1'b0}};
        col_t_q[reg_bank]     <= {PV_TIMER_W{1'b0}};
        act_t_q[reg_bank]     <= {PV_TIMER_W{1'b0}};
        pre_t_q[reg_bank]     <= {PV_TIMER_W{1'b0}};
      end
    end else begin
      open_q      <= open_d;
      lat_valid_q <= lat_valid_d;
      for (reg_bank = 0; reg_bank < PV_BANKS; reg_bank = reg_bank + 1) begin
        row_q[reg_bank]       <= row_d[reg_bank];
        open_mask_q[reg_bank] <= open_mask_d[reg_bank];
        lat_mask_q[reg_bank]  <= lat_mask_d[reg_bank];
        lat_row_q[reg_bank]   <= lat_row_d[reg_bank];
        col_t_q[reg_bank]     <= col_t_n[reg_bank];
        act_t_q[reg_bank]     <= act_t_n[reg_bank];
        pre_t_q[reg_bank]     <= pre_t_n[reg_bank];
      end
    end
  end

  // RANK SUMMARY
  // Closed means tRC has run out as well as tRP, which is stricter than needed and keeps one
  // timer. Whether a timer is zero a cycle on is taken from the step and the load separately,
  // to keep the compares off this path.
  reg [PV_BANKS-1:0] bank_busy;
  reg [PV_BANKS-1:0] bank_pre_wait;
  reg [PV_RANKS-1:0] rank_closed_d;
  reg [PV_RANKS-1:0] rank_prea_ok_d;
  integer sum_bank;
  integer sum_rank;

  always @(*) begin
    for (sum_bank = 0; sum_bank < PV_BANKS; sum_bank = sum_bank + 1) begin
      bank_busy[sum_bank] = open_d[sum_bank] ||
          (act_step[sum_bank] != {PV_TIMER_W{1'b0}}) || (close_hit[sum_bank] && rp_live);
      if (act_hit[sum_bank]) begin
        bank_pre_wait[sum_bank] = ras_live;
      end else begin
        bank_pre_wait[sum_bank] = open_q[sum_bank] && !close_hit[sum_bank] &&
            ((pre_step[sum_bank] != {PV_TIMER_W{1'b0}}) || (col_hit[sum_bank] && col_live));
      end
    end
    for (sum_rank = 0; sum_rank < PV_RANKS; sum_rank = sum_rank + 1) begin
      rank_closed_d[sum_rank]  = ~|bank_busy[sum_rank*RANK_BANKS+:RANK_BANKS];
      rank_prea_ok_d[sum_rank] = ~|bank_pre_wait[sum_rank*RANK_BANKS+:RANK_BANKS];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bnk_rank_closed  <= {PV_RANKS{1'b0}};
      bnk_rank_prea_ok <= {PV_RANKS{1'b0}};
    end else begin
      bnk_rank_closed  <= rank_closed_d;
      bnk_rank_prea_ok <= rank_prea_ok_d;
    end
  end

  // Code two cycles on, as code_ahead. The timer then reads 8 less, which keeps its low bits.
  function automatic [PV_CODE_W-1:0] code_two_on;
    input [PV_TIMER_W-1:0] value;
    begin
      code_two_on[PV_CODE_OK] = value < 3 * PV_PHASES;
      code_two_on[PV_PHASE_W-1:0] = (value > 2 * PV_PHASES) ? value[PV_PHASE_W-1:0] :
          {PV_PHASE_W{1'b0}};
    end
  endfunction

  // STATE TO THE SCHEDULER
  genvar gb;
  generate
    for (gb = 0; gb < PV_BANKS; gb = gb + 1) begin : g_out
      assign bnk_open[gb]                           = open_q[gb];
      assign bnk_row[gb*PV_ROW_W+:PV_ROW_W]         = row_q[gb];
      assign bnk_open_mask[gb*PV_MASK_W+:PV_MASK_W] = open_mask_q[gb];
      assign bnk_lat_valid[gb]                      = lat_valid_q[gb];
      assign bnk_lat_mask[gb*PV_MASK_W+:PV_MASK_W]  = lat_mask_q[gb];
      assign bnk_lat_row[gb*PV_ROW_W+:PV_ROW_W]     = lat_row_q[gb];
      assign bnk_col_ahead[gb*PV_CODE_W+:PV_CODE_W] = code_two_on(col_t_q[gb]);
      assign bnk_act_ahead[gb*PV_CODE_W+:PV_CODE_W] = code_two_on(act_t_q[gb]);
      assign bnk_pre_ahead[gb*PV_CODE_W+:PV_CODE_W] = code_two_on(pre_t_q[gb]);
      assign bnk_col_now[gb*PV_CODE_W+:PV_CODE_W]   = code_now(col_t_q[gb]);
      assign bnk_act_now[gb*PV_CODE_W+:PV_CODE_W]   = code_now(act_t_q[gb]);
      assign bnk_pre_now[gb*PV_CODE_W+:PV_CODE_W]   = code_now(pre_t_q[gb]);
    end
  endgenerate

endmodule
