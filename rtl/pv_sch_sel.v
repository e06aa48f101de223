// Choice between the queue winners, starvation guard and the pick register
module pv_sch_sel (
    clk,
    rst_n,
    reg_cfg,
    write_mode,
    act_fit_ahead,
    act_hold,
    table_fill,
    table_phase,
    rq_col_valid,
    rq_col_tier,
    rq_col_index,
    rq_col_phase,
    rq_col_bank,
    rq_col_mask,
    rq_col_clocks,
    rq_col_write,
    wq_col_valid,
    wq_col_tier,
    wq_col_index,
    wq_col_phase,
    wq_col_bank,
    wq_col_mask,
    wq_col_clocks,
    wq_col_write,
    rq_act_valid,
    rq_act_tier,
    rq_act_index,
    rq_act_phase,
    rq_act_bank,
    rq_act_cost,
    rq_act_fits,
    wq_act_valid,
    wq_act_tier,
    wq_act_index,
    wq_act_phase,
    wq_act_bank,
    wq_act_cost,
    wq_act_fits,
    rq_pre_valid,
    rq_pre_tier,
    rq_pre_index,
    rq_pre_bank,
    rq_pre_closed,
    rq_pre_late,
    wq_pre_valid,
    wq_pre_tier,
    wq_pre_index,
    wq_pre_bank,
    wq_pre_closed,
    wq_pre_late,
    rq_guard_present,
    wq_guard_present,
    rq_guard_cost,
    wq_guard_cost,
    pick_col_valid,
    pick_col_index,
    pick_col_phase,
    pick_col_bank,
    pick_col_mask,
    pick_col_write,
    pick_col_clocks,
    pick_act_valid,
    pick_act_index,
    pick_act_phase,
    pick_act_bank,
    pick_act_cost,
    pick_pre_valid,
    pick_pre_index,
    pick_pre_bank,
    pick_pre_closed,
    rrd_s_code,
    rrd_l_code,
    fit_rank,
    guard_valid,
    guard_write,
    guard_index,
    rank_held,
    sch_starve
);

  `include "pv_cfg.vh"
  `include "pv_regs.vh"
  `include "pv_timer.vh"
  `include "pv_sch_cand.vh"

  parameter RQ_DEPTH = PV_RQ_DEPTH;

  // A candidate index is {write, entry}, the entry as wide as a read-queue index
  localparam INDEX_W = $clog2(RQ_DEPTH);
  localparam CAND_W = INDEX_W + 1;
  localparam FIT_COSTS = 2 * PV_MASK_W;  // a cost plus the ACT of the bundle in between
  localparam CLOCKS_W = 2;

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  // Each unit reads only its own fields of the configuration bus.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_CFG_W-1:0] reg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire write_mode;

  // WINDOW
  input wire [PV_RANKS*FIT_COSTS*PV_CODE_W-1:0] act_fit_ahead;
  input wire [PV_RANKS-1:0] act_hold;

  // TABLE FILL
  input wire table_fill;
  input wire [PV_PHASE_W-1:0] table_phase;  // key of the phase tables

  // READ-QUEUE WINNERS
  input wire rq_col_valid;
  input wire [PV_TIER_W-1:0] rq_col_tier;
  input wire [INDEX_W-1:0] rq_col_index;
  input wire [PV_PHASE_W-1:0] rq_col_phase;
  input wire [PV_BANK_W-1:0] rq_col_bank;
  input wire [PV_MASK_W-1:0] rq_col_mask;
  input wire [CLOCKS_W-1:0] rq_col_clocks;
  input wire rq_col_write;
  input wire rq_act_valid;
  input wire [PV_TIER_W-1:0] rq_act_tier;
  input wire [INDEX_W-1:0] rq_act_index;
  input wire [PV_PHASE_W-1:0] rq_act_phase;
  input wire [PV_BANK_W-1:0] rq_act_bank;
  input wire [PV_COST_W-1:0] rq_act_cost;
  input wire rq_act_fits;
  input wire rq_pre_valid;
  input wire [PV_TIER_W-1:0] rq_pre_tier;
  input wire [INDEX_W-1:0] rq_pre_index;
  input wire [PV_BANK_W-1:0] rq_pre_bank;
  input wire rq_pre_closed;
  input wire rq_pre_late;  // legal in the last phase only
  input wire rq_guard_present;

  // WRITE-QUEUE WINNERS
  input wire wq_col_valid;
  input wire [PV_TIER_W-1:0] wq_col_tier;
  input wire [INDEX_W-1:0] wq_col_index;
  input wire [PV_PHASE_W-1:0] wq_col_phase;
  input wire [PV_BANK_W-1:0] wq_col_bank;
  input wire [PV_MASK_W-1:0] wq_col_mask;
  input wire [CLOCKS_W-1:0] wq_col_clocks;
  input wire wq_col_write;
  input wire wq_act_valid;
  input wire [PV_TIER_W-1:0] wq_act_tier;
  input wire [INDEX_W-1:0] wq_act_index;
  input wire [PV_PHASE_W-1:0] wq_act_phase;
  input wire [PV_BANK_W-1:0] wq_act_bank;
  input wire [PV_COST_W-1:0] wq_act_cost;
  input wire wq_act_fits;
  input wire wq_pre_valid;
  input wire [PV_TIER_W-1:0] wq_pre_tier;
  input wire [INDEX_W-1:0] wq_pre_index;
  input wire [PV_BANK_W-1:0] wq_pre_bank;
  input wire wq_pre_closed;
  input wire wq_pre_late;
  input wire wq_guard_present;
  input wire [PV_COST_W-1:0] rq_guard_cost;
  input wire [PV_COST_W-1:0] wq_guard_cost;

  // PICK REGISTER, THE COMMANDS OF THE NEXT CYCLE
  output reg pick_col_valid;
  output reg [CAND_W-1:0] pick_col_index;
  output reg [PV_PHASE_W-1:0] pick_col_phase;
  output reg [PV_BANK_W-1:0] pick_col_bank;
  output reg [PV_MASK_W-1:0] pick_col_mask;
  output reg pick_col_write;
  output reg [CLOCKS_W-1:0] pick_col_clocks;
  output reg pick_act_valid;
  output reg [CAND_W-1:0] pick_act_index;
  output reg [PV_PHASE_W-1:0] pick_act_phase;  // earliest legal phase
  output reg [PV_BANK_W-1:0] pick_act_bank;
  output reg [PV_COST_W-1:0] pick_act_cost;  // minus one
  output reg pick_pre_valid;
  output reg [CAND_W-1:0] pick_pre_index;
  output reg [PV_BANK_W-1:0] pick_pre_bank;
  output reg pick_pre_closed;

  // FEEDBACK TO THE QUEUE PICKS
  output wire [PV_CODE_W-1:0] rrd_s_code;
  output wire [PV_CODE_W-1:0] rrd_l_code;
  output reg [PV_RANKS*PV_MASK_W-1:0] fit_rank;  // fits from phase 0, by {rank, cost}

  // STARVATION GUARD
  output reg guard_valid;
  output reg guard_write;  // the guarded request is in the write queue
  output reg [INDEX_W-1:0] guard_index;
  output wire [PV_RANKS-1:0] rank_held;
  output wire [PV_RANKS-1:0] sch_starve;

  localparam [PV_PHASE_W-1:0] LAST_PHASE = {PV_PHASE_W{1'b1}};

  // Write-queue winner instead of the read-queue one: a higher tier, or the current mode on a
  // tie, except that two capped winners take turns whatever their class
  function automatic capped_tier;
    input [PV_TIER_W-1:0] tier;
    begin
      capped_tier = (tier == PV_TIER_CAPPED) || (tier == PV_TIER_CAPPED_CLASS);
    end
  endfunction

  function automatic take_write;
    input mode_write;
    input turn_write;
    input read_valid;
    input [PV_TIER_W-1:0] read_tier;
    input write_valid;
    input [PV_TIER_W-1:0] write_tier;
    begin
      if (!write_valid || !read_valid) begin
        take_write = write_valid;
      end else if (capped_tier(write_tier) && capped_tier(read_tier)) begin
        take_write = turn_write;
      end else if (write_tier != read_tier) begin
        take_write = (write_tier > read_tier);
      end else begin
        take_write = mode_write;
      end
    end
  endfunction

  // TWO-WAY CHOICE
  reg col_turn_q;  // the write queue's turn when both winners are capped
  reg act_turn_q;
  reg pre_turn_q;

  wire col_take_write = take_write(
      write_mode, col_turn_q, rq_col_valid, rq_col_tier, wq_col_valid, wq_col_tier
  );
  wire act_take_write = take_write(
      write_mode, act_turn_q, rq_act_valid, rq_act_tier, wq_act_valid, wq_act_tier
  );
  wire pre_take_write = take_write(
      write_mode, pre_turn_q, rq_pre_valid, rq_pre_tier, wq_pre_valid, wq_pre_tier
  );
  wire col_both_capped = rq_col_valid && wq_col_valid && capped_tier(rq_col_tier) &&
      capped_tier(wq_col_tier);
  wire act_both_capped = rq_act_valid && wq_act_valid && capped_tier(rq_act_tier) &&
      capped_tier(wq_act_tier);
  wire pre_both_capped = rq_pre_valid && wq_pre_valid && capped_tier(rq_pre_tier) &&
      capped_tier(wq_pre_tier);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_turn_q <= 1'b0;
      act_turn_q <= 1'b0;
      pre_turn_q <= 1'b0;
    end else begin
      if (col_both_capped) begin
        col_turn_q <= !col_take_write;
      end
      if (act_both_capped) begin
        act_turn_q <= !act_take_write;
      end
      if (pre_both_capped) begin
        pre_turn_q <= !pre_take_write;
      end
    end
  end

  wire col_valid_win = rq_col_valid || wq_col_valid;
  wire [INDEX_W-1:0] col_index_win = col_take_write ? wq_col_index : rq_col_index;
  wire [PV_PHASE_W-1:0] col_phase_win = col_take_write ? wq_col_phase : rq_col_phase;
  wire [PV_BANK_W-1:0] col_bank_win = col_take_write ? wq_col_bank : rq_col_bank;
  wire [PV_MASK_W-1:0] col_mask_win = col_take_write ? wq_col_mask : rq_col_mask;
  wire [CLOCKS_W-1:0] col_clocks_win = col_take_write ? wq_col_clocks : rq_col_clocks;
  wire col_write_win = col_take_write ? wq_col_write : rq_col_write;

  wire act_any_win = rq_act_valid || wq_act_valid;
  wire [INDEX_W-1:0] act_index_win = act_take_write ? wq_act_index : rq_act_index;
  wire [PV_PHASE_W-1:0] act_phase_win = act_take_write ? wq_act_phase : rq_act_phase;
  wire [PV_BANK_W-1:0] act_bank_win = act_take_write ? wq_act_bank : rq_act_bank;
  wire [PV_COST_W-1:0] act_cost_win = act_take_write ? wq_act_cost : rq_act_cost;
  wire act_fits_win = act_take_write ? wq_act_fits : rq_act_fits;

  wire pre_any_win = rq_pre_valid || wq_pre_valid;
  wire [INDEX_W-1:0] pre_index_win = pre_take_write ? wq_pre_index : rq_pre_index;
  wire [PV_BANK_W-1:0] pre_bank_win = pre_take_write ? wq_pre_bank : rq_pre_bank;
  wire pre_closed_win = pre_take_write ? wq_pre_closed : rq_pre_closed;
  wire pre_late_win = pre_take_write ? wq_pre_late : rq_pre_late;

  // LAST PHASE
  // An ACT or PRE legal only in the last phase finds it taken by a column command there. It is
  // not picked, so the next pick is not told of a command the bundle would drop.
  wire col_takes_last = col_valid_win && (col_phase_win == LAST_PHASE);
  wire act_valid_win = act_any_win && act_fits_win &&
      !(col_takes_last && (act_phase_win == LAST_PHASE));
  wire pre_valid_win = pre_any_win && !(col_takes_last && pre_late_win);

  // STARVATION GUARD
  // A capped winner that fails only for budget holds its rank until it fits or is no candidate.
  reg [PV_RANK_W-1:0] guard_rank;
  wire guard_start = act_any_win && !act_fits_win;
  wire guard_issued = act_valid_win && (act_take_write == guard_write) &&
      (act_index_win == guard_index);
  wire guard_present = guard_write ? wq_guard_present : rq_guard_present;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_valid <= 1'b0;
      guard_write <= 1'b0;
      guard_index <= {INDEX_W{1'b0}};
      guard_rank  <= {PV_RANK_W{1'b0}};
    end else if (!guard_valid) begin
      if (guard_start) begin
        guard_valid <= 1'b1;
        guard_write <= act_take_write;
        guard_index <= act_index_win;
        guard_rank  <= act_bank_win[PV_BANK_W-1-:PV_RANK_W];
      end
    end else if (guard_issued || !guard_present) begin
      guard_valid <= 1'b0;
    end
  end

  // TRRD AFTER THE ACT IN BETWEEN
  // The tRRD codes by phase are filled with pv_sch_eff's tables.
  wire [PV_TIMER_W-1:0] cfg_trrd_s = {2'b00, reg_cfg[PV_CFG_TRRD_S+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trrd_l = {2'b00, reg_cfg[PV_CFG_TRRD_L+:PV_T_W]};
  wire [PV_TIMER_W-1:0] fill_phase = {{(PV_TIMER_W - PV_PHASE_W) {1'b0}}, table_phase};
  reg [PV_CODE_W-1:0] rrd_s_table_q[PV_PHASES];
  reg [PV_CODE_W-1:0] rrd_l_table_q[PV_PHASES];
  integer table_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (table_row = 0; table_row < PV_PHASES; table_row = table_row + 1) begin
        rrd_s_table_q[table_row] <= {PV_CODE_W{1'b0}};
        rrd_l_table_q[table_row] <= {PV_CODE_W{1'b0}};
      end
    end else if (table_fill) begin
      rrd_s_table_q[table_phase] <= code_now(timer_step(fill_phase + cfg_trrd_s));
      rrd_l_table_q[table_phase] <= code_now(timer_step(fill_phase + cfg_trrd_l));
    end
  end

  // ACT AS THE BUNDLE PLACES IT
  // The bundle stage moves an ACT past a column command in its phase. A widening PRE to the
  // ACT's closed bank may go with it as a pair, which opens up to eight sectors at a phase
  // chosen only there. The feedback then takes the last phase and eight sectors, so the next
  // ACT is never picked early. The ACT itself keeps its earliest phase.
  // Both are formed from the pick register, at the start of the next pick, to keep the bank
  // and phase compares out of the end of the pick loop.
  wire act_after_col = pick_col_valid && (pick_col_phase == pick_act_phase);
  wire act_pair_maybe = pick_pre_valid && pick_pre_closed && (pick_pre_bank == pick_act_bank);
  wire [PV_PHASE_W-1:0] act_placed = act_pair_maybe ? LAST_PHASE :
      pick_act_phase + {{(PV_PHASE_W - 1) {1'b0}}, act_after_col};
  wire [PV_COST_W-1:0] act_charge = act_pair_maybe ? {PV_COST_W{1'b1}} : pick_act_cost;

  assign rrd_s_code = rrd_s_table_q[act_placed];
  assign rrd_l_code = rrd_l_table_q[act_placed];

  // WINDOW FIT PER RANK
  // The ACT in between adds its cost to every ACT of its rank. The table of that rank is
  // shifted by the registered cost once, ahead of the per-candidate select. A candidate sees one
  // bit, set when it fits from phase 0, so that its phase needs no window term. An ACT that
  // would fit only from a later phase of the cycle waits a cycle.
  // The window arrives late, so each entry is reduced to its phase-0 bit first, and the shift
  // is a one-hot AND-OR whose selects come from flops.
  reg [PV_RANKS*PV_MASK_W*PV_CODE_W-1:0] fit_code;
  reg [PV_RANKS*FIT_COSTS-1:0] fit_now;
  reg [PV_RANKS*(PV_MASK_W+1)-1:0] fit_shift;  // by {rank, ACT cost in between plus one}
  reg [PV_COST_W:0] fit_index;
  reg [PV_CODE_W-1:0] fit_entry;
  reg fit_bit;
  integer fit_rank_idx;
  integer fit_cost_idx;
  integer fit_step;

  always @(*) begin
    for (fit_rank_idx = 0; fit_rank_idx < PV_RANKS; fit_rank_idx = fit_rank_idx + 1) begin
      for (fit_cost_idx = 0; fit_cost_idx < FIT_COSTS; fit_cost_idx = fit_cost_idx + 1) begin
        fit_entry = act_fit_ahead[(fit_rank_idx*FIT_COSTS+fit_cost_idx)*PV_CODE_W+:PV_CODE_W];
        fit_now[fit_rank_idx*FIT_COSTS+fit_cost_idx] = fit_entry[PV_CODE_OK] &&
            (fit_entry[PV_PHASE_W-1:0] == {PV_PHASE_W{1'b0}});
      end

      for (fit_step = 0; fit_step <= PV_MASK_W; fit_step = fit_step + 1) begin
        if (pick_act_valid &&
            (pick_act_bank[PV_BANK_W-1-:PV_RANK_W] == fit_rank_idx[PV_RANK_W-1:0])) begin
          fit_shift[fit_rank_idx*(PV_MASK_W+1)+fit_step] =
              ({1'b0, act_charge} + 1'b1 == fit_step[PV_COST_W:0]);
        end else begin
          fit_shift[fit_rank_idx*(PV_MASK_W+1)+fit_step] = (fit_step == 0);
        end
      end

      for (fit_cost_idx = 0; fit_cost_idx < PV_MASK_W; fit_cost_idx = fit_cost_idx + 1) begin
        fit_index = {1'b0, fit_cost_idx[PV_COST_W-1:0]};
        if (pick_act_valid &&
            (pick_act_bank[PV_BANK_W-1-:PV_RANK_W] == fit_rank_idx[PV_RANK_W-1:0])) begin
          fit_index = fit_index + {1'b0, act_charge} + 1'b1;
        end
        fit_entry = act_fit_ahead[{fit_rank_idx[PV_RANK_W-1:0], fit_index}*PV_CODE_W+:PV_CODE_W];
        fit_code[(fit_rank_idx*PV_MASK_W+fit_cost_idx)*PV_CODE_W+:PV_CODE_W] = fit_entry;

        fit_bit = 1'b0;
        for (fit_step = 0; fit_step <= PV_MASK_W; fit_step = fit_step + 1) begin
          fit_bit = fit_bit || (fit_shift[fit_rank_idx*(PV_MASK_W+1)+fit_step] &&
              fit_now[fit_rank_idx*FIT_COSTS+fit_cost_idx+fit_step]);
        end
        fit_rank[fit_rank_idx*PV_MASK_W+fit_cost_idx] = fit_bit;
      end
    end
  end

  // pv_act is told of the guard only while it does not fit in any phase, and its hold a cycle
  // later also covers the cycle after the guard issues
  wire [PV_COST_W-1:0] guard_cost = guard_write ? wq_guard_cost : rq_guard_cost;
  wire [PV_CODE_W-1:0] guard_code = fit_code[{guard_rank, guard_cost}*PV_CODE_W+:PV_CODE_W];
  genvar gr;
  generate
    for (gr = 0; gr < PV_RANKS; gr = gr + 1) begin : g_rank
      localparam [PV_RANK_W-1:0] RANK = gr;
      wire guard_on_rank = guard_valid && (guard_rank == RANK);
      assign sch_starve[gr] = guard_on_rank && !guard_code[PV_CODE_OK];
      assign rank_held[gr]  = guard_on_rank || act_hold[gr];
    end
  endgenerate

  // PICK REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_col_valid  <= 1'b0;
      pick_col_index  <= {CAND_W{1'b0}};
      pick_col_phase  <= {PV_PHASE_W{1'b0}};
      pick_col_bank   <= {PV_BANK_W{1'b0}};
      pick_col_mask   <= {PV_MASK_W{1'b0}};
      pick_col_write  <= 1'b0;
      pick_col_clocks <= {CLOCKS_W{1'b0}};
      pick_act_valid  <= 1'b0;
      pick_act_index  <= {CAND_W{1'b0}};
      pick_act_phase  <= {PV_PHASE_W{1'b0}};
      pick_act_bank   <= {PV_BANK_W{1'b0}};
      pick_act_cost   <= {PV_COST_W{1'b0}};
      pick_pre_valid  <= 1'b0;
      pick_pre_index  <= {CAND_W{1'b0}};
      pick_pre_bank   <= {PV_BANK_W{1'b0}};
      pick_pre_closed <= 1'b0;
    end else begin
      pick_col_valid  <= col_valid_win;
      pick_col_index  <= {col_take_write, col_index_win};
      pick_col_phase  <= col_phase_win;
      pick_col_bank   <= col_bank_win;
      pick_col_mask   <= col_mask_win;
      pick_col_write  <= col_write_win;
      pick_col_clocks <= col_clocks_win;
      pick_act_valid  <= act_valid_win;
      pick_act_index  <= {act_take_write, act_index_win};
      pick_act_phase  <= act_phase_win;
      pick_act_bank   <= act_bank_win;
      pick_act_cost   <= act_cost_win;
      pick_pre_valid  <= pre_valid_win;
      pick_pre_index  <= {pre_take_write, pre_index_win};
      pick_pre_bank   <= pre_bank_win;
      pick_pre_closed <= pre_closed_win;
    end
  end

endmodule
