// Sector activation window of pv_act, with the scheduler held to the codes it reports
module pv_act_prop #(
    parameter CHECK_WINDOW  = 1,  // sector activations in a tFAW window
    parameter CHECK_SPACING = 1   // tRRD_S and tRRD_L between ACTs
) (
    clk,
    rst_n,
    t_faw,
    t_rrd_s,
    t_rrd_l,
    sch_cmd_valid,
    sch_cmd_addr,
    sch_act_valid,
    sch_act_mask,
    sch_starve
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"
  `include "pv_timer.vh"
  `include "pv_sch_cand.vh"

  localparam AHEAD_COSTS = 2 * PV_MASK_W;
  localparam FAW_MAX = 16;  // largest tFAW and tRRD of the proof, in device clocks
  localparam RRD_MAX = 16;
  localparam HISTORY = FAW_MAX / PV_PHASES;  // cycles an ACT can stay in the window
  localparam USED_W = 7;

  input wire clk;
  input wire rst_n;
  input wire [PV_T_W-1:0] t_faw;
  input wire [PV_T_W-1:0] t_rrd_s;
  input wire [PV_T_W-1:0] t_rrd_l;
  input wire [PV_PHASES-1:0] sch_cmd_valid;
  input wire [PV_PHASES*PV_DFI_ADDR_W-1:0] sch_cmd_addr;
  input wire sch_act_valid;
  input wire [PV_MASK_W-1:0] sch_act_mask;
  input wire [PV_RANKS-1:0] sch_starve;

  // CONFIGURATION
  // Timing fields are written only while the scheduler is stopped, so they are held constant.
  // pv_act reads no other field.
  reg [PV_T_W-1:0] t_faw_q;
  reg [PV_T_W-1:0] t_rrd_s_q;
  reg [PV_T_W-1:0] t_rrd_l_q;
  reg [PV_CFG_W-1:0] reg_cfg;

  always @(posedge clk) begin
    t_faw_q   <= t_faw;
    t_rrd_s_q <= t_rrd_s;
    t_rrd_l_q <= t_rrd_l;
  end

  always @(*) begin
    reg_cfg = {PV_CFG_W{1'b0}};
    reg_cfg[PV_CFG_TFAW+:PV_T_W] = t_faw;
    reg_cfg[PV_CFG_TRRD_S+:PV_T_W] = t_rrd_s;
    reg_cfg[PV_CFG_TRRD_L+:PV_T_W] = t_rrd_l;
  end

  // Every command goes to rank 0. The window of each rank is its own copy of the same logic.
  wire [PV_PHASES*PV_RANK_W-1:0] sch_cmd_rank = {(PV_PHASES * PV_RANK_W) {1'b0}};

  wire [PV_RRD_GROUPS*PV_CODE_W-1:0] act_rrd_ahead;
  wire [PV_RRD_GROUPS*PV_CODE_W-1:0] act_rrd_now;
  wire [PV_RANKS*AHEAD_COSTS*PV_CODE_W-1:0] act_fit_ahead;
  wire [PV_RANKS*PV_MASK_W*PV_CODE_W-1:0] act_fit_now;
  wire [PV_RANKS-1:0] act_hold;

  pv_act u_act (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_cfg      (reg_cfg),
      .sch_cmd_valid(sch_cmd_valid),
      .sch_cmd_rank (sch_cmd_rank),
      .sch_cmd_addr (sch_cmd_addr),
      .sch_act_valid(sch_act_valid),
      .sch_act_mask (sch_act_mask),
      .sch_starve   (sch_starve),
      .act_rrd_ahead(act_rrd_ahead),
      .act_rrd_now  (act_rrd_now),
      .act_fit_ahead(act_fit_ahead),
      .act_fit_now  (act_fit_now),
      .act_hold     (act_hold)
  );

  // RESET FIRST
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  always @(*) begin
    if (started) assume ((t_faw == t_faw_q) && (t_rrd_s == t_rrd_s_q) && (t_rrd_l == t_rrd_l_q));
    assume ((t_faw != {PV_T_W{1'b0}}) && (t_faw <= FAW_MAX));
    assume ((t_rrd_s <= RRD_MAX) && (t_rrd_l <= RRD_MAX));
  end

  // ACT OF THE BUNDLE
  reg [2:0] act_count;
  reg [PV_PHASE_W-1:0] act_phase;
  reg [PV_BG_W-1:0] act_bg;
  reg [3:0] act_cost;
  integer ph;
  integer bit_idx;

  always @(*) begin
    act_count = 3'd0;
    act_phase = {PV_PHASE_W{1'b0}};
    act_bg    = {PV_BG_W{1'b0}};
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      if (sch_cmd_valid[ph] && (sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_OP_LSB+:PV_OP_W] == PV_OP_ACT)) begin
        act_count = act_count + 3'd1;
        act_phase = ph[PV_PHASE_W-1:0];
        act_bg    = sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_BG_LSB+:PV_BG_W];
      end
    end
    act_cost = 4'd0;
    for (bit_idx = 0; bit_idx < PV_MASK_W; bit_idx = bit_idx + 1) begin
      act_cost = act_cost + {3'd0, sch_act_mask[bit_idx]};
    end
  end

  // SCHEDULER CONTRACT
  // One ACT a bundle, at or after the phase that the fit code of its cost names
  wire [PV_CODE_W-1:0] fit_code = act_fit_now[(act_cost-4'd1)*PV_CODE_W+:PV_CODE_W];
  wire [PV_CODE_W-1:0] rrd_code = act_rrd_now[act_bg*PV_CODE_W+:PV_CODE_W];

  always @(*) begin
    assume (act_count <= 3'd1);
    assume (sch_act_valid == (act_count == 3'd1));
    if (sch_act_valid) begin
      assume (act_cost != 4'd0);
      if (CHECK_WINDOW) assume (fit_code[PV_CODE_OK] && (act_phase >= fit_code[PV_PHASE_W-1:0]));
      if (CHECK_SPACING) assume (rrd_code[PV_CODE_OK] && (act_phase >= rrd_code[PV_PHASE_W-1:0]));
    end
  end

  // WINDOW MODEL
  // The ACTs of the last HISTORY cycles, one a cycle at most
  reg [HISTORY:1] hist_valid_q;
  reg [PV_PHASE_W-1:0] hist_phase_q[1:HISTORY];
  reg [PV_BG_W-1:0] hist_bg_q[1:HISTORY];
  reg [3:0] hist_cost_q[1:HISTORY];
  reg [USED_W-1:0] used;
  integer age;

  always @(*) begin
    used = {3'd0, act_cost};
    for (age = 1; age <= HISTORY; age = age + 1) begin
      if (hist_valid_q[age] &&
          (PV_PHASES * age + act_phase < t_faw + hist_phase_q[age])) begin
        used = used + {3'd0, hist_cost_q[age]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_q <= {HISTORY{1'b0}};
      for (age = 1; age <= HISTORY; age = age + 1) begin
        hist_phase_q[age] <= {PV_PHASE_W{1'b0}};
        hist_bg_q[age]    <= {PV_BG_W{1'b0}};
        hist_cost_q[age]  <= 4'd0;
      end
    end else begin
      hist_valid_q[1] <= sch_act_valid;
      hist_phase_q[1] <= act_phase;
      hist_bg_q[1]    <= act_bg;
      hist_cost_q[1]  <= act_cost;
      for (age = 2; age <= HISTORY; age = age + 1) begin
        hist_valid_q[age] <= hist_valid_q[age-1];
        hist_phase_q[age] <= hist_phase_q[age-1];
        hist_bg_q[age]    <= hist_bg_q[age-1];
        hist_cost_q[age]  <= hist_cost_q[age-1];
      end
    end
  end

  // SPACING MODEL
  reg spacing_short;

  always @(*) begin
    spacing_short = 1'b0;
    for (age = 1; age <= RRD_MAX / PV_PHASES; age = age + 1) begin
      if (hist_valid_q[age] && (PV_PHASES * age + act_phase <
          ((hist_bg_q[age] == act_bg) ? t_rrd_l : t_rrd_s) + hist_phase_q[age])) begin
        spacing_short = 1'b1;
      end
    end
  end

  // WINDOW INVARIANTS
  // The window of rank 0 holds exactly the ACTs of the history that have not left, oldest at
  // the head, with their release times and costs, and its registered fit codes are those of
  // these ACTs. An ACT released before the end of its own cycle still sits in the window for
  // one cycle. The costs are bounded too, because a sum past the budget would wrap in the
  // six-bit counts of pv_act. The window check closes by k-induction only with these.
  localparam TIME_W = 12;
  localparam [TIME_W-1:0] PHASES_T = PV_PHASES;

  reg [2:0] live_count;
  reg [TIME_W-1:0] live_left[HISTORY];  // device clocks from phase 0 to the release
  reg [3:0] live_cost[HISTORY];
  reg [USED_W-1:0] live_used;
  reg [TIME_W-1:0] left;
  integer slot;

  always @(*) begin
    live_count = 3'd0;
    live_used  = {USED_W{1'b0}};
    for (slot = 0; slot < HISTORY; slot = slot + 1) begin
      live_left[slot] = {TIME_W{1'b0}};
      live_cost[slot] = 4'd0;
    end
    for (age = HISTORY; age >= 1; age = age - 1) begin
      left = {4'd0, t_faw} + {{(TIME_W - PV_PHASE_W) {1'b0}}, hist_phase_q[age]} -
          PHASES_T * age[TIME_W-1:0];
      if (hist_valid_q[age] && ((age == 1) || !left[TIME_W-1])) begin
        for (slot = 0; slot < HISTORY; slot = slot + 1) begin
          if (live_count == slot[2:0]) begin
            live_left[slot] = left;
            live_cost[slot] = hist_cost_q[age];
          end
        end
        live_count = live_count + 3'd1;
        live_used  = live_used + {3'd0, hist_cost_q[age]};
      end
    end
  end

  // Fit code of each cost for the live window, which the registered codes of rank 0 must hold
  reg [USED_W-1:0] live_at[PV_PHASES];
  reg [PV_MASK_W*PV_CODE_W-1:0] live_fit;
  integer phase;
  integer cost;

  always @(*) begin
    for (phase = 0; phase < PV_PHASES; phase = phase + 1) begin
      live_at[phase] = live_used;
      for (slot = 0; slot < HISTORY; slot = slot + 1) begin
        if ((slot < live_count) &&
            (live_left[slot][TIME_W-1] || (live_left[slot] <= phase[TIME_W-1:0]))) begin
          live_at[phase] = live_at[phase] - {3'd0, live_cost[slot]};
        end
      end
    end
    for (cost = 1; cost <= PV_MASK_W; cost = cost + 1) begin
      live_fit[(cost-1)*PV_CODE_W+:PV_CODE_W] = {PV_CODE_W{1'b0}};
      for (phase = PV_PHASES - 1; phase >= 0; phase = phase - 1) begin
        if (live_at[phase] + cost[USED_W-1:0] <= PV_ACT_BUDGET) begin
          live_fit[(cost-1)*PV_CODE_W+:PV_CODE_W] = {1'b1, phase[PV_PHASE_W-1:0]};
        end
      end
    end
  end

  reg window_held;

  always @(*) begin
    window_held = (u_act.g_win[0].count_q == {3'd0, live_count}) &&
        (u_act.g_win[0].tail_q == u_act.g_win[0].head_q + u_act.g_win[0].count_q[4:0]) &&
        (u_act.g_win[0].used_q == live_used[5:0]) && (live_used <= PV_ACT_BUDGET) &&
        (act_fit_now[PV_MASK_W*PV_CODE_W-1:0] == live_fit);
    for (age = 1; age <= HISTORY; age = age + 1) begin
      if (hist_valid_q[age]) begin
        window_held = window_held && (hist_cost_q[age] != 4'd0) && (hist_cost_q[age] <= PV_MASK_W);
      end
    end
    for (slot = 0; slot < HISTORY; slot = slot + 1) begin
      if (slot < live_count) begin
        window_held = window_held && (u_act.g_win[0].head_left[slot] == live_left[slot]) &&
            (u_act.g_win[0].head_cost[slot] == live_cost[slot]);
      end
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      // Never more than the budget of sector activations in a tFAW window. The invariants go
      // in the same assertion so that pdr takes them as one property.
      if (CHECK_WINDOW) assert (window_held && (!sch_act_valid || (used <= PV_ACT_BUDGET)));

      // A full window is reachable, so the contract leaves the check something to do
      if (CHECK_WINDOW) cover (sch_act_valid && (used == PV_ACT_BUDGET));

      // Never closer than tRRD_L in one bank group and tRRD_S across them
      if (CHECK_SPACING) assert (!sch_act_valid || !spacing_short);
    end
  end

endmodule
