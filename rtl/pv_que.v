// Read and write queues with insertion, forwarding, RMW and the scheduler view
module pv_que (
    clk,
    rst_n,
    reg_cfg,
    port_aw_valid,
    port_aw_line,
    port_aw_strb,
    port_aw_data,
    port_aw_poison,
    port_aw_qos,
    que_aw_ready,
    que_aw_done,
    msk_ins_valid,
    msk_ins_port,
    msk_ins_line,
    msk_ins_mask,
    msk_ins_pred,
    msk_ins_qos,
    msk_ins_tag,
    msk_ins_kill,
    que_ins_fail,
    que_ins_wait,
    que_ins_wait_entry,
    que_rins_valid,
    que_rins_port,
    que_rins_tag,
    que_rins_slot,
    que_rins_new,
    que_rins_mask,
    que_rins_dram,
    rdp_free_valid,
    rdp_free_slot,
    rdp_port_room,
    rdp_cfifo_ready,
    que_wm_valid,
    que_wm_entry,
    que_wm_alloc,
    que_wm_strb,
    que_wm_data,
    que_wm_poison,
    que_cpy_valid,
    que_cpy_entry,
    que_cpy_slot,
    que_cpy_mask,
    wdp_word_full,
    wdp_word_part,
    wdp_word_any,
    wdp_fill_done,
    wdp_fill_done_entry,
    wdp_wr_stall,
    rdp_fill_valid,
    rdp_fill_entry,
    rdp_fill_mask,
    rdp_fill_ue,
    rdp_fill_phyerr,
    rdp_scrub_valid,
    rdp_scrub_line,
    rdp_scrub_mask,
    que_scrub_drop,
    sch_col_valid,
    sch_col_kind,
    sch_col_entry,
    sch_pick_col_valid,
    sch_pick_col_wq,
    sch_pick_col_entry,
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
    que_wq_rmw_room,
    que_wq_capped,
    que_wq_alloc,
    que_wq_bank,
    que_wq_row,
    que_wq_col,
    que_wq_mask,
    que_wq_rmw_mask,
    que_wq_qos,
    que_wq_count,
    que_rank_pend
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"

  parameter RQ_DEPTH = PV_RQ_DEPTH;  // read-queue entries, a power of two for pv_sch
  parameter WQ_DEPTH = PV_WQ_DEPTH;  // write-queue entries, no more than the read queue's
  localparam RQ_W = $clog2(RQ_DEPTH);
  localparam WQ_W = $clog2(WQ_DEPTH);

  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_CFG_W-1:0] reg_cfg;  // age cap, coalescing and scrub enables
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rdp_scrub_valid;
  input wire [PV_LINE_W-1:0] rdp_scrub_line;
  input wire [PV_MASK_W-1:0] rdp_scrub_mask;
  input wire [PV_PORTS-1:0] port_aw_valid;
  input wire [PV_PORTS*PV_LINE_W-1:0] port_aw_line;
  input wire [PV_PORTS*PV_LINE_STRB_W-1:0] port_aw_strb;
  input wire [PV_PORTS*PV_LINE_DATA_W-1:0] port_aw_data;
  input wire [PV_PORTS-1:0] port_aw_poison;
  input wire [PV_PORTS*PV_AXI_QOS_W-1:0] port_aw_qos;
  output wire [PV_PORTS-1:0] que_aw_ready;
  output wire [PV_PORTS-1:0] que_aw_done;
  input wire msk_ins_valid;
  input wire [PV_PORT_W-1:0] msk_ins_port;
  input wire [PV_LINE_W-1:0] msk_ins_line;
  input wire [PV_MASK_W-1:0] msk_ins_mask;
  input wire [PV_MASK_W-1:0] msk_ins_pred;
  input wire [PV_AXI_QOS_W-1:0] msk_ins_qos;
  input wire [PV_TAG_W-1:0] msk_ins_tag;
  input wire msk_ins_kill;
  output wire que_ins_fail;
  output wire que_ins_wait;
  output wire [WQ_W-1:0] que_ins_wait_entry;
  output wire que_rins_valid;
  output wire [PV_PORT_W-1:0] que_rins_port;
  output wire [PV_TAG_W-1:0] que_rins_tag;
  output wire [PV_SLOT_W-1:0] que_rins_slot;
  output wire que_rins_new;
  output wire [PV_MASK_W-1:0] que_rins_mask;
  output wire [PV_MASK_W-1:0] que_rins_dram;  // words of the slot that DRAM will bring
  input wire rdp_free_valid;
  input wire [PV_SLOT_W-1:0] rdp_free_slot;
  input wire [PV_PORTS-1:0] rdp_port_room;
  input wire rdp_cfifo_ready;
  output wire que_wm_valid;
  output wire [WQ_W-1:0] que_wm_entry;
  output wire que_wm_alloc;
  output wire [PV_LINE_STRB_W-1:0] que_wm_strb;
  output wire [PV_LINE_DATA_W-1:0] que_wm_data;
  output wire que_wm_poison;
  output wire que_cpy_valid;
  output wire [WQ_W-1:0] que_cpy_entry;
  output wire [PV_SLOT_W-1:0] que_cpy_slot;
  output wire [PV_MASK_W-1:0] que_cpy_mask;
  input wire [WQ_DEPTH*PV_WORDS-1:0] wdp_word_full;
  input wire [WQ_DEPTH*PV_WORDS-1:0] wdp_word_part;
  input wire [WQ_DEPTH*PV_WORDS-1:0] wdp_word_any;
  input wire wdp_fill_done;
  input wire [WQ_W-1:0] wdp_fill_done_entry;
  input wire wdp_wr_stall;
  input wire rdp_fill_valid;
  input wire [WQ_W-1:0] rdp_fill_entry;
  input wire [PV_MASK_W-1:0] rdp_fill_mask;
  input wire [PV_MASK_W-1:0] rdp_fill_ue;
  input wire rdp_fill_phyerr;
  output wire que_scrub_drop;
  input wire sch_col_valid;
  input wire [PV_KIND_W-1:0] sch_col_kind;
  input wire [RQ_W-1:0] sch_col_entry;
  input wire sch_pick_col_valid;  // column pick register of pv_sch
  input wire sch_pick_col_wq;
  input wire [RQ_W-1:0] sch_pick_col_entry;
  output wire [RQ_DEPTH-1:0] que_rq_valid;
  output wire [RQ_DEPTH-1:0] que_rq_out;
  output wire [RQ_DEPTH-1:0] que_rq_capped;
  output wire [RQ_DEPTH-1:0] que_rq_both;
  output wire [RQ_DEPTH*PV_BANK_W-1:0] que_rq_bank;
  output wire [RQ_DEPTH*PV_ROW_W-1:0] que_rq_row;
  output wire [RQ_DEPTH*PV_COL_W-1:0] que_rq_col;
  output wire [RQ_DEPTH*PV_MASK_W-1:0] que_rq_mask;
  output wire [RQ_DEPTH*PV_MASK_W-1:0] que_rq_pred;
  output wire [RQ_DEPTH*PV_SLOT_W-1:0] que_rq_slot;
  output wire [RQ_DEPTH*PV_AXI_QOS_W-1:0] que_rq_qos;
  output wire que_rq_new;  // read entry written in this cycle, for the readiness of pv_sch
  output wire [RQ_W-1:0] que_rq_new_entry;
  output wire [PV_BANK_W-1:0] que_rq_new_bank;
  output wire [PV_ROW_W-1:0] que_rq_new_row;
  output wire [PV_MASK_W-1:0] que_rq_new_mask;
  output wire [PV_MASK_W-1:0] que_rq_new_pred;
  output wire [PV_AXI_QOS_W-1:0] que_rq_new_qos;
  output wire [WQ_DEPTH-1:0] que_wq_valid;
  output wire [WQ_DEPTH-1:0] que_wq_out;
  output wire [WQ_DEPTH-1:0] que_wq_ready;
  output wire [WQ_DEPTH-1:0] que_wq_rmw;
  output wire que_wq_rmw_room;  // the pick may take an RMW read
  output wire [WQ_DEPTH-1:0] que_wq_capped;
  output wire [WQ_DEPTH-1:0] que_wq_alloc;
  output wire [WQ_DEPTH*PV_BANK_W-1:0] que_wq_bank;
  output wire [WQ_DEPTH*PV_ROW_W-1:0] que_wq_row;
  output wire [WQ_DEPTH*PV_COL_W-1:0] que_wq_col;
  output wire [WQ_DEPTH*PV_MASK_W-1:0] que_wq_mask;
  output wire [WQ_DEPTH*PV_MASK_W-1:0] que_wq_rmw_mask;
  output wire [WQ_DEPTH*PV_AXI_QOS_W-1:0] que_wq_qos;
  output wire [WQ_W:0] que_wq_count;
  output wire [PV_RANKS-1:0] que_rank_pend;

  wire [PV_AGE_W-1:0] que_age_cap = reg_cfg[PV_CFG_AGE_CAP+:PV_AGE_W];
  wire que_scrub_ask = rdp_scrub_valid && reg_cfg[PV_CFG_SCRUB_EN];

  // LOOKUPS AND FREE ENTRIES
  wire que_wq_rd_look_hit;
  wire [WQ_W-1:0] que_wq_rd_look_entry;
  wire [PV_LINE_W-1:0] que_wq_wr_look_line;
  wire que_wq_wr_look_hit;
  wire [WQ_W-1:0] que_wq_wr_look_entry;
  wire [WQ_DEPTH-1:0] que_wq_wr_look_match;
  wire que_wq_free_any;
  wire [WQ_W-1:0] que_wq_free_entry;
  wire que_rq_free_any;
  wire [RQ_W-1:0] que_rq_free_entry;
  wire [PV_LINE_W-1:0] que_rq_look_line;
  wire [RQ_DEPTH-1:0] que_rq_look_match;
  wire [WQ_DEPTH-1:0] que_rq_war_hold;
  wire [PV_RANKS-1:0] que_rq_rank_busy;
  wire [PV_RANKS-1:0] que_wq_rank_busy;
  wire [WQ_DEPTH-1:0] que_wq_capped_all;
  wire [WQ_DEPTH-1:0] que_wq_scrub_new;

  // READ INSERTION STAGE
  wire que_ri_alloc;
  wire [RQ_W-1:0] que_ri_entry;
  wire [PV_LINE_W-1:0] que_ri_line;
  wire [PV_MASK_W-1:0] que_ri_mask;
  wire [PV_MASK_W-1:0] que_ri_pred;
  wire [PV_AXI_QOS_W-1:0] que_ri_qos;
  wire que_ri_war;
  wire [WQ_W-1:0] que_ri_war_entry;
  wire que_ri_resv;
  wire [PV_MASK_W-1:0] que_ri_dlv;
  wire [RQ_W-1:0] que_ri_join_entry;
  wire [RQ_DEPTH-1:0] que_ri_join_cand_oh;
  wire que_rq_join_rest;
  wire que_ri_join_valid;
  wire [PV_MASK_W-1:0] que_ri_join_demand;
  wire [PV_MASK_W-1:0] que_ri_join_pred;
  wire que_rq_rd_look_hit;
  wire [RQ_W-1:0] que_rq_rd_look_entry;
  wire que_rq_join_live;
  wire [PV_SLOT_W-1:0] que_rq_join_slot;
  wire [PV_MASK_W-1:0] que_rq_join_dlv;
  wire [PV_MASK_W-1:0] que_rq_join_dram;

  // WRITE INSERTION STAGE
  wire que_wi_go;
  wire que_wi_go_alloc;
  wire [WQ_W-1:0] que_wi_go_entry;
  wire [PV_LINE_W-1:0] que_wi_go_line;
  wire [PV_AXI_QOS_W-1:0] que_wi_go_qos;
  wire que_wi_go_scrub;
  wire [PV_MASK_W-1:0] que_wi_go_scrub_mask;
  wire [WQ_DEPTH-1:0] que_wi_busy;
  wire [WQ_DEPTH-1:0] que_wq_rest;
  wire [RQ_DEPTH-1:0] que_wi_war_set;
  wire que_wi_last_valid;
  wire [WQ_W-1:0] que_wi_last_entry;

  reg [PV_RANKS-1:0] que_rank_pend_q;

  pv_que_rins #(
      .RQ_DEPTH(RQ_DEPTH),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_rins (
      .clk                 (clk),
      .rst_n               (rst_n),
      .msk_ins_valid       (msk_ins_valid),
      .msk_ins_port        (msk_ins_port),
      .msk_ins_line        (msk_ins_line),
      .msk_ins_mask        (msk_ins_mask),
      .msk_ins_pred        (msk_ins_pred),
      .msk_ins_qos         (msk_ins_qos),
      .msk_ins_tag         (msk_ins_tag),
      .msk_ins_kill        (msk_ins_kill),
      .que_ri_coal_en      (reg_cfg[PV_CFG_COAL_EN]),
      .que_rq_rd_look_hit  (que_rq_rd_look_hit),
      .que_rq_rd_look_entry(que_rq_rd_look_entry),
      .que_rq_join_live    (que_rq_join_live),
      .que_rq_join_slot    (que_rq_join_slot),
      .que_rq_join_dlv     (que_rq_join_dlv),
      .que_rq_join_dram    (que_rq_join_dram),
      .que_ri_join_entry   (que_ri_join_entry),
      .que_ri_join_cand_oh (que_ri_join_cand_oh),
      .que_rq_join_rest    (que_rq_join_rest),
      .que_ri_join_valid   (que_ri_join_valid),
      .que_ri_join_demand  (que_ri_join_demand),
      .que_ri_join_pred    (que_ri_join_pred),
      .que_wq_rd_look_hit  (que_wq_rd_look_hit),
      .que_wq_rd_look_entry(que_wq_rd_look_entry),
      .que_rq_free_any     (que_rq_free_any),
      .que_rq_free_entry   (que_rq_free_entry),
      .que_wq_valid        (que_wq_valid),
      .que_wq_scrub_new    (que_wq_scrub_new),
      .que_wi_last_valid   (que_wi_last_valid),
      .que_wi_last_entry   (que_wi_last_entry),
      .que_wi_go           (que_wi_go),
      .que_wi_go_line      (que_wi_go_line),
      .que_wi_go_entry     (que_wi_go_entry),
      .wdp_word_full       (wdp_word_full),
      .wdp_word_part       (wdp_word_part),
      .rdp_free_valid      (rdp_free_valid),
      .rdp_free_slot       (rdp_free_slot),
      .rdp_port_room       (rdp_port_room),
      .rdp_cfifo_ready     (rdp_cfifo_ready),
      .sch_col_valid       (sch_col_valid),
      .sch_col_kind        (sch_col_kind),
      .sch_pick_col_valid  (sch_pick_col_valid),
      .sch_pick_col_wq     (sch_pick_col_wq),
      .sch_pick_col_entry  (sch_pick_col_entry),
      .que_ins_fail        (que_ins_fail),
      .que_ins_wait        (que_ins_wait),
      .que_ins_wait_entry  (que_ins_wait_entry),
      .que_ri_alloc        (que_ri_alloc),
      .que_ri_entry        (que_ri_entry),
      .que_ri_line         (que_ri_line),
      .que_ri_mask         (que_ri_mask),
      .que_ri_pred         (que_ri_pred),
      .que_ri_dlv          (que_ri_dlv),
      .que_ri_qos          (que_ri_qos),
      .que_ri_war          (que_ri_war),
      .que_ri_war_entry    (que_ri_war_entry),
      .que_ri_resv         (que_ri_resv),
      .que_rins_valid      (que_rins_valid),
      .que_rins_port       (que_rins_port),
      .que_rins_tag        (que_rins_tag),
      .que_rins_slot       (que_rins_slot),
      .que_rins_new        (que_rins_new),
      .que_rins_mask       (que_rins_mask),
      .que_rins_dram       (que_rins_dram),
      .que_cpy_valid       (que_cpy_valid),
      .que_cpy_entry       (que_cpy_entry),
      .que_cpy_slot        (que_cpy_slot),
      .que_cpy_mask        (que_cpy_mask)
  );

  pv_que_wins #(
      .RQ_DEPTH(RQ_DEPTH),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_wins (
      .clk                 (clk),
      .rst_n               (rst_n),
      .que_wi_age_cap      (que_age_cap),
      .port_aw_valid       (port_aw_valid),
      .port_aw_line        (port_aw_line),
      .port_aw_strb        (port_aw_strb),
      .port_aw_data        (port_aw_data),
      .port_aw_poison      (port_aw_poison),
      .port_aw_qos         (port_aw_qos),
      .que_aw_ready        (que_aw_ready),
      .que_aw_done         (que_aw_done),
      .que_wi_scrub_valid  (que_scrub_ask),
      .que_wi_scrub_line   (rdp_scrub_line),
      .que_wi_scrub_mask   (rdp_scrub_mask),
      .que_wi_scrub_drop   (que_scrub_drop),
      .wdp_wr_stall        (wdp_wr_stall),
      .sch_pick_col_valid  (sch_pick_col_valid),
      .sch_pick_col_wq     (sch_pick_col_wq),
      .sch_pick_col_entry  (sch_pick_col_entry),
      .que_wq_wr_look_line (que_wq_wr_look_line),
      .que_wq_wr_look_hit  (que_wq_wr_look_hit),
      .que_wq_wr_look_entry(que_wq_wr_look_entry),
      .que_wq_wr_look_match(que_wq_wr_look_match),
      .que_wq_valid        (que_wq_valid),
      .que_wq_rest         (que_wq_rest),
      .que_wq_free_any     (que_wq_free_any),
      .que_wq_free_entry   (que_wq_free_entry),
      .que_rq_look_line    (que_rq_look_line),
      .que_rq_look_match   (que_rq_look_match),
      .que_ri_alloc        (que_ri_alloc),
      .que_ri_entry        (que_ri_entry),
      .que_ri_line         (que_ri_line),
      .que_wi_go           (que_wi_go),
      .que_wi_go_alloc     (que_wi_go_alloc),
      .que_wi_go_entry     (que_wi_go_entry),
      .que_wi_go_line      (que_wi_go_line),
      .que_wi_go_qos       (que_wi_go_qos),
      .que_wi_go_scrub     (que_wi_go_scrub),
      .que_wi_go_scrub_mask(que_wi_go_scrub_mask),
      .que_wi_busy         (que_wi_busy),
      .que_wi_war_set      (que_wi_war_set),
      .que_wi_last_valid   (que_wi_last_valid),
      .que_wi_last_entry   (que_wi_last_entry),
      .que_wm_valid        (que_wm_valid),
      .que_wm_entry        (que_wm_entry),
      .que_wm_alloc        (que_wm_alloc),
      .que_wm_strb         (que_wm_strb),
      .que_wm_data         (que_wm_data),
      .que_wm_poison       (que_wm_poison)
  );

  pv_que_rq #(
      .RQ_DEPTH(RQ_DEPTH),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_rq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .que_rq_age_cap      (que_age_cap),
      .que_rq_ins_valid    (que_ri_alloc),
      .que_rq_ins_entry    (que_ri_entry),
      .que_rq_ins_line     (que_ri_line),
      .que_rq_ins_mask     (que_ri_mask),
      .que_rq_ins_pred     (que_ri_pred),
      .que_rq_ins_slot     (rdp_free_slot),
      .que_rq_ins_qos      (que_ri_qos),
      .que_rq_ins_war      (que_ri_war),
      .que_rq_ins_war_entry(que_ri_war_entry),
      .que_rq_ins_dlv      (que_ri_dlv),
      .que_rq_rd_look_line (msk_ins_line),
      .que_rq_rd_look_hit  (que_rq_rd_look_hit),
      .que_rq_rd_look_entry(que_rq_rd_look_entry),
      .que_rq_join_entry   (que_ri_join_entry),
      .que_rq_join_live    (que_rq_join_live),
      .que_rq_join_slot    (que_rq_join_slot),
      .que_rq_join_dlv     (que_rq_join_dlv),
      .que_rq_join_dram    (que_rq_join_dram),
      .que_rq_join_cand_oh (que_ri_join_cand_oh),
      .que_rq_join_rest    (que_rq_join_rest),
      .que_rq_join_valid   (que_ri_join_valid),
      .que_rq_join_mask    (que_ri_join_demand),
      .que_rq_join_pred    (que_ri_join_pred),
      .que_rq_resv_valid   (que_ri_resv),
      .que_rq_resv_entry   (que_ri_entry),
      .que_rq_free_any     (que_rq_free_any),
      .que_rq_free_entry   (que_rq_free_entry),
      .que_rq_look_line    (que_rq_look_line),
      .que_rq_look_match   (que_rq_look_match),
      .que_rq_war_set      (que_wi_war_set),
      .que_rq_war_set_entry(que_wi_go_entry),
      .que_rq_war_hold     (que_rq_war_hold),
      .que_rq_rank_busy    (que_rq_rank_busy),
      .que_wq_capped       (que_wq_capped_all),
      .sch_col_valid       (sch_col_valid),
      .sch_col_kind        (sch_col_kind),
      .sch_col_entry       (sch_col_entry),
      .que_rq_valid        (que_rq_valid),
      .que_rq_out          (que_rq_out),
      .que_rq_capped       (que_rq_capped),
      .que_rq_both         (que_rq_both),
      .que_rq_bank         (que_rq_bank),
      .que_rq_row          (que_rq_row),
      .que_rq_col          (que_rq_col),
      .que_rq_mask         (que_rq_mask),
      .que_rq_pred         (que_rq_pred),
      .que_rq_slot         (que_rq_slot),
      .que_rq_qos          (que_rq_qos)
  );

  pv_que_wq #(
      .RQ_DEPTH(RQ_DEPTH),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .que_wq_age_cap      (que_age_cap),
      .que_wq_go           (que_wi_go),
      .que_wq_go_alloc     (que_wi_go_alloc),
      .que_wq_go_entry     (que_wi_go_entry),
      .que_wq_go_line      (que_wi_go_line),
      .que_wq_go_qos       (que_wi_go_qos),
      .que_wq_go_scrub     (que_wi_go_scrub),
      .que_wq_go_scrub_mask(que_wi_go_scrub_mask),
      .que_wq_busy         (que_wi_busy),
      .que_wq_rest         (que_wq_rest),
      .que_wq_war_hold     (que_rq_war_hold),
      .que_wq_rd_look_line (msk_ins_line),
      .que_wq_rd_look_hit  (que_wq_rd_look_hit),
      .que_wq_rd_look_entry(que_wq_rd_look_entry),
      .que_wq_wr_look_line (que_wq_wr_look_line),
      .que_wq_wr_look_hit  (que_wq_wr_look_hit),
      .que_wq_wr_look_entry(que_wq_wr_look_entry),
      .que_wq_wr_look_match(que_wq_wr_look_match),
      .que_wq_free_any     (que_wq_free_any),
      .que_wq_free_entry   (que_wq_free_entry),
      .que_wq_rank_busy    (que_wq_rank_busy),
      .sch_col_valid       (sch_col_valid),
      .sch_col_kind        (sch_col_kind),
      .sch_col_entry       (sch_col_entry),
      .wdp_word_full       (wdp_word_full),
      .wdp_word_part       (wdp_word_part),
      .wdp_word_any        (wdp_word_any),
      .wdp_fill_done       (wdp_fill_done),
      .wdp_fill_done_entry (wdp_fill_done_entry),
      .rdp_fill_valid      (rdp_fill_valid),
      .rdp_fill_entry      (rdp_fill_entry),
      .rdp_fill_mask       (rdp_fill_mask),
      .rdp_fill_ue         (rdp_fill_ue),
      .rdp_fill_phyerr     (rdp_fill_phyerr),
      .que_wq_valid        (que_wq_valid),
      .que_wq_out          (que_wq_out),
      .que_wq_ready        (que_wq_ready),
      .que_wq_rmw          (que_wq_rmw),
      .que_wq_rmw_room     (que_wq_rmw_room),
      .que_wq_capped       (que_wq_capped),
      .que_wq_capped_all   (que_wq_capped_all),
      .que_wq_alloc        (que_wq_alloc),
      .que_wq_scrub_new    (que_wq_scrub_new),
      .que_wq_bank         (que_wq_bank),
      .que_wq_row          (que_wq_row),
      .que_wq_col          (que_wq_col),
      .que_wq_mask         (que_wq_mask),
      .que_wq_rmw_mask     (que_wq_rmw_mask),
      .que_wq_qos          (que_wq_qos),
      .que_wq_count        (que_wq_count)
  );

  // NEW READ ENTRY
  // The entry written at the end of this cycle, for the readiness, age and bank status
  // registers of pv_sch. The pick sees the entry from the next cycle, in the view.
  assign que_rq_new = que_ri_alloc;
  assign que_rq_new_entry = que_ri_entry;
  assign que_rq_new_bank = {
    que_ri_line[PV_LA_RANK_LSB+:PV_RANK_W],
    que_ri_line[PV_LA_BG_LSB+:PV_BG_W],
    que_ri_line[PV_LA_BA_LSB+:PV_BA_W]
  };
  assign que_rq_new_row = que_ri_line[PV_LA_ROW_LSB+:PV_ROW_W];
  assign que_rq_new_mask = que_ri_mask;
  assign que_rq_new_pred = que_ri_pred;
  assign que_rq_new_qos = que_ri_qos;

  // RANKS WITH QUEUED REQUESTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      que_rank_pend_q <= {PV_RANKS{1'b0}};
    end else begin
      que_rank_pend_q <= que_rq_rank_busy | que_wq_rank_busy;
    end
  end

  assign que_rank_pend = que_rank_pend_q;

endmodule
