// Activation window, ACT spacing and starvation guard checks of pv_act, bound into the unit
module pv_act_chk (
    clk,
    rst_n,
    reg_cfg,
    sch_cmd_valid,
    sch_cmd_rank,
    sch_cmd_addr,
    sch_act_valid,
    sch_act_mask,
    sch_starve,
    act_rrd_now,
    act_fit_ahead,
    act_fit_now,
    act_hold,
    win_count,
    win_used,
    win_head,
    win_tail,
    win_left,
    win_cost
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"
  `include "pv_timer.vh"
  `include "pv_sch_cand.vh"

  localparam AHEAD_COSTS = 2 * PV_MASK_W;

  input logic clk;
  input logic rst_n;
  input logic [PV_CFG_W-1:0] reg_cfg;
  input logic [PV_PHASES-1:0] sch_cmd_valid;
  input logic [PV_PHASES*PV_RANK_W-1:0] sch_cmd_rank;
  input logic [PV_PHASES*PV_DFI_ADDR_W-1:0] sch_cmd_addr;
  input logic sch_act_valid;
  input logic [PV_MASK_W-1:0] sch_act_mask;
  input logic [PV_RANKS-1:0] sch_starve;
  input logic [PV_RRD_GROUPS*PV_CODE_W-1:0] act_rrd_now;
  input logic [PV_RANKS*AHEAD_COSTS*PV_CODE_W-1:0] act_fit_ahead;
  input logic [PV_RANKS*PV_MASK_W*PV_CODE_W-1:0] act_fit_now;
  input logic [PV_RANKS-1:0] act_hold;

  // Window FIFO of each rank inside pv_act, rank r in slice r
  localparam WIN_HEADS = 4;
  input logic [PV_RANKS*6-1:0] win_count;
  input logic [PV_RANKS*6-1:0] win_used;
  input logic [PV_RANKS*5-1:0] win_head;
  input logic [PV_RANKS*5-1:0] win_tail;
  input logic [PV_RANKS*WIN_HEADS*12-1:0] win_left;  // release less phase 0 of this cycle
  input logic [PV_RANKS*WIN_HEADS*4-1:0] win_cost;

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

  int t_faw, t_rrd_s, t_rrd_l;

  assign t_faw   = int'(reg_cfg[PV_CFG_TFAW+:PV_T_W]);
  assign t_rrd_s = int'(reg_cfg[PV_CFG_TRRD_S+:PV_T_W]);
  assign t_rrd_l = int'(reg_cfg[PV_CFG_TRRD_L+:PV_T_W]);

  // ACT OF THE BUNDLE
  int act_count;
  int act_phase;
  logic [PV_RANK_W-1:0] act_rank;
  logic [PV_BG_W-1:0] act_bg;
  int act_cost;
  int now;
  int cycle_q;

  always_comb begin
    act_count = 0;
    act_phase = 0;
    act_rank  = '0;
    act_bg    = '0;
    for (int ph = 0; ph < PV_PHASES; ph++) begin
      if (sch_cmd_valid[ph] &&
          (sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_OP_LSB+:PV_OP_W] == PV_OP_ACT)) begin
        act_count++;
        act_phase = ph;
        act_rank  = sch_cmd_rank[ph*PV_RANK_W+:PV_RANK_W];
        act_bg    = sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_BG_LSB+:PV_BG_W];
      end
    end
    act_cost = $countones(sch_act_mask);
    now = PV_PHASES * cycle_q + act_phase;
  end

  a_act_side :
  assert property (sch_act_valid == (act_count != 0));
  a_one_act :
  assert property (act_count <= 1);
  a_act_cost :
  assert property (sch_act_valid |-> act_cost > 0);

  // SHADOW WINDOW
  // The last PV_ACT_BUDGET ACTs of each rank with their times, costs and the tFAW they were
  // issued under. Because a window straddling an update is checked with the smaller tFAW, an
  // entry stays in the window for the smaller of its own and the current value.
  int win_time_q[PV_RANKS][PV_ACT_BUDGET];
  int win_cost_q[PV_RANKS][PV_ACT_BUDGET];
  int win_faw_q[PV_RANKS][PV_ACT_BUDGET];
  int rrd_at_q[PV_RANKS][PV_BGS];
  int window_used;

  function automatic int smaller(int left, int right);
    return (left < right) ? left : right;
  endfunction

  always_comb begin
    window_used = act_cost;
    for (int slot = 0; slot < PV_ACT_BUDGET; slot++) begin
      if (win_time_q[act_rank][slot] > now - smaller(win_faw_q[act_rank][slot], t_faw)) begin
        window_used = window_used + win_cost_q[act_rank][slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
      for (int rank = 0; rank < PV_RANKS; rank++) begin
        for (int slot = 0; slot < PV_ACT_BUDGET; slot++) begin
          win_time_q[rank][slot] <= 0;
          win_cost_q[rank][slot] <= 0;
          win_faw_q[rank][slot]  <= 0;
        end
        for (int bg = 0; bg < PV_BGS; bg++) begin
          rrd_at_q[rank][bg] <= 0;
        end
      end
    end else begin
      cycle_q <= cycle_q + 1;
      if (sch_act_valid && (act_count == 1)) begin
        for (int slot = 1; slot < PV_ACT_BUDGET; slot++) begin
          win_time_q[act_rank][slot] <= win_time_q[act_rank][slot-1];
          win_cost_q[act_rank][slot] <= win_cost_q[act_rank][slot-1];
          win_faw_q[act_rank][slot]  <= win_faw_q[act_rank][slot-1];
        end
        win_time_q[act_rank][0] <= now;
        win_cost_q[act_rank][0] <= act_cost;
        win_faw_q[act_rank][0]  <= t_faw;
        for (int bg = 0; bg < PV_BGS; bg++) begin
          if (rrd_at_q[act_rank][bg] < now + ((bg == act_bg) ? t_rrd_l : t_rrd_s)) begin
            rrd_at_q[act_rank][bg] <= now + ((bg == act_bg) ? t_rrd_l : t_rrd_s);
          end
        end
      end
    end
  end

  // WINDOW CONTENTS
  // While every ACT of a rank since reset was issued under one tFAW, the window FIFO of that
  // rank holds exactly the ACTs of the last cycle and those not yet released, oldest at the
  // head. A tFAW change can leave released entries behind a later one, so the check stops for
  // that rank until the next reset. The formal harness of pv_act proves the same for one rank.
  logic [PV_RANKS-1:0] faw_mixed_q;
  int live_count[PV_RANKS];
  int live_used[PV_RANKS];
  logic [11:0] live_left[PV_RANKS][WIN_HEADS];
  int live_cost[PV_RANKS][WIN_HEADS];
  logic [PV_RANKS-1:0] faw_same;
  logic [PV_RANKS-1:0] heads_wrong;

  always_comb begin
    for (int rank = 0; rank < PV_RANKS; rank++) begin
      live_count[rank] = 0;
      live_used[rank] = 0;
      faw_same[rank] = !faw_mixed_q[rank];
      heads_wrong[rank] = 1'b0;
      for (int head = 0; head < WIN_HEADS; head++) begin
        live_left[rank][head] = '0;
        live_cost[rank][head] = 0;
      end
      for (int slot = PV_ACT_BUDGET - 1; slot >= 0; slot--) begin
        if (win_cost_q[rank][slot] != 0) begin
          if ((win_time_q[rank][slot] >= PV_PHASES * (cycle_q - 1)) ||
              (win_time_q[rank][slot] + win_faw_q[rank][slot] >= PV_PHASES * cycle_q)) begin
            if (live_count[rank] < WIN_HEADS) begin
              live_left[rank][live_count[rank]] =
                  12'(win_time_q[rank][slot] + win_faw_q[rank][slot] - PV_PHASES * cycle_q);
              live_cost[rank][live_count[rank]] = win_cost_q[rank][slot];
            end
            live_count[rank]++;
            live_used[rank] += win_cost_q[rank][slot];
          end
        end
      end
      for (int head = 0; head < WIN_HEADS; head++) begin
        if ((head < live_count[rank]) &&
            ((win_left[(rank*WIN_HEADS+head)*12+:12] != live_left[rank][head]) ||
             (int'(win_cost[(rank*WIN_HEADS+head)*4+:4]) != live_cost[rank][head])))
          heads_wrong[rank] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      faw_mixed_q <= '0;
    end else if (sch_act_valid && (act_count == 1) && (win_cost_q[act_rank][0] != 0) &&
                 (win_faw_q[act_rank][0] != t_faw)) begin
      faw_mixed_q[act_rank] <= 1'b1;
    end
  end

  genvar gw;
  generate
    for (gw = 0; gw < PV_RANKS; gw = gw + 1) begin : g_win_chk
      a_win_tail :
      assert property (win_tail[gw*5+:5] == win_head[gw*5+:5] + win_count[gw*6+:5]);
      a_win_count :
      assert property (faw_same[gw] |-> int'(win_count[gw*6+:6]) == live_count[gw]);
      a_win_used :
      assert property (faw_same[gw] |-> int'(win_used[gw*6+:6]) == live_used[gw]);
      a_win_heads :
      assert property (faw_same[gw] |-> !heads_wrong[gw]);
    end
  endgenerate

  // BUDGET AND SPACING
  function automatic logic code_allows(logic [PV_CODE_W-1:0] code, int phase);
    return code[PV_CODE_OK] && (phase >= int'(code[PV_PHASE_W-1:0]));
  endfunction

  a_faw_budget :
  assert property (sch_act_valid |-> window_used <= PV_ACT_BUDGET);
  a_rrd_time :
  assert property (sch_act_valid |-> now >= rrd_at_q[act_rank][act_bg]);
  a_rrd_now :
  assert property (sch_act_valid |->
      code_allows(act_rrd_now[{act_rank, act_bg}*PV_CODE_W+:PV_CODE_W], act_phase));
  a_fit_now :
  assert property (sch_act_valid && (act_cost > 0) |->
      code_allows(act_fit_now[(act_rank*PV_MASK_W+act_cost-1)*PV_CODE_W+:PV_CODE_W], act_phase));

  // FIT CODES
  // Each cost's code names the first phase of this cycle at which the shadow window has room for
  // it, or no phase. Checked only while the rank's window was filled under one tFAW.
  int fit_used[PV_RANKS][PV_PHASES];
  logic [PV_CODE_W-1:0] fit_expected[PV_RANKS][PV_MASK_W];
  logic [PV_RANKS-1:0] fit_wrong;

  always_comb begin
    for (int rank = 0; rank < PV_RANKS; rank++) begin
      for (int phase = 0; phase < PV_PHASES; phase++) begin
        fit_used[rank][phase] = 0;
        for (int slot = 0; slot < PV_ACT_BUDGET; slot++) begin
          if (win_time_q[rank][slot] + win_faw_q[rank][slot] > PV_PHASES * cycle_q + phase)
            fit_used[rank][phase] += win_cost_q[rank][slot];
        end
      end
      fit_wrong[rank] = 1'b0;
      for (int cost = 1; cost <= PV_MASK_W; cost++) begin
        fit_expected[rank][cost-1] = '0;
        for (int phase = PV_PHASES - 1; phase >= 0; phase--) begin
          if (fit_used[rank][phase] + cost <= PV_ACT_BUDGET)
            fit_expected[rank][cost-1] = {1'b1, PV_PHASE_W'(phase)};
        end
        if (act_fit_now[(rank*PV_MASK_W+cost-1)*PV_CODE_W+:PV_CODE_W] != fit_expected[rank][cost-1])
          fit_wrong[rank] = 1'b1;
      end
    end
  end

  genvar gf;
  generate
    for (gf = 0; gf < PV_RANKS; gf = gf + 1) begin : g_fit_chk
      a_fit_window :
      assert property (faw_same[gf] |-> !fit_wrong[gf]);
    end
  endgenerate

  // STARVATION GUARD
  // The guard of each rank follows its naming by one cycle. A hold waits for ACTs that leave the
  // window at their own tFAW, so its bound takes the largest tFAW of the rank's ACTs whose window
  // reaches into the hold, and the current one. An update can lower tFAW during a hold.
  logic [PV_RANKS-1:0] starve_named;
  int hold_cycles_q[PV_RANKS];
  int hold_limit[PV_RANKS];

  always_comb begin
    for (int rank = 0; rank < PV_RANKS; rank++) begin
      int hold_faw;
      starve_named[rank] = sch_starve[rank];
      hold_faw = t_faw;
      for (int slot = 0; slot < PV_ACT_BUDGET; slot++) begin
        if ((win_cost_q[rank][slot] != 0) && (win_faw_q[rank][slot] > hold_faw) &&
            (win_time_q[rank][slot] + win_faw_q[rank][slot] > PV_PHASES * (cycle_q - hold_cycles_q[rank])))
          hold_faw = win_faw_q[rank][slot];
      end
      hold_limit[rank] = (hold_faw + PV_PHASES - 1) / PV_PHASES + 4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int rank = 0; rank < PV_RANKS; rank++) begin
        hold_cycles_q[rank] <= 0;
      end
    end else begin
      for (int rank = 0; rank < PV_RANKS; rank++) begin
        hold_cycles_q[rank] <= act_hold[rank] ? hold_cycles_q[rank] + 1 : 0;
      end
    end
  end

  genvar gr;
  generate
    for (gr = 0; gr < PV_RANKS; gr = gr + 1) begin : g_rank
      // Named only when even the largest cost the pick can ask for does not fit
      a_starve_refused :
      assert property (starve_named[gr] |->
          !act_fit_ahead[(gr*AHEAD_COSTS+AHEAD_COSTS-1)*PV_CODE_W+PV_CODE_OK]);
      a_hold_rise :
      assert property ($rose(act_hold[gr]) |-> $past(starve_named[gr]));
      a_hold_named :
      assert property (act_hold[gr] |-> $past(starve_named[gr]));
      a_hold_bounded :
      assert property (hold_cycles_q[gr] <= hold_limit[gr]);
    end
  endgenerate

endmodule

bind pv_act pv_act_chk u_act_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_cfg         (reg_cfg),
    .sch_cmd_valid   (sch_cmd_valid),
    .sch_cmd_rank    (sch_cmd_rank),
    .sch_cmd_addr    (sch_cmd_addr),
    .sch_act_valid   (sch_act_valid),
    .sch_act_mask    (sch_act_mask),
    .sch_starve      (sch_starve),
    .act_rrd_now     (act_rrd_now),
    .act_fit_ahead   (act_fit_ahead),
    .act_fit_now     (act_fit_now),
    .act_hold        (act_hold),
    .win_count       ({g_win[3].count_q, g_win[2].count_q, g_win[1].count_q, g_win[0].count_q}),
    .win_used        ({g_win[3].used_q, g_win[2].used_q, g_win[1].used_q, g_win[0].used_q}),
    .win_head        ({g_win[3].head_q, g_win[2].head_q, g_win[1].head_q, g_win[0].head_q}),
    .win_tail        ({g_win[3].tail_q, g_win[2].tail_q, g_win[1].tail_q, g_win[0].tail_q}),
    .win_left        ({g_win[3].head_left[3], g_win[3].head_left[2], g_win[3].head_left[1],
                       g_win[3].head_left[0], g_win[2].head_left[3], g_win[2].head_left[2],
                       g_win[2].head_left[1], g_win[2].head_left[0], g_win[1].head_left[3],
                       g_win[1].head_left[2], g_win[1].head_left[1], g_win[1].head_left[0],
                       g_win[0].head_left[3], g_win[0].head_left[2], g_win[0].head_left[1],
                       g_win[0].head_left[0]}),
    .win_cost        ({g_win[3].head_cost[3], g_win[3].head_cost[2], g_win[3].head_cost[1],
                       g_win[3].head_cost[0], g_win[2].head_cost[3], g_win[2].head_cost[2],
                       g_win[2].head_cost[1], g_win[2].head_cost[0], g_win[1].head_cost[3],
                       g_win[1].head_cost[2], g_win[1].head_cost[1], g_win[1].head_cost[0],
                       g_win[0].head_cost[3], g_win[0].head_cost[2], g_win[0].head_cost[1],
                       g_win[0].head_cost[0]})
);
