// Sector activation window and activate spacing per rank
module pv_act (
    clk,
    rst_n,
    reg_cfg,
    sch_cmd_valid,
    sch_cmd_rank,
    sch_cmd_addr,
    sch_act_valid,
    sch_act_mask,
    sch_starve,
    act_rrd_ahead,
    act_rrd_now,
    act_fit_ahead,
    act_fit_now,
    act_hold
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"
  `include "pv_timer.vh"
  `include "pv_sch_cand.vh"

  localparam COST_W = 4;  // 1 to 8 sectors
  localparam AHEAD_COSTS = 2 * PV_MASK_W;  // a cost plus the ACT of the bundle in between
  localparam WIN_DEPTH = PV_ACT_BUDGET;  // every activation costs at least one sector
  localparam WIN_PTR_W = 5;
  // Free-running device time. A release below tFAW 4 falls before the next cycle starts, so a
  // negative distance (top bit set) means the entry has already left.
  localparam TIME_W = 12;
  localparam USED_W = 6;
  localparam HEADS = 4;  // releases that can fall before the end of the cycle after next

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
  // Only the opcode and bank group are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_PHASES*PV_DFI_ADDR_W-1:0] sch_cmd_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire sch_act_valid;
  input wire [PV_MASK_W-1:0] sch_act_mask;

  // STARVATION GUARD
  input wire [PV_RANKS-1:0] sch_starve;  // per rank: its first capped ACT refused for budget

  // EARLIEST ACT PHASE
  // Ahead codes are for two cycles on and leave out the bundle of the next cycle.
  output reg [PV_RRD_GROUPS*PV_CODE_W-1:0] act_rrd_ahead;  // per {rank, bg}
  output wire [PV_RRD_GROUPS*PV_CODE_W-1:0] act_rrd_now;
  output reg [PV_RANKS*AHEAD_COSTS*PV_CODE_W-1:0] act_fit_ahead;  // per {rank, cost - 1}
  output wire [PV_RANKS*PV_MASK_W*PV_CODE_W-1:0] act_fit_now;  // per {rank, cost - 1}
  output reg [PV_RANKS-1:0] act_hold;

  wire [PV_TIMER_W-1:0] cfg_trrd_s = {2'b00, reg_cfg[PV_CFG_TRRD_S+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trrd_l = {2'b00, reg_cfg[PV_CFG_TRRD_L+:PV_T_W]};
  wire [TIME_W-1:0] cfg_tfaw = {4'd0, reg_cfg[PV_CFG_TFAW+:PV_T_W]};

  // ACT OF THE BUNDLE
  reg act_valid;
  reg [PV_RANK_W-1:0] act_rank;
  reg [PV_BG_W-1:0] act_bg;
  reg [PV_TIMER_W-1:0] act_phase;
  reg [PV_OP_W-1:0] op;
  reg [COST_W-1:0] act_cost;
  integer ph;
  integer bit_idx;

  always @(*) begin
    act_valid = 1'b0;
    act_rank  = {PV_RANK_W{1'b0}};
    act_bg    = {PV_BG_W{1'b0}};
    act_phase = {PV_TIMER_W{1'b0}};
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      op = sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_OP_LSB+:PV_OP_W];
      if (sch_cmd_valid[ph] && sch_act_valid && (op == PV_OP_ACT)) begin
        act_valid = 1'b1;
        act_rank  = sch_cmd_rank[ph*PV_RANK_W+:PV_RANK_W];
        act_bg    = sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_BG_LSB+:PV_BG_W];
        act_phase = ph[PV_TIMER_W-1:0];
      end
    end
    act_cost = {COST_W{1'b0}};
    for (bit_idx = 0; bit_idx < PV_MASK_W; bit_idx = bit_idx + 1) begin
      act_cost = act_cost + {{(COST_W - 1) {1'b0}}, sch_act_mask[bit_idx]};
    end
  end

  // ACT TO ACT SPACING
  reg [PV_TIMER_W-1:0] rrd_t_q[PV_RRD_GROUPS];
  reg [PV_TIMER_W-1:0] rrd_t_d[PV_RRD_GROUPS];
  reg [PV_TIMER_W-1:0] rrd_t_n[PV_RRD_GROUPS];
  reg [PV_RRD_GROUPS*PV_CODE_W-1:0] rrd_ahead_d;
  integer group;

  always @(*) begin
    for (group = 0; group < PV_RRD_GROUPS; group = group + 1) begin
      rrd_t_d[group] = rrd_t_q[group];
      if (act_valid && (group[PV_BG_W+:PV_RANK_W] == act_rank)) begin
        rrd_t_d[group] = timer_max(
            rrd_t_d[group], act_phase + ((group[PV_BG_W-1:0] == act_bg) ? cfg_trrd_l : cfg_trrd_s));
      end
      rrd_t_n[group] = timer_step(rrd_t_d[group]);
      rrd_ahead_d[group*PV_CODE_W+:PV_CODE_W] = code_ahead(rrd_t_d[group]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_rrd_ahead <= {(PV_RRD_GROUPS * PV_CODE_W) {1'b0}};
      for (group = 0; group < PV_RRD_GROUPS; group = group + 1) begin
        rrd_t_q[group] <= {PV_TIMER_W{1'b0}};
      end
    end else begin
      act_rrd_ahead <= rrd_ahead_d;
      for (group = 0; group < PV_RRD_GROUPS; group = group + 1) begin
        rrd_t_q[group] <= rrd_t_n[group];
      end
    end
  end

  genvar gg;
  generate
    for (gg = 0; gg < PV_RRD_GROUPS; gg = gg + 1) begin : g_rrd
      assign act_rrd_now[gg*PV_CODE_W+:PV_CODE_W] = code_now(rrd_t_q[gg]);
    end
  endgenerate

  // ACTIVATION WINDOW
  // Each rank keeps its activations in issue order with the time they leave the window.
  reg [TIME_W-1:0] now_q;  // device time of phase 0 of this cycle

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= {TIME_W{1'b0}};
    end else begin
      now_q <= now_q + PV_PHASES;
    end
  end

  genvar gr;
  generate
    for (gr = 0; gr < PV_RANKS; gr = gr + 1) begin : g_win
      reg [TIME_W-1:0] release_q[WIN_DEPTH];
      reg [COST_W-1:0] cost_q[WIN_DEPTH];
      reg [WIN_PTR_W-1:0] head_q;
      reg [WIN_PTR_W-1:0] tail_q;
      reg [WIN_PTR_W:0] count_q;
      reg [USED_W-1:0] used_q;
      reg [TIME_W-1:0] head_left[HEADS];  // device clocks from phase 0 to the release
      reg [COST_W-1:0] head_cost[HEADS];
      reg [HEADS-1:0] head_present;
      reg [HEADS-1:0] head_gone;  // release already passed
      reg [1:0] pops;
      reg [USED_W-1:0] pop_cost;
      reg [USED_W-1:0] used_now[PV_PHASES];
      reg [USED_W-1:0] used_ahead[PV_PHASES];
      reg [PV_CODE_W-1:0] fit_now[PV_MASK_W];
      reg [PV_CODE_W-1:0] fit_ahead[AHEAD_COSTS];
      wire push = act_valid && (act_rank == gr);
      integer head;
      integer phase;
      integer cost;
      integer slot;

      always @(*) begin
        for (head = 0; head < HEADS; head = head + 1) begin
          head_present[head] = (count_q > head[WIN_PTR_W:0]);
          head_left[head] = release_q[head_q+head[WIN_PTR_W-1:0]] - now_q;
          head_gone[head] = head_left[head][TIME_W-1];
          head_cost[head] = cost_q[head_q+head[WIN_PTR_W-1:0]];
        end

        // Entries leaving before the next cycle
        pops = 2'd0;
        pop_cost = {USED_W{1'b0}};
        if (head_present[0] && (head_gone[0] || (head_left[0] < PV_PHASES))) begin
          pops = 2'd1;
          pop_cost = {2'b00, head_cost[0]};
          if (head_present[1] && (head_gone[1] || (head_left[1] < PV_PHASES))) begin
            pops = 2'd2;
            pop_cost = pop_cost + {2'b00, head_cost[1]};
          end
        end

      end

      // Sectors in the window at each phase of this cycle
      always @(*) begin
        for (phase = 0; phase < PV_PHASES; phase = phase + 1) begin
          used_now[phase] = used_q;
          for (head = 0; head < HEADS; head = head + 1) begin
            if (head_present[head] && (head_gone[head] || (head_left[head] <= phase[TIME_W-1:0]))) begin
              used_now[phase] = used_now[phase] - {2'b00, head_cost[head]};
            end
          end
        end
        for (cost = 1; cost <= PV_MASK_W; cost = cost + 1) begin
          fit_now[cost-1] = {PV_CODE_W{1'b0}};
          for (phase = PV_PHASES - 1; phase >= 0; phase = phase - 1) begin
            if (used_now[phase] + cost[USED_W-1:0] <= PV_ACT_BUDGET) begin
              fit_now[cost-1] = {1'b1, phase[PV_PHASE_W-1:0]};
            end
          end
        end
      end

      // Sectors in the window at each phase of the cycle after next
      always @(*) begin
        for (phase = 0; phase < PV_PHASES; phase = phase + 1) begin
          used_ahead[phase] = used_q + (push ? {2'b00, act_cost} : {USED_W{1'b0}});
          for (head = 0; head < HEADS; head = head + 1) begin
            if (head_present[head] && (head_gone[head] || (head_left[head] <= 2 * PV_PHASES + phase[TIME_W-1:0]))) begin
              used_ahead[phase] = used_ahead[phase] - {2'b00, head_cost[head]};
            end
          end
        end
        for (cost = 1; cost <= AHEAD_COSTS; cost = cost + 1) begin
          fit_ahead[cost-1] = {PV_CODE_W{1'b0}};
          for (phase = PV_PHASES - 1; phase >= 0; phase = phase - 1) begin
            if (used_ahead[phase] + cost[USED_W-1:0] <= PV_ACT_BUDGET) begin
              fit_ahead[cost-1] = {1'b1, phase[PV_PHASE_W-1:0]};
            end
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_q  <= {WIN_PTR_W{1'b0}};
          tail_q  <= {WIN_PTR_W{1'b0}};
          count_q <= {(WIN_PTR_W + 1) {1'b0}};
          used_q  <= {USED_W{1'b0}};
          for (slot = 0; slot < WIN_DEPTH; slot = slot + 1) begin
            release_q[slot] <= {TIME_W{1'b0}};
            cost_q[slot]    <= {COST_W{1'b0}};
          end
          for (cost = 0; cost < AHEAD_COSTS; cost = cost + 1) begin
            act_fit_ahead[(gr*AHEAD_COSTS+cost)*PV_CODE_W+:PV_CODE_W] <= {PV_CODE_W{1'b0}};
          end
        end else begin
          head_q  <= head_q + {{(WIN_PTR_W - 2) {1'b0}}, pops};
          count_q <= count_q - {{(WIN_PTR_W - 1) {1'b0}}, pops} + {{WIN_PTR_W{1'b0}}, push};
          used_q  <= used_q - pop_cost + (push ? {2'b00, act_cost} : {USED_W{1'b0}});
          if (push) begin
            release_q[tail_q] <= now_q + {{(TIME_W - PV_TIMER_W) {1'b0}}, act_phase} + cfg_tfaw;
            cost_q[tail_q]    <= act_cost;
            tail_q            <= tail_q + 1'b1;
          end
          for (cost = 0; cost < AHEAD_COSTS; cost = cost + 1) begin
            act_fit_ahead[(gr*AHEAD_COSTS+cost)*PV_CODE_W+:PV_CODE_W] <= fit_ahead[cost];
          end
        end
      end

      genvar gk;
      for (gk = 0; gk < PV_MASK_W; gk = gk + 1) begin : g_fit
        assign act_fit_now[(gr*PV_MASK_W+gk)*PV_CODE_W+:PV_CODE_W] = fit_now[gk];
      end
    end
  endgenerate

  // STARVATION GUARD
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_hold <= {PV_RANKS{1'b0}};
    end else begin
      act_hold <= sch_starve;
    end
  end

endmodule
