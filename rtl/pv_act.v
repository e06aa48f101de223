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
  localparam READS = HEADS + 2;  // the heads of the next cycle after two pops
  localparam ROOM_W = 2 * PV_MASK_W;  // room for a cost plus the ACT of this cycle
  localparam AHEAD_ROOM_W = AHEAD_COSTS + PV_MASK_W;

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
  output reg [PV_RRD_GROUPS*PV_CODE_W-1:0] act_rrd_now;
  output reg [PV_RANKS*AHEAD_COSTS*PV_CODE_W-1:0] act_fit_ahead;  // per {rank, cost - 1}
  output reg [PV_RANKS*PV_MASK_W*PV_CODE_W-1:0] act_fit_now;  // per {rank, cost - 1}
  output reg [PV_RANKS-1:0] act_hold;

  wire [PV_TIMER_W-1:0] cfg_trrd_s = {2'b00, reg_cfg[PV_CFG_TRRD_S+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trrd_l = {2'b00, reg_cfg[PV_CFG_TRRD_L+:PV_T_W]};
  wire [TIME_W-1:0] cfg_tfaw = {4'd0, reg_cfg[PV_CFG_TFAW+:PV_T_W]};

  // Code of the first phase that fits, zero when none does
  function automatic [PV_CODE_W-1:0] first_fit;
    input [PV_PHASES-1:0] fits;
    begin
      first_fit[PV_CODE_OK] = |fits;
      first_fit[1] = !fits[0] && !fits[1] && (fits[2] || fits[3]);
      first_fit[0] = !fits[0] && (fits[1] || (!fits[2] && fits[3]));
    end
  endfunction

  // ACT OF THE BUNDLE
  // The issued ACT arrives late, so it is kept as one-hot selects that pick precomputed values
  // in the last gates. A later phase wins as in a priority loop, although a bundle holds one ACT.
  reg [PV_PHASES-1:0] act_at;
  reg [PV_PHASES-1:0] act_hit;
  reg [PV_RANKS-1:0] act_rank_hot;
  reg [PV_RRD_GROUPS-1:0] act_group_hot;
  reg [PV_RANKS*PV_PHASES-1:0] act_rank_phase;  // bit r*PHASES+p: ACT of rank r at phase p
  reg [PV_RRD_GROUPS*PV_PHASES-1:0] act_group_phase;  // bit g*PHASES+p: ACT of group g at p
  reg [COST_W-1:0] act_cost;
  reg [COST_W-1:0] mask_pairs[PV_MASK_W/2];
  integer ph;
  integer pair;
  integer rank;
  integer group;

  always @(*) begin
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      act_at[ph] = sch_cmd_valid[ph] && sch_act_valid &&
          (sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_OP_LSB+:PV_OP_W] == PV_OP_ACT);
    end
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      act_hit[ph] = act_at[ph] && ((act_at >> (ph + 1)) == {PV_PHASES{1'b0}});
    end

    // Per rank and per group, straight from the phase fields
    for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
      for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
        act_rank_phase[rank*PV_PHASES+ph] = act_hit[ph] &&
            (sch_cmd_rank[ph*PV_RANK_W+:PV_RANK_W] == rank[PV_RANK_W-1:0]);
      end
      act_rank_hot[rank] = |act_rank_phase[rank*PV_PHASES+:PV_PHASES];
    end
    for (group = 0; group < PV_RRD_GROUPS; group = group + 1) begin
      for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
        act_group_phase[group*PV_PHASES+ph] = act_rank_phase[(group/PV_BGS)*PV_PHASES+ph] &&
            (sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_BG_LSB+:PV_BG_W] == group[PV_BG_W-1:0]);
      end
      act_group_hot[group] = |act_group_phase[group*PV_PHASES+:PV_PHASES];
    end

    // Sector count as an adder tree
    for (pair = 0; pair < PV_MASK_W / 2; pair = pair + 1) begin
      mask_pairs[pair] = {{(COST_W - 1) {1'b0}}, sch_act_mask[2*pair]} +
          {{(COST_W - 1) {1'b0}}, sch_act_mask[2*pair+1]};
    end
    act_cost = (mask_pairs[0] + mask_pairs[1]) + (mask_pairs[2] + mask_pairs[3]);
  end

  // ACT TO ACT SPACING
  // The issued ACT loads its phase plus tRRD into the timers of its rank where that is later
  // than the timer. The load values and their codes depend only on the ACT's phase, so they are
  // formed once and selected by it, and each timer compares against every phase ahead. A step
  // of the larger value equals the larger step.
  reg [PV_TIMER_W-1:0] rrd_t_q[PV_RRD_GROUPS];
  reg [PV_TIMER_W-1:0] rrd_t_n[PV_RRD_GROUPS];
  reg [PV_RRD_GROUPS*PV_CODE_W-1:0] rrd_ahead_d;
  reg [PV_RRD_GROUPS*PV_CODE_W-1:0] rrd_now_d;
  reg [PV_TIMER_W-1:0] load_long[PV_PHASES];  // phase plus tRRD_L
  reg [PV_TIMER_W-1:0] load_short[PV_PHASES];
  reg [PV_TIMER_W-1:0] act_step_long;  // stepped load of the issued ACT
  reg [PV_TIMER_W-1:0] act_step_short;
  reg [PV_CODE_W-1:0] act_ahead_long;
  reg [PV_CODE_W-1:0] act_ahead_short;
  reg [PV_CODE_W-1:0] act_now_long;
  reg [PV_CODE_W-1:0] act_now_short;
  reg [PV_TIMER_W:0] over_long;  // timer less tRRD_L, negative below zero
  reg [PV_TIMER_W:0] over_short;
  reg [PV_TIMER_W-1:0] rrd_step;
  reg keep_long;  // the timer is later than the ACT's load
  reg keep_short;
  reg load_same;
  reg load_other;

  always @(*) begin
    act_step_long   = {PV_TIMER_W{1'b0}};
    act_step_short  = {PV_TIMER_W{1'b0}};
    act_ahead_long  = {PV_CODE_W{1'b0}};
    act_ahead_short = {PV_CODE_W{1'b0}};
    act_now_long    = {PV_CODE_W{1'b0}};
    act_now_short   = {PV_CODE_W{1'b0}};
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      load_long[ph] = ph[PV_TIMER_W-1:0] + cfg_trrd_l;
      load_short[ph] = ph[PV_TIMER_W-1:0] + cfg_trrd_s;
      act_step_long = act_step_long | ({PV_TIMER_W{act_hit[ph]}} & timer_step(load_long[ph]));
      act_step_short = act_step_short | ({PV_TIMER_W{act_hit[ph]}} & timer_step(load_short[ph]));
      act_ahead_long = act_ahead_long | ({PV_CODE_W{act_hit[ph]}} & code_ahead(load_long[ph]));
      act_ahead_short = act_ahead_short | ({PV_CODE_W{act_hit[ph]}} & code_ahead(load_short[ph]));
      act_now_long = act_now_long |
          ({PV_CODE_W{act_hit[ph]}} & code_now(timer_step(load_long[ph])));
      act_now_short = act_now_short |
          ({PV_CODE_W{act_hit[ph]}} & code_now(timer_step(load_short[ph])));
    end

    for (group = 0; group < PV_RRD_GROUPS; group = group + 1) begin
      rrd_step   = timer_step(rrd_t_q[group]);
      over_long  = {1'b0, rrd_t_q[group]} - {1'b0, cfg_trrd_l};
      over_short = {1'b0, rrd_t_q[group]} - {1'b0, cfg_trrd_s};
      keep_long  = 1'b0;
      keep_short = 1'b0;
      for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
        keep_long = keep_long || (act_hit[ph] && !over_long[PV_TIMER_W] &&
            (over_long[PV_TIMER_W-1:0] > ph[PV_TIMER_W-1:0]));
        keep_short = keep_short || (act_hit[ph] && !over_short[PV_TIMER_W] &&
            (over_short[PV_TIMER_W-1:0] > ph[PV_TIMER_W-1:0]));
      end
      load_same = act_group_hot[group] && !keep_long;
      load_other = act_rank_hot[group/PV_BGS] && !act_group_hot[group] && !keep_short;
      rrd_t_n[group] = load_same ? act_step_long : (load_other ? act_step_short : rrd_step);
      rrd_ahead_d[group*PV_CODE_W+:PV_CODE_W] = load_same ? act_ahead_long :
          (load_other ? act_ahead_short : code_ahead(rrd_t_q[group]));
      rrd_now_d[group*PV_CODE_W+:PV_CODE_W] = load_same ? act_now_long :
          (load_other ? act_now_short : code_now(rrd_step));
    end
  end

  // The now codes have their own flops, so that the timers drive only their update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_rrd_ahead <= {(PV_RRD_GROUPS * PV_CODE_W) {1'b0}};
      for (group = 0; group < PV_RRD_GROUPS; group = group + 1) begin
        rrd_t_q[group] <= {PV_TIMER_W{1'b0}};
        act_rrd_now[group*PV_CODE_W+:PV_CODE_W] <= {1'b1, {PV_PHASE_W{1'b0}}};
      end
    end else begin
      act_rrd_ahead <= rrd_ahead_d;
      act_rrd_now   <= rrd_now_d;
      for (group = 0; group < PV_RRD_GROUPS; group = group + 1) begin
        rrd_t_q[group] <= rrd_t_n[group];
      end
    end
  end

  // ACTIVATION WINDOW
  // Each rank keeps its activations in issue order with the time they leave the window.
  reg [TIME_W-1:0] now_q;  // device time of phase 0 of this cycle
  reg [TIME_W-1:0] release_at[PV_PHASES];  // release of an ACT at each phase

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= {TIME_W{1'b0}};
    end else begin
      now_q <= now_q + PV_PHASES;
    end
  end

  always @(*) begin
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      release_at[ph] = now_q + ph[TIME_W-1:0] + cfg_tfaw;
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
      reg [TIME_W-1:0] head_left[READS];  // device clocks from phase 0 to the release
      reg [COST_W-1:0] head_cost[READS];
      reg [READS-1:0] head_present;
      reg [READS-1:0] head_gone;  // release already passed
      reg [TIME_W-1:0] next_left[READS];  // from phase 0 of the next cycle
      reg [1:0] pops;
      reg [USED_W-1:0] pop_cost;
      reg [USED_W-1:0] used_kept;  // used_q less the pops
      reg [TIME_W-1:0] release_d;
      reg [COST_W-1:0] ahead_cost[HEADS];
      reg [USED_W-1:0] base_ahead[PV_PHASES];  // without the ACT of this cycle
      reg [AHEAD_ROOM_W-1:0] room_ahead[PV_PHASES];  // bit s - 1: room for s sectors
      reg [AHEAD_ROOM_W-1:0] room_pushed[PV_PHASES];  // room_ahead less this cycle's ACT
      reg [PV_PHASES-1:0] wrap_pushed;  // the six-bit count wraps with this cycle's ACT
      reg [PV_PHASES-1:0] fits_ahead[AHEAD_COSTS];
      reg [PV_CODE_W-1:0] fit_ahead[AHEAD_COSTS];
      reg [COST_W-1:0] leave_cost[READS];
      reg [USED_W-1:0] used_next[PV_PHASES];  // without the ACT of this cycle
      reg [ROOM_W-1:0] room_next[PV_PHASES];  // bit s - 1: room for s sectors
      reg [ROOM_W-1:0] room_after[PV_PHASES];  // room_next less the cost of this cycle's ACT
      reg [PV_PHASES-1:0] push_kept[PV_PHASES];  // per ACT phase, still counted at each phase
      reg [PV_PHASES-1:0] push_charged;
      reg [PV_PHASES-1:0] fits_next[PV_MASK_W];
      reg [PV_CODE_W-1:0] fit_next[PV_MASK_W];
      reg [USED_W-1:0] used_d;
      wire push = act_rank_hot[gr];
      wire [COST_W-1:0] push_cost = push ? act_cost : {COST_W{1'b0}};
      wire [WIN_PTR_W:0] push_slot = count_q - {{(WIN_PTR_W - 1) {1'b0}}, pops};
      integer head;
      integer phase;
      integer cost;
      integer slot;
      integer size;

      always @(*) begin
        for (head = 0; head < READS; head = head + 1) begin
          head_present[head] = (count_q > head[WIN_PTR_W:0]);
          head_left[head] = release_q[head_q+head[WIN_PTR_W-1:0]] - now_q;
          head_gone[head] = head_left[head][TIME_W-1];
          head_cost[head] = cost_q[head_q+head[WIN_PTR_W-1:0]];
          next_left[head] = head_left[head] - PV_PHASES;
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
        used_kept = used_q - pop_cost;

        used_d = used_kept + {2'b00, push_cost};
        release_d = {TIME_W{1'b0}};
        for (phase = 0; phase < PV_PHASES; phase = phase + 1) begin
          release_d = release_d |
              ({TIME_W{act_rank_phase[gr*PV_PHASES+phase]}} & release_at[phase]);
        end
      end

      // Sectors in the window at each phase of the next cycle, before this cycle's ACT. The
      // heads of the next cycle are the entries behind the pops, and the popped entries leave
      // with them, so each entry is either popped or tested as a head.
      always @(*) begin
        for (phase = 0; phase < PV_PHASES; phase = phase + 1) begin
          for (slot = 0; slot < READS; slot = slot + 1) begin
            leave_cost[slot] = {COST_W{1'b0}};
            if (({1'b0, pops} > slot[2:0]) ||
                (head_present[slot] && ({1'b0, pops} + HEADS > slot[2:0]) &&
                 (next_left[slot][TIME_W-1] || (next_left[slot] <= phase[TIME_W-1:0])))) begin
              leave_cost[slot] = head_cost[slot];
            end
          end
          used_next[phase] = used_q -
              (({2'b00, leave_cost[0]} + {2'b00, leave_cost[1]}) +
               ({2'b00, leave_cost[2]} + {2'b00, leave_cost[3]}) +
               ({2'b00, leave_cost[4]} + {2'b00, leave_cost[5]}));
          for (size = 1; size <= ROOM_W; size = size + 1) begin
            room_next[phase][size-1] = (used_next[phase] + size[USED_W-1:0] <= PV_ACT_BUDGET);
          end
        end
      end

      // This cycle's ACT is applied last, because the issued command arrives late. It takes its
      // cost from the room at every phase of the next cycle before its own release.
      always @(*) begin
        for (phase = 0; phase < PV_PHASES; phase = phase + 1) begin
          for (slot = 0; slot < PV_PHASES; slot = slot + 1) begin
            push_kept[slot][phase] = (push_slot >= HEADS) ||
                (cfg_tfaw + slot[TIME_W-1:0] > PV_PHASES + phase[TIME_W-1:0]);
          end
        end
        for (phase = 0; phase < PV_PHASES; phase = phase + 1) begin
          room_after[phase]   = room_next[phase] >> act_cost;
          push_charged[phase] = 1'b0;
          for (slot = 0; slot < PV_PHASES; slot = slot + 1) begin
            push_charged[phase] = push_charged[phase] ||
                (act_rank_phase[gr*PV_PHASES+slot] && push_kept[slot][phase]);
          end
        end
        for (cost = 1; cost <= PV_MASK_W; cost = cost + 1) begin
          for (phase = 0; phase < PV_PHASES; phase = phase + 1) begin
            fits_next[cost-1][phase] = push_charged[phase] ? room_after[phase][cost-1] :
                room_next[phase][cost-1];
          end
          fit_next[cost-1] = first_fit(fits_next[cost-1]);
        end
      end

      // Sectors in the window at each phase of the cycle after next. This cycle's ACT is added
      // last, because it arrives late, as a shift of the room by its cost. The count is six bits
      // wide, and a sum that wraps fits every cost, as the adder before the compare did.
      always @(*) begin
        for (phase = 0; phase < PV_PHASES; phase = phase + 1) begin
          for (head = 0; head < HEADS; head = head + 1) begin
            ahead_cost[head] = {COST_W{1'b0}};
            if (head_present[head] && (head_gone[head] ||
                (head_left[head] <= 2 * PV_PHASES + phase[TIME_W-1:0]))) begin
              ahead_cost[head] = head_cost[head];
            end
          end
          base_ahead[phase] = used_q -
              (({2'b00, ahead_cost[0]} + {2'b00, ahead_cost[1]}) +
               ({2'b00, ahead_cost[2]} + {2'b00, ahead_cost[3]}));
          for (size = 1; size <= AHEAD_ROOM_W; size = size + 1) begin
            room_ahead[phase][size-1] = (base_ahead[phase] + size[USED_W-1:0] <= PV_ACT_BUDGET);
          end
          room_pushed[phase] = room_ahead[phase] >> act_cost;
          wrap_pushed[phase] = ({1'b0, base_ahead[phase]} + {3'b000, act_cost} > (1 << USED_W) - 1);
        end
        for (cost = 1; cost <= AHEAD_COSTS; cost = cost + 1) begin
          for (phase = 0; phase < PV_PHASES; phase = phase + 1) begin
            fits_ahead[cost-1][phase] = push ? (room_pushed[phase][cost-1] || wrap_pushed[phase]) :
                room_ahead[phase][cost-1];
          end
          fit_ahead[cost-1] = first_fit(fits_ahead[cost-1]);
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
          // An empty window fits every cost from phase 0
          for (cost = 0; cost < PV_MASK_W; cost = cost + 1) begin
            act_fit_now[(gr*PV_MASK_W+cost)*PV_CODE_W+:PV_CODE_W] <= {1'b1, {PV_PHASE_W{1'b0}}};
          end
        end else begin
          head_q  <= head_q + {{(WIN_PTR_W - 2) {1'b0}}, pops};
          count_q <= count_q - {{(WIN_PTR_W - 1) {1'b0}}, pops} + {{WIN_PTR_W{1'b0}}, push};
          used_q  <= used_d;
          if (push) begin
            release_q[tail_q] <= release_d;
            cost_q[tail_q]    <= act_cost;
            tail_q            <= tail_q + 1'b1;
          end
          for (cost = 0; cost < AHEAD_COSTS; cost = cost + 1) begin
            act_fit_ahead[(gr*AHEAD_COSTS+cost)*PV_CODE_W+:PV_CODE_W] <= fit_ahead[cost];
          end
          for (cost = 0; cost < PV_MASK_W; cost = cost + 1) begin
            act_fit_now[(gr*PV_MASK_W+cost)*PV_CODE_W+:PV_CODE_W] <= fit_next[cost];
          end
        end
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
