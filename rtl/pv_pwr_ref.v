// Refresh, power-down and self-refresh sequencer with per-rank refresh credit
module pv_pwr_ref (
    clk,
    rst_n,
    reg_cfg,
    reg_upd_stop,
    pwr_init_done,
    pwr_init_rank_last,
    pwr_sr_want,
    bnk_rank_closed,
    bnk_rank_prea_ok,
    bst_rank_quiet,
    que_rank_pend,
    pwr_ref_cmd_valid,
    pwr_ref_cmd_rank,
    pwr_ref_cmd_addr,
    pwr_ref_cmd_next,
    pwr_rank_block,
    pwr_block_next,
    pwr_cke_off,
    pwr_pd_rank,
    pwr_sr_active,
    pwr_sr_ack
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"

  input wire clk;
  input wire rst_n;
  // Each unit reads only its own fields of the configuration bus.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_CFG_W-1:0] reg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire reg_upd_stop;
  input wire pwr_init_done;
  input wire [PV_RANKS-1:0] pwr_init_rank_last;  // the rank's init ZQC is issued this cycle
  input wire pwr_sr_want;  // synchronized request of the SoC
  input wire [PV_RANKS-1:0] bnk_rank_closed;
  input wire [PV_RANKS-1:0] bnk_rank_prea_ok;
  input wire [PV_RANKS-1:0] bst_rank_quiet;
  input wire [PV_RANKS-1:0] que_rank_pend;
  output reg pwr_ref_cmd_valid;
  output reg [PV_RANK_W-1:0] pwr_ref_cmd_rank;
  output reg [PV_DFI_ADDR_W-1:0] pwr_ref_cmd_addr;
  output reg pwr_ref_cmd_next;  // pwr_ref_cmd_valid of the next cycle
  output reg [PV_RANKS-1:0] pwr_rank_block;
  output reg [PV_RANKS-1:0] pwr_block_next;  // pwr_rank_block of the next cycle
  output reg [PV_RANKS-1:0] pwr_cke_off;  // rank is in self-refresh or power-down
  output wire [PV_RANKS-1:0] pwr_pd_rank;
  output reg pwr_sr_active;
  output reg pwr_sr_ack;

  localparam TIMER_W = 13;
  localparam SINCE_W = 20;  // nCK since the last REF or SRX, up to 8 x 65535
  localparam DEBT_W = 6;  // signed, owed refreshes
  localparam signed [DEBT_W-1:0] DEBT_POSTPONE = PV_REF_POSTPONE;
  localparam signed [DEBT_W-1:0] DEBT_PULLIN = -PV_REF_PULLIN;
  localparam signed [DEBT_W-1:0] DEBT_LIMIT = (1 << (DEBT_W - 1)) - 1;
  localparam [PV_T16_W-1:0] REF_IDLE_CYCLES = PV_REF_IDLE_CYCLES;
  localparam [1:0] SETTLE_CYCLES = PV_CLAIM_CYCLES;
  localparam [1:0] CLAIM_WAIT = PV_CLAIM_CYCLES - 1;  // settle of a new sequence
  localparam [TIMER_W-1:0] XS_LEAD = 13'd8;  // nCK from loading the exit wait to the SRX on the DFI

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_SETTLE = 4'd1;
  localparam [STATE_W-1:0] ST_CLOSE = 4'd2;
  localparam [STATE_W-1:0] ST_PRE_WAIT = 4'd3;
  localparam [STATE_W-1:0] ST_REF = 4'd4;
  localparam [STATE_W-1:0] ST_SRE = 4'd5;
  localparam [STATE_W-1:0] ST_SR_HOLD = 4'd6;
  localparam [STATE_W-1:0] ST_SRX = 4'd7;
  localparam [STATE_W-1:0] ST_SR_XS = 4'd8;
  localparam [STATE_W-1:0] ST_PDE = 4'd9;
  localparam [STATE_W-1:0] ST_PDX = 4'd10;

  localparam SEQ_W = 2;
  localparam [SEQ_W-1:0] SEQ_REF = 2'd0;
  localparam [SEQ_W-1:0] SEQ_SRE = 2'd1;
  localparam [SEQ_W-1:0] SEQ_PDE = 2'd2;
  localparam [SEQ_W-1:0] SEQ_PDX = 2'd3;

  integer rank;

  // TIMING FIELDS
  wire [PV_T16_W-1:0] t_refi = reg_cfg[PV_CFG_TREFI+:PV_T16_W];
  wire [TIMER_W-1:0] t_rfc = {1'b0, reg_cfg[PV_CFG_TRFC+:PV_T12_W]};
  wire [TIMER_W-1:0] t_xs = {1'b0, reg_cfg[PV_CFG_TXS+:PV_T12_W]};
  wire [TIMER_W-1:0] t_xp = {5'd0, reg_cfg[PV_CFG_TXP+:PV_T_W]};
  wire [TIMER_W-1:0] t_cke = {5'd0, reg_cfg[PV_CFG_TCKE+:PV_T_W]};
  wire [PV_T16_W-1:0] pd_idle = reg_cfg[PV_CFG_PD_IDLE+:PV_T16_W];
  wire pd_on = reg_cfg[PV_CFG_PD_EN] && pwr_init_done;
  wire [SINCE_W-1:0] t_force = {1'b0, t_refi, 3'b000};
  wire ref_on = reg_cfg[PV_CFG_REF_EN] && pwr_init_done;

  // RANK STATE
  reg [STATE_W-1:0] state_q;
  reg [PV_RANK_W-1:0] rank_q;
  reg [SEQ_W-1:0] seq_kind_q;  // command that ends the sequence
  reg [1:0] settle_q;
  reg sr_entry_q;  // self-refresh requested and not yet left
  reg [PV_RANKS-1:0] in_sr_q;
  reg [PV_RANKS-1:0] in_pd_q;
  reg [PV_T16_W-1:0] idle_q[0:PV_RANKS-1];
  reg [PV_RANKS-1:0] rank_pd_wanted;
  reg [PV_RANKS-1:0] rank_wake;
  reg signed [DEBT_W-1:0] debt_q[0:PV_RANKS-1];
  reg [SINCE_W-1:0] since_q[0:PV_RANKS-1];
  reg [TIMER_W-1:0] timer_q[0:PV_RANKS-1];
  reg [TIMER_W-1:0] xs_wait_q;  // tXS left, counted from the last SRX on the DFI
  reg [PV_RANKS-1:0] seq_block_q;
  reg [PV_RANKS-1:0] gap_due;  // 8 x tREFI since the last REF, SRX or ZQC, or a ninth REF owed
  reg [PV_RANKS-1:0] gap_due_q;
  reg [PV_RANKS-1:0] gap_block_q;
  reg [1:0] gap_age_q[0:PV_RANKS-1];
  reg [PV_RANKS-1:0] gap_ready;
  reg [PV_RANKS-1:0] early_prea_q;
  reg [PV_RANKS-1:0] rank_forced;
  reg [PV_RANKS-1:0] rank_idle;
  reg [PV_RANKS-1:0] rank_wanted;
  reg [PV_RANKS-1:0] rank_owed;
  reg [PV_RANKS-1:0] rank_timer_busy;
  reg [PV_T16_W-1:0] ref_idle_min;
  reg [TIMER_W-1:0] timer_next[0:PV_RANKS-1];
  reg [PV_RANKS-1:0] timer_busy_next;

  // REFRESH INTERVAL TICKS
  // The device starts a rank's refresh credit and gap at the rank's init ZQC, so every rank
  // counts its own tREFI from there rather than from the end of init. The count restarts
  // after self-refresh.
  reg [PV_RANKS-1:0] rank_started_q;
  reg [PV_T16_W-1:0] refi_acc_q[0:PV_RANKS-1];
  reg [PV_T16_W:0] refi_acc_next[0:PV_RANKS-1];
  reg [PV_RANKS-1:0] count_on;
  reg [PV_RANKS-1:0] refi_tick;

  always @(*) begin
    for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
      count_on[rank] = reg_cfg[PV_CFG_REF_EN] && rank_started_q[rank] && !in_sr_q[rank];
      refi_acc_next[rank] = {1'b0, refi_acc_q[rank]} + 17'd4;
      refi_tick[rank] = count_on[rank] && (refi_acc_next[rank] >= {1'b0, t_refi});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_started_q <= {PV_RANKS{1'b0}};
      for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
        refi_acc_q[rank] <= {PV_T16_W{1'b0}};
      end
    end else begin
      rank_started_q <= rank_started_q | pwr_init_rank_last;
      for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
        if (!count_on[rank]) begin
          refi_acc_q[rank] <= {PV_T16_W{1'b0}};
        end else if (refi_tick[rank]) begin
          refi_acc_q[rank] <= refi_acc_next[rank][PV_T16_W-1:0] - t_refi;
        end else begin
          refi_acc_q[rank] <= refi_acc_next[rank][PV_T16_W-1:0];
        end
      end
    end
  end

  // A rank counts as idle for refresh only after a run of idle cycles, because under row hits
  // its queue empties for a cycle between a column command and the next insertion. The run is
  // never longer than the power-down wait, so pull-ins still go ahead of PDE.
  always @(*) begin
    ref_idle_min = REF_IDLE_CYCLES;
    if (pd_on && (pd_idle < REF_IDLE_CYCLES)) begin
      ref_idle_min = pd_idle;
    end
    for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
      rank_timer_busy[rank] = (timer_q[rank] != {TIMER_W{1'b0}});
      gap_due[rank] = ref_on && ((since_q[rank] >= t_force) || (debt_q[rank] > DEBT_POSTPONE));
      rank_idle[rank] = !que_rank_pend[rank] && (idle_q[rank] >= ref_idle_min);
      rank_forced[rank] = !rank_timer_busy[rank] && !in_sr_q[rank] && !in_pd_q[rank] &&
          gap_due_q[rank];
      gap_ready[rank] = gap_block_q[rank] && (gap_age_q[rank] == SETTLE_CYCLES);
      rank_wanted[rank] = ref_on && !rank_timer_busy[rank] && !sr_entry_q && !in_pd_q[rank] &&
          rank_idle[rank] && (debt_q[rank] > DEBT_PULLIN);
      rank_owed[rank] = !rank_timer_busy[rank] && !in_sr_q[rank] && !in_pd_q[rank] &&
          (debt_q[rank] > 0);
      rank_pd_wanted[rank] = pd_on && !rank_timer_busy[rank] && !sr_entry_q && !in_pd_q[rank] &&
          !que_rank_pend[rank] && bst_rank_quiet[rank] && (idle_q[rank] >= pd_idle);
      // Power-down is left for traffic, for a refresh that falls due and for self-refresh.
      rank_wake[rank] = in_pd_q[rank] && !rank_timer_busy[rank] && (que_rank_pend[rank] ||
          sr_entry_q || (ref_on && (debt_q[rank] > 0)) || gap_due_q[rank]);
    end
  end

  assign pwr_pd_rank = in_pd_q;

  // A rank past the gap limit is kept free of new traffic until its REF, so its
  // PREA is not held back by rows opened while it waits for the sequencer.
  // The 20-bit compare is registered first, which forces the REF a cycle later.
  wire [PV_RANKS-1:0] gap_block_next = gap_due_q & ~in_sr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_due_q   <= {PV_RANKS{1'b0}};
      gap_block_q <= {PV_RANKS{1'b0}};
      for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
        gap_age_q[rank] <= 2'd0;
      end
    end else begin
      gap_due_q   <= gap_due;
      gap_block_q <= gap_block_next;
      for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
        if (!gap_block_q[rank]) begin
          gap_age_q[rank] <= 2'd0;
        end else if (gap_age_q[rank] != SETTLE_CYCLES) begin
          gap_age_q[rank] <= gap_age_q[rank] + 2'd1;
        end
      end
    end
  end

  // RANK PICK
  // Waking a rank from power-down goes first, then ranks past the gap limit.
  // Otherwise idle ranks take owed refreshes, pull in and then power down, or
  // during self-refresh entry owed refreshes are paid and then each remaining
  // rank enters, lowest rank first.
  // Forced refreshes rotate from the rank after the last one refreshed. With a
  // short tREFI under traffic every rank can reach the gap limit at once, and a
  // fixed order then starves the highest rank.
  // A forced rank is taken only once its gap claim has aged and the early PREA
  // has closed it, and until then the sequencer starts nothing else. A rank
  // taken inside its tRAS or tRP would hold the sequencer while other forced
  // ranks are already closed, and with several ranks forced at the lowest
  // tREFI their REFs then fall more than a tREFI behind. Early PREAs are off
  // during self-refresh entry, so there the sequencer still precharges.
  reg     [PV_RANK_W-1:0] ref_next_q;  // first in line for a forced refresh
  reg     [PV_RANK_W-1:0] turn_rank;
  reg                     pick_valid;
  reg                     pick_ready;  // forced pick whose gap claim is already old enough
  reg     [    SEQ_W-1:0] pick_kind;
  reg     [PV_RANK_W-1:0] pick_rank;
  reg     [ PV_RANKS-1:0] forced_go;
  integer                 turn;

  always @(*) begin
    for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
      forced_go[rank] = gap_ready[rank] && (bnk_rank_closed[rank] ||
          (sr_entry_q && bnk_rank_prea_ok[rank] && !early_prea_q[rank]));
    end
  end

  always @(*) begin
    pick_valid = 1'b0;
    pick_ready = 1'b0;
    pick_kind  = SEQ_REF;
    pick_rank  = {PV_RANK_W{1'b0}};
    turn_rank  = ref_next_q;
    for (rank = PV_RANKS - 1; rank >= 0; rank = rank - 1) begin
      if (rank_pd_wanted[rank]) begin
        pick_valid = 1'b1;
        pick_kind  = SEQ_PDE;
        pick_rank  = rank[PV_RANK_W-1:0];
      end
    end
    for (rank = PV_RANKS - 1; rank >= 0; rank = rank - 1) begin
      if (sr_entry_q && !in_sr_q[rank] && !in_pd_q[rank] && !rank_timer_busy[rank]) begin
        pick_valid = 1'b1;
        pick_kind  = SEQ_SRE;
        pick_rank  = rank[PV_RANK_W-1:0];
      end
    end
    for (rank = PV_RANKS - 1; rank >= 0; rank = rank - 1) begin
      if (sr_entry_q ? rank_owed[rank] : rank_wanted[rank]) begin
        pick_valid = 1'b1;
        pick_kind  = SEQ_REF;
        pick_rank  = rank[PV_RANK_W-1:0];
      end
    end
    if (|rank_forced) begin
      pick_valid = 1'b0;
    end
    for (turn = PV_RANKS - 1; turn >= 0; turn = turn - 1) begin
      turn_rank = ref_next_q + turn[PV_RANK_W-1:0];
      if (rank_forced[turn_rank] && forced_go[turn_rank]) begin
        pick_valid = 1'b1;
        pick_ready = 1'b1;
        pick_kind  = SEQ_REF;
        pick_rank  = turn_rank;
      end
    end
    for (rank = PV_RANKS - 1; rank >= 0; rank = rank - 1) begin
      if (rank_wake[rank]) begin
        pick_valid = 1'b1;
        pick_ready = 1'b0;
        pick_kind  = SEQ_PDX;
        pick_rank  = rank[PV_RANK_W-1:0];
      end
    end
  end

  // COMMAND ISSUE
  // A command is decided a cycle before pwr_ref_cmd_next and reaches the bundle two cycles after
  // its decision. Sequencer state, timers and credit all move at the decision, so the spacing of
  // pv_pwr's own commands is kept.
  reg [PV_RANK_W-1:0] next_rank_q;  // command of pwr_ref_cmd_next
  reg [PV_OP_W-1:0] next_op_q;
  reg [PV_RANKS-1:0] next_claim_q;  // its rank, one-hot
  reg [PV_RANKS-1:0] bus_prea_q;  // rank of a PREA on the bundle this cycle

  // pv_bnk shows a PREA from the cycle after its bundle, so a rank reads closed only once its
  // PREAs of the last two decisions have reached the bank summary.
  wire [ PV_RANKS-1:0] prea_pend = bus_prea_q |
      (next_claim_q & {PV_RANKS{pwr_ref_cmd_next && (next_op_q == PV_OP_PREA)}});

  wire issue_ok = !reg_upd_stop;
  wire cur_closed = bnk_rank_closed[rank_q] && !prea_pend[rank_q];
  wire cur_prea_ok = bnk_rank_prea_ok[rank_q];
  wire cur_quiet = bst_rank_quiet[rank_q];
  wire last_rank = (rank_q == {PV_RANK_W{1'b1}});

  // A PDE sequence gives its rank back at any step before the PDE is decided, once a request
  // is queued or a burst is pending. Commands that pv_sch picked before the claim still issue,
  // and their bursts end the sequence as well.
  wire pd_break = (seq_kind_q == SEQ_PDE) && (que_rank_pend[rank_q] || !cur_quiet);

  reg issue;
  reg drop;
  reg [PV_OP_W-1:0] issue_op;
  reg [STATE_W-1:0] state_next;
  reg [PV_RANK_W-1:0] rank_next;

  always @(*) begin
    issue      = 1'b0;
    drop       = 1'b0;
    issue_op   = PV_OP_NOP;
    state_next = state_q;
    rank_next  = rank_q;

    case (state_q)
      ST_IDLE: begin
        if (sr_entry_q && !pwr_sr_want) begin
          state_next = ST_SRX;
          rank_next  = {PV_RANK_W{1'b0}};
        end else if (sr_entry_q && (in_sr_q == {PV_RANKS{1'b1}}) && !pwr_ref_cmd_next) begin
          state_next = ST_SR_HOLD;
        end else if (pick_valid) begin
          state_next = (pick_kind == SEQ_PDX) ? ST_PDX : pick_ready ? ST_CLOSE : ST_SETTLE;
          rank_next  = pick_rank;
        end
      end

      // Commands that pv_sch picked before the claim still issue. The claim rises in the second
      // cycle here and is held for the rest of the wait, one cycle in ST_CLOSE and one in each
      // command register, which is PV_CLAIM_CYCLES plus one.
      ST_SETTLE: begin
        if (pd_break) begin
          drop       = 1'b1;
          state_next = ST_IDLE;
        end else if (settle_q == 2'd0) begin
          state_next = ST_CLOSE;
        end
      end

      ST_CLOSE: begin
        if (pd_break) begin
          drop       = 1'b1;
          state_next = ST_IDLE;
        end else if (cur_closed && (seq_kind_q == SEQ_REF) && issue_ok) begin
          issue      = 1'b1;
          issue_op   = PV_OP_REF;
          state_next = ST_IDLE;
        end else if (cur_closed) begin
          state_next = (seq_kind_q == SEQ_SRE) ? ST_SRE : (seq_kind_q == SEQ_PDE) ? ST_PDE : ST_REF;
        end else if (cur_prea_ok && issue_ok && !early_prea_q[rank_q]) begin
          issue      = 1'b1;
          issue_op   = PV_OP_PREA;
          state_next = ST_PRE_WAIT;
        end
      end

      ST_PRE_WAIT: begin
        if (pd_break) begin
          drop       = 1'b1;
          state_next = ST_IDLE;
        end else if ((settle_q == 2'd0) && cur_closed) begin
          state_next = ST_CLOSE;
        end
      end

      ST_REF: begin
        if (cur_closed && issue_ok) begin
          issue      = 1'b1;
          issue_op   = PV_OP_REF;
          state_next = ST_IDLE;
        end
      end

      ST_SRE: begin
        if (cur_closed && cur_quiet && issue_ok) begin
          issue      = 1'b1;
          issue_op   = PV_OP_SRE;
          state_next = ST_IDLE;
        end
      end

      ST_PDE: begin
        if (pd_break) begin
          drop       = 1'b1;
          state_next = ST_IDLE;
        end else if (cur_closed && issue_ok) begin
          issue      = 1'b1;
          issue_op   = PV_OP_PDE;
          state_next = ST_IDLE;
        end
      end

      ST_PDX: begin
        if (issue_ok) begin
          issue      = 1'b1;
          issue_op   = PV_OP_PDX;
          state_next = ST_IDLE;
        end
      end

      ST_SR_HOLD: begin
        if (!pwr_sr_want) begin
          state_next = ST_SRX;
          rank_next  = {PV_RANK_W{1'b0}};
        end
      end

      // Ranks that never entered are skipped, which covers a request dropped during entry. The
      // SRX of a rank that did waits for its tCKE, because the request can fall as soon as the
      // acknowledge rises, a few cycles after the last SRE.
      ST_SRX: begin
        if (!in_sr_q[rank_q] || (issue_ok && !rank_timer_busy[rank_q])) begin
          issue      = in_sr_q[rank_q];
          issue_op   = PV_OP_SRX;
          rank_next  = rank_q + 1'b1;
          state_next = last_rank ? ST_SR_XS : ST_SRX;
        end
      end

      ST_SR_XS: begin
        if ((rank_timer_busy == {PV_RANKS{1'b0}}) && (xs_wait_q <= 13'd4)) begin
          state_next = ST_IDLE;
        end
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase
  end

  // EARLY PREA
  // Ranks past the gap limit are claimed together, so a cycle in which the sequencer issues
  // nothing sends PREA to another of them. Several ranks can fall due within one tREFI, and
  // their tRP then runs while the sequencer refreshes the first.
  reg                 early_valid;
  reg [PV_RANK_W-1:0] early_rank;

  always @(*) begin
    early_valid = 1'b0;
    early_rank  = {PV_RANK_W{1'b0}};
    for (rank = PV_RANKS - 1; rank >= 0; rank = rank - 1) begin
      if (gap_ready[rank] && !early_prea_q[rank] && !bnk_rank_closed[rank] &&
          bnk_rank_prea_ok[rank] && !rank_timer_busy[rank] && !in_pd_q[rank] && !in_sr_q[rank] &&
          !((state_q != ST_IDLE) && (rank_q == rank[PV_RANK_W-1:0]))) begin
        early_valid = 1'b1;
        early_rank  = rank[PV_RANK_W-1:0];
      end
    end
  end

  wire early_issue = early_valid && !issue && issue_ok && !sr_entry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_prea_q <= {PV_RANKS{1'b0}};
    end else begin
      for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
        if (!gap_block_q[rank]) begin
          early_prea_q[rank] <= 1'b0;
        end else if (early_issue && (early_rank == rank[PV_RANK_W-1:0])) begin
          early_prea_q[rank] <= 1'b1;
        end
      end
    end
  end

  // SEQUENCER STATE
  wire entering_settle = ((state_q == ST_IDLE) && (state_next == ST_SETTLE)) ||
      (state_next == ST_PRE_WAIT);
  wire seq_start = (state_q == ST_IDLE) && ((state_next == ST_SETTLE) || (state_next == ST_CLOSE));
  wire seq_end = drop || (issue && ((issue_op == PV_OP_REF) || (issue_op == PV_OP_SRE) ||
                                     (issue_op == PV_OP_PDE)));
  wire [PV_RANKS-1:0] rank_q_onehot = {{(PV_RANKS - 1) {1'b0}}, 1'b1} << rank_q;
  wire [PV_RANKS-1:0] pick_onehot = {{(PV_RANKS - 1) {1'b0}}, 1'b1} << pick_rank;
  wire [PV_RANKS-1:0] early_onehot = {{(PV_RANKS - 1) {1'b0}}, 1'b1} << early_rank;
  wire [PV_RANKS-1:0] claim_start = seq_start ? pick_onehot : {PV_RANKS{1'b0}};
  wire [PV_RANKS-1:0] claim_next = issue ? rank_q_onehot :
      early_issue ? early_onehot : {PV_RANKS{1'b0}};
  reg [PV_RANKS-1:0] seq_claim_q;  // rank whose sequence started in the cycle before
  reg [PV_RANKS-1:0] seq_block_next;
  reg [PV_RANKS-1:0] in_sr_next;
  reg [PV_RANKS-1:0] in_pd_next;
  reg sr_entry_next;

  // A sequence claims its rank from the cycle after its start. A sequence that ends in its first
  // cycle, a forced REF to a closed rank, is already claimed by its gap. A refreshed rank stays
  // blocked by its own tRFC timer after the REF.
  always @(*) begin
    seq_block_next = seq_block_q | seq_claim_q;
    if (seq_end) begin
      seq_block_next = {PV_RANKS{1'b0}};
    end

    in_sr_next = in_sr_q;
    in_pd_next = in_pd_q;
    if (issue && (issue_op == PV_OP_SRE)) begin
      in_sr_next = in_sr_q | rank_q_onehot;
    end
    if (issue && (issue_op == PV_OP_SRX)) begin
      in_sr_next = in_sr_q & ~rank_q_onehot;
    end
    if (issue && (issue_op == PV_OP_PDE)) begin
      in_pd_next = in_pd_q | rank_q_onehot;
    end
    if (issue && (issue_op == PV_OP_PDX)) begin
      in_pd_next = in_pd_q & ~rank_q_onehot;
    end

    sr_entry_next = sr_entry_q;
    if ((state_q == ST_IDLE) && !sr_entry_q && pwr_sr_want && pwr_init_done) begin
      sr_entry_next = 1'b1;
    end else if ((state_q == ST_SR_XS) && (state_next == ST_IDLE)) begin
      sr_entry_next = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= ST_IDLE;
      rank_q            <= {PV_RANK_W{1'b0}};
      seq_kind_q        <= SEQ_REF;
      settle_q          <= 2'd0;
      sr_entry_q        <= 1'b0;
      in_sr_q           <= {PV_RANKS{1'b0}};
      in_pd_q           <= {PV_RANKS{1'b0}};
      seq_block_q       <= {PV_RANKS{1'b0}};
      ref_next_q        <= {PV_RANK_W{1'b0}};
      seq_claim_q       <= {PV_RANKS{1'b0}};
      pwr_ref_cmd_next  <= 1'b0;
      next_rank_q       <= {PV_RANK_W{1'b0}};
      next_op_q         <= PV_OP_NOP;
      next_claim_q      <= {PV_RANKS{1'b0}};
      bus_prea_q        <= {PV_RANKS{1'b0}};
      pwr_ref_cmd_valid <= 1'b0;
      pwr_ref_cmd_rank  <= {PV_RANK_W{1'b0}};
      pwr_ref_cmd_addr  <= {PV_DFI_ADDR_W{1'b0}};
      pwr_cke_off       <= {PV_RANKS{1'b0}};
      pwr_sr_active     <= 1'b0;
      pwr_sr_ack        <= 1'b0;
    end else begin
      state_q          <= state_next;
      rank_q           <= rank_next;
      seq_claim_q      <= claim_start;

      // Command registers
      pwr_ref_cmd_next <= issue || early_issue;
      next_claim_q     <= claim_next;
      if (issue) begin
        next_rank_q <= rank_q;
        next_op_q   <= issue_op;
      end else if (early_issue) begin
        next_rank_q <= early_rank;
        next_op_q   <= PV_OP_PREA;
      end
      bus_prea_q        <= next_claim_q & {PV_RANKS{pwr_ref_cmd_next && (next_op_q == PV_OP_PREA)}};
      pwr_ref_cmd_valid <= pwr_ref_cmd_next;
      if (pwr_ref_cmd_next) begin
        pwr_ref_cmd_rank <= next_rank_q;
        pwr_ref_cmd_addr <= {{(PV_DFI_ADDR_W - PV_OP_W) {1'b0}}, next_op_q};
      end
      if (issue && (issue_op == PV_OP_REF)) begin
        ref_next_q <= rank_q + 1'b1;
      end

      if (entering_settle && (state_q == ST_IDLE)) begin
        settle_q <= CLAIM_WAIT;
      end else if (entering_settle && (state_q != ST_PRE_WAIT)) begin
        settle_q <= SETTLE_CYCLES;
      end else if (settle_q != 2'd0) begin
        settle_q <= settle_q - 2'd1;
      end

      seq_block_q <= seq_block_next;
      sr_entry_q  <= sr_entry_next;
      in_sr_q     <= in_sr_next;
      in_pd_q     <= in_pd_next;
      if (seq_start) begin
        seq_kind_q <= pick_kind;
      end

      // CKE falls the cycle after SRE or PDE and rises with SRX or PDX.
      if (pwr_ref_cmd_valid && ((pwr_ref_cmd_addr[PV_OP_W-1:0] == PV_OP_SRE) ||
                                (pwr_ref_cmd_addr[PV_OP_W-1:0] == PV_OP_PDE))) begin
        pwr_cke_off[pwr_ref_cmd_rank] <= 1'b1;
      end
      if (pwr_ref_cmd_next && ((next_op_q == PV_OP_SRX) || (next_op_q == PV_OP_PDX))) begin
        pwr_cke_off[next_rank_q] <= 1'b0;
      end

      pwr_sr_active <= (state_next == ST_SR_HOLD);
      if (state_next == ST_SR_HOLD) begin
        pwr_sr_ack <= 1'b1;
      end else if (state_next == ST_IDLE) begin
        pwr_sr_ack <= 1'b0;
      end
    end
  end

  // IDLE TIMERS
  // The tRFC of a rank that still owes refreshes does not break its idle run, so that a rank
  // that owes several takes the next one once tRFC has run out. Pull-ins keep the full run.
  reg [PV_RANKS-1:0] rfc_wait_q;  // the rank's timer runs tRFC
  reg [PV_RANKS-1:0] idle_break;

  always @(*) begin
    for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
      idle_break[rank] = seq_block_q[rank] || gap_block_q[rank] || in_sr_q[rank] || in_pd_q[rank] ||
          sr_entry_q || !pwr_init_done ||
          (rank_timer_busy[rank] && !(rfc_wait_q[rank] && (debt_q[rank] > 0)));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
        idle_q[rank] <= {PV_T16_W{1'b0}};
      end
      rfc_wait_q <= {PV_RANKS{1'b0}};
    end else begin
      for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
        if (issue && (rank_q == rank[PV_RANK_W-1:0])) begin
          rfc_wait_q[rank] <= (issue_op == PV_OP_REF);
        end else if (!timer_busy_next[rank]) begin
          rfc_wait_q[rank] <= 1'b0;
        end
      end
      for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
        if (que_rank_pend[rank] || !bst_rank_quiet[rank] || idle_break[rank]) begin
          idle_q[rank] <= {PV_T16_W{1'b0}};
        end else if (idle_q[rank] != {PV_T16_W{1'b1}}) begin
          idle_q[rank] <= idle_q[rank] + 1'b1;
        end
      end
    end
  end

  // PER-RANK TIMERS AND CREDIT
  always @(*) begin
    for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
      if (issue && (rank_q == rank[PV_RANK_W-1:0]) && (issue_op == PV_OP_REF)) begin
        timer_next[rank] = t_rfc;
      end else if (issue && (rank_q == rank[PV_RANK_W-1:0]) && (issue_op == PV_OP_SRX)) begin
        timer_next[rank] = t_xs;
      end else if (issue && (rank_q == rank[PV_RANK_W-1:0]) &&
                   ((issue_op == PV_OP_PDE) || (issue_op == PV_OP_SRE))) begin
        timer_next[rank] = t_cke;
      end else if (issue && (rank_q == rank[PV_RANK_W-1:0]) && (issue_op == PV_OP_PDX)) begin
        timer_next[rank] = t_xp;
      end else if (timer_q[rank] > 13'd4) begin
        timer_next[rank] = timer_q[rank] - 13'd4;
      end else begin
        timer_next[rank] = {TIMER_W{1'b0}};
      end
      timer_busy_next[rank] = (timer_next[rank] != {TIMER_W{1'b0}});
    end
  end

  // SELF-REFRESH EXIT WAIT
  // The rank timers count from the decision, which keeps pv_pwr's own spacing, but the
  // acknowledge is seen against the DFI, where the SRX lands three cycles after its decision.
  // The exit wait is loaded at the end of the decision cycle, two cycles before the SRX is on
  // the DFI, so it starts XS_LEAD above tXS. ST_SR_XS ends at 4 nCK or less because pwr_sr_ack
  // falls a cycle after the state.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xs_wait_q <= {TIMER_W{1'b0}};
    end else if (issue && (issue_op == PV_OP_SRX)) begin
      xs_wait_q <= t_xs + XS_LEAD;
    end else if (xs_wait_q > 13'd4) begin
      xs_wait_q <= xs_wait_q - 13'd4;
    end else begin
      xs_wait_q <= {TIMER_W{1'b0}};
    end
  end

  // A REF or SRX restarts the interval timer. Self-refresh counts as refresh, so
  // the credit is cleared on SRX.
  // A ninth owed refresh is forced like a gap past the limit, so a rank that stays busy is
  // refreshed once per tREFI after its first eight are postponed. The credit counts on past nine
  // while the forced refresh waits, so that no tick is lost.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
        debt_q[rank]  <= {DEBT_W{1'b0}};
        since_q[rank] <= {SINCE_W{1'b0}};
        timer_q[rank] <= {TIMER_W{1'b0}};
      end
    end else begin
      for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
        timer_q[rank] <= timer_next[rank];

        if (!count_on[rank]) begin
          debt_q[rank]  <= {DEBT_W{1'b0}};
          since_q[rank] <= {SINCE_W{1'b0}};
        end else begin
          if (issue && (rank_q == rank[PV_RANK_W-1:0]) && (issue_op == PV_OP_REF)) begin
            since_q[rank] <= {SINCE_W{1'b0}};
            if (!refi_tick[rank]) begin
              debt_q[rank] <= debt_q[rank] - 1'b1;
            end
          end else begin
            if (!since_q[rank][SINCE_W-1]) begin
              since_q[rank] <= since_q[rank] + 20'd4;
            end
            if (refi_tick[rank] && (debt_q[rank] != DEBT_LIMIT)) begin
              debt_q[rank] <= debt_q[rank] + 1'b1;
            end
          end
        end
      end
    end
  end

  // NEXT-CYCLE VIEW OF THE CLAIM
  // The claim gates the pick of pv_sch, so its next-cycle view is a register of its own, loaded
  // from the inputs of the flops behind the claim. A sequence, a gap or a timer claims its rank
  // when it did before. The claim falls a cycle later after a sequence, SRX or PDX, and the
  // claims of power-down and self-refresh follow their flags a cycle later. Every rank is claimed
  // until two cycles after init is done, which covers the MRW and ZQC of the init sequence.
  // The gap claim also keeps the next value of gap_block_q, from which early PREAs are decided.
  // gap_due alone falls in the cycle that REF_EN clears, a cycle under a PREA already decided.
  reg [PV_RANKS-1:0] timer_long;  // timer still running in the cycle after next
  reg [PV_RANKS-1:0] block_after_next;

  always @(*) begin
    for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
      timer_long[rank] = (timer_next[rank] > 13'd4);
    end
    block_after_next = seq_block_next | claim_start | (gap_due & ~in_sr_next) | gap_block_next |
        timer_long | claim_next | in_sr_next | in_pd_next |
        {PV_RANKS{sr_entry_next || !pwr_init_done}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_block_next <= {PV_RANKS{1'b1}};
      pwr_rank_block <= {PV_RANKS{1'b1}};
    end else begin
      pwr_block_next <= block_after_next;
      pwr_rank_block <= pwr_block_next;
    end
  end

endmodule
