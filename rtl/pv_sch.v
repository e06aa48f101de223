// Sector-aware FR-FCFS command scheduler
module pv_sch (
    clk,
    rst_n,
    reg_cfg,
    reg_upd_stop,
    que_rq_valid,
    que_rq_out,
    que_rq_capped,
    que_rq_both,
    que_rq_bank,
    que_rq_row,
    que_rq_col,
    que_rq_mask,
    que_rq_pred,
    que_rq_slot,
    que_rq_qos,
    que_rq_new,
    que_rq_new_entry,
    que_rq_new_bank,
    que_rq_new_row,
    que_rq_new_mask,
    que_rq_new_pred,
    que_rq_new_qos,
    que_wq_valid,
    que_wq_out,
    que_wq_ready,
    que_wq_rmw,
    que_wq_capped,
    que_wq_alloc,
    que_wq_bank,
    que_wq_row,
    que_wq_col,
    que_wq_mask,
    que_wq_rmw_mask,
    que_wq_qos,
    que_wq_count,
    que_wq_rmw_room,
    pwr_cmd_valid,
    pwr_cmd_rank,
    pwr_cmd_addr,
    pwr_rank_block,
    pwr_init_done,
    pwr_cmd_next,
    pwr_block_next,
    rdp_skip_rd,
    rdp_skip_next,
    phy_rd_pause,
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
    bst_col_ahead,
    bst_col_now,
    act_rrd_ahead,
    act_rrd_now,
    act_fit_ahead,
    act_fit_now,
    act_hold,
    sch_starve,
    sch_cmd_valid,
    sch_cmd_rank,
    sch_cmd_addr,
    sch_col_valid,
    sch_col_phase,
    sch_col_kind,
    sch_col_entry,
    sch_col_dest,
    sch_col_mask,
    sch_col_line,
    sch_act_valid,
    sch_act_mask,
    sch_pre_row,
    sch_pick_col_valid,
    sch_pick_col_wq,
    sch_pick_col_entry,
    sch_quiet
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"
  `include "pv_timer.vh"
  `include "pv_sch_cand.vh"

  parameter RQ_DEPTH = PV_RQ_DEPTH;  // read-queue entries, a power of two
  parameter WQ_DEPTH = PV_WQ_DEPTH;  // write-queue entries, no more than the read queue's
  localparam RQ_W = $clog2(RQ_DEPTH);
  localparam WQ_W = $clog2(WQ_DEPTH);

  // Candidates are the read-queue entries, then the write-queue entries from WQ_FIRST, and an
  // index is {write, entry}.
  localparam CANDS = RQ_DEPTH + WQ_DEPTH;
  localparam CAND_W = RQ_W + 1;
  localparam WQ_FIRST = RQ_DEPTH;
  localparam [CAND_W-1:0] WQ_FIRST_INDEX = {1'b1, {RQ_W{1'b0}}};
  localparam WM_W = 6;  // width of the watermark fields

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  // Each unit reads only its own fields of the configuration bus.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_CFG_W-1:0] reg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire reg_upd_stop;

  // QUEUE VIEW
  input wire [RQ_DEPTH-1:0] que_rq_valid;
  input wire [RQ_DEPTH-1:0] que_rq_out;  // out of this cycle's pick
  input wire [RQ_DEPTH-1:0] que_rq_capped;
  input wire [RQ_DEPTH-1:0] que_rq_both;
  input wire [RQ_DEPTH*PV_BANK_W-1:0] que_rq_bank;
  input wire [RQ_DEPTH*PV_ROW_W-1:0] que_rq_row;
  input wire [RQ_DEPTH*PV_COL_W-1:0] que_rq_col;
  input wire [RQ_DEPTH*PV_MASK_W-1:0] que_rq_mask;
  input wire [RQ_DEPTH*PV_MASK_W-1:0] que_rq_pred;
  input wire [RQ_DEPTH*PV_SLOT_W-1:0] que_rq_slot;
  input wire [WQ_DEPTH-1:0] que_wq_valid;
  input wire [WQ_DEPTH-1:0] que_wq_out;  // out of this cycle's pick
  input wire [WQ_DEPTH-1:0] que_wq_ready;
  input wire [WQ_DEPTH-1:0] que_wq_rmw;
  input wire [WQ_DEPTH-1:0] que_wq_capped;
  input wire [WQ_DEPTH-1:0] que_wq_alloc;
  input wire [WQ_DEPTH*PV_BANK_W-1:0] que_wq_bank;
  input wire [WQ_DEPTH*PV_ROW_W-1:0] que_wq_row;
  input wire [WQ_DEPTH*PV_COL_W-1:0] que_wq_col;
  input wire [WQ_DEPTH*PV_MASK_W-1:0] que_wq_mask;
  input wire [WQ_DEPTH*PV_MASK_W-1:0] que_wq_rmw_mask;
  input wire [WQ_W:0] que_wq_count;
  input wire que_wq_rmw_room;  // another RMW or scrub read may be picked
  input wire [RQ_DEPTH*PV_AXI_QOS_W-1:0] que_rq_qos;
  input wire [WQ_DEPTH*PV_AXI_QOS_W-1:0] que_wq_qos;

  // READ ENTRY WRITTEN IN THIS CYCLE, FOR THE REGISTERS ONLY
  input wire que_rq_new;
  input wire [RQ_W-1:0] que_rq_new_entry;
  input wire [PV_BANK_W-1:0] que_rq_new_bank;
  input wire [PV_ROW_W-1:0] que_rq_new_row;
  input wire [PV_MASK_W-1:0] que_rq_new_mask;
  input wire [PV_MASK_W-1:0] que_rq_new_pred;
  input wire [PV_AXI_QOS_W-1:0] que_rq_new_qos;

  // POWER, REFRESH AND THE RETURN PATH
  input wire pwr_cmd_valid;
  input wire [PV_RANK_W-1:0] pwr_cmd_rank;
  input wire [PV_DFI_ADDR_W-1:0] pwr_cmd_addr;
  input wire [PV_RANKS-1:0] pwr_rank_block;
  input wire pwr_init_done;
  input wire pwr_cmd_next;  // pv_pwr takes the next cycle
  input wire [PV_RANKS-1:0] pwr_block_next;  // rank claims of the next cycle
  input wire rdp_skip_rd;
  input wire rdp_skip_next;  // read skip of the next cycle
  input wire phy_rd_pause;

  // NEXT-CYCLE GATES FOR THE PICK

  // BANK, WINDOW AND BUS STATE
  input wire [PV_BANKS-1:0] bnk_open;
  input wire [PV_BANKS*PV_ROW_W-1:0] bnk_row;
  input wire [PV_BANKS*PV_MASK_W-1:0] bnk_open_mask;
  input wire [PV_BANKS-1:0] bnk_lat_valid;
  input wire [PV_BANKS*PV_MASK_W-1:0] bnk_lat_mask;
  input wire [PV_BANKS*PV_ROW_W-1:0] bnk_lat_row;
  input wire [PV_BANKS*PV_CODE_W-1:0] bnk_col_ahead;
  input wire [PV_BANKS*PV_CODE_W-1:0] bnk_act_ahead;
  input wire [PV_BANKS*PV_CODE_W-1:0] bnk_pre_ahead;
  input wire [PV_BANKS*PV_CODE_W-1:0] bnk_col_now;
  input wire [PV_BANKS*PV_CODE_W-1:0] bnk_act_now;
  input wire [PV_BANKS*PV_CODE_W-1:0] bnk_pre_now;
  input wire [PV_COL_CLASSES*PV_CODE_W-1:0] bst_col_ahead;
  input wire [PV_COL_CLASSES*PV_CODE_W-1:0] bst_col_now;
  input wire [PV_RRD_GROUPS*PV_CODE_W-1:0] act_rrd_ahead;
  input wire [PV_RRD_GROUPS*PV_CODE_W-1:0] act_rrd_now;
  input wire [PV_RANKS*2*PV_MASK_W*PV_CODE_W-1:0] act_fit_ahead;
  input wire [PV_RANKS*PV_MASK_W*PV_CODE_W-1:0] act_fit_now;
  input wire [PV_RANKS-1:0] act_hold;
  output wire [PV_RANKS-1:0] sch_starve;

  // ISSUED COMMANDS
  output wire [PV_PHASES-1:0] sch_cmd_valid;
  output wire [PV_PHASES*PV_RANK_W-1:0] sch_cmd_rank;
  output wire [PV_PHASES*PV_DFI_ADDR_W-1:0] sch_cmd_addr;
  output wire sch_col_valid;
  output wire [PV_PHASE_W-1:0] sch_col_phase;
  output wire [PV_KIND_W-1:0] sch_col_kind;
  output wire [RQ_W-1:0] sch_col_entry;
  output wire [PV_DEST_W-1:0] sch_col_dest;
  output wire [PV_MASK_W-1:0] sch_col_mask;
  output wire [PV_LINE_W-1:0] sch_col_line;
  output wire sch_act_valid;
  output wire [PV_MASK_W-1:0] sch_act_mask;
  output wire [PV_ROW_W-1:0] sch_pre_row;  // to pv_bnk with the PRE of the bundle
  output wire sch_pick_col_valid;  // column pick register, for the merges and joins of pv_que
  output wire sch_pick_col_wq;
  output wire [RQ_W-1:0] sch_pick_col_entry;
  output reg sch_quiet;

  // The count is compared with the whole of each six-bit watermark field, so that a write queue
  // of up to 64 entries keeps the reset watermarks.
  wire [WM_W:0] wq_count = {{(WM_W - WQ_W) {1'b0}}, que_wq_count};
  wire [WM_W:0] cfg_wm_high = {1'b0, reg_cfg[PV_CFG_WM_HIGH+:WM_W]};
  wire [WM_W:0] cfg_wm_low = {1'b0, reg_cfg[PV_CFG_WM_LOW+:WM_W]};
  wire cfg_fullrow = reg_cfg[PV_CFG_FULLROW];
  wire [PV_AXI_QOS_W-1:0] cfg_class_thr = reg_cfg[PV_CFG_QOS_THR+:PV_AXI_QOS_W];

  // READ AND WRITE MODE
  reg write_mode_q;
  wire reads_waiting = (que_rq_valid != {RQ_DEPTH{1'b0}}) || que_rq_new;
  wire writes_issuable = ((que_wq_valid & que_wq_ready & ~que_wq_rmw) != {WQ_DEPTH{1'b0}});
  wire writes_capped = ((que_wq_valid & que_wq_capped) != {WQ_DEPTH{1'b0}});
  wire write_enter = writes_issuable &&
      ((wq_count >= cfg_wm_high) || writes_capped || !reads_waiting);
  wire write_leave = reads_waiting &&
      (((wq_count <= cfg_wm_low) && !writes_capped) || !writes_issuable);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_mode_q <= 1'b0;
    end else if (write_mode_q) begin
      write_mode_q <= !write_leave;
    end else begin
      write_mode_q <= write_enter;
    end
  end

  // CANDIDATES
  // A write-queue entry is one request, its RMW read while one is wanted and its write after.
  // The view comes from the entry flops of pv_que. The read entry written in this cycle is
  // not in it yet, and the readiness and the bank copy take it from the new-entry port, so that
  // it is in the pick of the next cycle.
  wire [RQ_DEPTH-1:0] rq_new = {{(RQ_DEPTH - 1) {1'b0}}, que_rq_new} << que_rq_new_entry;
  wire new_class = (que_rq_new_qos >= cfg_class_thr);
  reg [CANDS-1:0] cand_valid;
  reg [CANDS-1:0] cand_present;
  reg [CANDS-1:0] cand_elig;
  reg [CANDS-1:0] cand_held;  // eligible and held before this cycle's writes
  reg [CANDS-1:0] cand_capped;
  reg [CANDS-1:0] cand_urgent;  // read that may hold writes off its rank
  reg [CANDS-1:0] cand_write;
  reg [CANDS-1:0] cand_alloc;
  reg [CANDS*PV_BANK_W-1:0] cand_bank;
  reg [CANDS*PV_ROW_W-1:0] cand_row;
  reg [CANDS*PV_COL_W-1:0] cand_col;
  reg [CANDS*PV_MASK_W-1:0] cand_mask;
  reg [CANDS*PV_MASK_W-1:0] cand_wide_mask;
  reg [CANDS*PV_BANK_W-1:0] snap_bank;  // the readiness snapshot
  reg [CANDS*PV_MASK_W-1:0] snap_mask;
  reg [CANDS*PV_MASK_W-1:0] snap_pred;
  integer rq_entry;
  integer wq_entry;

  always @(*) begin
    for (rq_entry = 0; rq_entry < RQ_DEPTH; rq_entry = rq_entry + 1) begin
      cand_valid[rq_entry] = que_rq_valid[rq_entry];
      cand_present[rq_entry] = que_rq_valid[rq_entry];
      cand_elig[rq_entry] = (que_rq_valid[rq_entry] || rq_new[rq_entry]) &&
          (!write_mode_q || que_rq_capped[rq_entry] || que_rq_both[rq_entry]);
      // A new read never lands on a valid entry, so this leaves out the late write pulse
      cand_held[rq_entry] = que_rq_valid[rq_entry] &&
          (!write_mode_q || que_rq_capped[rq_entry] || que_rq_both[rq_entry]);
      cand_capped[rq_entry] = que_rq_capped[rq_entry];
      cand_write[rq_entry] = 1'b0;
      cand_alloc[rq_entry] = rq_new[rq_entry];
      cand_urgent[rq_entry] = (que_rq_capped[rq_entry] || que_rq_both[rq_entry]) &&
          !rdp_skip_rd && !phy_rd_pause;
      cand_bank[rq_entry*PV_BANK_W+:PV_BANK_W] = que_rq_bank[rq_entry*PV_BANK_W+:PV_BANK_W];
      cand_row[rq_entry*PV_ROW_W+:PV_ROW_W] = que_rq_row[rq_entry*PV_ROW_W+:PV_ROW_W];
      cand_col[rq_entry*PV_COL_W+:PV_COL_W] = que_rq_col[rq_entry*PV_COL_W+:PV_COL_W];
      cand_mask[rq_entry*PV_MASK_W+:PV_MASK_W] = que_rq_mask[rq_entry*PV_MASK_W+:PV_MASK_W];
      cand_wide_mask[rq_entry*PV_MASK_W+:PV_MASK_W] = que_rq_mask[rq_entry*PV_MASK_W+:PV_MASK_W];
      snap_bank[rq_entry*PV_BANK_W+:PV_BANK_W] = rq_new[rq_entry] ? que_rq_new_bank :
          que_rq_bank[rq_entry*PV_BANK_W+:PV_BANK_W];
      snap_mask[rq_entry*PV_MASK_W+:PV_MASK_W] = rq_new[rq_entry] ? que_rq_new_mask :
          que_rq_mask[rq_entry*PV_MASK_W+:PV_MASK_W];
      snap_pred[rq_entry*PV_MASK_W+:PV_MASK_W] = rq_new[rq_entry] ? que_rq_new_pred :
          que_rq_pred[rq_entry*PV_MASK_W+:PV_MASK_W];
    end
    for (wq_entry = 0; wq_entry < WQ_DEPTH; wq_entry = wq_entry + 1) begin
      cand_valid[WQ_FIRST+wq_entry] = que_wq_valid[wq_entry];
      cand_present[WQ_FIRST+wq_entry] = que_wq_valid[wq_entry] &&
          (que_wq_rmw[wq_entry] || que_wq_ready[wq_entry]);
      cand_elig[WQ_FIRST+wq_entry] = cand_present[WQ_FIRST+wq_entry] &&
          (que_wq_rmw[wq_entry] || write_mode_q || que_wq_capped[wq_entry]);
      cand_held[WQ_FIRST+wq_entry] = cand_elig[WQ_FIRST+wq_entry] && !que_wq_alloc[wq_entry];
      cand_capped[WQ_FIRST+wq_entry] = que_wq_capped[wq_entry];
      cand_write[WQ_FIRST+wq_entry] = !que_wq_rmw[wq_entry];
      cand_alloc[WQ_FIRST+wq_entry] = que_wq_alloc[wq_entry];
      cand_urgent[WQ_FIRST+wq_entry] = que_wq_rmw[wq_entry] && que_wq_capped[wq_entry] &&
          !phy_rd_pause;
      cand_bank[(WQ_FIRST+wq_entry)*PV_BANK_W+:PV_BANK_W] =
          que_wq_bank[wq_entry*PV_BANK_W+:PV_BANK_W];
      cand_row[(WQ_FIRST+wq_entry)*PV_ROW_W+:PV_ROW_W] = que_wq_row[wq_entry*PV_ROW_W+:PV_ROW_W];
      cand_col[(WQ_FIRST+wq_entry)*PV_COL_W+:PV_COL_W] = que_wq_col[wq_entry*PV_COL_W+:PV_COL_W];
      cand_mask[(WQ_FIRST+wq_entry)*PV_MASK_W+:PV_MASK_W] = que_wq_rmw[wq_entry] ?
          que_wq_rmw_mask[wq_entry*PV_MASK_W+:PV_MASK_W] :
          que_wq_mask[wq_entry*PV_MASK_W+:PV_MASK_W];
      cand_wide_mask[(WQ_FIRST+wq_entry)*PV_MASK_W+:PV_MASK_W] =
          que_wq_mask[wq_entry*PV_MASK_W+:PV_MASK_W] |
          que_wq_rmw_mask[wq_entry*PV_MASK_W+:PV_MASK_W];
      snap_bank[(WQ_FIRST+wq_entry)*PV_BANK_W+:PV_BANK_W] =
          cand_bank[(WQ_FIRST+wq_entry)*PV_BANK_W+:PV_BANK_W];
      snap_mask[(WQ_FIRST+wq_entry)*PV_MASK_W+:PV_MASK_W] =
          cand_mask[(WQ_FIRST+wq_entry)*PV_MASK_W+:PV_MASK_W];
      snap_pred[(WQ_FIRST+wq_entry)*PV_MASK_W+:PV_MASK_W] = {PV_MASK_W{1'b0}};
    end
  end

  // Bank of each entry as its readiness saw it. It changes only when the entry is written,
  // so the copy is exact for the pick.
  reg [CANDS*PV_BANK_W-1:0] bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= {(CANDS * PV_BANK_W) {1'b0}};
    end else begin
      bank_q <= snap_bank;
    end
  end

  // VIEW OF THE PREVIOUS CYCLE
  // The bundle stage reads its queue fields from these copies. pv_que changes no entry held in
  // the pick register, so the copy of a picked entry is exact in its bundle cycle. The PRE mask
  // misses entries allocated or widened in the bundle cycle, which a second PRE then covers.
  reg [CANDS-1:0] cand_valid_q;
  reg [CANDS*PV_ROW_W-1:0] cand_row_q;
  reg [CANDS*PV_COL_W-1:0] cand_col_q;
  reg [CANDS*PV_MASK_W-1:0] cand_wide_q;
  reg [RQ_DEPTH*PV_MASK_W-1:0] rq_pred_q;
  reg [RQ_DEPTH*PV_SLOT_W-1:0] rq_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= {CANDS{1'b0}};
    end else begin
      cand_valid_q <= cand_valid;
    end
  end

  always @(posedge clk) begin
    cand_row_q  <= cand_row;
    cand_col_q  <= cand_col;
    cand_wide_q <= cand_wide_mask;
    rq_pred_q   <= que_rq_pred;
    rq_slot_q   <= que_rq_slot;
  end

  // COMMANDS OF THIS CYCLE, FROM THE BUNDLE STAGE
  wire out_col_valid;
  wire [CAND_W-1:0] out_col_index;
  wire [PV_BANK_W-1:0] out_col_bank;
  wire [PV_PHASE_W-1:0] out_col_phase;
  wire out_col_write;
  wire [PV_MASK_W-1:0] out_col_mask;
  wire out_act_valid;
  wire [PV_BANK_W-1:0] out_act_bank;
  wire [PV_PHASE_W-1:0] out_act_phase;
  wire [PV_ROW_W-1:0] out_act_row;
  wire out_act_capped;
  wire out_pre_valid;
  wire [PV_BANK_W-1:0] out_pre_bank;
  wire [PV_PHASE_W-1:0] out_pre_phase;
  wire [PV_MASK_W-1:0] out_pre_mask;
  wire [PV_ROW_W-1:0] out_pre_row;
  wire out_pre_capped;

  // BANK STATUS PER REQUEST
  wire [CANDS-1:0] st_open;
  wire [CANDS-1:0] st_row_open;
  wire [CANDS*PV_MASK_W-1:0] st_open_mask;
  wire [CANDS-1:0] st_lat_valid;
  wire [CANDS*PV_MASK_W-1:0] st_lat_mask;
  wire [CANDS-1:0] st_lat_own;
  wire [CANDS-1:0] st_lat_capped;
  wire [CANDS-1:0] st_lat_new;
  wire [CANDS-1:0] st_open_q;
  wire [CANDS-1:0] st_row_open_q;
  wire [CANDS*PV_MASK_W-1:0] st_open_mask_q;
  wire [CANDS-1:0] st_lat_valid_q;
  wire [CANDS*PV_MASK_W-1:0] st_lat_mask_q;
  wire [CANDS-1:0] st_lat_own_q;
  wire [CANDS*PV_MASK_W-1:0] st_kept_open_mask;
  wire [CANDS-1:0] st_kept_lat_valid;
  wire [CANDS*PV_MASK_W-1:0] st_kept_lat_mask;
  wire [PV_MASK_W-1:0] st_new_open_mask;
  wire [1:0] st_port_lat_valid;
  wire [2*PV_MASK_W-1:0] st_port_lat_mask;
  wire [PV_BANKS-1:0] rdy_bank_capped_fit;

  pv_sch_st #(
      .RQ_DEPTH(RQ_DEPTH),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_st (
      .clk           (clk),
      .rst_n         (rst_n),
      .cand_alloc    (cand_alloc),
      .cand_bank     (cand_bank),
      .cand_row      (cand_row),
      .rq_new_bank   (que_rq_new_bank),
      .rq_new_row    (que_rq_new_row),
      .bnk_open      (bnk_open),
      .bnk_row       (bnk_row),
      .bnk_open_mask (bnk_open_mask),
      .bnk_lat_valid (bnk_lat_valid),
      .bnk_lat_mask  (bnk_lat_mask),
      .bnk_lat_row   (bnk_lat_row),
      .out_col_valid (out_col_valid),
      .out_col_bank  (out_col_bank),
      .out_act_valid (out_act_valid),
      .out_act_bank  (out_act_bank),
      .out_act_row   (out_act_row),
      .out_act_capped(out_act_capped),
      .out_pre_valid (out_pre_valid),
      .out_pre_bank  (out_pre_bank),
      .out_pre_mask  (out_pre_mask),
      .out_pre_row   (out_pre_row),
      .out_pre_capped(out_pre_capped),
      .pwr_cmd_valid (pwr_cmd_valid),
      .pwr_cmd_rank  (pwr_cmd_rank),
      .pwr_cmd_op    (pwr_cmd_addr[PV_DA_OP_LSB+:PV_OP_W]),
      .bank_capped_fit(rdy_bank_capped_fit),
      .st_open       (st_open),
      .st_row_open   (st_row_open),
      .st_open_mask  (st_open_mask),
      .st_lat_valid  (st_lat_valid),
      .st_lat_mask   (st_lat_mask),
      .st_lat_own    (st_lat_own),
      .st_lat_capped (st_lat_capped),
      .st_lat_new    (st_lat_new),
      .st_open_q     (st_open_q),
      .st_row_open_q (st_row_open_q),
      .st_open_mask_q(st_open_mask_q),
      .st_lat_valid_q(st_lat_valid_q),
      .st_lat_mask_q (st_lat_mask_q),
      .st_lat_own_q  (st_lat_own_q),
      .st_kept_open_mask(st_kept_open_mask),
      .st_kept_lat_valid(st_kept_lat_valid),
      .st_kept_lat_mask(st_kept_lat_mask),
      .st_new_open_mask(st_new_open_mask),
      .st_port_lat_valid(st_port_lat_valid),
      .st_port_lat_mask(st_port_lat_mask)
  );

  // COLUMN EFFECT TABLES
  // One set of tables serves the column command of the pick register and that of the bundle.
  wire eff_ready;
  wire table_fill;
  wire [2:0] table_step;
  wire [1:0] out_col_clocks;
  wire [8*PV_CODE_W-1:0] out_col_effect;

  // READINESS STAGE
  wire [CANDS*PV_MASK_W-1:0] kept_pred = {{(WQ_DEPTH * PV_MASK_W) {1'b0}}, que_rq_pred};
  wire [CANDS-1:0] rdy_col;
  wire [CANDS-1:0] rdy_act;
  wire [CANDS-1:0] rdy_pre;
  wire [CANDS-1:0] rdy_pre_closed;
  wire [CANDS-1:0] rdy_pre_free;
  wire [CANDS-1:0] rdy_pre_pred;
  wire [CANDS*PV_COST_W-1:0] rdy_cost;
  wire [CANDS*2-1:0] rdy_clocks;
  wire [CANDS*PV_MASK_W-1:0] rdy_mask;
  wire [PV_BANKS*PV_CODE_W-1:0] rdy_bank_code;
  wire [PV_BANKS-1:0] rdy_bank_pre_ok;
  wire [PV_BANKS-1:0] rdy_bank_pre_late;
  wire [PV_BANKS-1:0] rdy_bank_guard;
  wire [PV_BANKS-1:0] rdy_bank_open;
  wire [PV_COL_CLASSES*PV_CODE_W-1:0] rdy_class_code;
  wire [PV_BANKS*PV_CODE_W-1:0] rdy_read_code;
  wire [PV_RANKS-1:0] capped_write_ready;
  // The read queue holds no writes.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PV_RANKS-1:0] rq_capped_write_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  pv_sch_rdy #(
      .RQ_DEPTH(RQ_DEPTH),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_rdy (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_cfg          (reg_cfg),
      .cand_elig        (cand_elig),
      .cand_held        (cand_held),
      .cand_capped      (cand_capped),
      .cand_urgent      (cand_urgent),
      .cand_write       (cand_write),
      .cand_bank        (cand_bank),
      .cand_mask        (snap_mask),
      .cand_pred        (snap_pred),
      .cand_alloc       (cand_alloc),
      .kept_mask        (cand_mask),
      .kept_pred        (kept_pred),
      .new_mask         (que_rq_new_mask),
      .new_pred         (que_rq_new_pred),
      .bank_q           (bank_q),
      .st_open          (st_open),
      .st_row_open      (st_row_open),
      .st_open_mask     (st_open_mask),
      .st_lat_valid     (st_lat_valid),
      .st_lat_mask      (st_lat_mask),
      .st_lat_own       (st_lat_own),
      .st_lat_capped    (st_lat_capped),
      .st_lat_new       (st_lat_new),
      .st_open_q        (st_open_q),
      .st_row_open_q    (st_row_open_q),
      .st_open_mask_q   (st_open_mask_q),
      .st_lat_valid_q   (st_lat_valid_q),
      .st_lat_mask_q    (st_lat_mask_q),
      .st_lat_own_q     (st_lat_own_q),
      .st_kept_open_mask(st_kept_open_mask),
      .st_kept_lat_valid(st_kept_lat_valid),
      .st_kept_lat_mask (st_kept_lat_mask),
      .st_new_open_mask(st_new_open_mask),
      .st_port_lat_valid(st_port_lat_valid),
      .st_port_lat_mask (st_port_lat_mask),
      .bnk_open         (bnk_open),
      .bnk_col_ahead    (bnk_col_ahead),
      .bnk_act_ahead    (bnk_act_ahead),
      .bnk_pre_ahead    (bnk_pre_ahead),
      .bst_col_ahead    (bst_col_ahead),
      .out_col_valid    (out_col_valid),
      .out_col_index    (out_col_index),
      .out_col_bank     (out_col_bank),
      .out_col_phase    (out_col_phase),
      .out_col_write    (out_col_write),
      .out_col_mask     (out_col_mask),
      .out_act_valid    (out_act_valid),
      .out_act_bank     (out_act_bank),
      .out_act_phase    (out_act_phase),
      .out_pre_valid    (out_pre_valid),
      .out_pre_bank     (out_pre_bank),
      .out_pre_phase    (out_pre_phase),
      .pwr_cmd_valid    (pwr_cmd_valid),
      .pwr_cmd_rank     (pwr_cmd_rank),
      .pwr_cmd_op       (pwr_cmd_addr[PV_DA_OP_LSB+:PV_OP_W]),
      .capped_write_ready(capped_write_ready),
      .table_fill       (table_fill),
      .table_step       (table_step),
      .col_effect       (out_col_effect),
      .out_col_clocks   (out_col_clocks),
      .rdy_col          (rdy_col),
      .rdy_act          (rdy_act),
      .rdy_pre          (rdy_pre),
      .rdy_pre_closed   (rdy_pre_closed),
      .rdy_pre_free     (rdy_pre_free),
      .rdy_pre_pred     (rdy_pre_pred),
      .rdy_cost         (rdy_cost),
      .rdy_clocks       (rdy_clocks),
      .rdy_mask         (rdy_mask),
      .rdy_bank_code    (rdy_bank_code),
      .rdy_bank_pre_ok  (rdy_bank_pre_ok),
      .rdy_bank_pre_late(rdy_bank_pre_late),
      .rdy_bank_guard   (rdy_bank_guard),
      .rdy_bank_open    (rdy_bank_open),
      .rdy_class_code   (rdy_class_code),
      .rdy_read_code    (rdy_read_code),
      .rdy_bank_capped_fit(rdy_bank_capped_fit)
  );

  // The pick drops a request that pv_que changes in this cycle, and one whose kind or mask
  // changed after its readiness was computed. Both are formed from flops.
  wire [CANDS-1:0] cand_out = {que_wq_out, que_rq_out};
  reg [CANDS-1:0] rdy_write_q;
  reg [CANDS-1:0] cand_live;
  integer live_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdy_write_q <= {CANDS{1'b0}};
    end else begin
      rdy_write_q <= cand_write;
    end
  end

  always @(*) begin
    for (live_entry = 0; live_entry < CANDS; live_entry = live_entry + 1) begin
      cand_live[live_entry] = cand_present[live_entry] && !cand_out[live_entry] &&
          (cand_write[live_entry] == rdy_write_q[live_entry]) &&
          (cand_mask[live_entry*PV_MASK_W+:PV_MASK_W] ==
           rdy_mask[live_entry*PV_MASK_W+:PV_MASK_W]);
    end
  end

  // PRIORITY BITS
  // Age cap and class are registered with the readiness, so that the pick orders by the same
  // snapshot the readiness was computed from and the order is built from flops alone.
  reg [CANDS-1:0] cand_class;
  reg [CANDS-1:0] prio_capped_q;
  reg [CANDS-1:0] prio_class_q;
  integer class_rq;
  integer class_wq;

  always @(*) begin
    for (class_rq = 0; class_rq < RQ_DEPTH; class_rq = class_rq + 1) begin
      cand_class[class_rq] = rq_new[class_rq] ? new_class :
          (que_rq_qos[class_rq*PV_AXI_QOS_W+:PV_AXI_QOS_W] >= cfg_class_thr);
    end
    for (class_wq = 0; class_wq < WQ_DEPTH; class_wq = class_wq + 1) begin
      cand_class[WQ_FIRST+class_wq] =
          (que_wq_qos[class_wq*PV_AXI_QOS_W+:PV_AXI_QOS_W] >= cfg_class_thr);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prio_capped_q <= {CANDS{1'b0}};
      prio_class_q  <= {CANDS{1'b0}};
    end else begin
      prio_capped_q <= cand_capped;
      prio_class_q  <= cand_class;
    end
  end

  // AGE ORDER PER QUEUE
  wire [RQ_DEPTH*RQ_DEPTH-1:0] rq_older;
  wire [WQ_DEPTH*WQ_DEPTH-1:0] wq_older;

  pv_sch_age #(
      .DEPTH(RQ_DEPTH)
  ) u_rq_age (
      .clk  (clk),
      .rst_n(rst_n),
      .alloc(rq_new),
      .older(rq_older)
  );

  pv_sch_age #(
      .DEPTH(WQ_DEPTH)
  ) u_wq_age (
      .clk  (clk),
      .rst_n(rst_n),
      .alloc(que_wq_alloc),
      .older(wq_older)
  );

  // PICK STAGE
  // The gates of the next cycle reach the pick, so that a pick never meets a gate in its
  // bundle cycle.
  wire issue_open = pwr_init_done && !reg_upd_stop && eff_ready;
  wire pick_open = issue_open && !pwr_cmd_next;
  wire rq_read_open = !rdp_skip_next && !phy_rd_pause;
  wire wq_read_open = que_wq_rmw_room && !phy_rd_pause;

  // A released rank takes commands from the cycle after its claim falls, so the pick keeps the
  // claim of this cycle as well as that of the next.
  wire [PV_RANKS-1:0] pick_rank_open = ~(pwr_rank_block | pwr_block_next);

  wire pick_col_valid;
  wire [CAND_W-1:0] pick_col_index;
  wire [PV_PHASE_W-1:0] pick_col_phase;
  wire [PV_BANK_W-1:0] pick_col_bank;
  wire [PV_MASK_W-1:0] pick_col_mask;
  wire pick_col_write;
  wire [1:0] pick_col_clocks;
  wire [8*PV_CODE_W-1:0] pick_col_effect;
  wire pick_act_valid;
  wire [CAND_W-1:0] pick_act_index;
  wire [PV_PHASE_W-1:0] pick_act_phase;
  wire [PV_BANK_W-1:0] pick_act_bank;
  wire [PV_COST_W-1:0] pick_act_cost;
  wire pick_pre_valid;
  wire [CAND_W-1:0] pick_pre_index;
  wire [PV_BANK_W-1:0] pick_pre_bank;
  wire pick_pre_closed;
  wire [PV_CODE_W-1:0] rrd_s_code;
  wire [PV_CODE_W-1:0] rrd_l_code;
  wire [PV_RANKS*PV_MASK_W-1:0] fit_rank;
  wire guard_valid;
  wire guard_write;
  wire [RQ_W-1:0] guard_index;
  wire [PV_RANKS-1:0] rank_held;

  // The column command of the pick register selects its codes here, at the start of the next
  // pick, which keeps the table select out of the end of the pick loop.
  pv_sch_eff u_eff (
      .clk         (clk),
      .rst_n       (rst_n),
      .reg_cfg     (reg_cfg),
      .reg_upd_stop(reg_upd_stop),
      .eff_ready   (eff_ready),
      .table_fill  (table_fill),
      .table_step  (table_step),
      .pick_valid  (pick_col_valid),
      .pick_write  (pick_col_write),
      .pick_phase  (pick_col_phase),
      .pick_clocks (pick_col_clocks),
      .pick_effect (pick_col_effect),
      .out_valid   (out_col_valid),
      .out_write   (out_col_write),
      .out_phase   (out_col_phase),
      .out_clocks  (out_col_clocks),
      .out_effect  (out_col_effect)
  );

  // Read-queue winners
  wire rq_col_valid;
  wire [PV_TIER_W-1:0] rq_col_tier;
  wire [RQ_W-1:0] rq_col_index;
  wire [PV_PHASE_W-1:0] rq_col_phase;
  wire [PV_BANK_W-1:0] rq_col_bank;
  wire [PV_MASK_W-1:0] rq_col_mask;
  wire [1:0] rq_col_clocks;
  wire rq_col_write;
  wire rq_act_valid;
  wire [PV_TIER_W-1:0] rq_act_tier;
  wire [RQ_W-1:0] rq_act_index;
  wire [PV_PHASE_W-1:0] rq_act_phase;
  wire [PV_BANK_W-1:0] rq_act_bank;
  wire [PV_COST_W-1:0] rq_act_cost;
  wire rq_act_fits;
  wire rq_pre_valid;
  wire [PV_TIER_W-1:0] rq_pre_tier;
  wire [RQ_W-1:0] rq_pre_index;
  wire [PV_BANK_W-1:0] rq_pre_bank;
  wire rq_pre_closed;
  wire rq_pre_late;
  wire rq_guard_present;
  wire [PV_COST_W-1:0] rq_guard_cost;

  // Write-queue winners
  wire wq_col_valid;
  wire [PV_TIER_W-1:0] wq_col_tier;
  wire [RQ_W-1:0] wq_col_index;
  wire [PV_PHASE_W-1:0] wq_col_phase;
  wire [PV_BANK_W-1:0] wq_col_bank;
  wire [PV_MASK_W-1:0] wq_col_mask;
  wire [1:0] wq_col_clocks;
  wire wq_col_write;
  wire wq_act_valid;
  wire [PV_TIER_W-1:0] wq_act_tier;
  wire [RQ_W-1:0] wq_act_index;
  wire [PV_PHASE_W-1:0] wq_act_phase;
  wire [PV_BANK_W-1:0] wq_act_bank;
  wire [PV_COST_W-1:0] wq_act_cost;
  wire wq_act_fits;
  wire wq_pre_valid;
  wire [PV_TIER_W-1:0] wq_pre_tier;
  wire [RQ_W-1:0] wq_pre_index;
  wire [PV_BANK_W-1:0] wq_pre_bank;
  wire wq_pre_closed;
  wire wq_pre_late;
  wire wq_guard_present;
  wire [PV_COST_W-1:0] wq_guard_cost;

  pv_sch_pick #(
      .DEPTH  (RQ_DEPTH),
      .INDEX_W(RQ_W),
      .WRITES (0)
  ) u_rq_pick (
      .cand_live      (cand_live[0+:RQ_DEPTH]),
      .cand_elig      (cand_elig[0+:RQ_DEPTH]),
      .cand_alloc     (cand_alloc[0+:RQ_DEPTH]),
      .cand_capped    (prio_capped_q[0+:RQ_DEPTH]),
      .cand_class     (prio_class_q[0+:RQ_DEPTH]),
      .cand_write     (rdy_write_q[0+:RQ_DEPTH]),
      .bank_q         (bank_q[0+:RQ_DEPTH*PV_BANK_W]),
      .age_older      (rq_older),
      .rdy_col        (rdy_col[0+:RQ_DEPTH]),
      .rdy_act        (rdy_act[0+:RQ_DEPTH]),
      .rdy_pre        (rdy_pre[0+:RQ_DEPTH]),
      .rdy_pre_closed (rdy_pre_closed[0+:RQ_DEPTH]),
      .rdy_pre_free   (rdy_pre_free[0+:RQ_DEPTH]),
      .rdy_pre_pred   (rdy_pre_pred[0+:RQ_DEPTH]),
      .rdy_cost       (rdy_cost[0+:RQ_DEPTH*PV_COST_W]),
      .rdy_clocks     (rdy_clocks[0+:RQ_DEPTH*2]),
      .rdy_mask       (rdy_mask[0+:RQ_DEPTH*PV_MASK_W]),
      .rdy_bank_code  (rdy_read_code),
      .rdy_bank_pre_ok(rdy_bank_pre_ok),
      .rdy_bank_pre_late(rdy_bank_pre_late),
      .rdy_bank_guard (rdy_bank_guard),
      .rdy_bank_open  (rdy_bank_open),
      .rdy_class_code (rdy_class_code),
      .act_rrd_ahead  (act_rrd_ahead),
      .fit_rank       (fit_rank),
      .pick_col_valid (pick_col_valid),
      .pick_col_bank  (pick_col_bank),
      .pick_col_effect(pick_col_effect),
      .pick_act_valid (pick_act_valid),
      .pick_act_bank  (pick_act_bank),
      .rrd_s_code     (rrd_s_code),
      .rrd_l_code     (rrd_l_code),
      .pick_pre_valid (pick_pre_valid),
      .pick_pre_bank  (pick_pre_bank),
      .guard_valid    (guard_valid),
      .guard_here     (guard_valid && !guard_write),
      .guard_index    (guard_index),
      .rank_held      (rank_held),
      .issue_open     (pick_open),
      .rank_open      (pick_rank_open),
      .read_open      (rq_read_open),
      .col_valid      (rq_col_valid),
      .col_tier       (rq_col_tier),
      .col_index      (rq_col_index),
      .col_phase      (rq_col_phase),
      .col_bank       (rq_col_bank),
      .col_mask       (rq_col_mask),
      .col_clocks     (rq_col_clocks),
      .col_write      (rq_col_write),
      .act_valid      (rq_act_valid),
      .act_tier       (rq_act_tier),
      .act_index      (rq_act_index),
      .act_phase      (rq_act_phase),
      .act_bank       (rq_act_bank),
      .act_cost       (rq_act_cost),
      .act_fits       (rq_act_fits),
      .pre_valid      (rq_pre_valid),
      .pre_tier       (rq_pre_tier),
      .pre_index      (rq_pre_index),
      .pre_bank       (rq_pre_bank),
      .pre_closed     (rq_pre_closed),
      .pre_late       (rq_pre_late),
      .guard_present  (rq_guard_present),
      .guard_cost     (rq_guard_cost),
      .capped_write_ready(rq_capped_write_ready)
  );

  pv_sch_pick #(
      .DEPTH  (WQ_DEPTH),
      .INDEX_W(RQ_W),
      .WRITES (1)
  ) u_wq_pick (
      .cand_live      (cand_live[WQ_FIRST+:WQ_DEPTH]),
      .cand_elig      (cand_elig[WQ_FIRST+:WQ_DEPTH]),
      .cand_alloc     (cand_alloc[WQ_FIRST+:WQ_DEPTH]),
      .cand_capped    (prio_capped_q[WQ_FIRST+:WQ_DEPTH]),
      .cand_class     (prio_class_q[WQ_FIRST+:WQ_DEPTH]),
      .cand_write     (rdy_write_q[WQ_FIRST+:WQ_DEPTH]),
      .bank_q         (bank_q[WQ_FIRST*PV_BANK_W+:WQ_DEPTH*PV_BANK_W]),
      .age_older      (wq_older),
      .rdy_col        (rdy_col[WQ_FIRST+:WQ_DEPTH]),
      .rdy_act        (rdy_act[WQ_FIRST+:WQ_DEPTH]),
      .rdy_pre        (rdy_pre[WQ_FIRST+:WQ_DEPTH]),
      .rdy_pre_closed (rdy_pre_closed[WQ_FIRST+:WQ_DEPTH]),
      .rdy_pre_free   (rdy_pre_free[WQ_FIRST+:WQ_DEPTH]),
      .rdy_pre_pred   (rdy_pre_pred[WQ_FIRST+:WQ_DEPTH]),
      .rdy_cost       (rdy_cost[WQ_FIRST*PV_COST_W+:WQ_DEPTH*PV_COST_W]),
      .rdy_clocks     (rdy_clocks[WQ_FIRST*2+:WQ_DEPTH*2]),
      .rdy_mask       (rdy_mask[WQ_FIRST*PV_MASK_W+:WQ_DEPTH*PV_MASK_W]),
      .rdy_bank_code  (rdy_bank_code),
      .rdy_bank_pre_ok(rdy_bank_pre_ok),
      .rdy_bank_pre_late(rdy_bank_pre_late),
      .rdy_bank_guard (rdy_bank_guard),
      .rdy_bank_open  (rdy_bank_open),
      .rdy_class_code (rdy_class_code),
      .act_rrd_ahead  (act_rrd_ahead),
      .fit_rank       (fit_rank),
      .pick_col_valid (pick_col_valid),
      .pick_col_bank  (pick_col_bank),
      .pick_col_effect(pick_col_effect),
      .pick_act_valid (pick_act_valid),
      .pick_act_bank  (pick_act_bank),
      .rrd_s_code     (rrd_s_code),
      .rrd_l_code     (rrd_l_code),
      .pick_pre_valid (pick_pre_valid),
      .pick_pre_bank  (pick_pre_bank),
      .guard_valid    (guard_valid),
      .guard_here     (guard_valid && guard_write),
      .guard_index    (guard_index),
      .rank_held      (rank_held),
      .issue_open     (pick_open),
      .rank_open      (pick_rank_open),
      .read_open      (wq_read_open),
      .col_valid      (wq_col_valid),
      .col_tier       (wq_col_tier),
      .col_index      (wq_col_index),
      .col_phase      (wq_col_phase),
      .col_bank       (wq_col_bank),
      .col_mask       (wq_col_mask),
      .col_clocks     (wq_col_clocks),
      .col_write      (wq_col_write),
      .act_valid      (wq_act_valid),
      .act_tier       (wq_act_tier),
      .act_index      (wq_act_index),
      .act_phase      (wq_act_phase),
      .act_bank       (wq_act_bank),
      .act_cost       (wq_act_cost),
      .act_fits       (wq_act_fits),
      .pre_valid      (wq_pre_valid),
      .pre_tier       (wq_pre_tier),
      .pre_index      (wq_pre_index),
      .pre_bank       (wq_pre_bank),
      .pre_closed     (wq_pre_closed),
      .pre_late       (wq_pre_late),
      .guard_present  (wq_guard_present),
      .guard_cost     (wq_guard_cost),
      .capped_write_ready(capped_write_ready)
  );

  // CHOICE AND PICK REGISTER
  pv_sch_sel #(
      .RQ_DEPTH(RQ_DEPTH)
  ) u_sel (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_cfg          (reg_cfg),
      .write_mode       (write_mode_q),
      .act_fit_ahead    (act_fit_ahead),
      .act_hold         (act_hold),
      .table_fill       (table_fill),
      .table_phase      (table_step[1:0]),
      .rq_col_valid     (rq_col_valid),
      .rq_col_tier      (rq_col_tier),
      .rq_col_index     (rq_col_index),
      .rq_col_phase     (rq_col_phase),
      .rq_col_bank      (rq_col_bank),
      .rq_col_mask      (rq_col_mask),
      .rq_col_clocks    (rq_col_clocks),
      .rq_col_write     (rq_col_write),
      .wq_col_valid     (wq_col_valid),
      .wq_col_tier      (wq_col_tier),
      .wq_col_index     (wq_col_index),
      .wq_col_phase     (wq_col_phase),
      .wq_col_bank      (wq_col_bank),
      .wq_col_mask      (wq_col_mask),
      .wq_col_clocks    (wq_col_clocks),
      .wq_col_write     (wq_col_write),
      .rq_act_valid     (rq_act_valid),
      .rq_act_tier      (rq_act_tier),
      .rq_act_index     (rq_act_index),
      .rq_act_phase     (rq_act_phase),
      .rq_act_bank      (rq_act_bank),
      .rq_act_cost      (rq_act_cost),
      .rq_act_fits      (rq_act_fits),
      .wq_act_valid     (wq_act_valid),
      .wq_act_tier      (wq_act_tier),
      .wq_act_index     (wq_act_index),
      .wq_act_phase     (wq_act_phase),
      .wq_act_bank      (wq_act_bank),
      .wq_act_cost      (wq_act_cost),
      .wq_act_fits      (wq_act_fits),
      .rq_pre_valid     (rq_pre_valid),
      .rq_pre_tier      (rq_pre_tier),
      .rq_pre_index     (rq_pre_index),
      .rq_pre_bank      (rq_pre_bank),
      .rq_pre_closed    (rq_pre_closed),
      .rq_pre_late      (rq_pre_late),
      .wq_pre_valid     (wq_pre_valid),
      .wq_pre_tier      (wq_pre_tier),
      .wq_pre_index     (wq_pre_index),
      .wq_pre_bank      (wq_pre_bank),
      .wq_pre_closed    (wq_pre_closed),
      .wq_pre_late      (wq_pre_late),
      .rq_guard_present (rq_guard_present),
      .wq_guard_present (wq_guard_present),
      .rq_guard_cost    (rq_guard_cost),
      .wq_guard_cost    (wq_guard_cost),
      .pick_col_valid   (pick_col_valid),
      .pick_col_index   (pick_col_index),
      .pick_col_phase   (pick_col_phase),
      .pick_col_bank    (pick_col_bank),
      .pick_col_mask    (pick_col_mask),
      .pick_col_write   (pick_col_write),
      .pick_col_clocks  (pick_col_clocks),
      .pick_act_valid   (pick_act_valid),
      .pick_act_index   (pick_act_index),
      .pick_act_phase   (pick_act_phase),
      .pick_act_bank    (pick_act_bank),
      .pick_act_cost    (pick_act_cost),
      .pick_pre_valid   (pick_pre_valid),
      .pick_pre_index   (pick_pre_index),
      .pick_pre_bank    (pick_pre_bank),
      .pick_pre_closed  (pick_pre_closed),
      .rrd_s_code       (rrd_s_code),
      .rrd_l_code       (rrd_l_code),
      .fit_rank         (fit_rank),
      .guard_valid      (guard_valid),
      .guard_write      (guard_write),
      .guard_index      (guard_index),
      .rank_held        (rank_held),
      .sch_starve       (sch_starve)
  );

  // BUNDLE STAGE
  // The PRE and ACT of the bundle are those in the pick register. The PRE's capped bit marks the
  // latch, and the ACT's marks a row opened with no latch.
  assign out_pre_capped = prio_capped_q[pick_pre_index];
  wire pick_act_capped = prio_capped_q[pick_act_index];
  assign out_act_capped = pick_act_capped;

  pv_sch_out #(
      .RQ_DEPTH(RQ_DEPTH),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_out (
      .pick_col_valid (pick_col_valid),
      .pick_col_index (pick_col_index),
      .pick_col_phase (pick_col_phase),
      .pick_col_bank  (pick_col_bank),
      .pick_col_mask  (pick_col_mask),
      .pick_col_write (pick_col_write),
      .pick_act_valid (pick_act_valid),
      .pick_act_index (pick_act_index),
      .pick_act_phase (pick_act_phase),
      .pick_act_bank  (pick_act_bank),
      .pick_act_cost  (pick_act_cost),
      .pick_act_capped(pick_act_capped),
      .pick_pre_valid (pick_pre_valid),
      .pick_pre_index (pick_pre_index),
      .pick_pre_bank  (pick_pre_bank),
      .pick_pre_closed(pick_pre_closed),
      .cand_valid_q   (cand_valid_q),
      .bank_q         (bank_q),
      .cand_row_q     (cand_row_q),
      .cand_col_q     (cand_col_q),
      .cand_wide_q    (cand_wide_q),
      .rq_pred_q      (rq_pred_q),
      .rq_slot_q      (rq_slot_q),
      .st_open_mask_q (st_open_mask_q),
      .st_lat_valid_q (st_lat_valid_q),
      .st_lat_mask_q  (st_lat_mask_q),
      .st_lat_own_q   (st_lat_own_q),
      .bnk_col_now    (bnk_col_now),
      .bnk_act_now    (bnk_act_now),
      .bnk_pre_now    (bnk_pre_now),
      .bst_col_now    (bst_col_now),
      .act_rrd_now    (act_rrd_now),
      .act_fit_now    (act_fit_now),
      .cfg_fullrow    (cfg_fullrow),
      .issue_open     (issue_open && !pwr_cmd_valid),
      .rank_open      (~pwr_rank_block),
      .rdp_skip_rd    (rdp_skip_rd),
      .phy_rd_pause   (phy_rd_pause),
      .pwr_cmd_valid  (pwr_cmd_valid),
      .pwr_cmd_rank   (pwr_cmd_rank),
      .pwr_cmd_addr   (pwr_cmd_addr),
      .sch_cmd_valid  (sch_cmd_valid),
      .sch_cmd_rank   (sch_cmd_rank),
      .sch_cmd_addr   (sch_cmd_addr),
      .sch_col_valid  (sch_col_valid),
      .sch_col_phase  (sch_col_phase),
      .sch_col_kind   (sch_col_kind),
      .sch_col_entry  (sch_col_entry),
      .sch_col_dest   (sch_col_dest),
      .sch_col_mask   (sch_col_mask),
      .sch_col_line   (sch_col_line),
      .sch_act_valid  (sch_act_valid),
      .sch_act_mask   (sch_act_mask),
      .sch_pre_row    (sch_pre_row),
      .out_col_valid  (out_col_valid),
      .out_col_index  (out_col_index),
      .out_col_bank   (out_col_bank),
      .out_col_phase  (out_col_phase),
      .out_col_write  (out_col_write),
      .out_col_mask   (out_col_mask),
      .out_act_valid  (out_act_valid),
      .out_act_bank   (out_act_bank),
      .out_act_phase  (out_act_phase),
      .out_act_row    (out_act_row),
      .out_pre_valid  (out_pre_valid),
      .out_pre_bank   (out_pre_bank),
      .out_pre_phase  (out_pre_phase),
      .out_pre_mask   (out_pre_mask),
      .out_pre_row    (out_pre_row)
  );

  // COLUMN PICK FOR PV_QUE
  assign sch_pick_col_valid = pick_col_valid;
  assign sch_pick_col_wq = (pick_col_index >= WQ_FIRST_INDEX);
  assign sch_pick_col_entry = pick_col_index[RQ_W-1:0];

  // UPDATE HANDSHAKE
  // The bundle stage issues nothing while the stop is high, so quiet follows it by a cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_quiet <= 1'b0;
    end else begin
      sch_quiet <= reg_upd_stop;
    end
  end

endmodule
