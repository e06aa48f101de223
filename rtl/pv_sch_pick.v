// Column, ACT and PRE picks with the bank, rank and data bus rules of the next cycle
module pv_sch_pick (
    clk,
    rst_n,
    reg_cfg,
    cand_live,
    cand_capped,
    cand_class,
    cand_write,
    bank_q,
    age_older,
    rdy_col,
    rdy_act,
    rdy_pre,
    rdy_pre_closed,
    rdy_pre_free,
    rdy_pre_pred,
    rdy_cost,
    rdy_clocks,
    rdy_mask,
    rdy_bank_code,
    rdy_bank_pre_ok,
    rdy_bank_guard,
    rdy_class_code,
    act_rrd_ahead,
    act_fit_ahead,
    act_hold,
    issue_open,
    rank_open,
    read_open,
    rmw_open,
    pick_col_valid,
    pick_col_index,
    pick_col_phase,
    pick_col_bank,
    pick_col_mask,
    pick_col_write,
    pick_act_valid,
    pick_act_index,
    pick_act_phase,
    pick_act_bank,
    pick_pre_valid,
    pick_pre_index,
    pick_pre_bank,
    pick_pre_closed,
    sch_starve
);

  `include "pv_cfg.vh"
  `include "pv_regs.vh"
  `include "pv_timer.vh"
  `include "pv_sch_cand.vh"

  localparam FIT_COSTS = 2 * PV_MASK_W;  // a cost plus the ACT of the bundle in between
  localparam CLOCKS_W = 2;
  localparam RELATIONS = 8;  // {same rank, same bg, next write}

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  // Each unit reads only its own fields of the configuration bus.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_CFG_W-1:0] reg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // CANDIDATES
  // Bank and kind of an entry change only in its allocation cycle, when the entry is not live,
  // so copies from the previous cycle are exact for every live candidate and keep the queue
  // view out of the feedback compares.
  input wire [PV_CANDS-1:0] cand_live;  // still queued as its readiness saw it
  input wire [PV_CANDS-1:0] cand_capped;  // registered with the readiness
  input wire [PV_CANDS-1:0] cand_class;  // high QoS class, registered with the readiness
  input wire [PV_CANDS-1:0] cand_write;
  input wire [PV_CANDS*PV_BANK_W-1:0] bank_q;
  input wire [PV_CANDS*PV_CANDS-1:0] age_older;  // bit i*PV_CANDS+j: j is older than i

  // REGISTERED READINESS
  input wire [PV_CANDS-1:0] rdy_col;
  input wire [PV_CANDS-1:0] rdy_act;
  input wire [PV_CANDS-1:0] rdy_pre;
  input wire [PV_CANDS-1:0] rdy_pre_closed;
  input wire [PV_CANDS-1:0] rdy_pre_free;
  input wire [PV_CANDS-1:0] rdy_pre_pred;
  input wire [PV_CANDS*PV_COST_W-1:0] rdy_cost;
  input wire [PV_CANDS*CLOCKS_W-1:0] rdy_clocks;
  input wire [PV_CANDS*PV_MASK_W-1:0] rdy_mask;
  input wire [PV_BANKS*PV_CODE_W-1:0] rdy_bank_code;
  input wire [PV_BANKS-1:0] rdy_bank_pre_ok;
  input wire [PV_BANKS-1:0] rdy_bank_guard;
  input wire [PV_COL_CLASSES*PV_CODE_W-1:0] rdy_class_code;

  // ACT RULES TWO CYCLES ON, WITHOUT THE BUNDLE IN BETWEEN
  input wire [PV_RRD_GROUPS*PV_CODE_W-1:0] act_rrd_ahead;
  input wire [PV_RANKS*FIT_COSTS*PV_CODE_W-1:0] act_fit_ahead;
  input wire [PV_RANKS-1:0] act_hold;

  // ISSUE GATES
  input wire issue_open;  // init done and no update stop
  input wire [PV_RANKS-1:0] rank_open;  // not claimed by pv_pwr
  input wire [PV_CANDS-1:0] read_open;  // AXI reads may issue
  input wire rmw_open;  // RMW and scrub reads may issue

  // PICK REGISTER, THE COMMANDS OF THE NEXT CYCLE
  output reg pick_col_valid;
  output reg [PV_CAND_W-1:0] pick_col_index;
  output reg [PV_PHASE_W-1:0] pick_col_phase;
  output reg [PV_BANK_W-1:0] pick_col_bank;
  output reg [PV_MASK_W-1:0] pick_col_mask;
  output reg pick_col_write;
  output reg pick_act_valid;
  output reg [PV_CAND_W-1:0] pick_act_index;
  output reg [PV_PHASE_W-1:0] pick_act_phase;  // earliest legal phase
  output reg [PV_BANK_W-1:0] pick_act_bank;
  output reg pick_pre_valid;
  output reg [PV_CAND_W-1:0] pick_pre_index;
  output reg [PV_BANK_W-1:0] pick_pre_bank;
  output reg pick_pre_closed;

  // STARVATION GUARD TO PV_ACT
  // Combinational, so that pv_act holds the rank in the cycle the guard register names the request.
  output wire [PV_RANKS-1:0] sch_starve;

  reg [PV_CANDS-1:0] write_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= {PV_CANDS{1'b0}};
    end else begin
      write_q <= cand_write;
    end
  end

  // PRIORITY ORDER
  // Bit i*PV_CANDS+j: j goes ahead of i. Age cap first, then class, then age, all from flops,
  // so that every pick is one AND and one wide OR behind its set.
  wire [PV_CANDS*PV_CANDS-1:0] ahead;
  wire [PV_CANDS*PV_CANDS-1:0] ahead_rank;  // the same, within a rank

  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < PV_CANDS; gi = gi + 1) begin : g_prio_row
      for (gj = 0; gj < PV_CANDS; gj = gj + 1) begin : g_prio_col
        wire same_cap = (cand_capped[gj] == cand_capped[gi]);
        wire same_class = (cand_class[gj] == cand_class[gi]);
        wire same_rank = (bank_q[gj*PV_BANK_W+PV_BANK_W-1-:PV_RANK_W] ==
            bank_q[gi*PV_BANK_W+PV_BANK_W-1-:PV_RANK_W]);
        assign ahead[gi*PV_CANDS+gj] = same_cap ?
            (same_class ? age_older[gi*PV_CANDS+gj] : cand_class[gj]) : cand_capped[gj];
        assign ahead_rank[gi*PV_CANDS+gj] = same_rank && ahead[gi*PV_CANDS+gj];
      end
    end
  endgenerate

  // FEEDBACK OF THE BUNDLE IN BETWEEN
  // The pick register is the bundle of this cycle, and every rule it sets for the next bundle
  // is applied here exactly, so the bundle stage drops nothing it picked. The column winner
  // carries the code it leaves each relation, the ACT winner its phase and cost. The tRRD codes
  // per phase are tabled a cycle early, and spacing registers change only while issue is stopped.
  wire [PV_TIMER_W-1:0] cfg_trrd_s = {2'b00, reg_cfg[PV_CFG_TRRD_S+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trrd_l = {2'b00, reg_cfg[PV_CFG_TRRD_L+:PV_T_W]};
  reg [PV_CODE_W-1:0] rrd_s_table_q[PV_PHASES];
  reg [PV_CODE_W-1:0] rrd_l_table_q[PV_PHASES];
  reg [PV_CODE_W-1:0] rrd_s_table_d[PV_PHASES];
  reg [PV_CODE_W-1:0] rrd_l_table_d[PV_PHASES];
  integer ph;

  always @(*) begin
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      rrd_s_table_d[ph] = code_now(timer_step(ph[PV_TIMER_W-1:0] + cfg_trrd_s));
      rrd_l_table_d[ph] = code_now(timer_step(ph[PV_TIMER_W-1:0] + cfg_trrd_l));
    end
  end

  integer table_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (table_row = 0; table_row < PV_PHASES; table_row = table_row + 1) begin
        rrd_s_table_q[table_row] <= {PV_CODE_W{1'b0}};
        rrd_l_table_q[table_row] <= {PV_CODE_W{1'b0}};
      end
    end else begin
      for (table_row = 0; table_row < PV_PHASES; table_row = table_row + 1) begin
        rrd_s_table_q[table_row] <= rrd_s_table_d[table_row];
        rrd_l_table_q[table_row] <= rrd_l_table_d[table_row];
      end
    end
  end

  reg [PV_PHASE_W-1:0] pick_act_placed;  // phase the ACT takes in the bundle, or a later one
  wire [PV_CODE_W-1:0] rrd_s_code = rrd_s_table_q[pick_act_placed];
  wire [PV_CODE_W-1:0] rrd_l_code = rrd_l_table_q[pick_act_placed];
  reg [RELATIONS*PV_CODE_W-1:0] pick_col_effect;  // by {same rank, same bg, next write}

  // WINDOW FIT PER RANK
  // The ACT in between adds its cost to every ACT of its rank. The table of that rank is
  // shifted by the registered cost once, ahead of the per-candidate select.
  reg [PV_COST_W-1:0] pick_act_cost;  // ACT cost in the bundle or more, minus one
  reg [PV_RANKS*PV_MASK_W*PV_CODE_W-1:0] fit_rank;
  reg [PV_COST_W:0] fit_index;
  integer fit_rank_idx;
  integer fit_cost_idx;

  always @(*) begin
    for (fit_rank_idx = 0; fit_rank_idx < PV_RANKS; fit_rank_idx = fit_rank_idx + 1) begin
      for (fit_cost_idx = 0; fit_cost_idx < PV_MASK_W; fit_cost_idx = fit_cost_idx + 1) begin
        fit_index = {1'b0, fit_cost_idx[PV_COST_W-1:0]};
        if (pick_act_valid &&
            (pick_act_bank[PV_BANK_W-1-:PV_RANK_W] == fit_rank_idx[PV_RANK_W-1:0])) begin
          fit_index = fit_index + {1'b0, pick_act_cost} + 1'b1;
        end
        fit_rank[(fit_rank_idx*PV_MASK_W+fit_cost_idx)*PV_CODE_W+:PV_CODE_W] =
            act_fit_ahead[{fit_rank_idx[PV_RANK_W-1:0], fit_index}*PV_CODE_W+:PV_CODE_W];
      end
    end
  end

  // CANDIDATE SETS
  reg [PV_CANDS-1:0] guard_q;  // the requests the starvation guard waits for, one a rank
  reg [PV_CANDS-1:0] col_set;
  reg [PV_CANDS-1:0] act_set;
  reg [PV_CANDS-1:0] pre_set;
  reg [PV_CANDS-1:0] guard_set;
  reg [PV_CANDS-1:0] act_fits;
  reg [PV_CANDS*PV_PHASE_W-1:0] col_phase;
  reg [PV_CANDS*PV_PHASE_W-1:0] act_phase;
  reg [PV_BANK_W-1:0] bank;
  reg [PV_RANK_W-1:0] rank;
  reg [PV_BG_W-1:0] bank_group;
  reg [PV_CODE_W-1:0] bank_code;
  reg [PV_CODE_W-1:0] col_code;
  reg [PV_CODE_W-1:0] act_code;
  reg [PV_CODE_W-1:0] fit_code;
  reg [PV_CODE_W-1:0] rrd_code;
  reg shared_bank;
  reg usable;
  reg same_rank;
  reg same_bg;
  reg pre_timed;
  integer set_cand;

  always @(*) begin
    for (set_cand = 0; set_cand < PV_CANDS; set_cand = set_cand + 1) begin
      bank = bank_q[set_cand*PV_BANK_W+:PV_BANK_W];
      rank = bank[PV_BANK_W-1-:PV_RANK_W];
      bank_group = bank[PV_BA_W+:PV_BG_W];
      bank_code = rdy_bank_code[bank*PV_CODE_W+:PV_CODE_W];

      // The commands now on the bundle own their banks for one more pick
      shared_bank = (pick_col_valid && (pick_col_bank == bank)) ||
          (pick_act_valid && (pick_act_bank == bank)) ||
          (pick_pre_valid && (pick_pre_bank == bank));
      usable = cand_live[set_cand] && !shared_bank && issue_open && rank_open[rank];

      // Column rules: bank, class, and what the column command in between leaves
      same_rank = (pick_col_bank[PV_BANK_W-1-:PV_RANK_W] == rank);
      same_bg = (pick_col_bank[PV_BA_W+:PV_BG_W] == bank_group);
      col_code = code_join(
          code_join(bank_code, rdy_class_code[{write_q[set_cand], rank, bank_group}*PV_CODE_W+:PV_CODE_W]),
          pick_col_effect[{same_rank, same_bg, write_q[set_cand]}*PV_CODE_W+:PV_CODE_W]
      );
      col_set[set_cand] = usable && rdy_col[set_cand] && col_code[PV_CODE_OK] && read_open[set_cand] &&
          (write_q[set_cand] || (set_cand < PV_WQ_FIRST) || rmw_open);
      col_phase[set_cand*PV_PHASE_W+:PV_PHASE_W] = col_code[PV_PHASE_W-1:0];

      // ACT rules by bank, rank, bank group and cost, counting the ACT in between
      rrd_code = act_rrd_ahead[{rank, bank_group}*PV_CODE_W+:PV_CODE_W];
      if (pick_act_valid && (pick_act_bank[PV_BANK_W-1-:PV_RANK_W] == rank)) begin
        rrd_code = code_join(
            rrd_code, (pick_act_bank[PV_BA_W+:PV_BG_W] == bank_group) ? rrd_l_code : rrd_s_code
        );
      end
      fit_code = fit_rank[{rank, rdy_cost[set_cand*PV_COST_W+:PV_COST_W]}*PV_CODE_W+:PV_CODE_W];
      act_code = code_join(code_join(bank_code, rrd_code), fit_code);
      act_fits[set_cand] = fit_code[PV_CODE_OK];
      guard_set[set_cand] = usable && rdy_act[set_cand] && cand_capped[set_cand];
      act_set[set_cand] = usable && rdy_act[set_cand] && act_code[PV_CODE_OK] &&
          (!act_hold[rank] || guard_q[set_cand]);
      act_phase[set_cand*PV_PHASE_W+:PV_PHASE_W] = act_code[PV_PHASE_W-1:0];

      // PRE rules. A PRE to a closed bank has no timing, except that one for predicted words
      // waits while the ACT could not issue anyway.
      pre_timed = rdy_pre_closed[set_cand] ? (!rdy_pre_pred[set_cand] || !bank_code[PV_CODE_OK]) :
          rdy_bank_pre_ok[bank];
      pre_set[set_cand] = usable && rdy_pre[set_cand] && pre_timed &&
          (rdy_pre_free[set_cand] || !rdy_bank_guard[bank]);
    end
  end

  // PICKS
  reg [PV_CANDS-1:0] col_win;
  reg [PV_CANDS-1:0] act_win;
  reg [PV_CANDS-1:0] pre_win;
  reg [PV_CANDS-1:0] guard_win;
  integer cand;

  always @(*) begin
    for (cand = 0; cand < PV_CANDS; cand = cand + 1) begin
      col_win[cand] = col_set[cand] &&
          ((col_set & ahead[cand*PV_CANDS+:PV_CANDS]) == {PV_CANDS{1'b0}});
      act_win[cand] = act_set[cand] &&
          ((act_set & ahead[cand*PV_CANDS+:PV_CANDS]) == {PV_CANDS{1'b0}});
      pre_win[cand] = pre_set[cand] &&
          ((pre_set & ahead[cand*PV_CANDS+:PV_CANDS]) == {PV_CANDS{1'b0}});
      guard_win[cand] = guard_set[cand] &&
          ((guard_set & ahead_rank[cand*PV_CANDS+:PV_CANDS]) == {PV_CANDS{1'b0}});
    end
  end

  // WINNER FIELDS
  // Every field bit is one AND-OR over the one-hot winner, with the candidate values laid out
  // per bit so that the OR is a single reduction.
  localparam COL_FIELD_W = PV_PHASE_W + PV_BANK_W + PV_MASK_W + CLOCKS_W + 1;
  localparam ACT_FIELD_W = PV_PHASE_W + PV_BANK_W + PV_COST_W;
  localparam PRE_FIELD_W = PV_BANK_W + 1;

  wire [COL_FIELD_W*PV_CANDS-1:0] col_field;  // bit f*PV_CANDS+c: field bit f of candidate c
  wire [ACT_FIELD_W*PV_CANDS-1:0] act_field;
  wire [PRE_FIELD_W*PV_CANDS-1:0] pre_field;
  wire [PV_CAND_W*PV_CANDS-1:0] index_field;
  wire [PV_RANKS*PV_CANDS-1:0] starve_field;
  wire [COL_FIELD_W-1:0] col_field_win;
  wire [ACT_FIELD_W-1:0] act_field_win;
  wire [PRE_FIELD_W-1:0] pre_field_win;
  wire [PV_CAND_W-1:0] col_index_win;
  wire [PV_CAND_W-1:0] act_index_win;
  wire [PV_CAND_W-1:0] pre_index_win;
  genvar gf;

  generate
    for (gi = 0; gi < PV_CANDS; gi = gi + 1) begin : g_field_cand
      wire [COL_FIELD_W-1:0] col_value = {
        write_q[gi],
        rdy_clocks[gi*CLOCKS_W+:CLOCKS_W],
        rdy_mask[gi*PV_MASK_W+:PV_MASK_W],
        bank_q[gi*PV_BANK_W+:PV_BANK_W],
        col_phase[gi*PV_PHASE_W+:PV_PHASE_W]
      };
      wire [ACT_FIELD_W-1:0] act_value = {
        rdy_cost[gi*PV_COST_W+:PV_COST_W],
        bank_q[gi*PV_BANK_W+:PV_BANK_W],
        act_phase[gi*PV_PHASE_W+:PV_PHASE_W]
      };
      wire [PRE_FIELD_W-1:0] pre_value = {rdy_pre_closed[gi], bank_q[gi*PV_BANK_W+:PV_BANK_W]};
      localparam [PV_CAND_W-1:0] INDEX = gi;
      for (gf = 0; gf < COL_FIELD_W; gf = gf + 1) begin : g_col
        assign col_field[gf*PV_CANDS+gi] = col_win[gi] & col_value[gf];
      end
      for (gf = 0; gf < ACT_FIELD_W; gf = gf + 1) begin : g_act
        assign act_field[gf*PV_CANDS+gi] = act_win[gi] & act_value[gf];
      end
      for (gf = 0; gf < PRE_FIELD_W; gf = gf + 1) begin : g_pre
        assign pre_field[gf*PV_CANDS+gi] = pre_win[gi] & pre_value[gf];
      end
      for (gf = 0; gf < PV_CAND_W; gf = gf + 1) begin : g_index
        assign index_field[gf*PV_CANDS+gi] = INDEX[gf];
      end
      for (gf = 0; gf < PV_RANKS; gf = gf + 1) begin : g_starve
        localparam [PV_RANK_W-1:0] RANK = gf;
        assign starve_field[gf*PV_CANDS+gi] = guard_win[gi] && !act_fits[gi] &&
            (bank_q[gi*PV_BANK_W+PV_BANK_W-1-:PV_RANK_W] == RANK);
      end
    end

    for (gf = 0; gf < COL_FIELD_W; gf = gf + 1) begin : g_col_or
      assign col_field_win[gf] = |col_field[gf*PV_CANDS+:PV_CANDS];
    end
    for (gf = 0; gf < ACT_FIELD_W; gf = gf + 1) begin : g_act_or
      assign act_field_win[gf] = |act_field[gf*PV_CANDS+:PV_CANDS];
    end
    for (gf = 0; gf < PRE_FIELD_W; gf = gf + 1) begin : g_pre_or
      assign pre_field_win[gf] = |pre_field[gf*PV_CANDS+:PV_CANDS];
    end
    for (gf = 0; gf < PV_CAND_W; gf = gf + 1) begin : g_index_or
      assign col_index_win[gf] = |(col_win & index_field[gf*PV_CANDS+:PV_CANDS]);
      assign act_index_win[gf] = |(act_win & index_field[gf*PV_CANDS+:PV_CANDS]);
      assign pre_index_win[gf] = |(pre_win & index_field[gf*PV_CANDS+:PV_CANDS]);
    end
    for (gf = 0; gf < PV_RANKS; gf = gf + 1) begin : g_starve_or
      assign sch_starve[gf] = |starve_field[gf*PV_CANDS+:PV_CANDS];
    end
  endgenerate

  wire col_valid_win = (col_set != {PV_CANDS{1'b0}});
  wire [PV_PHASE_W-1:0] col_phase_win = col_field_win[0+:PV_PHASE_W];
  wire [PV_BANK_W-1:0] col_bank_win = col_field_win[PV_PHASE_W+:PV_BANK_W];
  wire [PV_MASK_W-1:0] col_mask_win = col_field_win[PV_PHASE_W+PV_BANK_W+:PV_MASK_W];
  wire [CLOCKS_W-1:0] col_clocks_win = col_field_win[PV_PHASE_W+PV_BANK_W+PV_MASK_W+:CLOCKS_W];
  wire col_write_win = col_field_win[COL_FIELD_W-1];
  wire [PV_PHASE_W-1:0] act_phase_win = act_field_win[0+:PV_PHASE_W];
  wire [PV_BANK_W-1:0] act_bank_win = act_field_win[PV_PHASE_W+:PV_BANK_W];
  wire [PV_COST_W-1:0] act_cost_win = act_field_win[PV_PHASE_W+PV_BANK_W+:PV_COST_W];
  wire [PV_BANK_W-1:0] pre_bank_win = pre_field_win[0+:PV_BANK_W];
  wire pre_closed_win = pre_field_win[PRE_FIELD_W-1];

  // Codes the column winner leaves each relation in the cycle after its bundle
  wire [RELATIONS*PV_CODE_W-1:0] col_effect_win;

  pv_sch_eff #(
      .CYCLES_ON(1)
  ) u_eff (
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_cfg   (reg_cfg),
      .col_valid (col_valid_win),
      .col_write (col_write_win),
      .col_phase (col_phase_win),
      .col_clocks(col_clocks_win),
      .col_effect(col_effect_win)
  );

  localparam [PV_CODE_W-1:0] CODE_FREE = {1'b1, {PV_PHASE_W{1'b0}}};

  // An ACT legal only in the last phase finds it taken by a column command there, so it is
  // not picked rather than dropped by the bundle stage.
  localparam [PV_PHASE_W-1:0] LAST_PHASE = {PV_PHASE_W{1'b1}};
  wire act_valid_win = (act_set != {PV_CANDS{1'b0}}) &&
      !(col_valid_win && (col_phase_win == LAST_PHASE) && (act_phase_win == LAST_PHASE));

  // ACT AS THE BUNDLE PLACES IT
  // The bundle stage moves an ACT past a column command in its phase. A widening PRE to the
  // ACT's closed bank may go with it as a pair, which opens up to eight sectors at a phase
  // chosen only there. The feedback then takes the last phase and eight sectors, so the next
  // ACT is never picked early. The ACT itself keeps its earliest phase.
  wire pre_valid_win = (pre_set != {PV_CANDS{1'b0}});
  wire act_after_col = col_valid_win && (col_phase_win == act_phase_win);
  wire act_pair_maybe = pre_valid_win && pre_closed_win && (pre_bank_win == act_bank_win);
  wire [PV_PHASE_W-1:0] act_placed_win = act_pair_maybe ? LAST_PHASE :
      act_phase_win + {{(PV_PHASE_W - 1) {1'b0}}, act_after_col};
  wire [PV_COST_W-1:0] act_charge_win = act_pair_maybe ? {PV_COST_W{1'b1}} : act_cost_win;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_col_valid  <= 1'b0;
      pick_col_index  <= {PV_CAND_W{1'b0}};
      pick_col_phase  <= {PV_PHASE_W{1'b0}};
      pick_col_bank   <= {PV_BANK_W{1'b0}};
      pick_col_mask   <= {PV_MASK_W{1'b0}};
      pick_col_write  <= 1'b0;
      pick_col_effect <= {RELATIONS{CODE_FREE}};
      pick_act_valid  <= 1'b0;
      pick_act_index  <= {PV_CAND_W{1'b0}};
      pick_act_phase  <= {PV_PHASE_W{1'b0}};
      pick_act_placed <= {PV_PHASE_W{1'b0}};
      pick_act_bank   <= {PV_BANK_W{1'b0}};
      pick_act_cost   <= {PV_COST_W{1'b0}};
      pick_pre_valid  <= 1'b0;
      pick_pre_index  <= {PV_CAND_W{1'b0}};
      pick_pre_bank   <= {PV_BANK_W{1'b0}};
      pick_pre_closed <= 1'b0;
      guard_q         <= {PV_CANDS{1'b0}};
    end else begin
      pick_col_valid  <= col_valid_win;
      pick_col_index  <= col_index_win;
      pick_col_phase  <= col_phase_win;
      pick_col_bank   <= col_bank_win;
      pick_col_mask   <= col_mask_win;
      pick_col_write  <= col_write_win;
      pick_col_effect <= col_effect_win;
      pick_act_valid  <= act_valid_win;
      pick_act_index  <= act_index_win;
      pick_act_phase  <= act_phase_win;
      pick_act_placed <= act_placed_win;
      pick_act_bank   <= act_bank_win;
      pick_act_cost   <= act_charge_win;
      pick_pre_valid  <= pre_valid_win;
      pick_pre_index  <= pre_index_win;
      pick_pre_bank   <= pre_bank_win;
      pick_pre_closed <= pre_closed_win;
      guard_q         <= guard_win;
    end
  end

endmodule
