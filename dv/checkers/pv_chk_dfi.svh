// DFI command-word decode shared by the checkers; include after pv_cfg.vh and pv_cmd.vh

typedef struct packed {
  logic                 valid;
  logic [PV_OP_W-1:0]   op;
  logic [PV_RANK_W-1:0] rank;
  logic [PV_BANK_W-1:0] bank;   // {rank, bank group, bank}
  logic [PV_BG_W-1:0]   bg;
  logic [PV_ROW_W-1:0]  row;    // ACT
  logic [PV_COL_W-1:0]  col;    // RD, WR
  logic [PV_MASK_W-1:0] pmask;  // PRE
  logic [PV_MASK_W-1:0] cmask;  // RD, WR
  logic                 is_act;
  logic                 is_pre;
  logic                 is_prea;
  logic                 is_col;
  logic                 is_rd;
  logic                 is_wr;
  logic                 is_clear;  // PREA, REF or SRE: every bank of the rank closes and drops its latch
} pv_chk_cmd_t;

function automatic pv_chk_cmd_t pv_chk_decode(input logic valid, input logic [PV_RANK_W-1:0] rank,
                                              input logic [PV_DFI_ADDR_W-1:0] word);
  pv_chk_cmd_t cmd;
  cmd.valid    = valid;
  cmd.op       = word[PV_DA_OP_LSB+:PV_OP_W];
  cmd.rank     = rank;
  cmd.bg       = word[PV_DA_BG_LSB+:PV_BG_W];
  cmd.bank     = {rank, word[PV_DA_BG_LSB+:PV_BG_W], word[PV_DA_BA_LSB+:PV_BA_W]};
  cmd.row      = word[PV_DA_ROW_LSB+:PV_ROW_W];
  cmd.col      = word[PV_DA_COL_LSB+:PV_COL_W];
  cmd.pmask    = word[PV_DA_PMASK_LSB+:PV_MASK_W];
  cmd.cmask    = word[PV_DA_CMASK_LSB+:PV_MASK_W];
  cmd.is_act   = valid && (cmd.op == PV_OP_ACT);
  cmd.is_pre   = valid && (cmd.op == PV_OP_PRE);
  cmd.is_prea  = valid && (cmd.op == PV_OP_PREA);
  cmd.is_rd    = valid && (cmd.op == PV_OP_RD);
  cmd.is_wr    = valid && (cmd.op == PV_OP_WR);
  cmd.is_col   = cmd.is_rd || cmd.is_wr;
  cmd.is_clear = valid && ((cmd.op == PV_OP_PREA) || (cmd.op == PV_OP_REF) || (cmd.op == PV_OP_SRE));
  return cmd;
endfunction
