// Read insertion, from the write-queue lookup to the forwarding check and entry write
module pv_que_rins (
    clk,
    rst_n,
    msk_ins_valid,
    msk_ins_port,
    msk_ins_line,
    msk_ins_mask,
    msk_ins_pred,
    msk_ins_qos,
    msk_ins_tag,
    msk_ins_kill,
    que_ri_coal_en,
    que_rq_rd_look_hit,
    que_rq_rd_look_entry,
    que_rq_join_live,
    que_rq_join_slot,
    que_rq_join_dlv,
    que_rq_join_dram,
    que_ri_join_entry,
    que_ri_join_cand_oh,
    que_rq_join_rest,
    que_ri_join_valid,
    que_ri_join_demand,
    que_ri_join_pred,
    que_wq_rd_look_hit,
    que_wq_rd_look_entry,
    que_rq_free_any,
    que_rq_free_entry,
    que_wq_valid,
    que_wq_scrub_new,
    que_wi_last_valid,
    que_wi_last_entry,
    que_wi_go,
    que_wi_go_line,
    que_wi_go_entry,
    wdp_word_full,
    wdp_word_part,
    rdp_free_valid,
    rdp_free_slot,
    rdp_port_room,
    rdp_cfifo_ready,
    sch_col_valid,
    sch_col_kind,
    sch_pick_col_valid,
    sch_pick_col_wq,
    sch_pick_col_entry,
    que_ins_fail,
    que_ins_wait,
    que_ins_wait_entry,
    que_ri_alloc,
    que_ri_entry,
    que_ri_line,
    que_ri_mask,
    que_ri_pred,
    que_ri_dlv,
    que_ri_qos,
    que_ri_war,
    que_ri_war_entry,
    que_ri_resv,
    que_rins_valid,
    que_rins_port,
    que_rins_tag,
    que_rins_slot,
    que_rins_new,
    que_rins_mask,
    que_rins_dram,
    que_cpy_valid,
    que_cpy_entry,
    que_cpy_slot,
    que_cpy_mask
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"

  parameter RQ_DEPTH = PV_RQ_DEPTH;
  parameter WQ_DEPTH = PV_WQ_DEPTH;
  localparam RQ_W = $clog2(RQ_DEPTH);
  localparam WQ_W = $clog2(WQ_DEPTH);

  input wire clk;
  input wire rst_n;
  input wire msk_ins_valid;
  input wire [PV_PORT_W-1:0] msk_ins_port;
  input wire [PV_LINE_W-1:0] msk_ins_line;
  input wire [PV_MASK_W-1:0] msk_ins_mask;
  input wire [PV_MASK_W-1:0] msk_ins_pred;
  input wire [PV_AXI_QOS_W-1:0] msk_ins_qos;
  input wire [PV_TAG_W-1:0] msk_ins_tag;
  input wire msk_ins_kill;
  input wire que_ri_coal_en;
  input wire que_rq_rd_look_hit;
  input wire [RQ_W-1:0] que_rq_rd_look_entry;
  input wire que_rq_join_live;
  input wire [PV_SLOT_W-1:0] que_rq_join_slot;
  input wire [PV_MASK_W-1:0] que_rq_join_dlv;
  input wire [PV_MASK_W-1:0] que_rq_join_dram;  // DRAM words of the entry after the join
  output wire [RQ_W-1:0] que_ri_join_entry;
  output wire [RQ_DEPTH-1:0] que_ri_join_cand_oh;  // from flops, the pick leaves it out
  input wire que_rq_join_rest;  // the join entry was out of the previous pick
  output wire que_ri_join_valid;
  output wire [PV_MASK_W-1:0] que_ri_join_demand;
  output wire [PV_MASK_W-1:0] que_ri_join_pred;
  input wire que_wq_rd_look_hit;
  input wire [WQ_W-1:0] que_wq_rd_look_entry;
  input wire que_rq_free_any;
  input wire [RQ_W-1:0] que_rq_free_entry;
  input wire [WQ_DEPTH-1:0] que_wq_valid;
  input wire [WQ_DEPTH-1:0] que_wq_scrub_new;  // allocated by a scrub in the previous cycle
  input wire que_wi_last_valid;  // a write was inserted in the previous cycle
  input wire [WQ_W-1:0] que_wi_last_entry;
  input wire que_wi_go;  // a write is inserted in this cycle
  input wire [PV_LINE_W-1:0] que_wi_go_line;
  input wire [WQ_W-1:0] que_wi_go_entry;
  input wire [WQ_DEPTH*PV_WORDS-1:0] wdp_word_full;
  input wire [WQ_DEPTH*PV_WORDS-1:0] wdp_word_part;
  input wire rdp_free_valid;
  input wire [PV_SLOT_W-1:0] rdp_free_slot;
  input wire [PV_PORTS-1:0] rdp_port_room;
  input wire rdp_cfifo_ready;
  input wire sch_col_valid;
  input wire [PV_KIND_W-1:0] sch_col_kind;
  input wire sch_pick_col_valid;
  input wire sch_pick_col_wq;
  input wire [RQ_W-1:0] sch_pick_col_entry;
  output wire que_ins_fail;
  output wire que_ins_wait;
  output wire [WQ_W-1:0] que_ins_wait_entry;
  output wire que_ri_alloc;
  output wire [RQ_W-1:0] que_ri_entry;
  output wire [PV_LINE_W-1:0] que_ri_line;
  output wire [PV_MASK_W-1:0] que_ri_mask;  // demand words from DRAM
  output wire [PV_MASK_W-1:0] que_ri_pred;  // predicted words from DRAM
  output wire [PV_MASK_W-1:0] que_ri_dlv;  // delivered mask of the new slot
  output wire [PV_AXI_QOS_W-1:0] que_ri_qos;
  output wire que_ri_war;
  output wire [WQ_W-1:0] que_ri_war_entry;
  output wire que_ri_resv;
  output wire que_rins_valid;
  output wire [PV_PORT_W-1:0] que_rins_port;
  output wire [PV_TAG_W-1:0] que_rins_tag;
  output wire [PV_SLOT_W-1:0] que_rins_slot;
  output wire que_rins_new;
  output wire [PV_MASK_W-1:0] que_rins_mask;
  output wire [PV_MASK_W-1:0] que_rins_dram;
  output wire que_cpy_valid;
  output wire [WQ_W-1:0] que_cpy_entry;
  output wire [PV_SLOT_W-1:0] que_cpy_slot;
  output wire [PV_MASK_W-1:0] que_cpy_mask;

  // INSERTION STAGE REGISTER
  reg que_ri_valid_s3;
  reg [PV_PORT_W-1:0] que_ri_port_s3;
  reg [PV_LINE_W-1:0] que_ri_line_s3;
  reg [PV_MASK_W-1:0] que_ri_mask_s3;
  reg [PV_MASK_W-1:0] que_ri_pred_s3;
  reg [PV_AXI_QOS_W-1:0] que_ri_qos_s3;
  reg [PV_TAG_W-1:0] que_ri_tag_s3;
  reg que_ri_hit_s3;
  reg [WQ_W-1:0] que_ri_hit_entry_s3;
  reg que_ri_free_s3;
  reg [RQ_W-1:0] que_ri_free_entry_s3;
  reg que_ri_drain_q;  // pv_wdp read port belongs to a write drain
  reg que_ri_last_match_s3;  // same line as the write in the insertion stage
  reg [RQ_W-1:0] que_ri_coal_entry_s3;
  reg que_ri_join_cand_s3;
  reg [RQ_DEPTH-1:0] que_ri_join_oh_s3;

  // A read of the line of the entry written in this cycle must not join it in the next
  wire que_ri_join_cand_s2 = msk_ins_valid && que_ri_coal_en && que_rq_rd_look_hit &&
      !(que_ri_alloc && (msk_ins_line == que_ri_line_s3));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      que_ri_valid_s3      <= 1'b0;
      que_ri_port_s3       <= {PV_PORT_W{1'b0}};
      que_ri_line_s3       <= {PV_LINE_W{1'b0}};
      que_ri_mask_s3       <= {PV_MASK_W{1'b0}};
      que_ri_pred_s3       <= {PV_MASK_W{1'b0}};
      que_ri_qos_s3        <= {PV_AXI_QOS_W{1'b0}};
      que_ri_tag_s3        <= {PV_TAG_W{1'b0}};
      que_ri_hit_s3        <= 1'b0;
      que_ri_hit_entry_s3  <= {WQ_W{1'b0}};
      que_ri_free_s3       <= 1'b0;
      que_ri_free_entry_s3 <= {RQ_W{1'b0}};
      que_ri_drain_q       <= 1'b0;
      que_ri_last_match_s3 <= 1'b0;
      que_ri_coal_entry_s3 <= {RQ_W{1'b0}};
      que_ri_join_cand_s3  <= 1'b0;
    end else begin
      que_ri_valid_s3      <= msk_ins_valid;
      que_ri_port_s3       <= msk_ins_port;
      que_ri_line_s3       <= msk_ins_line;
      que_ri_mask_s3       <= msk_ins_mask;
      que_ri_pred_s3       <= msk_ins_pred;
      que_ri_qos_s3        <= msk_ins_qos;
      que_ri_tag_s3        <= msk_ins_tag;
      que_ri_hit_s3        <= que_wq_rd_look_hit;
      que_ri_hit_entry_s3  <= que_wq_rd_look_entry;
      que_ri_free_s3       <= que_rq_free_any;
      que_ri_free_entry_s3 <= que_rq_free_entry;
      que_ri_drain_q       <= sch_col_valid && (sch_col_kind == PV_KIND_WR);
      que_ri_last_match_s3 <= (msk_ins_line == que_wi_go_line);
      que_ri_coal_entry_s3 <= que_rq_rd_look_entry;
      que_ri_join_cand_s3  <= que_ri_join_cand_s2;
    end
  end

  // One-hot join entry for the pick exclusion
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      que_ri_join_oh_s3 <= {RQ_DEPTH{1'b0}};
    end else begin
      que_ri_join_oh_s3 <= {{(RQ_DEPTH - 1) {1'b0}}, que_ri_join_cand_s2} << que_rq_rd_look_entry;
    end
  end

  // WRITE ENTRY OF THE LINE
  // The lookup missed a write inserted while it ran, and an entry whose
  // write was issued since then no longer counts.
  wire que_ri_last_hit = que_wi_last_valid && que_ri_last_match_s3;
  wire [WQ_W-1:0] que_ri_wq_entry = que_ri_last_hit ? que_wi_last_entry : que_ri_hit_entry_s3;
  wire que_ri_wq_hit = (que_ri_last_hit || que_ri_hit_s3) && que_wq_valid[que_ri_wq_entry];

  // A scrub allocates without a merge, and the write buffer may show the entry's old words
  // until the allocation is in the view, so they are ignored for a cycle.
  wire que_ri_wq_words = que_ri_wq_hit && !que_wq_scrub_new[que_ri_wq_entry];

  // FORWARDING CHECK
  // A predicted word that the write covers in part is dropped, so that a prediction never
  // makes the read wait. Predicted words from DRAM are dropped too when every demand word
  // is forwarded, because the read then makes no DRAM access. An entry is written only
  // when some demand word needs DRAM, so the words written into it and shown in the view
  // leave that term out, which keeps the wide OR off the view path.
  wire [PV_MASK_W-1:0] que_ri_full = wdp_word_full[que_ri_wq_entry*PV_WORDS+:PV_WORDS] &
      {PV_WORDS{que_ri_wq_words}};
  wire [PV_MASK_W-1:0] que_ri_part = wdp_word_part[que_ri_wq_entry*PV_WORDS+:PV_WORDS] &
      {PV_WORDS{que_ri_wq_words}};
  wire [PV_MASK_W-1:0] que_ri_overlap = que_ri_mask_s3 & que_ri_part;
  wire [PV_MASK_W-1:0] que_ri_dram_demand = que_ri_mask_s3 & ~que_ri_full;
  wire que_ri_need_dram = |que_ri_dram_demand;
  wire [PV_MASK_W-1:0] que_ri_pred_ok = que_ri_pred_s3 & ~que_ri_part;
  wire [PV_MASK_W-1:0] que_ri_cover = (que_ri_mask_s3 | que_ri_pred_ok) & que_ri_full;
  wire [PV_MASK_W-1:0] que_ri_dram_pred = que_ri_pred_ok & ~que_ri_full;
  wire [PV_MASK_W-1:0] que_ri_new_dram = {PV_WORDS{que_ri_need_dram}} &
      (que_ri_dram_demand | que_ri_dram_pred);
  wire [PV_MASK_W-1:0] que_ri_new_dlv = que_ri_cover | que_ri_new_dram | que_ri_mask_s3;
  wire que_ri_need_copy = |que_ri_cover;

  // COALESCING
  // A read joins an unissued read of its line when no write entry holds the line. A read of
  // the line of the entry written in the previous cycle takes an entry of its own, because
  // that entry is new to the pick and a join would keep it out of its first one.
  assign que_ri_join_entry   = que_ri_coal_entry_s3;
  assign que_ri_join_cand_oh = que_ri_join_oh_s3;
  wire que_ri_join_pick = sch_pick_col_valid && !sch_pick_col_wq &&
      (sch_pick_col_entry == que_ri_join_entry);
  wire que_ri_join_try = que_ri_join_cand_s3 && que_rq_join_live && !que_ri_wq_hit;
  wire [PV_MASK_W-1:0] que_ri_join_dlv = que_rq_join_dlv | que_ri_mask_s3 | que_ri_pred_s3;

  // INSERT OR TURN BACK
  // A read whose join target is held in the column pick register, or was out of the previous
  // pick, takes an entry of its own. The first case holds whether or not the pick issues, and
  // the second keeps a run of joins from holding the target out of every pick.
  wire que_ri_join_own = que_ri_join_pick || que_rq_join_rest;
  wire que_ri_partial = |que_ri_overlap;
  wire que_ri_blocked_join = msk_ins_kill || !rdp_port_room[que_ri_port_s3];
  wire que_ri_blocked_new = que_ri_blocked_join || que_ri_partial || !rdp_free_valid ||
      (que_ri_need_dram && !que_ri_free_s3) ||
      (que_ri_need_copy && (que_ri_drain_q || !rdp_cfifo_ready));
  wire que_ri_join_go = que_ri_join_try && !que_ri_join_own && !que_ri_blocked_join;
  wire que_ri_new_go = que_ri_valid_s3 && !que_ri_join_try && !que_ri_blocked_new;
  wire que_ri_own_go = que_ri_join_try && que_ri_join_own && !que_ri_blocked_new;
  wire que_ri_insert = que_ri_join_go || que_ri_new_go || que_ri_own_go;

  assign que_ins_fail       = que_ri_valid_s3 && !que_ri_insert;
  assign que_ins_wait       = que_ri_valid_s3 && que_ri_partial && !msk_ins_kill;
  assign que_ins_wait_entry = que_ri_wq_entry;

  // READ QUEUE ENTRY
  // A write to the line inserted in the same cycle is younger and waits for this read.
  assign que_ri_alloc       = (que_ri_new_go || que_ri_own_go) && que_ri_need_dram;
  assign que_ri_join_valid  = que_ri_join_go;
  assign que_ri_join_demand = que_ri_mask_s3;
  assign que_ri_join_pred   = que_ri_pred_s3;
  assign que_ri_entry       = que_ri_free_entry_s3;
  assign que_ri_line        = que_ri_line_s3;
  assign que_ri_mask        = que_ri_dram_demand;
  assign que_ri_pred        = que_ri_dram_pred;
  assign que_ri_dlv         = que_ri_new_dlv;
  assign que_ri_qos         = que_ri_qos_s3;
  assign que_ri_war         = que_wi_go && (que_wi_go_line == que_ri_line_s3);
  assign que_ri_war_entry   = que_wi_go_entry;
  assign que_ri_resv        = que_ri_valid_s3 && que_ri_free_s3;

  // INSERTION REPORT AND COPY
  assign que_rins_valid     = que_ri_insert;
  assign que_rins_port      = que_ri_port_s3;
  assign que_rins_tag       = que_ri_tag_s3;
  assign que_rins_slot      = que_ri_join_go ? que_rq_join_slot : rdp_free_slot;
  assign que_rins_new       = !que_ri_join_go;
  assign que_rins_mask      = que_ri_join_go ? que_ri_join_dlv : que_ri_new_dlv;
  assign que_rins_dram      = que_ri_join_go ? que_rq_join_dram : que_ri_new_dram;

  assign que_cpy_valid      = que_ri_new_go && que_ri_need_copy;
  assign que_cpy_entry      = que_ri_wq_entry;
  assign que_cpy_slot       = rdp_free_slot;
  assign que_cpy_mask       = que_ri_cover;

endmodule
