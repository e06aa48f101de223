// Per-bank open row, sector state and intra-bank timers
module pv_bnk (
    clk,
    rst_n,
    reg_cfg,
    sch_cmd_valid,
    sch_cmd_rank,
    sch_cmd_addr,
    sch_pre_row,
    bnk_open,
    bnk_row,
    bnk_open_mask,
    bnk_lat_valid,
    bnk_lat_mask,
    bnk_lat_row,
    bnk_col_ahead,
    bnk_act_ahead,
    bnk_pre_ahead,
    bnk_col_now,
    bnk_act_now,
    bnk_pre_now,
    bnk_rank_closed,
    bnk_rank_prea_ok
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"
  `include "pv_timer.vh"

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
  input wire [PV_PHASES*PV_DFI_ADDR_W-1:0] sch_cmd_addr;
  input wire [PV_ROW_W-1:0] sch_pre_row;  // row the PRE of this cycle was issued for

  // BANK STATE, FLAT BANK b IN SLICE b
  output wire [PV_BANKS-1:0] bnk_open;
  output wire [PV_BANKS*PV_ROW_W-1:0] bnk_row;
  output wire [PV_BANKS*PV_MASK_W-1:0] bnk_open_mask;
  output wire [PV_BANKS-1:0] bnk_lat_valid;
  output wire [PV_BANKS*PV_MASK_W-1:0] bnk_lat_mask;
  output wire [PV_BANKS*PV_ROW_W-1:0] bnk_lat_row;
  output wire [PV_BANKS*PV_CODE_W-1:0] bnk_col_ahead;  // two cycles ahead
  output wire [PV_BANKS*PV_CODE_W-1:0] bnk_act_ahead;
  output wire [PV_BANKS*PV_CODE_W-1:0] bnk_pre_ahead;
  output wire [PV_BANKS*PV_CODE_W-1:0] bnk_col_now;  // this cycle
  output wire [PV_BANKS*PV_CODE_W-1:0] bnk_act_now;
  output wire [PV_BANKS*PV_CODE_W-1:0] bnk_pre_now;

  // RANK SUMMARY FOR PV_PWR
  output reg [PV_RANKS-1:0] bnk_rank_closed;
  output reg [PV_RANKS-1:0] bnk_rank_prea_ok;

  // TIMING FIELDS
  wire    [    PV_T_W-1:0] cfg_trcd = reg_cfg[PV_CFG_TRCD+:PV_T_W];
  wire    [    PV_T_W-1:0] cfg_trp = reg_cfg[PV_CFG_TRP+:PV_T_W];
  wire    [    PV_T_W-1:0] cfg_tras = reg_cfg[PV_CFG_TRAS+:PV_T_W];
  wire    [    PV_T_W-1:0] cfg_trc = reg_cfg[PV_CFG_TRC+:PV_T_W];
  wire    [    PV_T_W-1:0] cfg_trtp = reg_cfg[PV_CFG_TRTP+:PV_T_W];
  wire    [    PV_T_W-1:0] cfg_twr = reg_cfg[PV_CFG_TWR+:PV_T_W];
  wire    [    PV_T_W-1:0] cfg_cwl = reg_cfg[PV_CFG_CWL+:PV_T_W];

  // BUNDLE DECODE
  reg     [ PV_PHASES-1:0] cmd_act;
  reg     [ PV_PHASES-1:0] cmd_pre;
  reg     [ PV_PHASES-1:0] cmd_rd;
  reg     [ PV_PHASES-1:0] cmd_wr;
  reg     [ PV_PHASES-1:0] cmd_prea;
  reg     [ PV_PHASES-1:0] cmd_clear;
  reg     [ PV_BANK_W-1:0] cmd_bank                                [PV_PHASES];
  reg     [ PV_RANK_W-1:0] cmd_rank                                [PV_PHASES];
  reg     [  PV_ROW_W-1:0] cmd_row                                 [PV_PHASES];
  reg     [ PV_MASK_W-1:0] cmd_pmask                               [PV_PHASES];
  reg     [PV_TIMER_W-1:0] load_rcd                                [PV_PHASES];
  reg     [PV_TIMER_W-1:0] load_ras                                [PV_PHASES];
  reg     [PV_TIMER_W-1:0] load_rc                                 [PV_PHASES];
  reg     [PV_TIMER_W-1:0] load_rp                                 [PV_PHASES];
  reg     [PV_TIMER_W-1:0] load_col_pre                            [PV_PHASES];
  reg     [   PV_OP_W-1:0] cmd_op;
  reg     [ PV_MASK_W-1:0] cmd_cmask;
  integer                  ph;

  always @(*) begin
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      cmd_op = sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_OP_LSB+:PV_OP_W];
      cmd_cmask = sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_CMASK_LSB+:PV_MASK_W];
      cmd_rank[ph] = sch_cmd_rank[ph*PV_RANK_W+:PV_RANK_W];
      cmd_bank[ph] = {
        cmd_rank[ph],
        sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_BG_LSB+:PV_BG_W],
        sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_BA_LSB+:PV_BA_W]
      };
      cmd_row[ph] = sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_ROW_LSB+:PV_ROW_W];
      cmd_pmask[ph] = sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_PMASK_LSB+:PV_MASK_W];
      cmd_act[ph] = sch_cmd_valid[ph] && (cmd_op == PV_OP_ACT);
      cmd_pre[ph] = sch_cmd_valid[ph] && (cmd_op == PV_OP_PRE);
      cmd_rd[ph] = sch_cmd_valid[ph] && (cmd_op == PV_OP_RD);
      cmd_wr[ph] = sch_cmd_valid[ph] && (cmd_op == PV_OP_WR);
      cmd_prea[ph] = sch_cmd_valid[ph] && (cmd_op == PV_OP_PREA);
      cmd_clear[ph] = sch_cmd_valid[ph] &&
          ((cmd_op == PV_OP_PREA) || (cmd_op == PV_OP_REF) || (cmd_op == PV_OP_SRE));
      load_rcd[ph] = ph[PV_TIMER_W-1:0] + {2'b00, cfg_trcd};
      load_ras[ph] = ph[PV_TIMER_W-1:0] + {2'b00, cfg_tras};
      load_rc[ph] = ph[PV_TIMER_W-1:0] + {2'b00, cfg_trc};
      load_rp[ph] = ph[PV_TIMER_W-1:0] + {2'b00, cfg_trp};
      if (cmd_wr[ph]) begin
        load_col_pre[ph] = ph[PV_TIMER_W-1:0] + {2'b00, cfg_cwl} + {2'b00, cfg_twr} +
            burst_clocks(cmd_cmask);
      end else begin
        load_col_pre[ph] = ph[PV_TIMER_W-1:0] + {2'b00, cfg_trtp};
      end
    end
  end

  // BANK STATE
  reg [PV_BANKS-1:0] open_q;
  reg [PV_ROW_W-1:0] row_q[PV_BANKS];
  reg [PV_MASK_W-1:0] open_mask_q[PV_BANKS];
  reg [PV_BANKS-1:0] lat_valid_q;
  reg [PV_MASK_W-1:0] lat_mask_q[PV_BANKS];
  reg [PV_ROW_W-1:0] lat_row_q[PV_BANKS];
  reg [PV_TIMER_W-1:0] col_t_q[PV_BANKS];  // earliest RD or WR
  reg [PV_TIMER_W-1:0] act_t_q[PV_BANKS];  // earliest ACT
  reg [PV_TIMER_W-1:0] pre_t_q[PV_BANKS];  // earliest PRE to the open bank

  reg [PV_BANKS-1:0] open_d;
  reg [PV_ROW_W-1:0] row_d[PV_BANKS];
  reg [PV_MASK_W-1:0] open_mask_d[PV_BANKS];
  reg [PV_BANKS-1:0] lat_valid_d;
  reg [PV_MASK_W-1:0] lat_mask_d[PV_BANKS];
  reg [PV_ROW_W-1:0] lat_row_d[PV_BANKS];
  reg [PV_TIMER_W-1:0] col_t_d[PV_BANKS];
  reg [PV_TIMER_W-1:0] act_t_d[PV_BANKS];
  reg [PV_TIMER_W-1:0] pre_t_d[PV_BANKS];
  integer bank;
  integer cph;

  always @(*) begin
    for (bank = 0; bank < PV_BANKS; bank = bank + 1) begin
      open_d[bank]      = open_q[bank];
      row_d[bank]       = row_q[bank];
      open_mask_d[bank] = open_mask_q[bank];
      lat_valid_d[bank] = lat_valid_q[bank];
      lat_mask_d[bank]  = lat_mask_q[bank];
      lat_row_d[bank]   = lat_row_q[bank];
      col_t_d[bank]     = col_t_q[bank];
      act_t_d[bank]     = act_t_q[bank];
      pre_t_d[bank]     = pre_t_q[bank];

      for (cph = 0; cph < PV_PHASES; cph = cph + 1) begin
        if (cmd_bank[cph] == bank[PV_BANK_W-1:0]) begin
          if (cmd_act[cph]) begin
            open_d[bank]      = 1'b1;
            row_d[bank]       = cmd_row[cph];
            // A widening PRE in an earlier phase of this bundle has already latched its mask
            open_mask_d[bank] = lat_valid_d[bank] ? lat_mask_d[bank] : {PV_MASK_W{1'b1}};
            col_t_d[bank]     = timer_max(col_t_d[bank], load_rcd[cph]);
            pre_t_d[bank]     = timer_max(pre_t_d[bank], load_ras[cph]);
            act_t_d[bank]     = timer_max(act_t_d[bank], load_rc[cph]);
          end
          if (cmd_pre[cph]) begin
            lat_valid_d[bank] = 1'b1;
            lat_mask_d[bank]  = cmd_pmask[cph];
            lat_row_d[bank]   = sch_pre_row;
            if (open_q[bank]) begin
              open_d[bank]  = 1'b0;
              act_t_d[bank] = timer_max(act_t_d[bank], load_rp[cph]);
            end
          end
          if (cmd_rd[cph] || cmd_wr[cph]) begin
            pre_t_d[bank] = timer_max(pre_t_d[bank], load_col_pre[cph]);
          end
        end

        // Rank commands
        if (cmd_rank[cph] == bank[PV_BANK_W-1-:PV_RANK_W]) begin
          if (cmd_prea[cph] && open_q[bank]) begin
            open_d[bank]  = 1'b0;
            act_t_d[bank] = timer_max(act_t_d[bank], load_rp[cph]);
          end
          if (cmd_clear[cph]) begin
            lat_valid_d[bank] = 1'b0;
          end
        end
      end
    end
  end

  // Timers one cycle on
  reg [PV_TIMER_W-1:0] col_t_n[PV_BANKS];
  reg [PV_TIMER_W-1:0] act_t_n[PV_BANKS];
  reg [PV_TIMER_W-1:0] pre_t_n[PV_BANKS];

  always @(*) begin
    for (bank = 0; bank < PV_BANKS; bank = bank + 1) begin
      col_t_n[bank] = timer_step(col_t_d[bank]);
      act_t_n[bank] = timer_step(act_t_d[bank]);
      pre_t_n[bank] = timer_step(pre_t_d[bank]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= {PV_BANKS{1'b0}};
      lat_valid_q <= {PV_BANKS{1'b0}};
      for (bank = 0; bank < PV_BANKS; bank = bank + 1) begin
        row_q[bank]       <= {PV_ROW_W{1'b0}};
        open_mask_q[bank] <= {PV_MASK_W{1'b0}};
        lat_mask_q[bank]  <= {PV_MASK_W{1'b0}};
        lat_row_q[bank]   <= {PV_ROW_W{1'b0}};
        col_t_q[bank]     <= {PV_TIMER_W{1'b0}};
        act_t_q[bank]     <= {PV_TIMER_W{1'b0}};
        pre_t_q[bank]     <= {PV_TIMER_W{1'b0}};
      end
    end else begin
      open_q      <= open_d;
      lat_valid_q <= lat_valid_d;
      for (bank = 0; bank < PV_BANKS; bank = bank + 1) begin
        row_q[bank]       <= row_d[bank];
        open_mask_q[bank] <= open_mask_d[bank];
        lat_mask_q[bank]  <= lat_mask_d[bank];
        lat_row_q[bank]   <= lat_row_d[bank];
        col_t_q[bank]     <= col_t_n[bank];
        act_t_q[bank]     <= act_t_n[bank];
        pre_t_q[bank]     <= pre_t_n[bank];
      end
    end
  end

  // RANK SUMMARY
  // Closed means tRC has run out as well as tRP, which is stricter than needed and keeps one timer.
  // Banks are numbered {rank, bg, ba}, so the banks of a rank are one contiguous group.
  localparam RANK_BANKS = PV_BANKS / PV_RANKS;

  reg [PV_BANKS-1:0] bank_busy;
  reg [PV_BANKS-1:0] bank_pre_wait;
  reg [PV_RANKS-1:0] rank_closed_d;
  reg [PV_RANKS-1:0] rank_prea_ok_d;
  integer rank;

  always @(*) begin
    for (bank = 0; bank < PV_BANKS; bank = bank + 1) begin
      bank_busy[bank] = open_d[bank] || (act_t_n[bank] != {PV_TIMER_W{1'b0}});
      bank_pre_wait[bank] = open_d[bank] && (pre_t_n[bank] != {PV_TIMER_W{1'b0}});
    end
    for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
      rank_closed_d[rank]  = ~|bank_busy[rank*RANK_BANKS+:RANK_BANKS];
      rank_prea_ok_d[rank] = ~|bank_pre_wait[rank*RANK_BANKS+:RANK_BANKS];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bnk_rank_closed  <= {PV_RANKS{1'b0}};
      bnk_rank_prea_ok <= {PV_RANKS{1'b0}};
    end else begin
      bnk_rank_closed  <= rank_closed_d;
      bnk_rank_prea_ok <= rank_prea_ok_d;
    end
  end

  // STATE TO THE SCHEDULER
  genvar gb;
  generate
    for (gb = 0; gb < PV_BANKS; gb = gb + 1) begin : g_out
      assign bnk_open[gb]                           = open_q[gb];
      assign bnk_row[gb*PV_ROW_W+:PV_ROW_W]         = row_q[gb];
      assign bnk_open_mask[gb*PV_MASK_W+:PV_MASK_W] = open_mask_q[gb];
      assign bnk_lat_valid[gb]                      = lat_valid_q[gb];
      assign bnk_lat_mask[gb*PV_MASK_W+:PV_MASK_W]  = lat_mask_q[gb];
      assign bnk_lat_row[gb*PV_ROW_W+:PV_ROW_W]     = lat_row_q[gb];
      assign bnk_col_ahead[gb*PV_CODE_W+:PV_CODE_W] = code_ahead(col_t_q[gb]);
      assign bnk_act_ahead[gb*PV_CODE_W+:PV_CODE_W] = code_ahead(act_t_q[gb]);
      assign bnk_pre_ahead[gb*PV_CODE_W+:PV_CODE_W] = code_ahead(pre_t_q[gb]);
      assign bnk_col_now[gb*PV_CODE_W+:PV_CODE_W]   = code_now(col_t_q[gb]);
      assign bnk_act_now[gb*PV_CODE_W+:PV_CODE_W]   = code_now(act_t_q[gb]);
      assign bnk_pre_now[gb*PV_CODE_W+:PV_CODE_W]   = code_now(pre_t_q[gb]);
    end
  endgenerate

endmodule
