// Assertions on init, refresh, power-down and self-refresh control
module pv_pwr_chk (
    clk,
    rst_n,
    reg_cfg,
    que_rank_pend,
    bst_rank_quiet,
    pwr_cmd_valid,
    pwr_cmd_rank,
    pwr_cmd_addr,
    pwr_cmd_next,
    pwr_rank_block,
    pwr_block_next,
    pwr_cke,
    pwr_init_done,
    pwr_sr_ack,
    pwr_sr_active,
    pwr_pd_rank,
    reg_upd_stop,
    pwr_quiet,
    init_cmd_valid,
    ref_cmd_valid
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"

  input logic clk;
  input logic rst_n;
  input logic [PV_CFG_W-1:0] reg_cfg;
  input logic [PV_RANKS-1:0] que_rank_pend;
  input logic [PV_RANKS-1:0] bst_rank_quiet;
  input logic pwr_cmd_valid;
  input logic [PV_RANK_W-1:0] pwr_cmd_rank;
  input logic [PV_DFI_ADDR_W-1:0] pwr_cmd_addr;
  input logic pwr_cmd_next;
  input logic [PV_RANKS-1:0] pwr_rank_block;
  input logic [PV_RANKS-1:0] pwr_block_next;
  input logic [PV_RANKS-1:0] pwr_cke;
  input logic pwr_init_done;
  input logic pwr_sr_ack;
  input logic pwr_sr_active;
  input logic [PV_RANKS-1:0] pwr_pd_rank;
  input logic reg_upd_stop;
  input logic pwr_quiet;
  input logic init_cmd_valid;
  input logic ref_cmd_valid;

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

  wire [PV_OP_W-1:0] op = pwr_cmd_addr[PV_DA_OP_LSB+:PV_OP_W];

  a_one_source :
  assert property (!(init_cmd_valid && ref_cmd_valid));

  // Only PDX or SRX reach a rank whose CKE is low
  a_cke_low :
  assert property (pwr_cmd_valid && !pwr_cke[pwr_cmd_rank] |-> (op == PV_OP_PDX) || (op == PV_OP_SRX));

  a_quiet :
  assert property (pwr_quiet |-> !pwr_cmd_valid);

  a_pd_blocked :
  assert property ((pwr_pd_rank & ~pwr_rank_block) == '0);

  a_sr_ack :
  assert property (pwr_sr_active |-> pwr_sr_ack && pwr_cke == '0);

  // A rank with CKE low stays claimed
  a_cke_low_claimed :
  assert property ((~pwr_cke & ~pwr_rank_block) == '0);

  // NEXT-CYCLE VIEW
  a_cmd_next :
  assert property (pwr_cmd_valid |-> $past(pwr_cmd_next));

  a_cmd_next_kept :
  assert property (pwr_cmd_next |=> pwr_cmd_valid);

  logic [PV_RANKS-1:0] block_next_q;

  always @(posedge clk) block_next_q <= pwr_block_next;

  a_cmd_rank_next :
  assert property (pwr_cmd_valid |-> block_next_q[pwr_cmd_rank]);

  a_block_next_cover :
  assert property (1'b1 |=> (pwr_rank_block & ~$past(pwr_block_next)) == '0);

  // pwr_rank_block is the register of pwr_block_next
  a_block_next :
  assert property (1'b1 |=> pwr_rank_block == $past(pwr_block_next));

  // No command is decided while the stop is up, and quiet waits for the last one decided before
  a_stop_next :
  assert property (reg_upd_stop |=> !pwr_cmd_next);

  a_quiet_next :
  assert property (pwr_quiet |-> !pwr_cmd_next);

  // POWER-DOWN ENTRY
  // Cycles in a row with no request queued and no burst of the rank, up to the cycle before.
  // A PDE is decided two cycles before it is on pwr_cmd_valid, and the idle run up to the
  // decision must be longer than PD_IDLE. PD_IDLE can be written while the sequence runs, and
  // pv_pwr compares it only at the pick. The check therefore asks for a cycle of the run, up to
  // the decision, in which the run was already longer than the PD_IDLE of that cycle.
  localparam CALM_W = PV_T16_W + 1;
  logic [CALM_W-1:0] calm_q[PV_RANKS];
  logic [PV_RANKS-1:0] pd_due_q;  // such a cycle seen in the current run, up to the cycle before
  logic [PV_RANKS-1:0] pd_due_before_q;  // pd_due_q of the cycle before

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int rank = 0; rank < PV_RANKS; rank++) calm_q[rank] <= '0;
      pd_due_q <= '0;
      pd_due_before_q <= '0;
    end else begin
      for (int rank = 0; rank < PV_RANKS; rank++) begin
        if (que_rank_pend[rank] || !bst_rank_quiet[rank]) begin
          calm_q[rank]   <= '0;
          pd_due_q[rank] <= 1'b0;
        end else begin
          if (calm_q[rank] != '1) calm_q[rank] <= calm_q[rank] + 1'b1;
          if (calm_q[rank] >= CALM_W'(reg_cfg[PV_CFG_PD_IDLE+:PV_T16_W])) pd_due_q[rank] <= 1'b1;
        end
      end
      pd_due_before_q <= pd_due_q;
    end
  end

  a_pde_idle :
  assert property (pwr_cmd_valid && op == PV_OP_PDE |-> pd_due_before_q[pwr_cmd_rank]);

  // SELF-REFRESH EXIT
  // pv_phy puts the bundle on the DFI a cycle later, and tXS runs from there. pv_pwr loads the
  // wait when it decides the SRX, two cycles before pwr_cmd_valid, so the check takes the tXS of
  // that cycle. An update can land in between or before the acknowledge falls.
  localparam SRX_AGE_W = 12;
  logic [SRX_AGE_W-1:0] srx_age_q;  // cycles since the last SRX on pwr_cmd_valid, saturating
  logic [PV_T12_W-1:0] txs_before_q[2];  // tXS one and two cycles back
  logic [PV_T12_W-1:0] srx_txs_q;  // tXS when the last SRX was decided

  always_ff @(posedge clk) begin
    txs_before_q[0] <= reg_cfg[PV_CFG_TXS+:PV_T12_W];
    txs_before_q[1] <= txs_before_q[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srx_age_q <= '1;
      srx_txs_q <= '0;
    end else if (pwr_cmd_valid && op == PV_OP_SRX) begin
      srx_age_q <= SRX_AGE_W'(1);
      srx_txs_q <= txs_before_q[1];
    end else if (srx_age_q != '1) begin
      srx_age_q <= srx_age_q + 1'b1;
    end
  end

  a_sr_ack_xs :
  assert property ($fell(pwr_sr_ack) |-> PV_PHASES * (int'(srx_age_q) - 1) >= int'(srx_txs_q));

  c_sre : cover property (pwr_cmd_valid && op == PV_OP_SRE);
  c_pde : cover property (pwr_cmd_valid && op == PV_OP_PDE);
  c_forced_prea : cover property (pwr_cmd_valid && op == PV_OP_PREA && pwr_init_done);

endmodule

// Both sides of the rank claim between pv_pwr and pv_sch
module pv_pwr_claim_chk (
    clk,
    rst_n,
    pwr_rank_block,
    pwr_cmd_valid,
    pwr_cmd_rank,
    sch_cmd_valid,
    sch_cmd_rank,
    sch_cmd_addr
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_chk_dfi.svh"

  input logic clk;
  input logic rst_n;
  input logic [PV_RANKS-1:0] pwr_rank_block;
  input logic pwr_cmd_valid;
  input logic [PV_RANK_W-1:0] pwr_cmd_rank;
  input logic [PV_PHASES-1:0] sch_cmd_valid;
  input logic [PV_PHASES*PV_RANK_W-1:0] sch_cmd_rank;
  input logic [PV_PHASES*PV_DFI_ADDR_W-1:0] sch_cmd_addr;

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

  // CLAIM AGE
  // Cycles before this one in which the rank was claimed without a break, saturating
  localparam HELD_W = 4;
  logic [HELD_W-1:0] held_q[PV_RANKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int rank = 0; rank < PV_RANKS; rank++) held_q[rank] <= '0;
    end else begin
      for (int rank = 0; rank < PV_RANKS; rank++) begin
        if (!pwr_rank_block[rank]) held_q[rank] <= '0;
        else if (held_q[rank] != '1) held_q[rank] <= held_q[rank] + 1'b1;
      end
    end
  end

  // Every command of pv_pwr goes to a rank claimed for the pick-to-issue depth, init included
  a_claim_held :
  assert property (pwr_cmd_valid |->
      pwr_rank_block[pwr_cmd_rank] && (int'(held_q[pwr_cmd_rank]) >= PV_CLAIM_CYCLES));

  // A bundle with a pv_pwr command carries it alone, on phase 0
  a_pwr_alone :
  assert property (pwr_cmd_valid |-> sch_cmd_valid == PV_PHASES'(1));

  genvar gp;
  generate
    for (gp = 0; gp < PV_PHASES; gp = gp + 1) begin : g_phase
      pv_chk_cmd_t cmd;

      assign cmd = pv_chk_decode(sch_cmd_valid[gp], sch_cmd_rank[gp*PV_RANK_W+:PV_RANK_W],
                                 sch_cmd_addr[gp*PV_DFI_ADDR_W+:PV_DFI_ADDR_W]);

      a_claimed_rank_idle :
      assert property (cmd.valid && !pwr_cmd_valid |->
          !(pwr_rank_block[cmd.rank] && (int'(held_q[cmd.rank]) >= PV_CLAIM_CYCLES)));
    end
  endgenerate

endmodule

bind pv_pwr pv_pwr_chk u_pwr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .reg_cfg       (reg_cfg),
    .que_rank_pend (que_rank_pend),
    .bst_rank_quiet(bst_rank_quiet),
    .pwr_cmd_valid (pwr_cmd_valid),
    .pwr_cmd_rank  (pwr_cmd_rank),
    .pwr_cmd_addr  (pwr_cmd_addr),
    .pwr_cmd_next  (pwr_cmd_next),
    .pwr_rank_block(pwr_rank_block),
    .pwr_block_next(pwr_block_next),
    .pwr_cke       (pwr_cke),
    .pwr_init_done (pwr_init_done),
    .pwr_sr_ack    (pwr_sr_ack),
    .pwr_sr_active (pwr_sr_active),
    .pwr_pd_rank   (pwr_pd_rank),
    .reg_upd_stop  (reg_upd_stop),
    .pwr_quiet     (pwr_quiet),
    .init_cmd_valid(init_cmd_valid),
    .ref_cmd_valid (ref_cmd_valid)
);

bind pv_top pv_pwr_claim_chk u_pwr_claim_chk (
    .clk           (clk),
    .rst_n         (core_rst_n),
    .pwr_rank_block(pwr_rank_block),
    .pwr_cmd_valid (pwr_cmd_valid),
    .pwr_cmd_rank  (pwr_cmd_rank),
    .sch_cmd_valid (sch_cmd_valid),
    .sch_cmd_rank  (sch_cmd_rank),
    .sch_cmd_addr  (sch_cmd_addr)
);
