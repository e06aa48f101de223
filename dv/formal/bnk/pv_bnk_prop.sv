// Bank state of pv_bnk against a model of the command stream, checked at its ports
module pv_bnk_prop #(
    parameter CHECK_STATE = 1,  // sectors, latch and row against the model
    parameter CHECK_RANK  = 1   // rank summary against the reported banks
) (
    clk,
    rst_n,
    reg_cfg,
    sch_cmd_valid,
    sch_cmd_rank,
    sch_cmd_addr,
    sch_pre_row
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"
  `include "pv_timer.vh"

  localparam RANK_BANKS = PV_BANKS / PV_RANKS;

  input wire clk;
  input wire rst_n;
  input wire [PV_CFG_W-1:0] reg_cfg;
  input wire [PV_PHASES-1:0] sch_cmd_valid;
  input wire [PV_PHASES*PV_RANK_W-1:0] sch_cmd_rank;
  input wire [PV_PHASES*PV_DFI_ADDR_W-1:0] sch_cmd_addr;
  input wire [PV_ROW_W-1:0] sch_pre_row;

  wire [PV_BANKS-1:0] bnk_open;
  wire [PV_BANKS*PV_ROW_W-1:0] bnk_row;
  wire [PV_BANKS*PV_MASK_W-1:0] bnk_open_mask;
  wire [PV_BANKS-1:0] bnk_lat_valid;
  wire [PV_BANKS*PV_MASK_W-1:0] bnk_lat_mask;
  wire [PV_BANKS*PV_ROW_W-1:0] bnk_lat_row;
  wire [PV_BANKS*PV_CODE_W-1:0] bnk_col_ahead;
  wire [PV_BANKS*PV_CODE_W-1:0] bnk_act_ahead;
  wire [PV_BANKS*PV_CODE_W-1:0] bnk_pre_ahead;
  wire [PV_BANKS*PV_CODE_W-1:0] bnk_col_now;
  wire [PV_BANKS*PV_CODE_W-1:0] bnk_act_now;
  wire [PV_BANKS*PV_CODE_W-1:0] bnk_pre_now;
  wire [PV_RANKS-1:0] bnk_rank_closed;
  wire [PV_RANKS-1:0] bnk_rank_prea_ok;

  pv_bnk u_bnk (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_cfg         (reg_cfg),
      .sch_cmd_valid   (sch_cmd_valid),
      .sch_cmd_rank    (sch_cmd_rank),
      .sch_cmd_addr    (sch_cmd_addr),
      .sch_pre_row     (sch_pre_row),
      .bnk_open        (bnk_open),
      .bnk_row         (bnk_row),
      .bnk_open_mask   (bnk_open_mask),
      .bnk_lat_valid   (bnk_lat_valid),
      .bnk_lat_mask    (bnk_lat_mask),
      .bnk_lat_row     (bnk_lat_row),
      .bnk_col_ahead   (bnk_col_ahead),
      .bnk_act_ahead   (bnk_act_ahead),
      .bnk_pre_ahead   (bnk_pre_ahead),
      .bnk_col_now     (bnk_col_now),
      .bnk_act_now     (bnk_act_now),
      .bnk_pre_now     (bnk_pre_now),
      .bnk_rank_closed (bnk_rank_closed),
      .bnk_rank_prea_ok(bnk_rank_prea_ok)
  );

  // RESET FIRST
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // BUNDLE DECODE
  reg [PV_PHASES-1:0] is_act;
  reg [PV_PHASES-1:0] is_pre;
  reg [PV_PHASES-1:0] is_prea;
  reg [PV_PHASES-1:0] is_clear;
  reg [PV_PHASES-1:0] is_col;
  reg [PV_PHASES-1:0] is_rank_cmd;  // a pv_pwr command
  reg [PV_BANK_W-1:0] cmd_bank[PV_PHASES];
  reg [PV_RANK_W-1:0] cmd_rank[PV_PHASES];
  reg [PV_ROW_W-1:0] cmd_row[PV_PHASES];
  reg [PV_MASK_W-1:0] cmd_pmask[PV_PHASES];
  reg [PV_OP_W-1:0] op;
  integer ph;

  always @(*) begin
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      op = sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_OP_LSB+:PV_OP_W];
      cmd_rank[ph] = sch_cmd_rank[ph*PV_RANK_W+:PV_RANK_W];
      cmd_bank[ph] = {
        cmd_rank[ph],
        sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_BG_LSB+:PV_BG_W],
        sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_BA_LSB+:PV_BA_W]
      };
      cmd_row[ph] = sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_ROW_LSB+:PV_ROW_W];
      cmd_pmask[ph] = sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_PMASK_LSB+:PV_MASK_W];
      is_act[ph] = sch_cmd_valid[ph] && (op == PV_OP_ACT);
      is_pre[ph] = sch_cmd_valid[ph] && (op == PV_OP_PRE);
      is_prea[ph] = sch_cmd_valid[ph] && (op == PV_OP_PREA);
      is_clear[ph] = sch_cmd_valid[ph] &&
          ((op == PV_OP_PREA) || (op == PV_OP_REF) || (op == PV_OP_SRE));
      is_col[ph] = sch_cmd_valid[ph] && ((op == PV_OP_RD) || (op == PV_OP_WR));
      is_rank_cmd[ph] = sch_cmd_valid[ph] && (op != PV_OP_NOP) && !is_act[ph] && !is_pre[ph] &&
          !is_col[ph];
    end
  end

  // SCHEDULER CONTRACT
  // The bundle shape that pv_bnk relies on and pv_bnk_chk asserts: at most one ACT, one PRE and
  // one column command, to different banks except a PRE to the closed bank of the ACT in an
  // earlier phase, and a pv_pwr command alone. tRAS keeps a PRE or PREA out of the bundle that
  // activated its bank.
  integer later;
  integer other;

  function automatic [2:0] ones;
    input [PV_PHASES-1:0] bits;
    integer i;
    begin
      ones = 3'd0;
      for (i = 0; i < PV_PHASES; i = i + 1) ones = ones + {2'd0, bits[i]};
    end
  endfunction

  always @(*) begin
    assume (ones(is_act) <= 3'd1);
    assume (ones(is_pre) <= 3'd1);
    assume (ones(is_col) <= 3'd1);
    if (is_rank_cmd != {PV_PHASES{1'b0}}) assume (ones(sch_cmd_valid) == 3'd1);
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      for (other = 0; other < PV_PHASES; other = other + 1) begin
        if (is_col[ph] && (is_act[other] || is_pre[other])) begin
          assume (cmd_bank[ph] != cmd_bank[other]);
        end
        if (is_pre[ph] && is_act[other] && (cmd_bank[ph] == cmd_bank[other])) begin
          assume ((ph < other) && !bnk_open[cmd_bank[ph]]);
        end
      end
    end
  end

  always @(*) begin
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      for (later = 0; later < PV_PHASES; later = later + 1) begin
        if ((later > ph) && is_act[ph]) begin
          assume (!(is_pre[later] && (cmd_bank[later] == cmd_bank[ph])));
          assume (!(is_prea[later] && (cmd_rank[later] == cmd_rank[ph])));
        end
      end
    end
  end

  // MODEL OF THE BANK STATE
  // An ACT opens the sectors latched by the last PRE since reset, PREA, REF or SRE, or all eight.
  reg [PV_BANKS-1:0] open_q, open_d;
  reg [PV_BANKS-1:0] lat_valid_q, lat_valid_d;
  reg [PV_MASK_W-1:0] sectors_q[PV_BANKS];
  reg [PV_MASK_W-1:0] sectors_d[PV_BANKS];
  reg [PV_MASK_W-1:0] lat_mask_q[PV_BANKS];
  reg [PV_MASK_W-1:0] lat_mask_d[PV_BANKS];
  reg [PV_ROW_W-1:0] row_q[PV_BANKS];
  reg [PV_ROW_W-1:0] row_d[PV_BANKS];
  integer bank;

  always @(*) begin
    open_d = open_q;
    lat_valid_d = lat_valid_q;
    for (bank = 0; bank < PV_BANKS; bank = bank + 1) begin
      sectors_d[bank]  = sectors_q[bank];
      lat_mask_d[bank] = lat_mask_q[bank];
      row_d[bank]      = row_q[bank];
    end
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      for (bank = 0; bank < PV_BANKS; bank = bank + 1) begin
        if (cmd_bank[ph] == bank[PV_BANK_W-1:0]) begin
          if (is_act[ph]) begin
            open_d[bank]    = 1'b1;
            row_d[bank]     = cmd_row[ph];
            sectors_d[bank] = lat_valid_d[bank] ? lat_mask_d[bank] : {PV_MASK_W{1'b1}};
          end
          if (is_pre[ph]) begin
            open_d[bank]      = 1'b0;
            lat_valid_d[bank] = 1'b1;
            lat_mask_d[bank]  = cmd_pmask[ph];
          end
        end
        if (cmd_rank[ph] == bank[PV_BANK_W-1-:PV_RANK_W]) begin
          if (is_prea[ph]) open_d[bank] = 1'b0;
          if (is_clear[ph]) lat_valid_d[bank] = 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= {PV_BANKS{1'b0}};
      lat_valid_q <= {PV_BANKS{1'b0}};
      for (bank = 0; bank < PV_BANKS; bank = bank + 1) begin
        sectors_q[bank]  <= {PV_MASK_W{1'b0}};
        lat_mask_q[bank] <= {PV_MASK_W{1'b0}};
        row_q[bank]      <= {PV_ROW_W{1'b0}};
      end
    end else begin
      open_q      <= open_d;
      lat_valid_q <= lat_valid_d;
      for (bank = 0; bank < PV_BANKS; bank = bank + 1) begin
        sectors_q[bank]  <= sectors_d[bank];
        lat_mask_q[bank] <= lat_mask_d[bank];
        row_q[bank]      <= row_d[bank];
      end
    end
  end

  // REPORTED STATE
  genvar gb;
  generate
    for (gb = 0; gb < PV_BANKS; gb = gb + 1) begin : g_bank
      always @(*) begin
        if (CHECK_STATE && started && rst_n) begin
          // Open only in sectors that an ACT opened
          assert (bnk_open[gb] == open_q[gb]);
          assert (!open_q[gb] || ((bnk_open_mask[gb*PV_MASK_W+:PV_MASK_W] & ~sectors_q[gb]) == {PV_MASK_W{1'b0}}));

          // Latched mask and open row
          assert (bnk_lat_valid[gb] == lat_valid_q[gb]);
          assert (!lat_valid_q[gb] || (bnk_lat_mask[gb*PV_MASK_W+:PV_MASK_W] == lat_mask_q[gb]));
          assert (!open_q[gb] || (bnk_open_mask[gb*PV_MASK_W+:PV_MASK_W] == sectors_q[gb]));
          assert (!open_q[gb] || (bnk_row[gb*PV_ROW_W+:PV_ROW_W] == row_q[gb]));
        end

        // A rank reported closed has no open bank
        if (CHECK_RANK && started && rst_n) begin
          assert (!bnk_rank_closed[gb/RANK_BANKS] || !bnk_open[gb]);
        end
      end
    end
  endgenerate

endmodule
