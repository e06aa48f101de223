// Registered readiness of every queued request and the per-bank codes of the next pick
module pv_sch_rdy (
    clk,
    rst_n,
    reg_cfg,
    cand_elig,
    cand_held,
    cand_capped,
    cand_urgent,
    cand_write,
    cand_bank,
    cand_mask,
    cand_pred,
    cand_alloc,
    kept_mask,
    kept_pred,
    new_mask,
    new_pred,
    bank_q,
    st_open,
    st_row_open,
    st_open_mask,
    st_lat_valid,
    st_lat_mask,
    st_lat_own,
    st_lat_capped,
    st_lat_new,
    st_open_q,
    st_row_open_q,
    st_open_mask_q,
    st_lat_valid_q,
    st_lat_mask_q,
    st_lat_own_q,
    st_kept_open_mask,
    st_kept_lat_valid,
    st_kept_lat_mask,
    st_new_open_mask,
    st_port_lat_valid,
    st_port_lat_mask,
    bnk_open,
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
    out_pre_valid,
    out_pre_bank,
    out_pre_phase,
    pwr_cmd_valid,
    pwr_cmd_rank,
    pwr_cmd_op,
    capped_write_ready,
    table_fill,
    table_step,
    col_effect,
    out_col_clocks,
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
    rdy_bank_pre_late,
    rdy_bank_guard,
    rdy_bank_open,
    rdy_class_code,
    rdy_read_code,
    rdy_bank_capped_fit
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"
  `include "pv_timer.vh"
  `include "pv_sch_cand.vh"

  parameter RQ_DEPTH = PV_RQ_DEPTH;
  parameter WQ_DEPTH = PV_WQ_DEPTH;
  localparam RQ_W = $clog2(RQ_DEPTH);

  localparam CANDS = RQ_DEPTH + WQ_DEPTH;
  localparam CAND_W = RQ_W + 1;
  localparam PORTS = 2;  // lookup ports of pv_sch_st, read queue first

  localparam CLOCKS_W = 2;  // burst clocks minus one
  localparam PRE_KEYS = PV_PHASES << CLOCKS_W;  // {phase, clocks}
  localparam STEP_W = 3;
  localparam RELATIONS = 8;  // {same rank, same bg, next write}

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  // Each unit reads only its own fields of the configuration bus.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_CFG_W-1:0] reg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // CANDIDATES
  input wire [CANDS-1:0] cand_elig;  // may issue in the current mode
  input wire [CANDS-1:0] cand_held;  // the same, of an entry held before this cycle's writes
  input wire [CANDS-1:0] cand_capped;
  input wire [CANDS-1:0] cand_urgent;  // read eligible in both modes that writes may starve
  input wire [CANDS-1:0] cand_write;
  input wire [CANDS*PV_BANK_W-1:0] cand_bank;
  input wire [CANDS*PV_MASK_W-1:0] cand_mask;  // demand words
  input wire [CANDS*PV_MASK_W-1:0] cand_pred;  // predicted words, none for writes
  input wire [CANDS-1:0] cand_alloc;  // written in this cycle
  input wire [CANDS*PV_MASK_W-1:0] kept_mask;  // request fields before this cycle's writes
  input wire [CANDS*PV_MASK_W-1:0] kept_pred;
  input wire [PV_MASK_W-1:0] new_mask;  // the read entry written in this cycle
  input wire [PV_MASK_W-1:0] new_pred;
  input wire [CANDS*PV_BANK_W-1:0] bank_q;  // banks of the previous cycle

  // STATUS OF EACH REQUEST'S BANK AFTER THIS CYCLE'S BUNDLE
  input wire [CANDS-1:0] st_open;
  input wire [CANDS-1:0] st_row_open;
  input wire [CANDS*PV_MASK_W-1:0] st_open_mask;
  input wire [CANDS-1:0] st_lat_valid;
  input wire [CANDS*PV_MASK_W-1:0] st_lat_mask;
  input wire [CANDS-1:0] st_lat_own;
  input wire [CANDS-1:0] st_lat_capped;
  input wire [CANDS-1:0] st_lat_new;  // latched, or opened with no latch, by this cycle's bundle

  // THE SAME BEFORE THIS CYCLE'S BUNDLE
  input wire [CANDS-1:0] st_open_q;
  input wire [CANDS-1:0] st_row_open_q;
  input wire [CANDS*PV_MASK_W-1:0] st_open_mask_q;
  input wire [CANDS-1:0] st_lat_valid_q;
  input wire [CANDS*PV_MASK_W-1:0] st_lat_mask_q;
  input wire [CANDS-1:0] st_lat_own_q;

  // THE SAME FROM EACH ENTRY'S OWN STATUS AND FROM EACH LOOKUP PORT
  input wire [CANDS*PV_MASK_W-1:0] st_kept_open_mask;
  input wire [CANDS-1:0] st_kept_lat_valid;
  input wire [CANDS*PV_MASK_W-1:0] st_kept_lat_mask;
  input wire [PV_MASK_W-1:0] st_new_open_mask;
  input wire [PORTS-1:0] st_port_lat_valid;
  input wire [PORTS*PV_MASK_W-1:0] st_port_lat_mask;

  // BANK TIMERS AND BUS RULES, TWO CYCLES ON
  input wire [PV_BANKS-1:0] bnk_open;
  input wire [PV_BANKS*PV_CODE_W-1:0] bnk_col_ahead;
  input wire [PV_BANKS*PV_CODE_W-1:0] bnk_act_ahead;
  input wire [PV_BANKS*PV_CODE_W-1:0] bnk_pre_ahead;
  input wire [PV_COL_CLASSES*PV_CODE_W-1:0] bst_col_ahead;

  // COMMANDS OF THIS CYCLE
  input wire out_col_valid;
  input wire [CAND_W-1:0] out_col_index;
  input wire [PV_BANK_W-1:0] out_col_bank;
  input wire [PV_PHASE_W-1:0] out_col_phase;
  input wire out_col_write;
  input wire [PV_MASK_W-1:0] out_col_mask;
  input wire out_act_valid;
  input wire [PV_BANK_W-1:0] out_act_bank;
  input wire [PV_PHASE_W-1:0] out_act_phase;
  input wire out_pre_valid;
  input wire [PV_BANK_W-1:0] out_pre_bank;
  input wire [PV_PHASE_W-1:0] out_pre_phase;
  input wire pwr_cmd_valid;
  input wire [PV_RANK_W-1:0] pwr_cmd_rank;
  input wire [PV_OP_W-1:0] pwr_cmd_op;

  // WRITE-QUEUE PICK
  input wire [PV_RANKS-1:0] capped_write_ready;  // a capped write hits and its bank allows it

  // TABLE FILL
  input wire table_fill;
  input wire [STEP_W-1:0] table_step;

  // CODES THE COLUMN COMMAND OF THIS CYCLE LEAVES EACH RELATION TWO CYCLES ON
  input wire [RELATIONS*PV_CODE_W-1:0] col_effect;
  output wire [CLOCKS_W-1:0] out_col_clocks;

  // READINESS FOR THE PICK OF THE NEXT CYCLE
  output reg [CANDS-1:0] rdy_col;  // hit, bank and bus timing left to the pick
  output reg [CANDS-1:0] rdy_act;
  output reg [CANDS-1:0] rdy_pre;
  output reg [CANDS-1:0] rdy_pre_closed;  // the PRE widens the latched mask of a closed bank
  output reg [CANDS-1:0] rdy_pre_free;  // needs no bank guard (own row, or age cap)
  output reg [CANDS-1:0] rdy_pre_pred;  // widens for predicted words, only while ACT waits
  output reg [CANDS*PV_COST_W-1:0] rdy_cost;  // ACT cost minus one
  output reg [CANDS*CLOCKS_W-1:0] rdy_clocks;  // burst clocks of the column command, minus one
  output reg [CANDS*PV_MASK_W-1:0] rdy_mask;  // mask the readiness was computed with

  // PER BANK AND CLASS, FOR THE BUNDLE OF THE NEXT CYCLE
  output reg [PV_BANKS*PV_CODE_W-1:0] rdy_bank_code;  // column code when open, ACT code when closed
  output reg [PV_BANKS-1:0] rdy_bank_pre_ok;
  output reg [PV_BANKS-1:0] rdy_bank_pre_late;  // PRE legal in the last phase only
  output reg [PV_BANKS-1:0] rdy_bank_guard;  // the open or latched row is wanted in this mode
  output reg [PV_BANKS-1:0] rdy_bank_open;
  output reg [PV_COL_CLASSES*PV_CODE_W-1:0] rdy_class_code;
  output reg [PV_BANKS*PV_CODE_W-1:0] rdy_read_code;  // bank code joined with the read class

  // PER BANK, FROM FLOPS, FOR THE CAPPED MARK OF THIS CYCLE
  output reg [PV_BANKS-1:0] rdy_bank_capped_fit;  // a capped request fits the open or latched row

  // TIMING FIELDS
  wire [PV_TIMER_W-1:0] cfg_trcd = {2'b00, reg_cfg[PV_CFG_TRCD+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_tras = {2'b00, reg_cfg[PV_CFG_TRAS+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trp = {2'b00, reg_cfg[PV_CFG_TRP+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trtp = {2'b00, reg_cfg[PV_CFG_TRTP+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_twr = {2'b00, reg_cfg[PV_CFG_TWR+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_cwl = {2'b00, reg_cfg[PV_CFG_CWL+:PV_T_W]};

  // CODE TABLES
  // A command of this cycle at phase p moves its bank's codes two cycles on to
  // code_ahead(p + t). The tables are filled with pv_sch_eff's, one key of each phase table
  // and two WR keys a step.
  reg [PV_CODE_W-1:0] rcd_table_q[PV_PHASES];
  reg [PV_CODE_W-1:0] ras_table_q[PV_PHASES];
  reg [PV_CODE_W-1:0] rp_table_q[PV_PHASES];
  reg [PV_CODE_W-1:0] rtp_table_q[PV_PHASES];
  reg [PV_CODE_W-1:0] wr_table_q[PRE_KEYS];  // WR to PRE, by {phase, clocks}

  wire [PV_TIMER_W-1:0] fill_phase = {
    {(PV_TIMER_W - PV_PHASE_W) {1'b0}}, table_step[0+:PV_PHASE_W]
  };
  wire [PV_TIMER_W-1:0] fill_wr_phase = {
    {(PV_TIMER_W - PV_PHASE_W) {1'b0}}, table_step[STEP_W-1-:PV_PHASE_W]
  };
  wire [PV_TIMER_W-1:0] fill_wr_clocks = {
    {(PV_TIMER_W - CLOCKS_W) {1'b0}}, table_step[0], 1'b0
  } + 1'b1;
  wire [PV_TIMER_W-1:0] fill_wr_base = fill_wr_phase + cfg_cwl + cfg_twr + fill_wr_clocks;
  wire [PV_CODE_W-1:0] fill_wr_even = code_ahead(fill_wr_base);
  wire [PV_CODE_W-1:0] fill_wr_odd = code_ahead(fill_wr_base + 1'b1);
  integer row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (row = 0; row < PV_PHASES; row = row + 1) begin
        rcd_table_q[row] <= {PV_CODE_W{1'b0}};
        ras_table_q[row] <= {PV_CODE_W{1'b0}};
        rp_table_q[row]  <= {PV_CODE_W{1'b0}};
        rtp_table_q[row] <= {PV_CODE_W{1'b0}};
      end
      for (row = 0; row < PRE_KEYS; row = row + 1) begin
        wr_table_q[row] <= {PV_CODE_W{1'b0}};
      end
    end else if (table_fill) begin
      rcd_table_q[table_step[0+:PV_PHASE_W]] <= code_ahead(fill_phase + cfg_trcd);
      ras_table_q[table_step[0+:PV_PHASE_W]] <= code_ahead(fill_phase + cfg_tras);
      rp_table_q[table_step[0+:PV_PHASE_W]]  <= code_ahead(fill_phase + cfg_trp);
      rtp_table_q[table_step[0+:PV_PHASE_W]] <= code_ahead(fill_phase + cfg_trtp);
      wr_table_q[{table_step, 1'b0}]         <= fill_wr_even;
      wr_table_q[{table_step, 1'b1}]         <= fill_wr_odd;
    end
  end

  // COLUMN COMMAND OF THIS CYCLE
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PV_TIMER_W-1:0] col_clocks_full = burst_clocks(out_col_mask);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CLOCKS_W-1:0] col_clocks = col_clocks_full[CLOCKS_W-1:0] - 1'b1;
  wire [PV_CODE_W-1:0] col_pre_code = out_col_write ? wr_table_q[{out_col_phase, col_clocks}] :
      rtp_table_q[out_col_phase];
  assign out_col_clocks = col_clocks;

  // RANK COMMAND OF THIS CYCLE
  wire pwr_prea = pwr_cmd_valid && (pwr_cmd_op == PV_OP_PREA);

  // CLASS CODES
  reg [PV_COL_CLASSES*PV_CODE_W-1:0] class_code_d;
  reg [PV_RANK_W+PV_BG_W:0] class_bits;
  reg class_same_rank;
  reg class_same_bg;
  integer class_idx;

  always @(*) begin
    for (class_idx = 0; class_idx < PV_COL_CLASSES; class_idx = class_idx + 1) begin
      class_bits = class_idx[PV_RANK_W+PV_BG_W:0];
      class_same_rank = (class_bits[PV_BG_W+:PV_RANK_W] == out_col_bank[PV_BANK_W-1-:PV_RANK_W]);
      class_same_bg = (class_bits[0+:PV_BG_W] == out_col_bank[PV_BA_W+:PV_BG_W]);
      class_code_d[class_idx*PV_CODE_W+:PV_CODE_W] = code_join(
        bst_col_ahead[class_idx*PV_CODE_W+:PV_CODE_W],
        col_effect[{class_same_rank, class_same_bg, class_bits[PV_RANK_W+PV_BG_W]}*PV_CODE_W+:
                     PV_CODE_W]
      );
    end
  end

  // CAPPED REQUESTS THAT FIT THEIR ROW
  // Taken from the entries held before this cycle's writes and each entry's status before the
  // bundle, with no term of the bundle and none of the read queue's late write pulse. An entry
  // written in this cycle has no status yet.
  reg [CANDS-1:0] capped_fit;
  reg [PV_MASK_W-1:0] fit_mask;
  integer fit_cand;

  always @(*) begin
    for (fit_cand = 0; fit_cand < CANDS; fit_cand = fit_cand + 1) begin
      fit_mask = kept_mask[fit_cand*PV_MASK_W+:PV_MASK_W];
      capped_fit[fit_cand] = cand_capped[fit_cand] && cand_held[fit_cand] &&
          (st_open_q[fit_cand] ?
          (st_row_open_q[fit_cand] &&
           ((fit_mask & ~st_open_mask_q[fit_cand*PV_MASK_W+:PV_MASK_W]) == {PV_MASK_W{1'b0}})) :
          (st_lat_valid_q[fit_cand] && st_lat_own_q[fit_cand] &&
           ((fit_mask & ~st_lat_mask_q[fit_cand*PV_MASK_W+:PV_MASK_W]) == {PV_MASK_W{1'b0}})));
    end
  end

  // BANK DECODE
  // One decode of each entry's bank, shared by the bank and rank summaries. A request in the
  // current mode that hits its open row or is to the latched row of its closed bank is folded
  // into the rank and bank group part, so each bank bit is one AND-OR over the entries. The two
  // cases cannot hold for one request at once, so one OR per bank serves both.
  reg [CANDS-1:0] wanted_q;
  reg [PV_RANKS*CANDS-1:0] rank_hot;  // bit r*CANDS+c: request c is to rank r
  reg [PV_RRD_GROUPS*CANDS-1:0] group_wanted;  // by {rank, bg}, the request is wanted
  reg [PV_RRD_GROUPS*CANDS-1:0] group_capped;  // by {rank, bg}, a capped request fits its row
  reg [PV_BANKS_PER_BG*CANDS-1:0] ba_hot;
  reg [PV_RANKS-1:0] rank_bits;
  reg [PV_BGS-1:0] group_bits;
  reg [PV_BANKS_PER_BG-1:0] ba_bits;
  reg [PV_BANK_W-1:0] hot_bank;
  integer hot_cand;
  integer hot_idx;

  always @(*) begin
    for (hot_cand = 0; hot_cand < CANDS; hot_cand = hot_cand + 1) begin
      hot_bank = bank_q[hot_cand*PV_BANK_W+:PV_BANK_W];
      rank_bits = {PV_RANKS{1'b0}};
      group_bits = {PV_BGS{1'b0}};
      ba_bits = {PV_BANKS_PER_BG{1'b0}};
      rank_bits[hot_bank[PV_BANK_W-1-:PV_RANK_W]] = 1'b1;
      group_bits[hot_bank[PV_BA_W+:PV_BG_W]] = 1'b1;
      ba_bits[hot_bank[0+:PV_BA_W]] = 1'b1;
      for (hot_idx = 0; hot_idx < PV_RANKS; hot_idx = hot_idx + 1) begin
        rank_hot[hot_idx*CANDS+hot_cand] = rank_bits[hot_idx];
      end
      for (hot_idx = 0; hot_idx < PV_RRD_GROUPS; hot_idx = hot_idx + 1) begin
        group_wanted[hot_idx*CANDS+hot_cand] = wanted_q[hot_cand] &&
            rank_bits[hot_idx/PV_BGS] && group_bits[hot_idx%PV_BGS];
        group_capped[hot_idx*CANDS+hot_cand] = capped_fit[hot_cand] &&
            rank_bits[hot_idx/PV_BGS] && group_bits[hot_idx%PV_BGS];
      end
      for (hot_idx = 0; hot_idx < PV_BANKS_PER_BG; hot_idx = hot_idx + 1) begin
        ba_hot[hot_idx*CANDS+hot_cand] = ba_bits[hot_idx];
      end
    end
  end

  // BANK SUMMARY
  reg [PV_BANKS-1:0] bank_wanted;
  integer agg_bank;

  always @(*) begin
    for (agg_bank = 0; agg_bank < PV_BANKS; agg_bank = agg_bank + 1) begin
      bank_wanted[agg_bank] = |(group_wanted[(agg_bank/PV_BANKS_PER_BG)*CANDS+:CANDS] &
                                ba_hot[(agg_bank%PV_BANKS_PER_BG)*CANDS+:CANDS]);
      rdy_bank_capped_fit[agg_bank] =
          |(group_capped[(agg_bank/PV_BANKS_PER_BG)*CANDS+:CANDS] &
            ba_hot[(agg_bank%PV_BANKS_PER_BG)*CANDS+:CANDS]);
    end
  end

  // PER BANK
  // The bank's codes for the bundle two cycles on, after the bundle of this cycle. A command
  // in the bundle in between excludes its bank from that pick, so nothing else is needed.
  reg [PV_BANKS*PV_CODE_W-1:0] bank_code_d;
  reg [PV_BANKS*PV_CODE_W-1:0] read_code_d;
  reg [PV_BANKS-1:0] bank_pre_ok_d;
  reg [PV_BANKS-1:0] bank_pre_late_d;
  reg [PV_BANKS-1:0] bank_guard_d;
  reg [PV_BANKS-1:0] bank_open_d;
  reg bank_open_now;
  reg bank_act_here;
  reg bank_pre_here;
  reg bank_prea_here;
  reg [PV_CODE_W-1:0] bank_col_code;
  reg [PV_CODE_W-1:0] bank_act_code;
  reg [PV_CODE_W-1:0] bank_pre_code;
  integer bank;

  always @(*) begin
    for (bank = 0; bank < PV_BANKS; bank = bank + 1) begin
      bank_act_here  = out_act_valid && (out_act_bank == bank[PV_BANK_W-1:0]);
      bank_pre_here  = out_pre_valid && (out_pre_bank == bank[PV_BANK_W-1:0]);
      bank_prea_here = pwr_prea && (pwr_cmd_rank == bank[PV_BANK_W-1-:PV_RANK_W]);
      bank_col_code  = bnk_col_ahead[bank*PV_CODE_W+:PV_CODE_W];
      bank_act_code  = bnk_act_ahead[bank*PV_CODE_W+:PV_CODE_W];
      bank_pre_code  = bnk_pre_ahead[bank*PV_CODE_W+:PV_CODE_W];
      bank_open_now  = bnk_open[bank];
      if (bank_prea_here && bank_open_now) begin
        bank_act_code = code_join(bank_act_code, rp_table_q[0]);
        bank_open_now = 1'b0;
      end
      if (bank_pre_here && bank_open_now) begin
        bank_act_code = code_join(bank_act_code, rp_table_q[out_pre_phase]);
      end
      if (bank_pre_here) begin
        bank_open_now = 1'b0;
      end
      if (bank_act_here) begin
        bank_open_now = 1'b1;
        bank_col_code = code_join(bank_col_code, rcd_table_q[out_act_phase]);
        bank_pre_code = code_join(bank_pre_code, ras_table_q[out_act_phase]);
      end
      if (out_col_valid && (out_col_bank == bank[PV_BANK_W-1:0])) begin
        bank_pre_code = code_join(bank_pre_code, col_pre_code);
      end
      bank_code_d[bank*PV_CODE_W+:PV_CODE_W] = bank_open_now ? bank_col_code : bank_act_code;
      bank_open_d[bank] = bank_open_now;

      // The read queue holds reads only, so its column code takes the read class here
      read_code_d[bank*PV_CODE_W+:PV_CODE_W] = bank_open_now ? code_join(
          bank_col_code, class_code_d[bank[PV_BA_W+:PV_RANK_W+PV_BG_W]*PV_CODE_W+:PV_CODE_W]) :
          bank_act_code;
      bank_pre_ok_d[bank] = bank_pre_code[PV_CODE_OK];
      bank_pre_late_d[bank] = (bank_pre_code[PV_PHASE_W-1:0] == {PV_PHASE_W{1'b1}});

      // A bank opened in this cycle counts as hit, because its ACT was issued for a request
      // that hits, and a PRE of this cycle latched its mask for a request that wants the row.
      bank_guard_d[bank] = bank_wanted[bank] || (bank_open_now ? bank_act_here : bank_pre_here);
    end
  end

  // WRITES HELD FOR A WAITING READ
  // Back-to-back writes reload the write-to-read turnaround of their rank before it runs
  // out, so an urgent read that hits could wait forever. Its rank takes no new write column
  // commands until the read has issued. An age-capped write passes the hold once a read has
  // been the rank's last column command, because a stream of urgent reads that hit in turn
  // would otherwise hold it forever, and letting it pass always starves the read instead.
  // Back-to-back reads reload the read-to-write turnaround in the same way, so while a capped
  // write hits, its bank allows the WR and a read was the rank's last column command, the rank
  // takes no new reads. The write-queue pick forms that flag per rank.
  reg [CANDS-1:0] urgent_q;
  reg [PV_RANKS-1:0] write_hold_q;
  reg [PV_RANKS-1:0] write_hold_d;
  reg [PV_RANKS-1:0] read_hold_q;
  reg [PV_RANKS-1:0] read_hold_d;
  reg [PV_RANKS-1:0] read_last_q;  // the rank's last column command was a read
  reg [PV_RANKS-1:0] read_last_d;
  integer rank;

  always @(*) begin
    for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
      write_hold_d[rank] = |(urgent_q & rank_hot[rank*CANDS+:CANDS]);
      read_hold_d[rank] = capped_write_ready[rank];
      read_last_d[rank] = read_last_q[rank];
      if (out_col_valid && (out_col_bank[PV_BANK_W-1-:PV_RANK_W] == rank[PV_RANK_W-1:0])) begin
        read_last_d[rank] = !out_col_write;
      end
    end
  end

  // WORD COUNTS
  // The counts are written as logic rather than as adders, so that synthesis cannot share one
  // adder between the two sources of an entry and put the late select back in front of it.
  // Eight words count as zero.
  function automatic [PV_COST_W-1:0] word_count;
    input [PV_MASK_W-1:0] words;
    integer bit_idx;
    integer sum_bit;
    reg carry;
    begin
      word_count = {PV_COST_W{1'b0}};
      for (bit_idx = 0; bit_idx < PV_MASK_W; bit_idx = bit_idx + 1) begin
        carry = words[bit_idx];
        for (sum_bit = 0; sum_bit < PV_COST_W; sum_bit = sum_bit + 1) begin
          word_count[sum_bit] = word_count[sum_bit] ^ carry;
          carry = carry && !word_count[sum_bit];
        end
      end
    end
  endfunction

  // ACT cost, eight sectors with no mask latched
  function automatic [PV_COST_W-1:0] act_cost;
    input latched;
    input [PV_MASK_W-1:0] latched_mask;
    reg [PV_MASK_W-1:0] cost_mask;
    reg [PV_COST_W-1:0] sectors;
    integer bit_idx;
    reg borrow;
    begin
      cost_mask = latched ? latched_mask : {PV_MASK_W{1'b1}};
      sectors = word_count(cost_mask);
      borrow = 1'b1;
      for (bit_idx = 0; bit_idx < PV_COST_W; bit_idx = bit_idx + 1) begin
        act_cost[bit_idx] = sectors[bit_idx] ^ borrow;
        borrow = borrow && !sectors[bit_idx];
      end
    end
  endfunction

  // Bus clocks of the moved words minus one, which is the word count less one, halved
  function automatic [CLOCKS_W-1:0] clock_code;
    input [PV_MASK_W-1:0] moved;
    reg [PV_COST_W-1:0] words;
    integer bit_idx;
    reg borrow;
    begin
      words = word_count(moved);
      borrow = !words[0];
      for (bit_idx = 1; bit_idx < PV_COST_W; bit_idx = bit_idx + 1) begin
        clock_code[bit_idx-1] = words[bit_idx] ^ borrow;
        borrow = borrow && !words[bit_idx];
      end
    end
  endfunction

  // ENTRIES WRITTEN IN THIS CYCLE
  // The write pulse of the read queue arrives late. The cost and the clocks of a written entry
  // are formed from its lookup port and selected after the count.
  wire [PORTS*PV_COST_W-1:0] port_cost;
  wire [CLOCKS_W-1:0] new_clocks = clock_code(
      new_mask | (new_pred & st_new_open_mask)
  );

  genvar gp;
  generate
    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_port
      assign port_cost[gp*PV_COST_W+:PV_COST_W] = act_cost(
          st_port_lat_valid[gp], st_port_lat_mask[gp*PV_MASK_W+:PV_MASK_W]
      );
    end
  endgenerate

  // PER REQUEST
  reg [CANDS-1:0] col_d;
  reg [CANDS-1:0] act_d;
  reg [CANDS-1:0] pre_d;
  reg [CANDS-1:0] pre_closed_d;
  reg [CANDS-1:0] pre_free_d;
  reg [CANDS-1:0] pre_pred_d;
  reg [CANDS*PV_COST_W-1:0] cost_d;
  reg [CANDS*CLOCKS_W-1:0] clocks_d;
  reg [CANDS-1:0] wanted_d;
  reg [CANDS-1:0] urgent_d;

  reg [PV_MASK_W-1:0] mask;
  reg [PV_MASK_W-1:0] pred;
  reg [PV_MASK_W-1:0] open_mask;
  reg [PV_MASK_W-1:0] lat_mask;
  reg [PV_COST_W-1:0] kept_cost;
  reg [CLOCKS_W-1:0] kept_clocks;
  reg [PV_RANK_W-1:0] cand_rank;
  reg ready;
  reg hit;
  reg row_conflict;
  reg sector_miss;
  reg fits_latched;
  reg pred_fits;
  reg own_col;
  integer cand;

  always @(*) begin
    for (cand = 0; cand < CANDS; cand = cand + 1) begin
      mask = cand_mask[cand*PV_MASK_W+:PV_MASK_W];
      pred = cand_pred[cand*PV_MASK_W+:PV_MASK_W];
      open_mask = st_open_mask[cand*PV_MASK_W+:PV_MASK_W];
      lat_mask = st_lat_mask[cand*PV_MASK_W+:PV_MASK_W];
      cand_rank = cand_bank[cand*PV_BANK_W+PV_BANK_W-1-:PV_RANK_W];
      own_col = out_col_valid && (out_col_index == cand[CAND_W-1:0]);
      ready = cand_elig[cand] && !own_col;

      // Sector classification on the demand words
      hit = st_row_open[cand] && ((mask & ~open_mask) == {PV_MASK_W{1'b0}});
      row_conflict = st_open[cand] && !st_row_open[cand];
      sector_miss = st_row_open[cand] && !hit;
      // A latch covers only requests of the row it was set for. Another row takes a PRE that
      // replaces it, because the ACT would open the sectors chosen for the latched row.
      fits_latched = !st_lat_valid[cand] ||
          (st_lat_own[cand] && ((mask & ~lat_mask) == {PV_MASK_W{1'b0}}));
      pred_fits = !st_lat_valid[cand] ||
          (st_lat_own[cand] && ((pred & ~lat_mask) == {PV_MASK_W{1'b0}}));

      col_d[cand] = ready && hit &&
          !(cand_write[cand] && write_hold_q[cand_rank] &&
            !(cand_capped[cand] && read_last_q[cand_rank])) &&
          !(!cand_write[cand] && read_hold_q[cand_rank] && read_last_q[cand_rank]);
      act_d[cand] = ready && !st_open[cand] && fits_latched;

      // A PRE to a closed bank widens the latch. A request of another row may replace the
      // latch only when no request in the current mode wants the latched row, or at the age
      // cap, so two rows never trade PREs. The pick applies that guard per bank. A capped
      // request leaves alone a latch set for another capped request, and the row opened from
      // it until a column command has gone to the bank, because two capped rows would
      // otherwise trade PREs without an ACT or a column command in between. A bank latched or
      // opened by this cycle's bundle is left alone for one cycle, until a capped request that
      // fits the new row has marked it.
      pre_d[cand] = ready && (st_open[cand] ? (sector_miss || row_conflict) :
                              (!pred_fits || !fits_latched));
      pre_closed_d[cand] = !st_open[cand];
      pre_free_d[cand] = (cand_capped[cand] && !st_lat_capped[cand] && !st_lat_new[cand]) ||
          (st_open[cand] ? st_row_open[cand] : st_lat_own[cand]);
      pre_pred_d[cand] = fits_latched;

      wanted_d[cand] = cand_elig[cand] &&
          (hit || (!st_open[cand] && st_lat_valid[cand] && st_lat_own[cand]));
      urgent_d[cand] = ready && cand_urgent[cand] && hit;

      // ACT cost and the bus clocks of the words the column command will move
      kept_cost = act_cost(
          st_kept_lat_valid[cand], st_kept_lat_mask[cand*PV_MASK_W+:PV_MASK_W]
      );
      cost_d[cand*PV_COST_W+:PV_COST_W] = cand_alloc[cand] ?
          port_cost[((cand<RQ_DEPTH)?0 : 1)*PV_COST_W+:PV_COST_W] : kept_cost;
      kept_clocks = clock_code(kept_mask[cand*PV_MASK_W+:PV_MASK_W] | (
          kept_pred[cand*PV_MASK_W+:PV_MASK_W] & st_kept_open_mask[cand*PV_MASK_W+:PV_MASK_W]));
      clocks_d[cand*CLOCKS_W+:CLOCKS_W] = (cand >= RQ_DEPTH) ?
          clock_code(mask | (pred & open_mask)) : cand_alloc[cand] ? new_clocks : kept_clocks;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdy_col           <= {CANDS{1'b0}};
      rdy_act           <= {CANDS{1'b0}};
      rdy_pre           <= {CANDS{1'b0}};
      rdy_pre_closed    <= {CANDS{1'b0}};
      rdy_pre_free      <= {CANDS{1'b0}};
      rdy_pre_pred      <= {CANDS{1'b0}};
      rdy_cost          <= {(CANDS * PV_COST_W) {1'b0}};
      rdy_clocks        <= {(CANDS * CLOCKS_W) {1'b0}};
      rdy_mask          <= {(CANDS * PV_MASK_W) {1'b0}};
      rdy_bank_code     <= {(PV_BANKS * PV_CODE_W) {1'b0}};
      rdy_bank_pre_ok   <= {PV_BANKS{1'b0}};
      rdy_bank_pre_late <= {PV_BANKS{1'b0}};
      rdy_bank_guard    <= {PV_BANKS{1'b0}};
      rdy_bank_open     <= {PV_BANKS{1'b0}};
      rdy_class_code    <= {(PV_COL_CLASSES * PV_CODE_W) {1'b0}};
      rdy_read_code     <= {(PV_BANKS * PV_CODE_W) {1'b0}};
      wanted_q          <= {CANDS{1'b0}};
      urgent_q          <= {CANDS{1'b0}};
      write_hold_q      <= {PV_RANKS{1'b0}};
      read_hold_q       <= {PV_RANKS{1'b0}};
      read_last_q       <= {PV_RANKS{1'b0}};
    end else begin
      rdy_col           <= col_d;
      rdy_act           <= act_d;
      rdy_pre           <= pre_d;
      rdy_pre_closed    <= pre_closed_d;
      rdy_pre_free      <= pre_free_d;
      rdy_pre_pred      <= pre_pred_d;
      rdy_cost          <= cost_d;
      rdy_clocks        <= clocks_d;
      rdy_mask          <= cand_mask;
      rdy_bank_code     <= bank_code_d;
      rdy_bank_pre_ok   <= bank_pre_ok_d;
      rdy_bank_pre_late <= bank_pre_late_d;
      rdy_bank_guard    <= bank_guard_d;
      rdy_bank_open     <= bank_open_d;
      rdy_class_code    <= class_code_d;
      rdy_read_code     <= read_code_d;
      wanted_q          <= wanted_d;
      urgent_q          <= urgent_d;
      write_hold_q      <= write_hold_d;
      read_hold_q       <= read_hold_d;
      read_last_q       <= read_last_d;
    end
  end

endmodule
