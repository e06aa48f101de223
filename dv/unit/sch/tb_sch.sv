module tb_sch;
  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"
  `include "pv_timer.vh"
  `include "pv_sch_cand.vh"

  // The layout depths are tested through -GRQ_DEPTH and -GWQ_DEPTH
  parameter int RQ_DEPTH = PV_RQ_DEPTH;
  parameter int WQ_DEPTH = PV_WQ_DEPTH;
  localparam int RQ_W = $clog2(RQ_DEPTH);
  localparam int WQ_W = $clog2(WQ_DEPTH);
  localparam int CANDS = RQ_DEPTH + WQ_DEPTH;
  localparam int WQ_FIRST = RQ_DEPTH;
  localparam int ISSUE_BOUND = 6000;  // cycles any queued request may wait

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // CONFIGURATION
  logic [PV_CFG_W-1:0] reg_cfg;
  int t_rcd, t_rp, t_ras, t_rc, t_rrd_s, t_rrd_l, t_faw, t_rtp, t_wr, t_ccd_s, t_ccd_l;
  int t_wtr_s, t_wtr_l, t_rtw, t_rtrs, cl, cwl;
  int wm_high, wm_low, age_cap, class_thr;
  bit fullrow;

  function automatic void timing_defaults();
    t_rcd = 22; t_rp = 22; t_ras = 52; t_rc = 74; t_rrd_s = 4; t_rrd_l = 8; t_faw = 34;
    t_rtp = 12; t_wr = 24; t_ccd_s = 4; t_ccd_l = 8; t_wtr_s = 4; t_wtr_l = 12; t_rtw = 4;
    t_rtrs = 2; cl = 22; cwl = 16;
    wm_high = 32; wm_low = 8; age_cap = 256; class_thr = 15;
    fullrow = 1'b0;
  endfunction

  function automatic void timing_random();
    t_rcd = $urandom_range(30, 8); t_rp = $urandom_range(30, 8); t_ras = $urandom_range(60, 20);
    t_rc = t_ras + t_rp + $urandom_range(10, 0);
    t_rrd_s = $urandom_range(8, 2); t_rrd_l = t_rrd_s + $urandom_range(6, 0);
    t_faw = $urandom_range(64, 16); t_rtp = $urandom_range(14, 4); t_wr = $urandom_range(30, 8);
    t_ccd_s = $urandom_range(6, 2); t_ccd_l = t_ccd_s + $urandom_range(6, 0);
    t_wtr_s = $urandom_range(6, 2); t_wtr_l = t_wtr_s + $urandom_range(8, 0);
    t_rtw = $urandom_range(8, 1); t_rtrs = $urandom_range(4, 1);
    cl = $urandom_range(30, 14); cwl = $urandom_range(24, 10);
    $display("timing tRCD %0d tRP %0d tRAS %0d tRC %0d tRRD %0d/%0d tFAW %0d tRTP %0d tWR %0d",
             t_rcd, t_rp, t_ras, t_rc, t_rrd_s, t_rrd_l, t_faw, t_rtp, t_wr);
    $display("       tCCD %0d/%0d tWTR %0d/%0d tRTW %0d tRTRS %0d CL %0d CWL %0d", t_ccd_s,
             t_ccd_l, t_wtr_s, t_wtr_l, t_rtw, t_rtrs, cl, cwl);
  endfunction

  function automatic void pack_cfg();
    reg_cfg = '0;
    reg_cfg[PV_CFG_TRCD+:8] = t_rcd;
    reg_cfg[PV_CFG_TRP+:8] = t_rp;
    reg_cfg[PV_CFG_TRAS+:8] = t_ras;
    reg_cfg[PV_CFG_TRC+:8] = t_rc;
    reg_cfg[PV_CFG_TRRD_S+:8] = t_rrd_s;
    reg_cfg[PV_CFG_TRRD_L+:8] = t_rrd_l;
    reg_cfg[PV_CFG_TFAW+:8] = t_faw;
    reg_cfg[PV_CFG_TRTP+:8] = t_rtp;
    reg_cfg[PV_CFG_TWR+:8] = t_wr;
    reg_cfg[PV_CFG_TCCD_S+:8] = t_ccd_s;
    reg_cfg[PV_CFG_TCCD_L+:8] = t_ccd_l;
    reg_cfg[PV_CFG_TWTR_S+:8] = t_wtr_s;
    reg_cfg[PV_CFG_TWTR_L+:8] = t_wtr_l;
    reg_cfg[PV_CFG_TRTW+:8] = t_rtw;
    reg_cfg[PV_CFG_TRTRS+:8] = t_rtrs;
    reg_cfg[PV_CFG_TMRD+:8] = 8;
    reg_cfg[PV_CFG_CL+:8] = cl;
    reg_cfg[PV_CFG_CWL+:8] = cwl;
    reg_cfg[PV_CFG_RDLAT+:8] = cl;
    reg_cfg[PV_CFG_WRLAT+:8] = cwl;
    reg_cfg[PV_CFG_TXP+:8] = 10;
    reg_cfg[PV_CFG_TCKE+:8] = 8;
    reg_cfg[PV_CFG_TRFC+:12] = 560;
    reg_cfg[PV_CFG_TXS+:12] = 576;
    reg_cfg[PV_CFG_TREFI+:16] = 6240;
    reg_cfg[PV_CFG_TZQ+:12] = 128;
    reg_cfg[PV_CFG_TXPR+:12] = 576;
    reg_cfg[PV_CFG_PD_IDLE+:16] = 64;
    reg_cfg[PV_CFG_WM_HIGH+:6] = wm_high;
    reg_cfg[PV_CFG_WM_LOW+:6] = wm_low;
    reg_cfg[PV_CFG_AGE_CAP+:10] = age_cap;
    reg_cfg[PV_CFG_FULLROW] = fullrow;
    reg_cfg[PV_CFG_QOS_THR+:4] = class_thr;
    reg_cfg[PV_CFG_PRED_EN] = 1'b1;
    reg_cfg[PV_CFG_COAL_EN] = 1'b1;
    reg_cfg[PV_CFG_SCRUB_EN] = 1'b1;
    reg_cfg[PV_CFG_REF_EN] = 1'b1;
  endfunction

  // QUEUE VIEW, DRIVEN BY THE QUEUE MODEL
  logic [RQ_DEPTH-1:0]                  que_rq_valid;
  logic [RQ_DEPTH-1:0]                  que_rq_out;
  logic [RQ_DEPTH-1:0]                  que_rq_capped;
  logic [RQ_DEPTH-1:0]                  que_rq_both;
  logic [RQ_DEPTH*PV_BANK_W-1:0]        que_rq_bank;
  logic [RQ_DEPTH*PV_ROW_W-1:0]         que_rq_row;
  logic [RQ_DEPTH*PV_COL_W-1:0]         que_rq_col;
  logic [RQ_DEPTH*PV_MASK_W-1:0]        que_rq_mask;
  logic [RQ_DEPTH*PV_MASK_W-1:0]        que_rq_pred = '0;
  logic [RQ_DEPTH*PV_SLOT_W-1:0]        que_rq_slot;
  logic [RQ_DEPTH*PV_AXI_QOS_W-1:0]     que_rq_qos;
  logic                                 que_rq_new;
  logic [RQ_W-1:0]                      que_rq_new_entry;
  logic [PV_BANK_W-1:0]                 que_rq_new_bank;
  logic [PV_ROW_W-1:0]                  que_rq_new_row;
  logic [PV_MASK_W-1:0]                 que_rq_new_mask;
  logic [PV_MASK_W-1:0]                 que_rq_new_pred = '0;
  logic [PV_AXI_QOS_W-1:0]              que_rq_new_qos;
  logic [WQ_DEPTH-1:0]                  que_wq_valid;
  logic [WQ_DEPTH-1:0]                  que_wq_out;
  logic [WQ_DEPTH-1:0]                  que_wq_ready;
  logic [WQ_DEPTH-1:0]                  que_wq_rmw;
  logic [WQ_DEPTH-1:0]                  que_wq_capped;
  logic [WQ_DEPTH-1:0]                  que_wq_alloc;
  logic [WQ_DEPTH*PV_BANK_W-1:0]        que_wq_bank;
  logic [WQ_DEPTH*PV_ROW_W-1:0]         que_wq_row;
  logic [WQ_DEPTH*PV_COL_W-1:0]         que_wq_col;
  logic [WQ_DEPTH*PV_MASK_W-1:0]        que_wq_mask;
  logic [WQ_DEPTH*PV_MASK_W-1:0]        que_wq_rmw_mask;
  logic [WQ_DEPTH*PV_AXI_QOS_W-1:0]     que_wq_qos;
  logic [WQ_W:0]                        que_wq_count;
  logic                                 que_wq_rmw_room;

  // POWER AND DATA PATH STAND-INS
  // The tasks set the next values, and the registers below present them a cycle later, so
  // pv_sch sees each gate one cycle ahead as it does from pv_pwr and pv_rdp.
  logic                   reg_upd_stop = 1'b0;
  logic                   pwr_cmd_next = 1'b0;
  logic [PV_RANK_W-1:0]   pwr_cmd_rank_next = '0;
  logic [PV_DFI_ADDR_W-1:0] pwr_cmd_addr_next = '0;
  logic [PV_RANKS-1:0]    pwr_block_next = '0;
  logic                   rdp_skip_next = 1'b0;
  logic                   pwr_cmd_valid = 1'b0;
  logic [PV_RANK_W-1:0]   pwr_cmd_rank = '0;
  logic [PV_DFI_ADDR_W-1:0] pwr_cmd_addr = '0;
  logic [PV_RANKS-1:0]    pwr_rank_block = '0;
  logic                   pwr_init_done = 1'b0;
  logic                   rdp_skip_rd = 1'b0;
  logic                   phy_rd_pause = 1'b0;

  always @(posedge clk) begin
    pwr_cmd_valid <= pwr_cmd_next;
    pwr_cmd_rank <= pwr_cmd_rank_next;
    pwr_cmd_addr <= pwr_cmd_addr_next;
    pwr_rank_block <= pwr_block_next;
    rdp_skip_rd <= rdp_skip_next;
  end

  // COMMAND GROUP WIRING
  // The four units are connected by port name, as at the top level.
  wire [PV_BANKS-1:0]                      bnk_open;
  wire [PV_BANKS*PV_ROW_W-1:0]             bnk_row;
  wire [PV_BANKS*PV_MASK_W-1:0]            bnk_open_mask;
  wire [PV_BANKS-1:0]                      bnk_lat_valid;
  wire [PV_BANKS*PV_MASK_W-1:0]            bnk_lat_mask;
  wire [PV_BANKS*PV_ROW_W-1:0]             bnk_lat_row;
  wire [PV_BANKS*PV_CODE_W-1:0]            bnk_col_ahead;
  wire [PV_BANKS*PV_CODE_W-1:0]            bnk_act_ahead;
  wire [PV_BANKS*PV_CODE_W-1:0]            bnk_pre_ahead;
  wire [PV_BANKS*PV_CODE_W-1:0]            bnk_col_now;
  wire [PV_BANKS*PV_CODE_W-1:0]            bnk_act_now;
  wire [PV_BANKS*PV_CODE_W-1:0]            bnk_pre_now;
  wire [PV_COL_CLASSES*PV_CODE_W-1:0]      bst_col_ahead;
  wire [PV_COL_CLASSES*PV_CODE_W-1:0]      bst_col_now;
  wire [PV_RRD_GROUPS*PV_CODE_W-1:0]       act_rrd_ahead;
  wire [PV_RRD_GROUPS*PV_CODE_W-1:0]       act_rrd_now;
  wire [PV_RANKS*2*PV_MASK_W*PV_CODE_W-1:0] act_fit_ahead;
  wire [PV_RANKS*PV_MASK_W*PV_CODE_W-1:0]  act_fit_now;
  wire [PV_RANKS-1:0]                      act_hold;
  wire [PV_RANKS-1:0]                      sch_starve;
  wire [PV_ROW_W-1:0]                      sch_pre_row;
  wire [PV_PHASES-1:0]                     sch_cmd_valid;
  wire [PV_PHASES*PV_RANK_W-1:0]           sch_cmd_rank;
  wire [PV_PHASES*PV_DFI_ADDR_W-1:0]       sch_cmd_addr;
  wire                                     sch_col_valid;
  wire [PV_PHASE_W-1:0]                    sch_col_phase;
  wire [PV_KIND_W-1:0]                     sch_col_kind;
  wire [RQ_W-1:0]                          sch_col_entry;
  wire [PV_DEST_W-1:0]                     sch_col_dest;
  wire [PV_MASK_W-1:0]                     sch_col_mask;
  wire [PV_LINE_W-1:0]                     sch_col_line;
  wire                                     sch_act_valid;
  wire [PV_MASK_W-1:0]                     sch_act_mask;
  wire                                     sch_quiet;
  wire                                     sch_pick_col_valid;
  wire                                     sch_pick_col_wq;
  wire [RQ_W-1:0]                          sch_pick_col_entry;
  wire [PV_RANKS-1:0]                      bnk_rank_closed;
  wire [PV_RANKS-1:0]                      bnk_rank_prea_ok;
  wire [PV_RANKS-1:0]                      bst_rank_quiet;

  pv_sch #(
      .RQ_DEPTH(RQ_DEPTH),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_sch (.*);
  pv_bnk u_bnk (.*);
  pv_act u_act (.*);
  pv_bst u_bst (.*);

  // BUNDLE ASSERTIONS
  assert property (@(posedge clk) disable iff (!rst_n) sch_col_valid |-> sch_cmd_valid[sch_col_phase])
  else fail("sch_col_valid without a command in its phase");
  assert property (@(posedge clk) disable iff (!rst_n) !pwr_init_done |-> sch_cmd_valid == '0)
  else fail("command before pwr_init_done");

  // CHECK BOOKKEEPING
  int errors = 0;
  int cycle = 0;
  string test_name;
  int seed;
  int rule_count[string];

  // A test that has failed this often is ended, so a broken pick does not run out the clock
  localparam int ERROR_LIMIT = 1000;
  bit stop_test = 1'b0;  // a watchdog or the error limit ended the test

  function automatic void fail(string message);
    errors++;
    if (errors <= 25) $display("ERROR cycle %0d: %s", cycle, message);
    if (errors == ERROR_LIMIT) begin
      $display("ERROR cycle %0d: %0d errors, test ended", cycle, ERROR_LIMIT);
      stop_test = 1'b1;
    end
  endfunction

  function automatic void violation(string rule, string detail);
    if (!rule_count.exists(rule)) rule_count[rule] = 0;
    rule_count[rule]++;
    fail($sformatf("%s violated: %s", rule, detail));
  endfunction

  function automatic int half_up(bit [7:0] mask);
    return ($countones(mask) + 1) / 2;
  endfunction

  // QUEUE MODEL
  typedef struct packed {
    bit        valid;
    bit [5:0]  bank;
    bit [15:0] row;
    bit [6:0]  col;
    bit [7:0]  mask;
    bit [3:0]  qos;
    bit        ready;  // write only
    bit        both;   // read only
    bit        capped; // age cap reached early, as at a port arbiter
    bit        rmw;    // write only: an RMW or scrub read of rmw_mask is wanted
    bit [7:0]  rmw_mask;
    int        alloc_at;
    int        free_at;
    int        new_at;  // new-entry port of a read, allocation pulse of a write
  } entry_t;

  entry_t rq[RQ_DEPTH];
  entry_t wq[WQ_DEPTH];
  int rd_issued, wr_issued, rd_beats;
  int rd_latency_max, wr_latency_max;
  bit qos_random = 1'b1;
  int war_hold[WQ_DEPTH];  // read entry that holds the write back, or -1
  // A join or merge puts the entry out of the pick in its cycle and changes the mask from the
  // next, as pv_que does. One read and one write entry are written a cycle, so entries added
  // together reach the view in turn.
  int rq_out_at[RQ_DEPTH];
  int rq_widen_at[RQ_DEPTH];
  bit [7:0] rq_widen_mask[RQ_DEPTH];
  int wq_out_at[WQ_DEPTH];
  int wq_widen_at[WQ_DEPTH];
  bit [7:0] wq_widen_mask[WQ_DEPTH];
  int rq_new_next, wq_new_next;
  int join_percent = 0;  // cycles with a join try on the picked read
  int join_entry = -1;
  bit [7:0] join_words;
  int join_tries, join_own;

  function automatic bit [28:0] entry_line(entry_t entry);
    return {entry.bank[5:4], entry.row, entry.bank[1:0], entry.col, entry.bank[3:2]};
  endfunction

  function automatic int free_rq();
    for (int e = 0; e < RQ_DEPTH; e++)
      if (!rq[e].valid && cycle - rq[e].free_at >= 2) return e;
    return -1;
  endfunction

  function automatic int free_wq();
    for (int e = 0; e < WQ_DEPTH; e++)
      if (!wq[e].valid && cycle - wq[e].free_at >= 2) return e;
    return -1;
  endfunction

  function automatic int rq_count();
    int count = 0;
    for (int e = 0; e < RQ_DEPTH; e++) count += rq[e].valid;
    return count;
  endfunction

  function automatic int wq_count();
    int count = 0;
    for (int e = 0; e < WQ_DEPTH; e++) count += wq[e].valid;
    return count;
  endfunction

  function automatic int add_read(bit [5:0] bank, bit [15:0] row, bit [6:0] col, bit [7:0] mask);
    int e = free_rq();
    int new_at = (rq_new_next > cycle) ? rq_new_next : cycle;
    if (e < 0) return -1;
    rq_new_next = new_at + 1;
    rq[e] = '{valid: 1'b1, bank: bank, row: row, col: col, mask: mask, qos: qos_random ? 4'($urandom_range(15, 0)) : 4'd0,
              ready: 1'b1, both: 1'b0, capped: 1'b0, rmw: 1'b0, rmw_mask: 8'd0, alloc_at: cycle,
              free_at: 0, new_at: new_at};
    rq_out_at[e] = -1;
    rq_widen_at[e] = -1;
    return e;
  endfunction

  function automatic int add_write(bit [5:0] bank, bit [15:0] row, bit [6:0] col, bit [7:0] mask);
    int e = free_wq();
    int new_at = (wq_new_next > cycle) ? wq_new_next : cycle;
    if (e < 0) return -1;
    wq_new_next = new_at + 1;
    wq[e] = '{valid: 1'b1, bank: bank, row: row, col: col, mask: mask, qos: qos_random ? 4'($urandom_range(15, 0)) : 4'd0,
              ready: 1'b1, both: 1'b0, capped: 1'b0, rmw: 1'b0, rmw_mask: 8'd0, alloc_at: cycle,
              free_at: 0, new_at: new_at};
    wq_out_at[e] = -1;
    wq_widen_at[e] = -1;
    return e;
  endfunction

  // RMW AND SCRUB READS
  // A write entry with partial words, or a scrub entry, asks for a read of rmw_mask first. The
  // read is in flight from its column command until the modeled fill return, and the write is
  // ready after that. que_wq_rmw stays up below PV_FILL_DEPTH reads in flight and
  // que_wq_rmw_room below PV_FILL_DEPTH-1, because one more can still be in the pick register.
  int rmw_inflight, rmw_issued, rmw_peak;
  int fill_at[WQ_DEPTH];  // cycle of the entry's fill return, or -1
  bit room_before;  // que_wq_rmw_room of the previous cycle, the pick's view

  function automatic int add_rmw(bit [5:0] bank, bit [15:0] row, bit [6:0] col, bit [7:0] mask,
                                 bit [7:0] rmw_mask);
    int e = add_write(bank, row, col, mask | rmw_mask);
    if (e < 0) return -1;
    wq[e].rmw = 1'b1;
    wq[e].rmw_mask = rmw_mask;
    wq[e].ready = 1'b0;
    return e;
  endfunction

  function automatic int fill_delay();
    return (cl + 12) / 4 + 4 + $urandom_range(3, 0);
  endfunction

  function automatic void fill_update();
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (fill_at[e] != cycle) continue;
      fill_at[e] = -1;
      rmw_inflight--;
      if (wq[e].valid && war_hold[e] < 0) wq[e].ready = 1'b1;
    end
  endfunction

  function automatic bit rq_shown(int e);
    return rq[e].valid && rq[e].new_at < cycle;
  endfunction

  function automatic bit wq_shown(int e);
    return wq[e].valid && wq[e].new_at <= cycle;
  endfunction

  // Join or merge in this cycle, which widens the entry's mask to the given one from the next
  function automatic void join_read(int e, bit [7:0] mask);
    rq_out_at[e] = cycle;
    rq_widen_at[e] = cycle + 1;
    rq_widen_mask[e] = mask;
  endfunction

  function automatic void merge_write(int e, bit [7:0] mask);
    wq_out_at[e] = cycle;
    wq_widen_at[e] = cycle + 1;
    wq_widen_mask[e] = mask;
  endfunction

  function automatic void drive_view();
    que_rq_new = 1'b0;
    que_rq_new_entry = '0;
    que_rq_new_bank = '0;
    que_rq_new_row = '0;
    que_rq_new_mask = '0;
    que_rq_new_qos = '0;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (rq[e].valid && rq_widen_at[e] == cycle) rq[e].mask = rq_widen_mask[e];
      if (rq[e].valid && rq[e].new_at == cycle) begin
        que_rq_new = 1'b1;
        que_rq_new_entry = e;
        que_rq_new_bank = rq[e].bank;
        que_rq_new_row = rq[e].row;
        que_rq_new_mask = rq[e].mask;
        que_rq_new_qos = rq[e].qos;
      end
      que_rq_valid[e] = rq_shown(e);
      que_rq_out[e] = rq_shown(e) && rq_out_at[e] == cycle;
      que_rq_capped[e] = rq_shown(e) && (rq[e].capped || cycle - rq[e].alloc_at >= age_cap);
      que_rq_both[e] = rq_shown(e) && rq[e].both;
      que_rq_bank[6*e+:6] = rq[e].bank;
      que_rq_row[16*e+:16] = rq[e].row;
      que_rq_col[7*e+:7] = rq[e].col;
      que_rq_mask[8*e+:8] = rq[e].mask;
      que_rq_slot[7*e+:7] = 7'(e);
      que_rq_qos[4*e+:4] = rq[e].qos;
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (wq[e].valid && wq_widen_at[e] == cycle) wq[e].mask = wq_widen_mask[e];
      que_wq_valid[e] = wq_shown(e);
      que_wq_out[e] = wq_shown(e) && wq_out_at[e] == cycle;
      que_wq_ready[e] = wq_shown(e) && wq[e].ready;
      que_wq_rmw[e] = wq_shown(e) && wq[e].rmw && rmw_inflight < PV_FILL_DEPTH;
      que_wq_capped[e] = wq_shown(e) && (wq[e].capped || cycle - wq[e].alloc_at >= age_cap);
      que_wq_alloc[e] = wq_shown(e) && wq[e].new_at == cycle;
      que_wq_bank[6*e+:6] = wq[e].bank;
      que_wq_row[16*e+:16] = wq[e].row;
      que_wq_col[7*e+:7] = wq[e].col;
      que_wq_mask[8*e+:8] = wq[e].mask;
      que_wq_rmw_mask[8*e+:8] = wq[e].rmw ? wq[e].rmw_mask : 8'd0;
      que_wq_qos[4*e+:4] = wq[e].qos;
    end
    que_wq_count = $countones(que_wq_valid);
    que_wq_rmw_room = rmw_inflight < PV_FILL_DEPTH - 1;
  endfunction

  // DEVICE TIMING MODEL
  localparam int NEVER = -100000;

  bit        bank_open     [PV_BANKS];
  bit [15:0] bank_row      [PV_BANKS];
  bit [7:0]  bank_sectors  [PV_BANKS];
  bit        bank_lat_valid[PV_BANKS];
  bit [7:0]  bank_lat_mask [PV_BANKS];
  bit [15:0] bank_lat_row  [PV_BANKS];  // row of the request the PRE was picked for
  bit        bank_lat_capped[PV_BANKS];  // latched or opened for a capped request, no column since
  bit        bank_unused   [PV_BANKS];  // no column command since the latch or the unlatched ACT
  int        bank_new_at   [PV_BANKS];  // cycle of the last PRE or unlatched ACT
  bit [15:0] model_pre_row = '0;  // row of the PRE in the pick register, from the pick model
  bit        model_pre_capped = 1'b0;  // its request was capped when the PRE issued
  bit        model_act_capped = 1'b0;  // the same for the ACT in the pick register
  int        bank_act_at   [PV_BANKS];
  int        bank_close_at [PV_BANKS];
  int        bank_rd_at    [PV_BANKS];
  int        bank_wr_free  [PV_BANKS];  // earliest PRE after the last WR
  int        rank_act_at   [PV_RANKS][PV_BGS];
  int        rank_rd_at    [PV_RANKS][PV_BGS];
  int        rank_wr_at    [PV_RANKS][PV_BGS];
  int        rank_wtr_from [PV_RANKS][PV_BGS];  // WR time + CWL + ceil(n/2)

  typedef struct packed {
    int time_at;
    int cost;
  } act_t;
  act_t act_history[PV_RANKS][$];
  int   act_count, act_sectors, act_window_peak;
  int   pre_count;

  typedef struct packed {
    int start;
    int stop;
    int rank;
    bit read;
  } burst_t;
  burst_t bursts[$];

  function automatic void device_reset();
    for (int b = 0; b < PV_BANKS; b++) begin
      bank_open[b] = 1'b0;
      bank_lat_valid[b] = 1'b0;
      bank_lat_capped[b] = 1'b0;
      bank_unused[b] = 1'b0;
      bank_new_at[b] = NEVER;
      bank_act_at[b] = NEVER;
      bank_close_at[b] = NEVER;
      bank_rd_at[b] = NEVER;
      bank_wr_free[b] = NEVER;
    end
    for (int r = 0; r < PV_RANKS; r++) begin
      for (int g = 0; g < PV_BGS; g++) begin
        rank_act_at[r][g] = NEVER;
        rank_rd_at[r][g] = NEVER;
        rank_wr_at[r][g] = NEVER;
        rank_wtr_from[r][g] = NEVER;
      end
      act_history[r].delete();
    end
    bursts.delete();
  endfunction

  function automatic void check_spacing(string rule, int later, int earlier, int spacing,
                                        string what);
    if (later - earlier < spacing)
      violation(rule, $sformatf("%s %0d nCK apart, needs %0d", what, later - earlier, spacing));
  endfunction

  function automatic void check_burst(int time_at, int rank, bit read, bit [7:0] mask);
    burst_t burst;
    burst.start = time_at + (read ? cl : cwl);
    burst.stop = burst.start + half_up(mask);
    burst.rank = rank;
    burst.read = read;
    foreach (bursts[i]) begin
      burst_t first, second;
      if (bursts[i].stop + 64 < burst.start) continue;
      if (burst.start < bursts[i].stop && bursts[i].start < burst.stop) begin
        violation("data bus overlap", $sformatf("[%0d,%0d) against [%0d,%0d)", burst.start,
                                               burst.stop, bursts[i].start, bursts[i].stop));
        continue;
      end
      first = (bursts[i].start < burst.start) ? bursts[i] : burst;
      second = (bursts[i].start < burst.start) ? burst : bursts[i];
      if (first.read && !second.read && second.start - first.stop < t_rtw)
        violation("tRTW", $sformatf("read burst ends %0d, write starts %0d", first.stop,
                                    second.start));
      if (first.rank != second.rank && second.start - first.stop < t_rtrs)
        violation("tRTRS", $sformatf("rank %0d burst ends %0d, rank %0d starts %0d", first.rank,
                                     first.stop, second.rank, second.start));
    end
    bursts.push_back(burst);
    while (bursts.size() > 32) void'(bursts.pop_front());
  endfunction

  // One command of the bundle at device time time_at
  typedef struct packed {
    bit [3:0] opcode;
    int       bank;
    int       entry;  // column commands
  } issued_t;
  issued_t issue_log[$];

  function automatic void check_command(int time_at, int phase, int rank, bit [23:0] addr);
    bit [3:0] opcode = addr[3:0];
    int bg = addr[5:4];
    int ba = addr[7:6];
    int bank = rank * 16 + bg * 4 + ba;
    string where = $sformatf("rank %0d bg %0d ba %0d", rank, bg, ba);
    issue_log.push_back('{opcode: opcode, bank: bank, entry: sch_col_entry});
    if (issue_log.size() > 64) void'(issue_log.pop_front());

    case (opcode)
      PV_OP_ACT: begin
        int cost = bank_lat_valid[bank] ? $countones(bank_lat_mask[bank]) : 8;
        int window = cost;
        bit [7:0] sectors = bank_lat_valid[bank] ? bank_lat_mask[bank] : 8'hFF;
        if (bank_open[bank]) violation("ACT to an open bank", where);
        check_spacing("tRC", time_at, bank_act_at[bank], t_rc, where);
        check_spacing("tRP", time_at, bank_close_at[bank], t_rp, where);
        for (int g = 0; g < PV_BGS; g++)
          check_spacing(g == bg ? "tRRD_L" : "tRRD_S", time_at, rank_act_at[rank][g],
                        g == bg ? t_rrd_l : t_rrd_s, where);
        while (act_history[rank].size() > 0 && act_history[rank][0].time_at <= time_at - t_faw)
          void'(act_history[rank].pop_front());
        foreach (act_history[rank][i]) window += act_history[rank][i].cost;
        if (window > PV_ACT_BUDGET)
          violation("tFAW sector budget", $sformatf("%s brings %0d sector activations", where,
                                                    window));
        if (window > act_window_peak) act_window_peak = window;
        act_history[rank].push_back('{time_at: time_at, cost: cost});
        if (!sch_act_valid || sch_act_mask != sectors)
          fail($sformatf("sch_act_valid %0b mask %02h, device opens %02h", sch_act_valid,
                         sch_act_mask, sectors));
        if (!bank_lat_valid[bank]) begin
          bank_lat_capped[bank] = model_act_capped;
          bank_unused[bank] = 1'b1;
          bank_new_at[bank] = cycle;
        end
        bank_open[bank] = 1'b1;
        bank_row[bank] = addr[23:8];
        bank_sectors[bank] = sectors;
        bank_act_at[bank] = time_at;
        rank_act_at[rank][bg] = time_at;
        act_count++;
        act_sectors += cost;
      end

      PV_OP_PRE: begin
        bit [7:0] mask = addr[15:8];
        if (mask == 8'd0) violation("PRE mask nonzero", where);
        if (fullrow && mask != 8'hFF)
          violation("full-row PRE latches 8'hFF", $sformatf("%s mask %02h", where, mask));
        check_spacing("tRAS", time_at, bank_act_at[bank], t_ras, where);
        check_spacing("tRTP", time_at, bank_rd_at[bank], t_rtp, where);
        check_spacing("tWR", time_at, bank_wr_free[bank], 0, where);
        // A PRE to the row the bank holds keeps that row's capped mark
        bank_lat_capped[bank] = model_pre_capped || (bank_lat_capped[bank] &&
            (bank_open[bank] ? bank_row[bank] == model_pre_row :
                               bank_lat_valid[bank] && bank_lat_row[bank] == model_pre_row));
        bank_unused[bank] = 1'b1;
        bank_new_at[bank] = cycle;
        if (bank_open[bank]) bank_close_at[bank] = time_at;
        bank_open[bank] = 1'b0;
        bank_lat_valid[bank] = 1'b1;
        bank_lat_mask[bank] = mask;
        bank_lat_row[bank] = model_pre_row;
        pre_count++;
      end

      PV_OP_RD, PV_OP_WR: begin
        bit read = (opcode == PV_OP_RD);
        bit [7:0] mask = addr[22:15];
        bit [6:0] col = addr[14:8];
        entry_t entry;
        if (!sch_col_valid || sch_col_phase != phase || sch_col_mask != mask)
          fail($sformatf("column command without a matching sch_col (valid %0b phase %0d mask %02h)",
                         sch_col_valid, sch_col_phase, sch_col_mask));
        if (mask == 8'd0) violation("column mask nonzero", where);
        if (!bank_open[bank]) violation("column command to an open bank", where);
        else if ((mask & ~bank_sectors[bank]) != 8'd0)
          violation("mask inside the open sectors", $sformatf("%s mask %02h open %02h", where,
                                                               mask, bank_sectors[bank]));
        check_spacing("tRCD", time_at, bank_act_at[bank], t_rcd, where);
        for (int g = 0; g < PV_BGS; g++) begin
          if (read) begin
            check_spacing(g == bg ? "tCCD_L" : "tCCD_S", time_at, rank_rd_at[rank][g],
                          g == bg ? t_ccd_l : t_ccd_s, where);
            check_spacing(g == bg ? "tWTR_L" : "tWTR_S", time_at, rank_wtr_from[rank][g],
                          g == bg ? t_wtr_l : t_wtr_s, where);
          end else begin
            check_spacing(g == bg ? "tCCD_L" : "tCCD_S", time_at, rank_wr_at[rank][g],
                          g == bg ? t_ccd_l : t_ccd_s, where);
          end
        end
        check_burst(time_at, rank, read, mask);
        bank_lat_capped[bank] = 1'b0;
        bank_unused[bank] = 1'b0;

        // Against the queue entry it came from
        if (sch_col_valid && sch_col_kind == (read ? PV_KIND_RD : PV_KIND_WR)) begin
          entry = read ? rq[sch_col_entry] : wq[sch_col_entry];
          if (!entry.valid) fail($sformatf("%s of entry %0d that holds no request",
                                          read ? "RD" : "WR", sch_col_entry));
          else begin
            if (entry.bank != bank || entry.col != col ||
                mask != (entry.mask | (predicted_words(read, sch_col_entry) & bank_sectors[bank])))
              fail($sformatf("entry %0d is bank %0d col %0d mask %02h, command bank %0d col %0d mask %02h",
                             sch_col_entry, entry.bank, entry.col, entry.mask, bank, col, mask));
            if (bank_open[bank] && entry.row != bank_row[bank])
              violation("column command to the open row", $sformatf("%s entry row %h open row %h",
                                                                     where, entry.row, bank_row[bank]));
            if (sch_col_line != entry_line(entry))
              fail($sformatf("sch_col_line %h, expected %h", sch_col_line, entry_line(entry)));
            if (read && sch_col_dest != 7'(sch_col_entry))
              fail($sformatf("sch_col_dest %0d, expected slot %0d", sch_col_dest, sch_col_entry));
            if (!read && entry.ready == 1'b0)
              fail($sformatf("WR of write entry %0d that is not ready", sch_col_entry));
          end
        end else if (sch_col_valid && read && sch_col_kind == PV_KIND_RMW) begin
          entry = wq[sch_col_entry];
          if (!entry.valid || !entry.rmw)
            fail($sformatf("RMW read of write entry %0d that wants none", sch_col_entry));
          else if (entry.bank != bank || entry.col != col || mask != entry.rmw_mask ||
                   sch_col_dest != 7'(sch_col_entry))
            fail($sformatf("RMW entry %0d is bank %0d col %0d words %02h, command bank %0d col %0d mask %02h dest %0d",
                           sch_col_entry, entry.bank, entry.col, entry.rmw_mask, bank, col, mask,
                           sch_col_dest));
          if (rmw_inflight >= PV_FILL_DEPTH)
            violation("RMW reads in flight", $sformatf("%0d already in flight", rmw_inflight));
          if (!room_before)
            violation("RMW pick only with que_wq_rmw_room",
                      $sformatf("entry %0d issued after a cycle without room", sch_col_entry));
        end else fail($sformatf("sch_col_kind %0d does not match the command", sch_col_kind));

        if (read) begin
          bank_rd_at[bank] = time_at;
          rank_rd_at[rank][bg] = time_at;
          rd_beats += $countones(mask);
        end else begin
          bank_wr_free[bank] = time_at + cwl + half_up(mask) + t_wr;
          rank_wr_at[rank][bg] = time_at;
          rank_wtr_from[rank][bg] = time_at + cwl + half_up(mask);
        end
      end

      default: violation("scheduler command set", $sformatf("opcode %h on rank %0d", opcode, rank));
    endcase
  endfunction

  // Rank command of pv_pwr's slot, alone on phase 0
  function automatic void check_rank_command(int time_at, int rank, bit [3:0] opcode);
    for (int b = rank * 16; b < rank * 16 + 16; b++) begin
      string where = $sformatf("rank %0d bank %0d", rank, b % 16);
      case (opcode)
        PV_OP_PREA: begin
          if (bank_open[b]) begin
            check_spacing("tRAS", time_at, bank_act_at[b], t_ras, where);
            check_spacing("tRTP", time_at, bank_rd_at[b], t_rtp, where);
            check_spacing("tWR", time_at, bank_wr_free[b], 0, where);
            bank_close_at[b] = time_at;
          end
          bank_open[b] = 1'b0;
          bank_lat_valid[b] = 1'b0;
        end
        PV_OP_REF, PV_OP_SRE: begin
          if (bank_open[b]) violation("REF and SRE to a closed rank", where);
          bank_lat_valid[b] = 1'b0;
        end
        default: ;
      endcase
    end
  endfunction

  function automatic void check_bundle();
    int columns = 0;
    if (pwr_cmd_valid) begin
      if (sch_cmd_valid != 4'b0001 || sch_col_valid || sch_act_valid)
        fail("a pv_pwr cycle carries more than the pv_pwr command");
      check_rank_command(4 * cycle, pwr_cmd_rank, pwr_cmd_addr[3:0]);
      block_before = pwr_rank_block;
      return;
    end
    for (int p = 0; p < PV_PHASES; p++) begin
      bit [3:0] opcode = sch_cmd_addr[24*p+:4];
      int rank = sch_cmd_rank[2*p+:2];
      if (!sch_cmd_valid[p]) continue;
      if (rdp_skip_rd && opcode == PV_OP_RD && sch_col_kind == PV_KIND_RD)
        violation("no RD while rdp_skip_rd", $sformatf("RD to rank %0d", rank));
      if (phy_rd_pause && opcode == PV_OP_RD)
        violation("no read while phy_rd_pause", $sformatf("RD to rank %0d", rank));
      if (block_before[rank])
        violation("pwr_rank_block", $sformatf("opcode %h to blocked rank %0d", opcode, rank));
    end
    block_before = pwr_rank_block;
    if (sch_act_valid && !(|sch_cmd_valid)) fail("sch_act_valid without a command");
    for (int p = 0; p < PV_PHASES; p++) begin
      if (!sch_cmd_valid[p]) continue;
      if (sch_cmd_addr[24*p+:4] == PV_OP_RD || sch_cmd_addr[24*p+:4] == PV_OP_WR) columns++;
      check_command(4 * cycle + p, p, sch_cmd_rank[2*p+:2], sch_cmd_addr[24*p+:24]);
    end
    if (columns > 1) fail("two column commands in one cycle");
    if (sch_col_valid && columns == 0) fail("sch_col_valid without a RD or WR");
  endfunction

  bit [PV_RANKS-1:0] block_before;  // pwr_rank_block of the previous cycle
  int gate_percent = 0;  // cycles that toggle the issue gates

  function automatic void drive_gates();
    if (gate_percent == 0) return;
    if ($urandom_range(99, 0) < gate_percent) rdp_skip_next = !rdp_skip_next;
    if ($urandom_range(99, 0) < gate_percent) phy_rd_pause = !phy_rd_pause;
    if ($urandom_range(99, 0) < gate_percent / 4) pwr_block_next[$urandom_range(1, 0)] ^= 1'b1;
  endfunction

  // Queue model updates from the commands of this cycle
  function automatic void edge_update();
    if (sch_col_valid && sch_col_kind == PV_KIND_RD && rq[sch_col_entry].valid) begin
      int latency = cycle - rq[sch_col_entry].alloc_at;
      if (latency > rd_latency_max) rd_latency_max = latency;
      rq[sch_col_entry].valid = 1'b0;
      rq[sch_col_entry].free_at = cycle;
      rd_issued++;
      for (int e = 0; e < WQ_DEPTH; e++)
        if (war_hold[e] == sch_col_entry) begin
          wq[e].ready = 1'b1;
          war_hold[e] = -1;
        end
    end
    if (sch_col_valid && sch_col_kind == PV_KIND_RMW && wq[sch_col_entry].valid &&
        wq[sch_col_entry].rmw) begin
      wq[sch_col_entry].rmw = 1'b0;
      fill_at[sch_col_entry] = cycle + fill_delay();
      rmw_inflight++;
      rmw_issued++;
      if (rmw_inflight > rmw_peak) rmw_peak = rmw_inflight;
    end
    if (sch_col_valid && sch_col_kind == PV_KIND_WR && wq[sch_col_entry].valid) begin
      int latency = cycle - wq[sch_col_entry].alloc_at;
      if (latency > wr_latency_max) wr_latency_max = latency;
      wq[sch_col_entry].valid = 1'b0;
      wq[sch_col_entry].free_at = cycle;
      wr_issued++;
    end
  endfunction

  // A request past ISSUE_BOUND ends the test, because a livelocked pick would otherwise run
  // the bench into the wall-clock time-out
  function automatic void check_starvation();
    for (int e = 0; e < RQ_DEPTH; e++)
      if (rq[e].valid && cycle - rq[e].alloc_at == ISSUE_BOUND) begin
        fail($sformatf("read entry %0d waited %0d cycles, %s", e, ISSUE_BOUND, pending_text()));
        stop_test = 1'b1;
      end
    for (int e = 0; e < WQ_DEPTH; e++)
      if (wq[e].valid && cycle - wq[e].alloc_at == ISSUE_BOUND) begin
        fail($sformatf("write entry %0d waited %0d cycles, %s", e, ISSUE_BOUND, pending_text()));
        stop_test = 1'b1;
      end
  endfunction

  // HANG WATCHDOG
  // Counts the cycles with a request queued, the issue gates open and no command on the bundle,
  // and ends the test at STALL_BOUND. Cycles with a gate up pause the count without clearing it.
  // The longest wait any one rule can set is tRFC or tXS at their 12-bit maximum of 4,095 nCK,
  // which is 1,024 cycles. Every other rule is an 8-bit field, and the longest chain of them
  // between two commands (CWL + 4 + tWR or tWTR) stays under 130 cycles, so the bound is four
  // times the refresh wait.
  localparam int STALL_BOUND = 4096;
  int stall_cycles = 0;

  function automatic string entry_text(entry_t entry, int index, string queue);
    string state = "";
    if (entry.capped) state = {state, " capped"};
    if (!entry.ready) state = {state, " not ready"};
    return $sformatf("%s entry %0d (bank %0d row %h mask %02h%s) waiting %0d cycles", queue, index,
                     entry.bank, entry.row, entry.mask, state, cycle - entry.alloc_at);
  endfunction

  function automatic string pending_text();
    int oldest_read = -1, oldest_write = -1;
    string text;
    for (int e = 0; e < RQ_DEPTH; e++)
      if (rq[e].valid && (oldest_read < 0 || rq[e].alloc_at < rq[oldest_read].alloc_at))
        oldest_read = e;
    for (int e = 0; e < WQ_DEPTH; e++)
      if (wq[e].valid && (oldest_write < 0 || wq[e].alloc_at < wq[oldest_write].alloc_at))
        oldest_write = e;
    text = $sformatf("%0d reads and %0d writes queued", rq_count(), wq_count());
    if (oldest_read >= 0)
      text = {text, ", oldest ", entry_text(rq[oldest_read], oldest_read, "read")};
    if (oldest_write >= 0)
      text = {text, ", oldest ", entry_text(wq[oldest_write], oldest_write, "write")};
    if (u_sch.guard_valid && u_sch.guard_write)
      text = {text, $sformatf(", guard on write entry %0d", u_sch.guard_index)};
    else if (u_sch.guard_valid)
      text = {text, $sformatf(", guard on read entry %0d", u_sch.guard_index)};
    return text;
  endfunction

  function automatic void check_stall();
    bit gated = reg_upd_stop || pwr_cmd_valid || (pwr_rank_block != '0) || rdp_skip_rd ||
        phy_rd_pause;
    if (sch_cmd_valid != '0 || (rq_count() == 0 && wq_count() == 0)) stall_cycles = 0;
    else if (!gated) stall_cycles++;
    if (stall_cycles == STALL_BOUND && !stop_test) begin
      fail($sformatf("no command for %0d cycles with the gates open, %s", STALL_BOUND,
                     pending_text()));
      stop_test = 1'b1;
    end
  endfunction

  // PICK REFERENCE MODEL
  // Recomputes the pick register from the readiness, with the age order, age cap and class kept
  // by the bench. Each queue is searched on its own, and the two winners then meet in one choice.
  bit model_on = 1'b1;
  int model_checks = 0;
  bit [CANDS-1:0] model_capped;  // as the pick stage registered them at the last edge
  bit [CANDS-1:0] model_class;
  int model_alloc[CANDS];  // allocation cycle of each entry
  bit model_guard_valid = 1'b0;
  int model_guard = 0;
  bit model_col_turn = 1'b0, model_act_turn = 1'b0, model_pre_turn = 1'b0;  // write queue's turn
  bit model_expect = 1'b0;
  bit exp_col_valid, exp_act_valid, exp_pre_valid;
  int exp_col, exp_act, exp_pre;
  int exp_col_phase, exp_act_phase, exp_pre_phase;
  int exp_col_bank, exp_act_bank, exp_pre_bank;
  int model_prev_cost = 0, model_next_cost = 0;  // sectors of the ACT in the pick register
  int model_prev_placed = 0, model_next_placed = 0;  // its phase in the bundle, or a later one

  localparam int MODEL_TIER_REST = 0, MODEL_TIER_CLASS = 1, MODEL_TIER_CAPPED = 2;
  localparam int MODEL_TIER_CAPPED_CLASS = 3, MODEL_TIER_GUARD = 4;

  function automatic int model_tier(int c, bit act);
    if (act && model_guard_valid && c == model_guard) return MODEL_TIER_GUARD;
    if (model_capped[c]) return model_class[c] ? MODEL_TIER_CAPPED_CLASS : MODEL_TIER_CAPPED;
    if (model_class[c]) return MODEL_TIER_CLASS;
    return MODEL_TIER_REST;
  endfunction

  // Highest tier first, then the oldest entry of the queue
  function automatic int model_best(bit [CANDS-1:0] set, bit write_queue, bit act);
    int first = write_queue ? WQ_FIRST : 0;
    int last = write_queue ? CANDS : WQ_FIRST;
    int best = -1;
    for (int c = first; c < last; c++) begin
      if (!set[c]) continue;
      if (best < 0 || model_tier(c, act) > model_tier(best, act) ||
          (model_tier(c, act) == model_tier(best, act) &&
           (model_alloc[c] < model_alloc[best] ||
            (model_alloc[c] == model_alloc[best] && c < best))))
        best = c;
    end
    return best;
  endfunction

  function automatic bit model_capped_tier(int tier);
    return tier == MODEL_TIER_CAPPED || tier == MODEL_TIER_CAPPED_CLASS;
  endfunction

  // Two capped winners take turns, and every such choice hands the turn to the other queue
  function automatic int model_choose(int read_win, int write_win, bit act, ref bit turn);
    int read_tier, write_tier;
    bit take_write;
    if (read_win < 0) return write_win;
    if (write_win < 0) return read_win;
    read_tier = model_tier(read_win, act);
    write_tier = model_tier(write_win, act);
    if (model_capped_tier(read_tier) && model_capped_tier(write_tier)) begin
      take_write = turn;
      turn = !take_write;
    end else if (read_tier != write_tier) take_write = write_tier > read_tier;
    else take_write = u_sch.write_mode_q;
    return take_write ? write_win : read_win;
  endfunction

  function automatic int que_bank_of(int c);
    return int'(u_sch.bank_q[c*PV_BANK_W+:PV_BANK_W]);
  endfunction

  // Earliest phase and legality one cycle on, after a command at phase p with spacing t
  function automatic bit [2:0] spacing_code(int p, int t);
    int left = (p + t > 4) ? p + t - 4 : 0;
    return {left < 4, 2'(left)};
  endfunction

  function automatic bit [2:0] join_code(bit [2:0] left, bit [2:0] right);
    return {left[2] & right[2], (left[1:0] > right[1:0]) ? left[1:0] : right[1:0]};
  endfunction

  // Earliest device time for a next column command of kind write on rank and bank group, after
  // the column command of the bundle in between, counted from that bundle's phase 0
  function automatic int column_after(int prev_phase, int prev_bank, bit prev_write,
                                      int prev_clocks, int rank, int bg, bit write);
    int prev_rank = prev_bank / 16;
    int prev_bg = (prev_bank / 4) % 4;
    int bus_end = prev_phase + (prev_write ? cwl : cl) + prev_clocks;
    int gap = 0;
    int earliest;
    if (rank != prev_rank) gap = t_rtrs;
    if (!prev_write && write && t_rtw > gap) gap = t_rtw;
    earliest = bus_end + gap - (write ? cwl : cl);
    if (rank == prev_rank && write == prev_write) begin
      int ccd = prev_phase + (bg == prev_bg ? t_ccd_l : t_ccd_s);
      if (ccd > earliest) earliest = ccd;
    end
    if (rank == prev_rank && prev_write && !write) begin
      int wtr = bus_end + (bg == prev_bg ? t_wtr_l : t_wtr_s);
      if (wtr > earliest) earliest = wtr;
    end
    return earliest;
  endfunction

  int model_prev_clocks = 0, model_next_clocks = 0;  // burst clocks of the column in the pick register

  // Queued and eligible in the current mode, which a write is only while ready or wanting its
  // RMW read
  function automatic bit model_candidate(int c);
    bit write_mode = u_sch.write_mode_q;
    int e = c - WQ_FIRST;
    if (c < WQ_FIRST) return que_rq_valid[c] && (!write_mode || que_rq_capped[c] || que_rq_both[c]);
    return que_wq_valid[e] && !que_wq_alloc[e] && (que_wq_rmw[e] || que_wq_ready[e]) &&
           (que_wq_rmw[e] || write_mode || que_wq_capped[e]);
  endfunction

  function automatic void model_evaluate();
    bit [CANDS-1:0] col_set = '0, act_set = '0, pre_set = '0;
    bit [CANDS-1:0] window = '0, fits_late = '0;
    bit [PV_RANKS-1:0] held = act_hold;
    bit [PV_RANKS-1:0] starve = '0;
    int col_phase[CANDS], act_phase[CANDS];
    int prev_col_bank = u_sch.pick_col_bank, prev_act_bank = u_sch.pick_act_bank;
    int prev_pre_bank = u_sch.pick_pre_bank;
    int prev_cost = model_prev_cost;
    bit open = pwr_init_done && !reg_upd_stop && u_sch.eff_ready && !pwr_cmd_next;
    bit new_guard = 1'b0;

    if (model_guard_valid) held[que_bank_of(model_guard) / 16] = 1'b1;

    // Candidate sets
    for (int c = 0; c < CANDS; c++) begin
      int bank = que_bank_of(c);
      int rank = bank / 16;
      int bg = (bank / 4) % 4;
      bit write = u_sch.cand_write[c];
      bit read_open;
      bit usable;
      bit guarded = model_guard_valid && c == model_guard;
      bit pre_timed;
      bit [2:0] bank_code, col_code, act_code, rrd_code, fit_code;
      int fit_index;
      usable = u_sch.cand_live[c] && open && !pwr_block_next[rank] && !pwr_rank_block[rank] &&
               !(u_sch.pick_col_valid && prev_col_bank == bank) &&
               !(u_sch.pick_act_valid && prev_act_bank == bank) &&
               !(u_sch.pick_pre_valid && prev_pre_bank == bank);
      bank_code = u_sch.rdy_bank_code[3*bank+:3];

      col_code = join_code(bank_code, u_sch.rdy_class_code[3*(write * 16 + rank * 4 + bg)+:3]);
      if (u_sch.pick_col_valid) begin
        int earliest = column_after(u_sch.pick_col_phase, prev_col_bank, u_sch.pick_col_write,
                                    model_prev_clocks, rank, bg, write);
        col_code = join_code(col_code, spacing_code(0, earliest));
      end
      if (c < WQ_FIRST) read_open = !rdp_skip_next && !phy_rd_pause;
      else read_open = que_wq_rmw_room && !phy_rd_pause;
      col_set[c] = usable && u_sch.rdy_col[c] && col_code[2] && (write || read_open);
      col_phase[c] = col_code[1:0];

      // The window bit asks for a fit from phase 0, so the ACT phase has no window term
      rrd_code = act_rrd_ahead[3*(rank * 4 + bg)+:3];
      fit_index = u_sch.rdy_cost[3*c+:3];
      if (u_sch.pick_act_valid && prev_act_bank / 16 == rank) begin
        rrd_code = join_code(rrd_code, spacing_code(model_prev_placed,
                                                    (prev_act_bank / 4) % 4 == bg ? t_rrd_l : t_rrd_s));
        fit_index += prev_cost;
      end
      fit_code = act_fit_ahead[3*(rank * 16 + fit_index)+:3];
      window[c] = fit_code[2] && fit_code[1:0] == 0;
      fits_late[c] = fit_code[2];
      act_code = join_code(bank_code, rrd_code);
      act_set[c] = usable && u_sch.rdy_act[c] && act_code[2] && (!held[rank] || guarded) &&
                   (window[c] || (model_capped[c] && !model_guard_valid));
      act_phase[c] = act_code[1:0];

      // A PRE needs no bank guard for its own open or latched row, at the age cap, or for the
      // starvation guard. A capped request does not take a latch set for another row's capped
      // request, nor close the row opened from it, or opened for a capped request with no latch,
      // before a column command has gone to the bank. A request that fits the row and reaches
      // the cap later marks the bank as well, and a bank latched or opened in the last bundle is
      // left alone for a cycle. The bank state is the device model's after the last bundle.
      pre_timed = u_sch.rdy_pre_closed[c] ? (!u_sch.rdy_pre_pred[c] || !bank_code[2]) :
                  u_sch.rdy_bank_pre_ok[bank];
      begin
        bit [15:0] row = (c < WQ_FIRST) ? rq[c].row : wq[c-WQ_FIRST].row;
        bit own = bank_open[bank] ? (bank_row[bank] == row) :
                  (bank_lat_valid[bank] && bank_lat_row[bank] == row);
        bit taken = (bank_lat_valid[bank] || bank_open[bank]) && bank_lat_capped[bank];
        bit fresh = bank_new_at[bank] == cycle - 1;
        bit free = own || (model_capped[c] && !taken && !fresh) || guarded;
        pre_set[c] = usable && u_sch.rdy_pre[c] && pre_timed &&
                     (free || !u_sch.rdy_bank_guard[bank]);
      end
    end

    // Queue winners and the choice
    exp_col = model_choose(model_best(col_set, 1'b0, 1'b0), model_best(col_set, 1'b1, 1'b0),
                           1'b0, model_col_turn);
    exp_act = model_choose(model_best(act_set, 1'b0, 1'b1), model_best(act_set, 1'b1, 1'b1),
                           1'b1, model_act_turn);
    exp_pre = model_choose(model_best(pre_set, 1'b0, 1'b0), model_best(pre_set, 1'b1, 1'b0),
                           1'b0, model_pre_turn);
    exp_col_valid = (exp_col >= 0);
    exp_act_valid = (exp_act >= 0);
    exp_pre_valid = (exp_pre >= 0);

    // A capped winner that does not fit becomes the guard and issues nothing
    if (exp_act_valid && !window[exp_act]) begin
      new_guard = 1'b1;
      exp_act_valid = 1'b0;
    end

    // Last phase taken by the column command
    if (exp_col_valid) begin
      exp_col_phase = col_phase[exp_col];
      exp_col_bank = que_bank_of(exp_col);
      model_next_clocks = int'(u_sch.rdy_clocks[2*exp_col+:2]) + 1;
    end
    if (exp_col_valid && exp_col_phase == 3) begin
      if (exp_act_valid && act_phase[exp_act] == 3) exp_act_valid = 1'b0;
      if (exp_pre_valid && !u_sch.rdy_pre_closed[exp_pre] &&
          u_sch.rdy_bank_pre_late[que_bank_of(exp_pre)])
        exp_pre_valid = 1'b0;
    end

    if (exp_act_valid) begin
      exp_act_phase = act_phase[exp_act];
      exp_act_bank = que_bank_of(exp_act);
      model_next_cost = int'(u_sch.rdy_cost[3*exp_act+:3]) + 1;
      model_next_placed = exp_act_phase;
      if (exp_col_valid && exp_col_phase == exp_act_phase) model_next_placed++;
    end
    if (exp_pre_valid) begin
      exp_pre_phase = 0;
      exp_pre_bank = que_bank_of(exp_pre);
    end

    // A PRE to the ACT's closed bank may go with it as a widening pair, at a later phase and
    // for up to eight sectors, so the next pick counts the worst case
    if (exp_act_valid && exp_pre_valid && u_sch.rdy_pre_closed[exp_pre] &&
        exp_pre_bank == exp_act_bank) begin
      model_next_placed = 3;
      model_next_cost = 8;
    end

    // Starvation guard
    if (model_guard_valid && !fits_late[model_guard]) starve[que_bank_of(model_guard) / 16] = 1'b1;
    if (sch_starve != starve)
      fail($sformatf("sch_starve %b, model %b", sch_starve, starve));
    if (model_guard_valid) begin
      if ((exp_act_valid && exp_act == model_guard) || !model_candidate(model_guard))
        model_guard_valid = 1'b0;
    end else if (new_guard) begin
      model_guard_valid = 1'b1;
      model_guard = exp_act;
    end
  endfunction

  function automatic void model_compare_one(string what, bit valid, int index, int phase, int bank,
                                            bit exp_valid, int exp_index, int exp_phase,
                                            int exp_bank);
    if (valid != exp_valid)
      fail($sformatf("%s pick valid %0b, model %0b (model candidate %0d)", what, valid,
                     exp_valid, exp_index));
    else if (valid && (index != exp_index || phase != exp_phase || bank != exp_bank))
      fail($sformatf("%s pick candidate %0d phase %0d bank %0d, model %0d phase %0d bank %0d",
                     what, index, phase, bank, exp_index, exp_phase, exp_bank));
  endfunction

  // Runs once a cycle with the inputs of the next edge settled
  function automatic void model_step();
    if (model_expect) begin
      model_checks++;
      model_compare_one("column", u_sch.pick_col_valid, u_sch.pick_col_index, u_sch.pick_col_phase,
                        u_sch.pick_col_bank, exp_col_valid, exp_col, exp_col_phase, exp_col_bank);
      model_compare_one("ACT", u_sch.pick_act_valid, u_sch.pick_act_index, u_sch.pick_act_phase,
                        u_sch.pick_act_bank, exp_act_valid, exp_act, exp_act_phase, exp_act_bank);
      model_compare_one("PRE", u_sch.pick_pre_valid, u_sch.pick_pre_index, 0,
                        u_sch.pick_pre_bank, exp_pre_valid, exp_pre, exp_pre_phase, exp_pre_bank);
    end
    if (exp_act_valid) model_prev_cost = model_next_cost;
    if (exp_act_valid) model_prev_placed = model_next_placed;
    if (exp_col_valid) model_prev_clocks = model_next_clocks;
    if (exp_pre_valid) begin
      model_pre_row = (exp_pre < WQ_FIRST) ? rq[exp_pre].row : wq[exp_pre-WQ_FIRST].row;
      model_pre_capped = model_capped[exp_pre];
    end
    if (exp_act_valid) model_act_capped = model_capped[exp_act];
    model_evaluate();
    model_expect = 1'b1;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      model_capped[e] = que_rq_capped[e];
      model_class[e] = (que_rq_qos[4*e+:4] >= class_thr);
      if (que_rq_new && que_rq_new_entry == e) begin
        model_class[e] = (que_rq_new_qos >= class_thr);
        model_alloc[e] = cycle;
      end
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      model_capped[WQ_FIRST+e] = que_wq_capped[e];
      model_class[WQ_FIRST+e] = (que_wq_qos[4*e+:4] >= class_thr);
      if (que_wq_alloc[e]) model_alloc[WQ_FIRST+e] = cycle;
    end
    late_capped_marks();
  endfunction

  // A queued capped request that fits the open or latched row of its bank, as the bank stood
  // before this cycle's bundle, marks a bank with no column command since its PRE or ACT. The
  // bundle of this cycle is applied afterwards by the device model.
  function automatic bit fits_bank(int bank, bit [15:0] row, bit [7:0] mask);
    if (bank_open[bank]) return bank_row[bank] == row && (mask & ~bank_sectors[bank]) == 8'd0;
    return bank_lat_valid[bank] && bank_lat_row[bank] == row &&
           (mask & ~bank_lat_mask[bank]) == 8'd0;
  endfunction

  function automatic void late_capped_marks();
    bit [PV_BANKS-1:0] fit = '0;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      bit [7:0] mask = que_rq_mask[8*e+:8];
      if (que_rq_valid[e] && que_rq_capped[e] && fits_bank(rq[e].bank, rq[e].row, mask))
        fit[rq[e].bank] = 1'b1;
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      bit [7:0] mask = que_wq_rmw[e] ? que_wq_rmw_mask[8*e+:8] : que_wq_mask[8*e+:8];
      bit present = que_wq_valid[e] && !que_wq_alloc[e] && (que_wq_rmw[e] || que_wq_ready[e]);
      if (present && que_wq_capped[e] && fits_bank(wq[e].bank, wq[e].row, mask))
        fit[wq[e].bank] = 1'b1;
    end
    for (int b = 0; b < PV_BANKS; b++)
      if (bank_unused[b] && fit[b]) bank_lat_capped[b] = 1'b1;
  endfunction

  function automatic void model_reset();
    model_capped = '0;
    model_class = '0;
    model_guard_valid = 1'b0;
    model_guard = 0;
    model_col_turn = 1'b0;
    model_act_turn = 1'b0;
    model_pre_turn = 1'b0;
    model_expect = 1'b0;
    exp_col_valid = 1'b0;
    exp_act_valid = 1'b0;
    exp_pre_valid = 1'b0;
    model_prev_cost = 0;
    model_next_cost = 0;
    model_prev_placed = 0;
    model_next_placed = 0;
    for (int c = 0; c < CANDS; c++) model_alloc[c] = 0;
  endfunction

  // ONE CYCLE
  // Inputs change in the low half of the clock and the bundle is sampled after them. The tests
  // only wait for the sample event, and every check lives in this one process.
  event sampled;
  bit running = 1'b0;

  task automatic step();
    @(sampled);
  endtask

  always begin
    @(negedge clk);
    if (running) begin
      cycle++;
      check_starvation();
      ->sampled;
      #1;
      drive_view();
      drive_gates();
      #1;
      if (model_on) model_step();
      if (rst_n && pwr_init_done) begin
        check_bundle();
        check_stall();
        edge_update();
      end
      fill_update();
      room_before = que_wq_rmw_room;
    end
  end

  task automatic reset_dut();
    running = 1'b0;
    rst_n = 1'b0;
    pwr_init_done = 1'b0;
    block_before = '0;
    join_entry = -1;
    rq_new_next = 0;
    wq_new_next = 0;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      rq[e] = '0;
      rq_out_at[e] = -1;
      rq_widen_at[e] = -1;
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      wq[e] = '0;
      wq_out_at[e] = -1;
      wq_widen_at[e] = -1;
      war_hold[e] = -1;
      fill_at[e] = -1;
    end
    rmw_inflight = 0;
    rmw_issued = 0;
    rmw_peak = 0;
    room_before = 1'b1;
    pwr_cmd_next = 1'b0;
    pwr_block_next = '0;
    rdp_skip_next = 1'b0;
    pack_cfg();
    drive_view();
    device_reset();
    model_reset();
    issue_log.delete();
    rd_issued = 0;
    wr_issued = 0;
    rd_beats = 0;
    act_count = 0;
    act_sectors = 0;
    pre_count = 0;
    act_window_peak = 0;
    rd_latency_max = 0;
    wr_latency_max = 0;
    stall_cycles = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    pwr_init_done = 1'b1;
    running = 1'b1;
    @(sampled);
  endtask

  task automatic drain(int bound);
    int start = cycle;
    while ((rq_count() > 0 || wq_count() > 0) && cycle - start < bound) step();
    if (rq_count() > 0 || wq_count() > 0)
      fail($sformatf("%0d reads and %0d writes left after %0d cycles", rq_count(), wq_count(),
                     bound));
    repeat (40) step();
  endtask

  // STIMULUS HELPERS
  bit [15:0] next_row[PV_BANKS];

  function automatic bit [7:0] random_mask();
    case ($urandom_range(4, 0))
      0: return 8'hFF;
      1: return 8'd1 << $urandom_range(7, 0);
      2: return $urandom_range(1, 0) ? 8'h0F : 8'hF0;
      default: return 8'($urandom_range(255, 1));
    endcase
  endfunction

  // JOIN TRIES
  // A new read of a queued line tries to join its entry. An entry in the pick register takes
  // no join, so the read joins in the next cycle if the entry is still queued, and takes an
  // entry of its own otherwise. Tries are aimed at the read in the pick register, as sequential
  // narrow reads of one line do at the top level.
  function automatic void join_step();
    if (join_entry >= 0) begin
      if (rq[join_entry].valid) begin
        join_read(join_entry, rq[join_entry].mask | join_words);
      end else if (add_read(rq[join_entry].bank, rq[join_entry].row, rq[join_entry].col,
                            join_words) >= 0) begin
        join_own++;
      end
      join_entry = -1;
    end else if (join_percent > 0 && u_sch.pick_col_valid && u_sch.pick_col_index < WQ_FIRST &&
                 $urandom_range(99, 0) < join_percent) begin
      join_entry = int'(u_sch.pick_col_index);
      join_words = random_mask();
      join_tries++;
    end
  endfunction

  // TESTS

  // Random reads and writes over four ranks under a random timing set, with join tries. Without
  // the sector focus, one write in four is an RMW entry or a scrub entry.
  task automatic test_timing_random(bit random_set, bit sector_focus);
    if (random_set) timing_random();
    wm_high = $urandom_range(40, 16);
    wm_low = $urandom_range(wm_high - 4, 2);
    age_cap = $urandom_range(400, 64);
    join_percent = 10;
    join_tries = 0;
    join_own = 0;
    reset_dut();
    for (int n = 0; n < 20000; n++) begin
      int rank = sector_focus ? 0 : $urandom_range(3, 0);
      int bank = rank * 16 + (sector_focus ? $urandom_range(3, 0) : $urandom_range(15, 0));
      bit [15:0] row = sector_focus ? 16'($urandom_range(1, 0)) : 16'($urandom_range(3, 0));
      bit [7:0] mask = random_mask();
      if (sector_focus && $urandom_range(3, 0) == 0) mask = $urandom_range(1, 0) ? 8'h7E : 8'h81;
      if ($urandom_range(3, 0) != 0) begin
        if ($urandom_range(2, 0) != 0) void'(add_read(bank, row, $urandom_range(127, 0), mask));
        else if (sector_focus) void'(add_write(bank, row, $urandom_range(127, 0), mask));
        else begin
          bit [7:0] partial = mask & 8'($urandom_range(255, 1));
          if (partial == 8'd0) partial = mask & -mask;
          case ($urandom_range(7, 0))
            0: void'(add_rmw(bank, row, $urandom_range(127, 0), mask, partial));
            1: void'(add_rmw(bank, row, $urandom_range(127, 0), 8'd0, mask));
            default: void'(add_write(bank, row, $urandom_range(127, 0), mask));
          endcase
        end
      end
      step();
      join_step();
    end
    join_percent = 0;
    drain(ISSUE_BOUND);
    $display("%0d RD, %0d WR, %0d ACT, %0d PRE, peak window %0d, longest wait %0d/%0d cycles",
             rd_issued, wr_issued, act_count, pre_count, act_window_peak, rd_latency_max,
             wr_latency_max);
    $display("%0d join tries, %0d issued in the try cycle", join_tries, join_own);
    $display("%0d RMW and scrub reads, at most %0d in flight; %0d column picks, %0d dropped",
             rmw_issued, rmw_peak, u_sch.u_sch_chk.col_picks, u_sch.u_sch_chk.col_drops);
    if (!sector_focus && rmw_issued == 0) fail("no RMW or scrub read issued");
  endtask

  // RD waits for rdp_skip_rd and phy_rd_pause, and a blocked rank gets nothing
  task automatic test_issue_gates();
    reset_dut();
    gate_percent = 8;
    for (int n = 0; n < 12000; n++) begin
      int bank = $urandom_range(1, 0) * 16 + $urandom_range(15, 0);
      if ($urandom_range(1, 0)) begin
        if ($urandom_range(2, 0) != 0) void'(add_read(bank, $urandom_range(3, 0), $urandom_range(127, 0), random_mask()));
        else void'(add_write(bank, $urandom_range(3, 0), $urandom_range(127, 0), random_mask()));
      end
      step();
    end
    gate_percent = 0;
    rdp_skip_next = 1'b0;
    phy_rd_pause = 1'b0;
    pwr_block_next = '0;
    drain(ISSUE_BOUND);
    $display("%0d RD, %0d WR with the issue gates toggling", rd_issued, wr_issued);
  endtask

  // Every PRE carries 8'hFF in full-row mode and every ACT opens all sectors
  task automatic test_fullrow_pre_mask();
    fullrow = 1'b1;
    reset_dut();
    for (int n = 0; n < 10000; n++) begin
      int bank = $urandom_range(1, 0) * 16 + $urandom_range(15, 0);
      bit [7:0] mask = random_mask();
      if ($urandom_range(1, 0)) begin
        if ($urandom_range(3, 0) != 0) void'(add_read(bank, $urandom_range(3, 0), $urandom_range(127, 0), mask));
        else void'(add_write(bank, $urandom_range(3, 0), $urandom_range(127, 0), mask));
      end
      step();
    end
    drain(ISSUE_BOUND);
    if (pre_count < 100) fail($sformatf("only %0d PREs seen", pre_count));
    $display("%0d PRE, %0d ACT", pre_count, act_count);
  endtask

  // Full-mask misses to new rows fill the activation window of every rank
  task automatic test_act_window_full_masks();
    t_faw = 64;
    reset_dut();
    for (int n = 0; n < 12000; n++) begin
      int bank = $urandom_range(3, 0) * 16 + $urandom_range(15, 0);
      if (add_read(bank, next_row[bank], $urandom_range(127, 0), 8'hFF) >= 0) next_row[bank]++;
      step();
    end
    drain(ISSUE_BOUND);
    if (act_window_peak != PV_ACT_BUDGET)
      fail($sformatf("window peak %0d, the test should reach %0d", act_window_peak, PV_ACT_BUDGET));
    $display("%0d ACT, peak window %0d sector activations", act_count, act_window_peak);
  endtask

  // An age-capped read issues in write mode under steady write traffic
  task automatic test_age_capped_read_under_writes();
    int worst = 0;
    age_cap = 100;
    qos_random = 1'b0;
    reset_dut();
    for (int round = 0; round < 12; round++) begin
      int read_entry = -1, write_entry = -1;
      int start = -1;
      for (int n = 0; n < 2000; n++) begin
        // Writes keep to banks 1 to 15, so the read in bank 0 waits for the mode alone
        int bank = $urandom_range(15, 1);
        while (wq_count() < 44) begin
          if (add_write(bank, $urandom_range(1, 0), $urandom_range(127, 0), 8'hFF) < 0) break;
          bank = $urandom_range(15, 1);
        end
        if (n == 400) begin
          bit [5:0] read_bank = 6'd0;
          read_entry = add_read(read_bank, 16'h100 + round, 7'd5, 8'hFF);
          start = cycle;
          // Odd rounds add a write to the same line that waits for the read
          if (round % 2 == 1 && read_entry >= 0) begin
            for (int e = 0; e < WQ_DEPTH; e++)
              if (wq[e].valid && cycle - wq[e].alloc_at < 1) begin
                wq[e].bank = read_bank;
                wq[e].row = 16'h100 + round;
                wq[e].col = 7'd5;
                wq[e].ready = 1'b0;
                wq[e].alloc_at = cycle - age_cap;
                write_entry = e;
                break;
              end
            if (write_entry < 0) begin
              write_entry = add_write(read_bank, 16'h100 + round, 7'd5, 8'hFF);
              if (write_entry >= 0) begin
                wq[write_entry].ready = 1'b0;
                wq[write_entry].alloc_at = cycle - age_cap;
              end
            end
            if (write_entry >= 0) begin
              war_hold[write_entry] = read_entry;
              rq[read_entry].both = 1'b1;
            end
          end
        end
        step();
        if (read_entry >= 0 && start >= 0 && !rq[read_entry].valid) begin
          $display("round %0d: read issued after %0d cycles", round, cycle - start);
          if (cycle - start > worst) worst = cycle - start;
          read_entry = -1;
        end
      end
      if (read_entry >= 0) begin
        fail($sformatf("round %0d: read waited %0d cycles under write traffic, cap %0d, bank 0 %s row %h",
                       round, cycle - start, age_cap, bank_open[0] ? "open" : "closed", bank_row[0]));
        worst = cycle - start;
      end
    end
    drain(ISSUE_BOUND);
    $display("worst read wait under write traffic %0d cycles, age cap %0d", worst, age_cap);
    if (worst > age_cap + 100) fail($sformatf("read waited %0d cycles, bound %0d", worst,
                                               age_cap + 100));
  endtask

  // An 8-sector ACT issues behind a stream of 4-sector ACTs
  task automatic test_wide_act_behind_narrow();
    int worst = 0;
    t_faw = 64;
    age_cap = 64;
    reset_dut();
    for (int round = 0; round < 10; round++) begin
      int wide = -1;
      int start = 0;
      for (int n = 0; n < 1500; n++) begin
        while (rq_count() < RQ_DEPTH * 3 / 4) begin
          int bank = $urandom_range(15, 0);
          if (add_read(bank, next_row[bank], $urandom_range(127, 0),
                       $urandom_range(1, 0) ? 8'h0F : 8'hF0) < 0) break;
          next_row[bank]++;
        end
        if (n == 500) begin
          int bank = $urandom_range(15, 0);
          wide = add_read(bank, next_row[bank], 7'd9, 8'hFF);
          if (wide < 0) fail($sformatf("round %0d: no read entry for the 8-sector read", round));
          next_row[bank]++;
          start = cycle;
        end
        step();
        if (wide >= 0 && !rq[wide].valid) begin
          if (cycle - start > worst) worst = cycle - start;
          wide = -1;
        end
      end
      if (wide >= 0) fail($sformatf("round %0d: 8-sector read waited %0d cycles", round,
                                    cycle - start));
    end
    drain(ISSUE_BOUND);
    $display("worst 8-sector read wait %0d cycles, age cap %0d, tFAW %0d", worst, age_cap, t_faw);
    if (worst > age_cap + 200) fail($sformatf("8-sector read waited %0d cycles, bound %0d", worst,
                                               age_cap + 200));
  endtask

  // Sequential full-mask reads on one rank fill 90% of the data bus
  task automatic test_seq_read_bandwidth();
    int line = 0;
    int start_beats, start_cycle;
    real share;
    reset_dut();
    for (int n = 0; n < 6000; n++) begin
      while (rq_count() < RQ_DEPTH) begin
        int bg = line % 4;
        int col = (line / 4) % 128;
        int ba = (line / 512) % 4;
        int row = line / 2048;
        if (add_read(bg * 4 + ba, row, col, 8'hFF) < 0) break;
        line++;
      end
      if (n == 1000) begin
        start_beats = rd_beats;
        start_cycle = cycle;
      end
      step();
    end
    share = real'(rd_beats - start_beats) / (8.0 * (cycle - start_cycle));
    $display("sequential full-mask reads use %0.1f%% of the data bus", 100.0 * share);
    if (share < 0.90) fail($sformatf("bus share %0.3f below 0.90", share));
    drain(ISSUE_BOUND);
  endtask

  // Single-sector reads to new rows on 16 banks activate at least twice the full-row rate
  task automatic measure_act_rate(bit full_row, output real rate);
    int start_acts, start_cycle;
    timing_defaults();
    t_faw = 48; t_rrd_s = 4; t_rrd_l = 8; t_rc = 74; t_ras = 52; t_rcd = 22; t_rp = 22;
    fullrow = full_row;
    for (int b = 0; b < PV_BANKS; b++) next_row[b] = 16'($urandom());
    reset_dut();
    for (int n = 0; n < 8000; n++) begin
      while (rq_count() < RQ_DEPTH) begin
        int bank = $urandom_range(15, 0);
        if (add_read(bank, next_row[bank], $urandom_range(127, 0), 8'd1 << $urandom_range(7, 0)) < 0)
          break;
        next_row[bank]++;
      end
      if (n == 2000) begin
        start_acts = act_count;
        start_cycle = cycle;
      end
      step();
    end
    rate = real'(act_count - start_acts) / real'(cycle - start_cycle);
    drain(ISSUE_BOUND);
  endtask

  task automatic test_sector_act_rate();
    real sectored, full;
    measure_act_rate(1'b1, full);
    measure_act_rate(1'b0, sectored);
    $display("ACTs per cycle: sectored %0.3f, full-row %0.3f, ratio %0.2f", sectored, full,
             sectored / full);
    if (sectored < 2.0 * full) fail($sformatf("sectored ACT rate %0.3f is below twice %0.3f",
                                              sectored, full));
  endtask


  // Issue order of a few requests released together
  function automatic int log_position(bit [3:0] opcode, int bank, int entry);
    foreach (issue_log[i])
      if (issue_log[i].opcode == opcode && issue_log[i].bank == bank &&
          (entry < 0 || issue_log[i].entry == entry))
        return i;
    return -1;
  endfunction

  function automatic void expect_order(string what, bit [3:0] opcode, int first_bank,
                                       int first_entry, int second_bank, int second_entry,
                                       int third_bank, int third_entry);
    int first = log_position(opcode, first_bank, first_entry);
    int second = log_position(opcode, second_bank, second_entry);
    int third = log_position(opcode, third_bank, third_entry);
    $display("%s issue positions: capped %0d, high class %0d, oldest %0d", what, first, second,
             third);
    if (first < 0 || second < 0 || third < 0) fail($sformatf("%s: a request did not issue", what));
    else if (!(first < second && second < third))
      fail($sformatf("%s: order is not age cap, class, age", what));
  endfunction

  // Three requests of one kind are released in one cycle. The oldest is of the low class, the
  // next of the high class, and the youngest, of the low class, has reached the age cap.
  task automatic class_round(string what, bit [3:0] opcode, int bank_old, int bank_high,
                             int bank_capped, bit [15:0] row, bit [6:0] col);
    int old_entry, high_entry, capped_entry;
    pwr_block_next[0] = 1'b1;
    repeat (4) step();
    old_entry = add_read(bank_old, row, col, 8'h0F);
    rq[old_entry].qos = 4'd2;
    repeat (3) step();
    high_entry = add_read(bank_high, row, col + 7'd1, 8'h0F);
    rq[high_entry].qos = 4'd12;
    repeat (3) step();
    capped_entry = add_read(bank_capped, row, col + 7'd2, 8'h0F);
    rq[capped_entry].qos = 4'd1;
    rq[capped_entry].capped = 1'b1;
    repeat (3) step();
    issue_log.delete();
    pwr_block_next[0] = 1'b0;
    repeat (200) step();
    expect_order(what, opcode, bank_capped, opcode == PV_OP_RD ? capped_entry : -1, bank_high,
                 opcode == PV_OP_RD ? high_entry : -1, bank_old,
                 opcode == PV_OP_RD ? old_entry : -1);
  endtask

  // Age cap, then class, then age, for the column, ACT and PRE picks
  task automatic test_class_order();
    qos_random = 1'b0;
    class_thr = 8;
    reset_dut();
    // ACT: three closed banks of rank 0
    class_round("ACT", PV_OP_ACT, 1, 2, 3, 16'h10, 7'd0);
    // Column: three reads to the open row of bank 1
    class_round("RD", PV_OP_RD, 1, 1, 1, 16'h10, 7'd8);
    // PRE: rows 10 of banks 1 to 3 are open, and the new reads conflict with them
    class_round("PRE", PV_OP_PRE, 1, 2, 3, 16'h20, 7'd16);
    drain(ISSUE_BOUND);
  endtask

  // Two ranks hold their ACTs for an 8-sector ACT at the same time
  task automatic test_two_ranks_starving();
    int wide[2], start[2], worst = 0;
    int both_held = 0;
    t_faw = 64;
    age_cap = 64;
    reset_dut();
    for (int round = 0; round < 8; round++) begin
      wide = '{-1, -1};
      for (int n = 0; n < 1500; n++) begin
        while (rq_count() < RQ_DEPTH - 8) begin
          int bank = $urandom_range(1, 0) * 16 + $urandom_range(15, 0);
          if (add_read(bank, next_row[bank], $urandom_range(127, 0),
                       $urandom_range(1, 0) ? 8'h0F : 8'hF0) < 0) break;
          next_row[bank]++;
        end
        if (n == 500) begin
          for (int r = 0; r < 2; r++) begin
            int bank = r * 16 + $urandom_range(15, 0);
            wide[r] = add_read(bank, next_row[bank], 7'd9, 8'hFF);
            if (wide[r] < 0)
              fail($sformatf("round %0d: no read entry for the 8-sector read of rank %0d", round, r));
            next_row[bank]++;
            start[r] = cycle;
          end
        end
        step();
        if ($countones(sch_starve) > 1) both_held++;
        for (int r = 0; r < 2; r++)
          if (wide[r] >= 0 && !rq[wide[r]].valid) begin
            if (cycle - start[r] > worst) worst = cycle - start[r];
            wide[r] = -1;
          end
      end
      for (int r = 0; r < 2; r++)
        if (wide[r] >= 0) fail($sformatf("round %0d: 8-sector read of rank %0d waited %0d cycles",
                                         round, r, cycle - start[r]));
    end
    drain(ISSUE_BOUND);
    $display("worst 8-sector read wait %0d cycles, two ranks starved in %0d cycles", worst,
             both_held);
    if (both_held != 0) fail($sformatf("sch_starve named two ranks in %0d cycles", both_held));
    if (worst > age_cap + 200) fail($sformatf("8-sector read waited %0d cycles, bound %0d", worst,
                                               age_cap + 200));
  endtask

  // Random traffic and timing with the pick checked against the reference model every cycle
  task automatic test_pick_model_random();
    timing_random();
    wm_high = $urandom_range(40, 16);
    wm_low = $urandom_range(wm_high - 4, 2);
    age_cap = $urandom_range(300, 40);
    class_thr = $urandom_range(15, 0);
    reset_dut();
    gate_percent = 2;
    for (int n = 0; n < 20000; n++) begin
      int rank = $urandom_range(3, 0);
      int bank = rank * 16 + $urandom_range(15, 0);
      if ($urandom_range(3, 0) != 0) begin
        int e;
        if ($urandom_range(2, 0) != 0) begin
          e = add_read(bank, $urandom_range(3, 0), $urandom_range(127, 0), random_mask());
          if (e >= 0 && $urandom_range(63, 0) == 0) rq[e].capped = 1'b1;
        end else begin
          e = add_write(bank, $urandom_range(3, 0), $urandom_range(127, 0), random_mask());
          if (e >= 0 && $urandom_range(63, 0) == 0) wq[e].capped = 1'b1;
        end
      end
      step();
    end
    gate_percent = 0;
    rdp_skip_next = 1'b0;
    phy_rd_pause = 1'b0;
    pwr_block_next = '0;
    drain(ISSUE_BOUND);
    $display("%0d RD, %0d WR, %0d ACT, %0d PRE, %0d cycles checked against the pick model",
             rd_issued, wr_issued, act_count, pre_count, model_checks);
    if (model_checks < 20000) fail("the pick model ran in too few cycles");
  endtask

  `include "dv/unit/sch/tb_sch_rules.svh"
  `include "dv/unit/sch/tb_sch_latch.svh"

  // CYCLE LIMIT
  // Each test may run its fixed stimulus plus two ISSUE_BOUND waits. A directed test without a
  // fixed stimulus gets the two waits alone, several times what any of them needs.
  function automatic int stimulus_cycles(string name);
    case (name)
      "timing_random", "open_sector_random", "open_sector_capped_write", "pred_random",
          "pick_model_random": return 20000;
      "fullrow_pre_mask": return 10000;
      "issue_gates", "act_window_full_masks", "two_ranks_starving": return 12000;
      "age_capped_read_under_writes": return 24000;
      "wide_act_behind_narrow": return 15000;
      "seq_read_bandwidth", "act_applied_once": return 6000;
      "sector_act_rate": return 16000;
      "guard_either_mode": return 7200;
      "capped_turns": return 2760;
      "rmw_and_capped_write_under_reads": return 2048;
      default: return 0;
    endcase
  endfunction

  // MAIN
  initial begin
    automatic int cycle_limit;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "timing_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;

    // The seed of this variant starved a capped write behind capped reads that hit, so it is fixed
    if (test_name == "open_sector_capped_write") seed = 3125;
    void'($urandom(seed));
    timing_defaults();
    cycle_limit = stimulus_cycles(test_name) + 2 * ISSUE_BOUND;
    $display("tb_sch test %s seed %0d", test_name, seed);
    fork
      begin
        case (test_name)
          "timing_random": test_timing_random(1'b1, 1'b0);
          "open_sector_random", "open_sector_capped_write": test_timing_random(1'b0, 1'b1);
          "fullrow_pre_mask": test_fullrow_pre_mask();
          "issue_gates": test_issue_gates();
          "act_window_full_masks": test_act_window_full_masks();
          "age_capped_read_under_writes": test_age_capped_read_under_writes();
          "wide_act_behind_narrow": test_wide_act_behind_narrow();
          "seq_read_bandwidth": test_seq_read_bandwidth();
          "sector_act_rate": test_sector_act_rate();
          "pred_open_words": test_pred_open_words();
          "pred_pre_union": test_pred_pre_union(1'b0);
          "pred_fullrow": test_pred_pre_union(1'b1);
          "pred_random": test_pred_random();
          "widen_with_act": test_widen_with_act();
          "act_after_pre": test_act_after_pre();
          "unlatched_act_hits": test_unlatched_act_hits();
          "class_order": test_class_order();
          "two_ranks_starving": test_two_ranks_starving();
          "pick_model_random": test_pick_model_random();
          "bank_status_races": test_bank_status_races();
          "self_refresh_queued": test_self_refresh_queued();
          "act_applied_once": test_act_applied_once();
          "latch_keeps_row": test_latch_keeps_row();
          "capped_rows_one_bank": test_capped_rows_one_bank();
          "rank_switch_phases": test_rank_switch_phases();
          "act_behind_col_phase3": test_act_behind_col_phase3();
          "rmw_and_capped_write_under_reads": test_rmw_and_capped_write_under_reads();
          "update_stop_both_queues": test_update_stop_both_queues();
          "capped_turns": test_capped_turns();
          "guard_either_mode": test_guard_either_mode();
          "tier_masks": test_tier_masks();
          "join_widens_past_open": test_widen_past_open(1'b0);
          "merge_widens_past_open": test_widen_past_open(1'b1);
          "pair_phase_order": test_pair_phase_order();
          "pair_window_full": test_pair_window_full();
          "pair_capped_alone": test_pair_capped_alone();
          "latch_other_row": test_latch_other_row();
          "guard_write_held": test_guard_write_held();
          "guard_faw_lowered": test_guard_faw_lowered();
          "capped_unlatched_row": test_capped_unlatched_row();
          "capped_row_widened": test_capped_row_widened();
          "capped_after_open": test_capped_after_open();
          default: fail($sformatf("unknown test %s", test_name));
        endcase
      end
      begin
        while (cycle < cycle_limit && !stop_test) @(negedge clk);
        if (!stop_test) fail($sformatf("test still running at its limit of %0d cycles, %s", cycle_limit,
                                  pending_text()));
      end
    join_any
    foreach (rule_count[rule]) $display("rule %s: %0d violations", rule, rule_count[rule]);
    $display("%0d cycles, %0d errors", cycle, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  // PREDICTED WORDS
  // The bench keeps the predicted words of each read entry apart from its demand words. The
  // device model checks that every RD moves the demand words and the open predicted words.
  bit [7:0] rq_pred[RQ_DEPTH];
  bit [7:0] rd_moved[RQ_DEPTH];  // words of the last RD of each entry
  bit [7:0] pre_mask_seen[PV_BANKS];  // mask of the last PRE to each bank
  int pre_seen[PV_BANKS];
  int act_seen[PV_BANKS];
  int act_seen_at[PV_BANKS];  // cycle of the last ACT to each bank
  int rd_seen_at[PV_BANKS];
  int pre_seen_at[PV_BANKS];

  function automatic bit [7:0] predicted_words(bit read, int entry);
    return read ? rq_pred[entry] : 8'd0;
  endfunction

  always begin
    @(negedge clk);
    #1;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      que_rq_pred[8*e+:8] = rq[e].valid ? rq_pred[e] : 8'd0;
      if (rq[e].valid && rq[e].new_at == cycle) que_rq_new_pred = rq_pred[e];
    end
    #2;
    if (running && rst_n && pwr_init_done) begin
      for (int p = 0; p < PV_PHASES; p++) begin
        automatic bit [23:0] addr = sch_cmd_addr[24*p+:24];
        automatic int bank = sch_cmd_rank[2*p+:2] * 16 + addr[5:4] * 4 + addr[7:6];
        if (!sch_cmd_valid[p]) continue;
        if (addr[3:0] == PV_OP_PRE) begin
          pre_mask_seen[bank] = addr[15:8];
          pre_seen[bank]++;
          pre_seen_at[bank] = cycle;
        end
        if (addr[3:0] == PV_OP_ACT) begin
          act_seen[bank]++;
          act_seen_at[bank] = cycle;
        end
        if (addr[3:0] == PV_OP_RD && sch_col_kind == PV_KIND_RD) begin
          rd_moved[sch_col_entry] = addr[22:15];
          rd_seen_at[bank] = cycle;
        end
      end
    end
  end

  function automatic int add_predicted(bit [5:0] bank, bit [15:0] row, bit [6:0] col,
                                       bit [7:0] demand, bit [7:0] pred);
    int e = add_read(bank, row, col, demand);
    if (e >= 0) rq_pred[e] = pred & ~demand;
    return e;
  endfunction

  task automatic wait_issued(int entry, string what);
    int start = cycle;
    if (entry < 0) begin
      fail($sformatf("%s found no free read entry", what));
      return;
    end
    while (rq[entry].valid && cycle - start < 2000) step();
    if (rq[entry].valid) fail($sformatf("%s did not issue in 2000 cycles", what));
  endtask

  function automatic void expect_moved(int entry, bit [7:0] expected, string what);
    if (rd_moved[entry] != expected)
      fail($sformatf("%s moved %02h, expected %02h", what, rd_moved[entry], expected));
  endfunction

  // WIDENING PAST THE OPEN SECTORS
  // A row is opened with sector 0 alone, and a request for word 0 to it is ready as a hit. In
  // the cycle of its first pick a join or merge widens it to words 0 and 6. The entry is out of
  // that pick by its out bit and out of the next by the compare with its readiness, which still
  // holds the hit of the old mask, and is back in the pick once the readiness has the new mask.
  // It then takes a widening PRE and an ACT, and its column command moves both words.
  task automatic test_widen_past_open(bit write);
    bit [5:0] bank = 6'd9;
    bit [7:0] wide = 8'h41;
    int first;
    qos_random = 1'b0;
    reset_dut();
    repeat (4) step();
    // A closed bank with no latch opens every sector, so each round's row replaces an open one
    first = add_predicted(bank, 16'h1F, 7'd0, 8'hFF, 8'd0);
    wait_issued(first, "first read");
    for (int round = 0; round < 6; round++) begin
      bit [15:0] row = 16'h20 + 16'(round);
      int opener, entry, cand, start, pres;
      bit live[3];

      opener = add_predicted(bank, row, 7'd1, 8'h01, 8'd0);
      wait_issued(opener, "opening read");
      repeat (4) step();
      if (!bank_open[bank] || bank_row[bank] != row || bank_sectors[bank] != 8'h01)
        fail($sformatf("round %0d: bank %0d open %02h, expected row %h with sector 0", round, bank,
                       bank_sectors[bank], row));

      // Writes enter write mode with no read queued, so they are ready one cycle later
      entry = write ? add_write(bank, row, 7'd2, 8'h01) : add_read(bank, row, 7'd2, 8'h01);
      cand = write ? WQ_FIRST + entry : entry;
      pres = pre_seen[bank];
      start = cycle;
      while (!u_sch.rdy_col[cand] && cycle - start < 20) step();
      if (!u_sch.rdy_col[cand]) begin
        fail($sformatf("round %0d: the request of word 0 did not become ready as a hit", round));
        continue;
      end
      if (write) merge_write(entry, wide);
      else join_read(entry, wide);

      // The join cycle, the cycle after it and the one with the new readiness
      for (int n = 0; n < 3; n++) begin
        #3;
        live[n] = u_sch.cand_live[cand];
        if (u_sch.cand_out[cand] != (n == 0))
          fail($sformatf("round %0d: out bit %0b %0d cycles after the join", round,
                         u_sch.cand_out[cand], n));
        if (n > 0 && u_sch.pick_col_valid && u_sch.pick_col_index == cand)
          fail($sformatf("round %0d: picked %0d cycles after the join with its old mask", round,
                         n - 1));
        step();
      end
      if (live[0] || live[1] || !live[2])
        fail($sformatf("round %0d: live %0b %0b %0b in the three cycles from the join", round,
                       live[0], live[1], live[2]));

      start = cycle;
      while ((write ? wq[entry].valid : rq[entry].valid) && cycle - start < 2000) step();
      if (write ? wq[entry].valid : rq[entry].valid)
        fail($sformatf("round %0d: the widened request did not issue", round));
      else if (!write) expect_moved(entry, wide, $sformatf("round %0d: widened read", round));
      if (pre_seen[bank] == pres)
        fail($sformatf("round %0d: no PRE widened bank %0d for word 6", round, bank));
    end
    drain(ISSUE_BOUND);
  endtask

  // A read whose demand words are open is a hit and moves only the open predicted words
  task automatic test_pred_open_words();
    bit [5:0] bank = 6'd5;
    int entry;
    int pres;
    qos_random = 1'b0;
    reset_dut();
    repeat (4) step();
    entry = add_predicted(bank, 16'h3F, 7'd0, 8'hFF, 8'd0);
    wait_issued(entry, "first read");
    for (int round = 0; round < 8; round++) begin
      bit [15:0] row = 16'h40 + 16'(round);
      bit [7:0] opened = 8'd1 << (round % 8) | 8'd1 << ((round + 3) % 8);
      bit [7:0] demand = 8'd1 << ((round + 3) % 8);
      bit [7:0] pred = ~opened | 8'd1 << (round % 8);

      // Open the row with exactly the sectors of a read without predicted words
      entry = add_predicted(bank, row, 7'd1, opened, 8'd0);
      wait_issued(entry, "opening read");
      repeat (4) step();
      if (!bank_open[bank] || bank_row[bank] != row || bank_sectors[bank] != opened)
        fail($sformatf("round %0d: bank %0d row %h open %02h, expected row %h open %02h", round,
                       bank, bank_row[bank], bank_sectors[bank], row, opened));

      // Demand hit, most predicted words closed
      pres = pre_seen[bank];
      entry = add_predicted(bank, row, 7'd2, demand, pred);
      wait_issued(entry, "demand hit");
      expect_moved(entry, opened, $sformatf("round %0d: demand %02h pred %02h open %02h", round,
                                            demand, pred & ~demand, opened));
      if (pre_seen[bank] != pres)
        fail($sformatf("round %0d: a predicted word brought a PRE to bank %0d", round, bank));
    end
    drain(ISSUE_BOUND);
  endtask

  // A PRE for a read latches its demand and predicted words, with those of the other reads to
  // the same bank and row, or 0xFF in full-row mode
  task automatic test_pred_pre_union(bit full_row);
    qos_random = 1'b0;
    fullrow = full_row;
    reset_dut();
    repeat (4) step();
    for (int round = 0; round < 8; round++) begin
      bit [5:0] bank = 6'(9 + round);
      bit [7:0] demand_a = 8'd1 << round;
      bit [7:0] pred_a = 8'd1 << ((round + 4) % 8) | 8'd1 << ((round + 5) % 8);
      bit [7:0] demand_b = 8'd1 << ((round + 2) % 8);
      bit [7:0] pred_b = 8'd1 << ((round + 6) % 8);
      bit [7:0] union_mask = full_row ? 8'hFF : (demand_a | pred_a | demand_b | pred_b);
      int first, second, opener;

      // An open row that both new reads conflict with
      opener = add_predicted(bank, 16'h10, 7'd1, 8'hFF, 8'd0);
      wait_issued(opener, "opening read");
      repeat (4) step();

      first = add_predicted(bank, 16'h30, 7'd2, demand_a, pred_a);
      second = add_predicted(bank, 16'h30, 7'd3, demand_b, pred_b);
      wait_issued(first, "first read");
      wait_issued(second, "second read");
      if (pre_mask_seen[bank] != union_mask)
        fail($sformatf("round %0d: PRE latched %02h, expected %02h", round, pre_mask_seen[bank],
                       union_mask));
      expect_moved(first, (demand_a | pred_a) & union_mask, $sformatf("round %0d: first read",
                                                                      round));
      expect_moved(second, (demand_b | pred_b) & union_mask, $sformatf("round %0d: second read",
                                                                       round));
    end
    drain(ISSUE_BOUND);
  endtask

  // Random traffic with predicted words on every other read
  task automatic test_pred_random();
    timing_random();
    reset_dut();
    for (int n = 0; n < 20000; n++) begin
      int bank = $urandom_range(1, 0) * 16 + $urandom_range(7, 0);
      bit [15:0] row = 16'($urandom_range(2, 0));
      bit [7:0] mask = random_mask();
      if ($urandom_range(3, 0) != 0) begin
        if ($urandom_range(3, 0) != 0)
          void'(add_predicted(bank, row, $urandom_range(127, 0), mask,
                              $urandom_range(1, 0) ? 8'($urandom_range(255, 0)) : 8'd0));
        else void'(add_write(bank, row, $urandom_range(127, 0), mask));
      end
      step();
    end
    drain(ISSUE_BOUND);
    $display("%0d RD, %0d WR, %0d ACT, %0d PRE with predicted words", rd_issued, wr_issued,
             act_count, pre_count);
  endtask

  // A read that arrives between a PRE and its ACT, with a word outside the latched mask, gets a
  // widening PRE. When that PRE and the ACT are picked for the same cycle, both issue and the
  // ACT opens the widened mask, so the read needs no second activation.
  task automatic test_widen_with_act();
    int paired = 0;
    int shareable = 0;
    qos_random = 1'b0;
    reset_dut();
    repeat (4) step();
    for (int round = 0; round < 24; round++) begin
      bit [5:0] bank = 6'(round % 16);
      bit [15:0] row = 16'h200 + 16'(round);
      int offset = round % 8;
      int opener, first, late, start;
      int pres, acts, late_at;
      int first_act = -1;

      opener = add_predicted(bank, row - 16'h100, 7'd1, 8'hFF, 8'd0);
      wait_issued(opener, "opening read");
      repeat (4) step();

      // The PRE for the first read latches its word alone
      pres = pre_seen[bank];
      acts = act_seen[bank];
      first = add_predicted(bank, row, 7'd2, 8'h01, 8'd0);
      while (pre_seen[bank] == pres) step();
      for (int n = 0; n < offset; n++) begin
        step();
        if (first_act < 0 && act_seen[bank] != acts) first_act = act_seen_at[bank];
      end
      late = add_predicted(bank, row, 7'd3, 8'h80, 8'd0);
      late_at = cycle;
      start = cycle;
      while ((rq[first].valid || rq[late].valid) && cycle - start < 2000) begin
        step();
        if (first_act < 0 && act_seen[bank] != acts) first_act = act_seen_at[bank];
      end
      if (rq[first].valid || rq[late].valid) fail($sformatf("round %0d: reads left", round));

      // A read seen two cycles before the ACT is issued can share it
      if (first_act >= late_at + 2) begin
        shareable++;
        if (act_seen[bank] - acts != 1)
          fail($sformatf("round %0d: %0d ACTs, the late read came %0d cycles before the first",
                         round, act_seen[bank] - acts, first_act - late_at));
        if (pre_seen[bank] - pres == 2 && pre_seen_at[bank] == first_act) paired++;
      end
      if (rd_moved[late] != 8'h80)
        fail($sformatf("round %0d: late read moved %02h", round, rd_moved[late]));
    end
    $display("%0d late reads could share the ACT, %0d had their PRE in the ACT's cycle",
             shareable, paired);
    if (paired == 0) fail("no widening PRE was issued with an ACT");
    drain(ISSUE_BOUND);
  endtask

  // With short bank timings a row conflict takes PRE, ACT and RD two cycles apart, because
  // readiness sees the command issued to the bank in its own cycle
  task automatic test_act_after_pre();
    timing_defaults();
    t_rp = 1;
    t_rcd = 1;
    t_ras = 8;
    t_rc = 9;
    qos_random = 1'b0;
    reset_dut();
    repeat (4) step();
    for (int round = 0; round < 16; round++) begin
      bit [5:0] bank = 6'(round);
      int opener, miss, pres, acts;

      opener = add_predicted(bank, 16'h7, 7'd1, 8'hFF, 8'd0);
      wait_issued(opener, "opening read");
      repeat (8) step();
      pres = pre_seen[bank];
      acts = act_seen[bank];
      miss = add_predicted(bank, 16'h8, 7'd2, 8'h0F, 8'd0);
      wait_issued(miss, "row conflict");
      if (pre_seen[bank] - pres != 1 || act_seen[bank] - acts != 1)
        fail($sformatf("round %0d: %0d PREs and %0d ACTs", round, pre_seen[bank] - pres,
                       act_seen[bank] - acts));
      if (act_seen_at[bank] - pre_seen_at[bank] != 2)
        fail($sformatf("round %0d: ACT %0d cycles after the PRE, expected 2", round,
                       act_seen_at[bank] - pre_seen_at[bank]));
      if (rd_seen_at[bank] - act_seen_at[bank] != 2)
        fail($sformatf("round %0d: RD %0d cycles after the ACT, expected 2", round,
                       rd_seen_at[bank] - act_seen_at[bank]));
    end
    drain(ISSUE_BOUND);
  endtask

  // With no mask latched since reset, an ACT opens all eight sectors, so reads of that row
  // queued before or after it are hits and the bank takes no PRE
  task automatic test_unlatched_act_hits();
    qos_random = 1'b0;
    reset_dut();
    repeat (4) step();
    for (int round = 0; round < 16; round++) begin
      int bank = 16 * (round % 4) + round;
      bit [15:0] row = 16'h700 + 16'(round);
      bit [7:0] first_mask = 8'd1 << (round % 8);
      bit [7:0] second_mask = 8'h81 >> (round % 4);
      bit [7:0] third_mask = 8'h3C;
      int first, second, third, start;
      int acts = act_seen[bank];
      int pres = pre_seen[bank];

      first = add_predicted(bank, row, 7'd1, first_mask, 8'd0);
      step();
      second = add_predicted(bank, row, 7'd2, second_mask, 8'd0);
      start = cycle;
      while (act_seen[bank] == acts && cycle - start < 400) step();
      third = add_predicted(bank, row, 7'd3, third_mask, 8'd0);
      wait_issued(first, "read queued before the ACT");
      wait_issued(second, "second read queued before the ACT");
      wait_issued(third, "read queued with the bank open");
      expect_moved(first, first_mask, $sformatf("round %0d: first read", round));
      expect_moved(second, second_mask, $sformatf("round %0d: second read", round));
      expect_moved(third, third_mask, $sformatf("round %0d: third read", round));
      if (act_seen[bank] - acts != 1 || pre_seen[bank] - pres != 0)
        fail($sformatf("round %0d: bank %0d took %0d ACTs and %0d PREs, expected 1 and 0", round,
                       bank, act_seen[bank] - acts, pre_seen[bank] - pres));
    end
    drain(ISSUE_BOUND);
    $display("%0d RD, %0d ACT, %0d PRE to banks with no latched mask", rd_issued, act_count,
             pre_count);
  endtask

  // RANK COMMANDS FROM THE BENCH
  // The bench stands in for pv_pwr: it claims the rank, waits out the pick-to-issue depth and
  // the bank timers, and issues its commands alone on phase 0.
  task automatic claim_rank(int rank);
    pwr_block_next[rank] = 1'b1;
    repeat (24) step();
  endtask

  // Returns in the command's cycle
  task automatic issue_rank_command(int rank, bit [3:0] opcode);
    pwr_cmd_next = 1'b1;
    pwr_cmd_rank_next = 2'(rank);
    pwr_cmd_addr_next = '0;
    pwr_cmd_addr_next[3:0] = opcode;
    step();
    pwr_cmd_next = 1'b0;
  endtask

  task automatic end_rank_command();
    pwr_cmd_next = 1'b0;
    pwr_cmd_addr_next = '0;
  endtask

  // Sectors the bench's device model has open in a bank, or none
  function automatic bit [7:0] open_sectors(int bank);
    return bank_open[bank] ? bank_sectors[bank] : 8'd0;
  endfunction

  // Requests written or joined in the cycle a command to their bank issues. Each one must see
  // its bank as that command leaves it: the device model fails a column command to a closed
  // bank, a wrong row or a closed sector, and a request that waits on a stale status starves.
  int race_seen[string];

  function automatic void race_count(string what);
    if (!race_seen.exists(what)) race_seen[what] = 0;
    race_seen[what]++;
  endfunction

  task automatic race_on_act(int bank, bit [15:0] row, bit widen);
    int first, second = -1, start = cycle;
    first = add_predicted(bank, row, 7'd1, 8'h03, 8'd0);
    while (rq[first].valid && cycle - start < 400) begin
      step();
      if (u_sch.pick_act_valid && u_sch.pick_act_bank == bank && u_sch.out_act_valid) begin
        if (widen) begin
          // The join widens the entry past the sectors this ACT opens
          join_read(first, 8'h83);
          race_count("join in the ACT cycle");
        end else begin
          second = add_predicted(bank, row, 7'd2, 8'h01, 8'd0);
          race_count("write in the ACT cycle");
        end
        break;
      end
    end
    wait_issued(first, "read whose bank is opened");
    if (second >= 0) wait_issued(second, "read written with the ACT");
  endtask

  task automatic race_on_pre(int bank, bit [15:0] row) ;
    int opener, miss, late = -1, start;
    opener = add_predicted(bank, row, 7'd1, 8'h0F, 8'd0);
    wait_issued(opener, "opening read");
    repeat (4) step();
    miss = add_predicted(bank, row + 16'd1, 7'd2, 8'h01, 8'd0);
    start = cycle;
    while (rq[miss].valid && cycle - start < 400) begin
      step();
      if (u_sch.pick_pre_valid && u_sch.pick_pre_bank == bank && u_sch.out_pre_valid &&
          late < 0) begin
        // A hit on the row this PRE closes
        late = add_predicted(bank, row, 7'd3, 8'h01, 8'd0);
        race_count("write in the PRE cycle");
      end
    end
    wait_issued(miss, "row conflict");
    if (late >= 0) wait_issued(late, "read written with the PRE");
  endtask

  // Hits on the rows a PREA closes, written in the PREA's cycle
  task automatic race_on_prea(int rank);
    int hits[4], late[4];
    for (int n = 0; n < 4; n++) begin
      hits[n] = add_predicted(rank * 16 + n, 16'h40, 7'd1, 8'h0F, 8'd0);
      wait_issued(hits[n], "opening read");
    end
    claim_rank(rank);
    issue_rank_command(rank, PV_OP_PREA);
    for (int n = 0; n < 4; n++) late[n] = add_predicted(rank * 16 + n, 16'h40, 7'd2, 8'h01, 8'd0);
    race_count("write in the PREA cycle");
    step();
    end_rank_command();
    repeat (12) step();
    pwr_block_next[rank] = 1'b0;
    for (int n = 0; n < 4; n++) begin
      int pres = pre_seen[rank * 16 + n];
      wait_issued(late[n], "read written with the PREA");
      // PREA cleared the latch, so the ACT opens every sector and no PRE is needed
      if (pre_seen[rank * 16 + n] != pres)
        fail($sformatf("bank %0d took a PRE after PREA", rank * 16 + n));
    end
  endtask

  // A read to the latched row of a closed bank, outside the latched mask, written in the cycle a
  // REF clears the latch. It needs no widening PRE, because the ACT opens every sector.
  task automatic race_on_ref(int rank, int round);
    int bank = rank * 16 + round % 16;
    int opener, waiting, late, pres, start;
    bit [15:0] row = 16'h600 + 16'(2 * round);
    claim_rank(rank);
    issue_rank_command(rank, PV_OP_PREA);
    step();
    end_rank_command();
    repeat (12) step();
    pwr_block_next[rank] = 1'b0;
    opener = add_predicted(bank, row, 7'd1, 8'h0F, 8'd0);
    wait_issued(opener, "opening read");
    repeat (4) step();
    pres = pre_seen[bank];
    waiting = add_predicted(bank, row + 16'd1, 7'd2, 8'h01, 8'd0);
    start = cycle;
    while (pre_seen[bank] == pres && cycle - start < 400) step();
    // The PRE latched 0x01 for the waiting read, and the rank is claimed before its ACT
    pwr_block_next[rank] = 1'b1;
    repeat (12) step();
    pres = pre_seen[bank];
    issue_rank_command(rank, PV_OP_REF);
    late = add_predicted(bank, row + 16'd1, 7'd3, 8'h80, 8'd0);
    race_count("write in the REF cycle");
    step();
    end_rank_command();
    repeat (12) step();
    pwr_block_next[rank] = 1'b0;
    wait_issued(waiting, "read whose latch REF cleared");
    wait_issued(late, "read written with the REF");
    if (pre_seen[bank] != pres)
      fail($sformatf("bank %0d took %0d PREs after REF cleared its latch", bank,
                     pre_seen[bank] - pres));
  endtask

  task automatic test_bank_status_races();
    qos_random = 1'b0;
    t_rp = 30;
    t_rcd = 24;
    reset_dut();
    repeat (4) step();
    for (int round = 0; round < 8; round++) begin
      race_on_act(round % 16, 16'h100 + 16'(round), 1'b0);
      race_on_act((round + 8) % 16, 16'h200 + 16'(round), 1'b1);
      race_on_pre(16 + round % 16, 16'h300 + 16'(2 * round));
      race_on_prea(2);
      race_on_ref(3, round);
    end
    drain(ISSUE_BOUND);
    foreach (race_seen[what]) $display("%s: %0d rounds", what, race_seen[what]);
    foreach (race_seen[what])
      if (race_seen[what] == 0) fail($sformatf("no round of %s", what));
    if (race_seen.size() != 5) fail($sformatf("%0d of 5 races seen", race_seen.size()));
  endtask

  // Self-refresh entry and exit with requests of the rank queued on both sides
  task automatic test_self_refresh_queued();
    int queued;
    qos_random = 1'b0;
    reset_dut();
    for (int round = 0; round < 6; round++) begin
      int rank = round % 4;
      for (int n = 0; n < 200; n++) begin
        int bank = rank * 16 + $urandom_range(15, 0);
        if ($urandom_range(1, 0)) void'(add_read(bank, $urandom_range(3, 0), $urandom_range(127, 0), random_mask()));
        step();
      end
      claim_rank(rank);
      issue_rank_command(rank, PV_OP_PREA);
      step();
      end_rank_command();
      repeat (12) step();
      issue_rank_command(rank, PV_OP_SRE);
      step();
      end_rank_command();
      for (int n = 0; n < 60; n++) begin
        int bank = rank * 16 + $urandom_range(15, 0);
        if ($urandom_range(2, 0) == 0) begin
          if ($urandom_range(1, 0)) void'(add_read(bank, $urandom_range(3, 0), $urandom_range(127, 0), random_mask()));
          else void'(add_write(bank, $urandom_range(3, 0), $urandom_range(127, 0), random_mask()));
        end
        step();
      end
      queued = 0;
      for (int e = 0; e < RQ_DEPTH; e++) queued += rq[e].valid && rq[e].bank / 16 == rank;
      if (queued == 0) fail($sformatf("round %0d: no read of rank %0d queued in self-refresh", round, rank));
      issue_rank_command(rank, PV_OP_SRX);
      step();
      end_rank_command();
      repeat (20) step();
      pwr_block_next[rank] = 1'b0;
    end
    drain(ISSUE_BOUND);
    $display("%0d RD, %0d WR, %0d ACT around self-refresh", rd_issued, wr_issued, act_count);
  endtask

  // An issued ACT is in the readiness of its own cycle, so its request is never picked for a
  // second ACT, and an ACT the bundle refuses leaves its request closed
  task automatic test_act_applied_once();
    int refused = 0;
    timing_defaults();
    t_faw = 48; t_rrd_s = 4; t_rrd_l = 8; t_rc = 74; t_ras = 52; t_rcd = 22; t_rp = 22;
    for (int b = 0; b < PV_BANKS; b++) next_row[b] = 16'($urandom());
    reset_dut();
    for (int n = 0; n < 6000; n++) begin
      while (rq_count() < RQ_DEPTH) begin
        int bank = $urandom_range(15, 0);
        if (add_read(bank, next_row[bank], $urandom_range(127, 0), 8'd1 << $urandom_range(7, 0)) < 0)
          break;
        next_row[bank]++;
      end
      step();
    end
    drain(ISSUE_BOUND);
    $display("%0d ACT picks, %0d dropped", u_sch.u_sch_chk.act_picks, u_sch.u_sch_chk.act_drops);
    if (u_sch.u_sch_chk.act_drops != 0)
      fail($sformatf("%0d ACT picks dropped", u_sch.u_sch_chk.act_drops));

    // Blocked ACTs: the rank is blocked from the cycle after the ACT is seen in the pick
    // register. With the block known a cycle ahead, the bundle has no reason to refuse it.
    for (int round = 0; round < 16; round++) begin
      int bank = 16 + round;
      int entry = add_predicted(bank, 16'h500 + 16'(round), 7'd4, 8'h01, 8'd0);
      int start = cycle;
      while (rq[entry].valid && cycle - start < 400) begin
        step();
        if (u_sch.pick_act_valid && u_sch.pick_act_bank == bank && refused <= round) begin
          pwr_block_next[1] = 1'b1;
          refused++;
          step();
          pwr_block_next[1] = 1'b0;
        end
      end
      wait_issued(entry, "read whose first ACT was refused");
    end
    drain(ISSUE_BOUND);
    $display("%0d ACTs refused in the bundle", refused);
    if (refused != 16) fail($sformatf("%0d of 16 ACTs refused", refused));
  endtask

  // Two rows wait on one closed bank. The latch belongs to the first row, so the second waits
  // for the first row's ACT and column command instead of trading PREs with it.
  task automatic test_latch_keeps_row();
    qos_random = 1'b0;
    t_rp = 40;
    reset_dut();
    repeat (4) step();
    for (int round = 0; round < 12; round++) begin
      int bank = 32 + round;
      int opener, first, second, pres, acts, start;
      opener = add_predicted(bank, 16'h10, 7'd1, 8'hFF, 8'd0);
      wait_issued(opener, "opening read");
      repeat (4) step();
      pres = pre_seen[bank];
      acts = act_seen[bank];
      first = add_predicted(bank, 16'h20, 7'd2, 8'h01, 8'd0);
      start = cycle;
      while (pre_seen[bank] == pres && cycle - start < 400) step();
      step();
      second = add_predicted(bank, 16'h30, 7'd3, 8'h02, 8'd0);
      wait_issued(first, "first row");
      wait_issued(second, "second row");
      $display("round %0d: %0d PREs and %0d ACTs to bank %0d", round, pre_seen[bank] - pres,
               act_seen[bank] - acts, bank);
      if (pre_seen[bank] - pres != 2 || act_seen[bank] - acts != 2)
        fail($sformatf("round %0d: %0d PREs and %0d ACTs, expected 2 and 2", round,
                       pre_seen[bank] - pres, act_seen[bank] - acts));
    end
    drain(ISSUE_BOUND);
  endtask

  // Capped reads to two or three rows of one bank, each with a word outside the others' masks.
  // tRAS is below tRCD, so a PRE for another row is legal before the column command of the row
  // just opened. A capped read leaves the latch and the row of another capped read alone until a
  // column command has gone to the bank, and the bank sees one PRE and one ACT per row. A capped
  // read still takes a latch set for a plain read. The starvation guard takes a latch it no
  // longer fits from a capped read, whose ACT waits for the guard.
  task automatic test_capped_rows_one_bank();
    qos_random = 1'b0;
    t_rcd = 30;
    t_ras = 20;
    t_rp = 120;
    t_rc = t_ras + t_rp;
    t_faw = 200;
    reset_dut();
    repeat (4) step();

    // Capped rows on one bank
    for (int round = 0; round < 6; round++) begin
      int bank = 16 * (1 + round % 3) + 4 + round / 3;
      int count = 2 + round % 2;
      int opener, pres, acts;
      int waiting[3];
      opener = add_predicted(bank, 16'h10, 7'd1, 8'hFF, 8'd0);
      wait_issued(opener, "opening read");
      repeat (4) step();
      pres = pre_seen[bank];
      acts = act_seen[bank];
      for (int n = 0; n < count; n++) begin
        waiting[n] = add_predicted(bank, 16'h20 + 16'(16 * n), 7'(2 + n), 8'h01 << n, 8'd0);
        rq[waiting[n]].capped = 1'b1;
      end
      for (int n = 0; n < count; n++) wait_issued(waiting[n], $sformatf("capped read %0d", n));
      $display("round %0d: %0d capped rows, %0d PREs and %0d ACTs to bank %0d", round, count,
               pre_seen[bank] - pres, act_seen[bank] - acts, bank);
      if (pre_seen[bank] - pres != count || act_seen[bank] - acts != count)
        fail($sformatf("round %0d: %0d PREs and %0d ACTs for %0d capped rows", round,
                       pre_seen[bank] - pres, act_seen[bank] - acts, count));
    end

    // A capped read takes the latch of a plain read, whose ACT waits for tRP
    for (int round = 0; round < 2; round++) begin
      int bank = 16 * (2 + round) + 9;
      int opener, plain, capped, pres, acts, start;
      opener = add_predicted(bank, 16'h10, 7'd1, 8'hFF, 8'd0);
      wait_issued(opener, "opening read");
      repeat (4) step();
      pres = pre_seen[bank];
      acts = act_seen[bank];
      plain = add_predicted(bank, 16'h20, 7'd2, 8'h01, 8'd0);
      start = cycle;
      while (pre_seen[bank] == pres && cycle - start < 400) step();
      capped = add_predicted(bank, 16'h30, 7'd3, 8'h02, 8'd0);
      rq[capped].capped = 1'b1;
      wait_issued(capped, "capped read");
      if (!rq[plain].valid)
        fail($sformatf("round %0d: the plain read issued before the capped one", round));
      wait_issued(plain, "plain read");
      $display("round %0d: %0d PREs and %0d ACTs to bank %0d", round, pre_seen[bank] - pres,
               act_seen[bank] - acts, bank);
      if (pre_seen[bank] - pres != 3 || act_seen[bank] - acts != 2)
        fail($sformatf("round %0d: %0d PREs and %0d ACTs, expected 3 and 2", round,
                       pre_seen[bank] - pres, act_seen[bank] - acts));
    end

    // The guard's latch. A capped read latches 0x0F on bank 5 of rank 0, four 8-sector ACTs fill
    // the rank's window, and a capped read of the high class with 0x03 to another row wins the
    // ACT choice and becomes the guard. A join then adds 0x30 to the guard.
    begin
      int bank = 5;
      int opener, owner, guard, pres, start;
      int fill[4];
      opener = add_predicted(bank, 16'h10, 7'd1, 8'hFF, 8'd0);
      wait_issued(opener, "opening read");
      repeat (t_faw / 4 + 8) step();
      pres = pre_seen[bank];
      owner = add_predicted(bank, 16'h20, 7'd2, 8'h0F, 8'd0);
      rq[owner].capped = 1'b1;
      start = cycle;
      while (pre_seen[bank] == pres && cycle - start < 400) step();
      for (int n = 0; n < 4; n++) fill[n] = add_predicted(8 + n, 16'h100, 7'd4, 8'h01, 8'd0);
      start = cycle;
      while (act_seen[11] == 0 && cycle - start < 400) step();
      guard = add_predicted(bank, 16'h30, 7'd3, 8'h03, 8'd0);
      rq[guard].capped = 1'b1;
      rq[guard].qos = 4'd15;
      start = cycle;
      while (!act_hold[0] && cycle - start < 400) step();
      if (!act_hold[0]) fail("the capped read of 0x03 did not become the guard");
      pres = pre_seen[bank];
      join_read(guard, rq[guard].mask | 8'h30);
      wait_issued(guard, "guarded read");
      $display("guard: %0d PREs to bank %0d between the join and the guard's ACT",
               pre_seen[bank] - pres, bank);
      if (pre_seen[bank] - pres != 1)
        fail($sformatf("%0d PREs between the join and the guard's ACT, expected 1",
                       pre_seen[bank] - pres));
      wait_issued(owner, "capped read that set the latch");
      for (int n = 0; n < 4; n++) wait_issued(fill[n], "read that filled the window");
    end
    drain(ISSUE_BOUND);
  endtask

  // A capped write to bank 4 or 5 fits no 8-sector ACT after four 8-sector reads have filled its
  // rank's window, so it becomes the guard. A read of its line is then queued, and a write of the
  // other words merges into the entry, which waits for that read's RD as pv_que holds it. The
  // read needs an ACT of the guard's rank, so the guard must be released while its write waits.
  // The pick model is off, so that a guard that is never released shows as the hang it causes.
  task automatic test_guard_write_held();
    model_on = 1'b0;
    qos_random = 1'b0;
    t_faw = 200;
    reset_dut();
    repeat (4) step();
    for (int round = 0; round < 6; round++) begin
      int rank = round % 4;
      int bank = rank * 16 + 4 + round / 4;
      bit [15:0] row = 16'h40 + 16'(round);
      int fill[4];
      int write, read, acts, start;
      repeat (t_faw / 4 + 8) step();

      // Full window, then the guard
      acts = act_seen[rank * 16 + 8 + 4 * (round / 4) + 3];
      for (int n = 0; n < 4; n++)
        fill[n] = add_predicted(rank * 16 + 8 + 4 * (round / 4) + n, 16'h100, 7'd4, 8'h01, 8'd0);
      start = cycle;
      while (act_seen[rank * 16 + 8 + 4 * (round / 4) + 3] == acts && cycle - start < 400) step();
      write = add_write(bank, row, 7'd6, 8'hF0);
      wq[write].capped = 1'b1;
      start = cycle;
      while (!act_hold[rank] && cycle - start < 400) step();
      if (!act_hold[rank]) begin
        fail($sformatf("round %0d: the capped 8-sector write did not become the guard", round));
        break;
      end

      // The read of the line, then the merge that the read holds back
      read = add_read(bank, row, 7'd6, 8'hFF);
      step();
      merge_write(write, 8'hFF);
      war_hold[write] = read;
      wq[write].ready = 1'b0;
      rq[read].both = 1'b1;
      start = cycle;
      while (rq[read].valid && cycle - start < 1000) step();
      if (rq[read].valid) begin
        fail($sformatf("round %0d: the read held by nothing but the guard got no RD in %0d cycles, %s",
                       round, cycle - start, pending_text()));
        stop_test = 1'b1;
        return;
      end
      $display("round %0d: read of the guarded write's line issued %0d cycles after the merge",
               round, cycle - start);
      wait_write(write, "guarded write");
      for (int n = 0; n < 4; n++) wait_issued(fill[n], "read that filled the window");
    end
    drain(ISSUE_BOUND);
  endtask

  // Four 8-sector ACTs fill a rank's window at tFAW 200, and a capped 8-sector read becomes the
  // guard. An update then lowers tFAW to 16 while the guard holds the rank, a cycle later in each
  // round. The ACTs in the window keep their own tFAW, so the hold lasts up to about 50 cycles,
  // and the guard's ACT must still come once they leave it.
  task automatic test_guard_faw_lowered();
    model_on = 1'b0;
    qos_random = 1'b0;
    for (int round = 0; round < 8; round++) begin
      int rank = round % 4;
      int bank = rank * 16 + 4;
      int fill[4];
      int guard, acts, start, held_from;
      t_faw = 200;
      reset_dut();
      repeat (4) step();
      acts = act_seen[rank * 16 + 11];
      for (int n = 0; n < 4; n++) fill[n] = add_predicted(rank * 16 + 8 + n, 16'h100, 7'd4, 8'h01, 8'd0);
      start = cycle;
      while (act_seen[rank * 16 + 11] == acts && cycle - start < 400) step();
      guard = add_read(bank, 16'h40 + 16'(round), 7'd6, 8'hFF);
      rq[guard].capped = 1'b1;
      start = cycle;
      while (!act_hold[rank] && cycle - start < 400) step();
      if (!act_hold[rank]) begin
        fail($sformatf("round %0d: the capped 8-sector read did not become the guard", round));
        break;
      end
      held_from = cycle;

      // Update under the stop
      repeat (2 * round) step();
      reg_upd_stop = 1'b1;
      repeat (2) step();
      t_faw = 16;
      reg_cfg[PV_CFG_TFAW+:8] = 8'(t_faw);
      repeat (2) step();
      reg_upd_stop = 1'b0;
      if (!act_hold[rank])
        fail($sformatf("round %0d: the hold fell under the stop, %0d cycles after it rose", round,
                       cycle - held_from));
      start = cycle;
      while (act_hold[rank] && cycle - start < 400) step();
      $display("round %0d: hold of rank %0d lasted %0d cycles, tFAW lowered %0d cycles in", round,
               rank, cycle - held_from, 2 * round + 2);
      wait_issued(guard, "guarded read");
      for (int n = 0; n < 4; n++) wait_issued(fill[n], "read that filled the window");
    end
    drain(ISSUE_BOUND);
  endtask

  // A capped read opens a bank with no latched mask: a bank untouched since reset, or one after
  // a PREA, a PREA and REF, or a self-refresh. A capped read of another row of the bank is queued
  // before that ACT, with it, or after it. tRAS is far below tRCD, so the second row's PRE would
  // be legal before the first row's RD. The first row must keep the bank until its RD, and the
  // bank then sees one PRE and two ACTs.
  task automatic test_capped_unlatched_row();
    qos_random = 1'b0;
    t_rcd = 60;
    t_ras = 4;
    t_rp = 8;
    t_rc = 16;
    reset_dut();
    repeat (4) step();
    for (int round = 0; round < 12; round++) begin
      int rank = 1 + round % 3;
      int bank = rank * 16 + round;
      int kind = round % 4;
      int when = round % 3;
      int first, second = -1, acts, pres, start;

      if (kind != 0) begin
        open_row(bank, 16'h10);
        claim_rank(rank);
        issue_rank_command(rank, PV_OP_PREA);
        step();
        end_rank_command();
        repeat (12) step();
        if (kind == 2) begin
          issue_rank_command(rank, PV_OP_REF);
          step();
          end_rank_command();
          repeat (150) step();
        end else if (kind == 3) begin
          issue_rank_command(rank, PV_OP_SRE);
          step();
          end_rank_command();
          repeat (40) step();
          issue_rank_command(rank, PV_OP_SRX);
          step();
          end_rank_command();
          repeat (150) step();
        end
        pwr_block_next[rank] = 1'b0;
        repeat (4) step();
      end

      acts = act_seen[bank];
      pres = pre_seen[bank];
      first = add_predicted(bank, 16'h20, 7'd1, 8'h01, 8'd0);
      rq[first].capped = 1'b1;
      if (when == 0) begin
        step();
        second = add_predicted(bank, 16'h30, 7'd2, 8'h02, 8'd0);
        rq[second].capped = 1'b1;
      end
      start = cycle;
      while (act_seen[bank] == acts && cycle - start < 400) begin
        if (when == 1 && second < 0 && u_sch.pick_act_valid && u_sch.pick_act_bank == bank) begin
          second = add_predicted(bank, 16'h30, 7'd2, 8'h02, 8'd0);
          rq[second].capped = 1'b1;
        end
        step();
      end
      if (second < 0) begin
        second = add_predicted(bank, 16'h30, 7'd2, 8'h02, 8'd0);
        rq[second].capped = 1'b1;
      end
      wait_issued(first, "capped read of the first row");
      if (pre_seen[bank] != pres)
        fail($sformatf("round %0d: bank %0d took %0d PREs before the RD of the row opened for a capped read",
                       round, bank, pre_seen[bank] - pres));
      wait_issued(second, "capped read of the second row");
      $display("round %0d: %0d PREs and %0d ACTs to bank %0d", round, pre_seen[bank] - pres,
               act_seen[bank] - acts, bank);
      if (pre_seen[bank] - pres != 1 || act_seen[bank] - acts != 2)
        fail($sformatf("round %0d: %0d PREs and %0d ACTs, expected 1 and 2", round,
                       pre_seen[bank] - pres, act_seen[bank] - acts));
    end
    drain(ISSUE_BOUND);
  endtask

  // A capped read of row 20 latches word 0 on a bank open in row 10, and a plain read of word 2
  // of row 20 then needs a PRE of that row: a widening PRE alone before the ACT, the PRE of a
  // widening pair with the ACT, or a sector-miss PRE of the open row after the ACT. Each carries
  // the capped read's word as well, so the bank still holds the capped read's row. A capped read
  // of row 30 queued after that PRE must leave the bank alone until row 20 has taken its RD.
  // tRAS is far below tRCD and the PRE to a closed bank has no timing, so every round would let
  // the row 30 PRE in ahead of that RD.
  task automatic test_capped_row_widened();
    qos_random = 1'b0;
    t_rcd = 60;
    t_ras = 20;
    t_rp = 120;
    t_rc = t_ras + t_rp;
    reset_dut();
    repeat (4) step();
    for (int round = 0; round < 6; round++) begin
      int rank = 1 + round % 3;
      int bank = rank * 16 + 4 + round;
      int kind = round % 3;
      string what = (kind == 0) ? "widening PRE alone" : (kind == 1) ? "widening pair" :
                                                          "sector-miss PRE";
      int capped, plain, other, pres, acts, start, other_pres;
      open_row(bank, 16'h10);
      pres = pre_seen[bank];
      acts = act_seen[bank];

      // PRE of row 20 for a plain read, after the capped read's own PRE or ACT
      if (kind == 1) begin
        pair_setup(bank, 16'h20, 8'h04, 1'b1, capped, plain);
        pwr_block_next[rank] = 1'b0;
        start = cycle;
        while (act_seen[bank] == acts && cycle - start < 100) step();
        if (act_seen[bank] == acts || pre_seen[bank] - pres != 2 ||
            pre_seen_at[bank] != act_seen_at[bank]) begin
          fail($sformatf("round %0d: no widening pair to bank %0d", round, bank));
          continue;
        end
      end else begin
        capped = add_predicted(bank, 16'h20, 7'd1, 8'h01, 8'd0);
        rq[capped].capped = 1'b1;
        start = cycle;
        if (kind == 0) begin
          while (pre_seen[bank] == pres && cycle - start < 400) step();
        end else begin
          while (act_seen[bank] == acts && cycle - start < 400) step();
        end
        plain = add_predicted(bank, 16'h20, 7'd2, 8'h04, 8'd0);
        start = cycle;
        while (pre_seen[bank] - pres < 2 && cycle - start < 100) step();
        if (pre_seen[bank] - pres != 2 || act_seen[bank] - acts != kind / 2 ||
            !rq[capped].valid) begin
          fail($sformatf("round %0d: bank %0d did not take the %s ahead of the capped read's RD",
                         round, bank, what));
          continue;
        end
      end

      // Another capped row
      other_pres = pre_seen[bank];
      other = add_predicted(bank, 16'h30, 7'd3, 8'h02, 8'd0);
      rq[other].capped = 1'b1;
      wait_issued(capped, "capped read of row 20");
      if (pre_seen[bank] != other_pres)
        fail($sformatf("round %0d: after a %s, bank %0d took %0d PREs before the RD of the capped read's row",
                       round, what, bank, pre_seen[bank] - other_pres));
      wait_issued(plain, "plain read of row 20");
      wait_issued(other, "capped read of row 30");
      $display("round %0d: %s, %0d PREs and %0d ACTs to bank %0d", round, what,
               pre_seen[bank] - pres, act_seen[bank] - acts, bank);
      if (pre_seen[bank] - pres != 3 || act_seen[bank] - acts != 2 + kind / 2)
        fail($sformatf("round %0d: %0d PREs and %0d ACTs, expected 3 and %0d", round,
                       pre_seen[bank] - pres, act_seen[bank] - acts, 2 + kind / 2));
      drain(400);
    end
    drain(ISSUE_BOUND);
  endtask
endmodule
