// Write queue entries with line lookups, RMW state and the scheduler view
module pv_que_wq (
    clk,
    rst_n,
    que_wq_age_cap,
    que_wq_go,
    que_wq_go_alloc,
    que_wq_go_entry,
    que_wq_go_line,
    que_wq_go_qos,
    que_wq_go_scrub,
    que_wq_go_scrub_mask,
    que_wq_busy,
    que_wq_rest,
    que_wq_war_hold,
    que_wq_rd_look_line,
    que_wq_rd_look_hit,
    que_wq_rd_look_entry,
    que_wq_wr_look_line,
    que_wq_wr_look_hit,
    que_wq_wr_look_entry,
    que_wq_wr_look_match,
    que_wq_free_any,
    que_wq_free_entry,
    que_wq_rank_busy,
    sch_col_valid,
    sch_col_kind,
    sch_col_entry,
    wdp_word_full,
    wdp_word_part,
    wdp_word_any,
    wdp_fill_done,
    wdp_fill_done_entry,
    rdp_fill_valid,
    rdp_fill_entry,
    rdp_fill_mask,
    rdp_fill_ue,
    rdp_fill_phyerr,
    que_wq_valid,
    que_wq_out,
    que_wq_ready,
    que_wq_rmw,
    que_wq_rmw_room,
    que_wq_capped,
    que_wq_capped_all,
    que_wq_alloc,
    que_wq_scrub_new,
    que_wq_bank,
    que_wq_row,
    que_wq_col,
    que_wq_mask,
    que_wq_rmw_mask,
    que_wq_qos,
    que_wq_count
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"

  parameter RQ_DEPTH = PV_RQ_DEPTH;
  parameter WQ_DEPTH = PV_WQ_DEPTH;
  localparam RQ_W = $clog2(RQ_DEPTH);
  localparam WQ_W = $clog2(WQ_DEPTH);

  localparam N = WQ_DEPTH;
  localparam [WQ_W:0] RMW_LIMIT = PV_FILL_DEPTH;
  localparam [WQ_W:0] RMW_PICK_LIMIT = PV_FILL_DEPTH - 1;  // the pick of the cycle before may issue

  input wire clk;
  input wire rst_n;
  input wire [PV_AGE_W-1:0] que_wq_age_cap;
  input wire que_wq_go;  // the insertion stage merges or allocates
  input wire que_wq_go_alloc;
  input wire [WQ_W-1:0] que_wq_go_entry;
  input wire [PV_LINE_W-1:0] que_wq_go_line;
  input wire [PV_AXI_QOS_W-1:0] que_wq_go_qos;
  input wire que_wq_go_scrub;  // the insertion is a scrub with no bytes
  input wire [PV_MASK_W-1:0] que_wq_go_scrub_mask;
  input wire [N-1:0] que_wq_busy;  // a write in the insertion stage targets this entry
  output wire [N-1:0] que_wq_rest;  // out of the previous pick or new, takes no merge
  input wire [N-1:0] que_wq_war_hold;  // value of the next cycle
  input wire [PV_LINE_W-1:0] que_wq_rd_look_line;
  output wire que_wq_rd_look_hit;
  output reg [WQ_W-1:0] que_wq_rd_look_entry;
  input wire [PV_LINE_W-1:0] que_wq_wr_look_line;
  output wire que_wq_wr_look_hit;
  output reg [WQ_W-1:0] que_wq_wr_look_entry;
  output reg [N-1:0] que_wq_wr_look_match;
  output wire que_wq_free_any;
  output reg [WQ_W-1:0] que_wq_free_entry;
  output reg [PV_RANKS-1:0] que_wq_rank_busy;
  input wire sch_col_valid;
  input wire [PV_KIND_W-1:0] sch_col_kind;
  input wire [RQ_W-1:0] sch_col_entry;
  input wire [N*PV_WORDS-1:0] wdp_word_full;
  input wire [N*PV_WORDS-1:0] wdp_word_part;
  input wire [N*PV_WORDS-1:0] wdp_word_any;
  input wire wdp_fill_done;
  input wire [WQ_W-1:0] wdp_fill_done_entry;
  input wire rdp_fill_valid;
  input wire [WQ_W-1:0] rdp_fill_entry;
  input wire [PV_MASK_W-1:0] rdp_fill_mask;
  input wire [PV_MASK_W-1:0] rdp_fill_ue;
  input wire rdp_fill_phyerr;
  output wire [N-1:0] que_wq_valid;
  output wire [N-1:0] que_wq_out;  // out of this cycle's pick
  output reg [N-1:0] que_wq_ready;
  output reg [N-1:0] que_wq_rmw;
  output wire que_wq_rmw_room;  // the pick may take an RMW read
  output wire [N-1:0] que_wq_capped;
  output wire [N-1:0] que_wq_capped_all;  // age cap reached, for the read queue
  output wire [N-1:0] que_wq_alloc;
  output wire [N-1:0] que_wq_scrub_new;  // allocated by a scrub in the previous cycle
  output reg [N*PV_BANK_W-1:0] que_wq_bank;
  output reg [N*PV_ROW_W-1:0] que_wq_row;
  output reg [N*PV_COL_W-1:0] que_wq_col;
  output reg [N*PV_MASK_W-1:0] que_wq_mask;
  output reg [N*PV_MASK_W-1:0] que_wq_rmw_mask;
  output wire [N*PV_AXI_QOS_W-1:0] que_wq_qos;
  output wire [WQ_W:0] que_wq_count;

  // ENTRY STATE
  reg [N-1:0] que_wq_valid_q;
  reg [N*PV_LINE_W-1:0] que_wq_line_q;
  reg [N*PV_AXI_QOS_W-1:0] que_wq_qos_q;
  reg [N-1:0] que_wq_pend_q;  // RMW read issued, fill not yet written
  reg [N*PV_MASK_W-1:0] que_wq_scrub_q;  // corrected words to read back
  reg [N*PV_AGE_W-1:0] que_wq_age_q;
  reg [N-1:0] que_wq_capped_q;
  reg [N-1:0] que_wq_alloc_q;
  reg [N-1:0] que_wq_scrub_new_q;
  reg [N-1:0] que_wq_merged_q;  // merged in the previous cycle
  reg [N-1:0] que_wq_rest_q;
  reg [WQ_W:0] que_wq_count_q;
  reg [WQ_W:0] que_wq_rmw_count_q;
  reg que_wq_rmw_room_q;

  // VIEW REGISTERS
  reg [N-1:0] que_wq_ready_pre_q;  // live, not held, words shown
  reg [N-1:0] que_wq_ready_scrub_q;  // ready_pre, with scrub words
  reg [N-1:0] que_wq_rmw_pre_q;  // live, words shown, with room for an RMW read
  reg [N-1:0] que_wq_rmw_scrub_q;  // rmw_pre, with scrub words
  reg [N-1:0] que_wq_rmw_new_q;  // new scrub entry that wants its RMW read
  reg [N*PV_MASK_W-1:0] que_wq_scrub_keep_q;  // scrub words wanted unless full
  reg [N*PV_MASK_W-1:0] que_wq_scrub_all_q;  // scrub words of a new scrub entry
  reg [N-1:0] que_wq_capped_view_q;

  wire que_wq_col_wr = sch_col_valid && (sch_col_kind == PV_KIND_WR);
  wire que_wq_col_rmw = sch_col_valid && (sch_col_kind == PV_KIND_RMW);
  wire [WQ_W-1:0] que_wq_col_entry = sch_col_entry[WQ_W-1:0];
  wire [PV_MASK_W-1:0] que_wq_done_bytes = wdp_word_any[wdp_fill_done_entry*PV_WORDS+:PV_WORDS] &
      {PV_WORDS{!que_wq_scrub_new_q[wdp_fill_done_entry]}};

  // Words that a fill read and got back lost or uncorrectable
  wire [PV_MASK_W-1:0] que_wq_fill_bad = rdp_fill_ue |
      (rdp_fill_mask & {PV_MASK_W{rdp_fill_phyerr}});

  // A fill that leaves its entry with no valid byte and no scrub word frees it, unless a merge
  // arrives in the same cycle. Only a scrub-only entry whose re-read was lost or uncorrectable
  // is left so. A scrub word that joined after the read went out keeps the entry, because it
  // was not read.
  wire [PV_MASK_W-1:0] que_wq_done_scrub = que_wq_scrub_q[wdp_fill_done_entry*PV_MASK_W+:PV_MASK_W];
  wire que_wq_drop = wdp_fill_done && (que_wq_done_bytes == {PV_MASK_W{1'b0}}) &&
      (que_wq_done_scrub == {PV_MASK_W{1'b0}}) &&
      !(que_wq_go && !que_wq_go_alloc && (que_wq_go_entry == wdp_fill_done_entry));
  wire que_wq_alloc_now = que_wq_go && que_wq_go_alloc;
  wire [WQ_W:0] que_wq_rmw_count_d = que_wq_rmw_count_q + {{WQ_W{1'b0}}, que_wq_col_rmw} -
      {{WQ_W{1'b0}}, wdp_fill_done};

  // RMW ROOM OF THE NEXT CYCLE
  // The compares are made on the three counts the next one can be, so that the column command
  // only selects among them.
  wire [WQ_W:0] que_wq_rmw_count_up = que_wq_rmw_count_q + 1'b1;
  wire [WQ_W:0] que_wq_rmw_count_down = que_wq_rmw_count_q - 1'b1;
  wire que_wq_rmw_keep = (que_wq_col_rmw == wdp_fill_done);
  wire que_wq_rmw_free_d = que_wq_rmw_keep ? (que_wq_rmw_count_q < RMW_LIMIT) :
      que_wq_col_rmw ? (que_wq_rmw_count_up < RMW_LIMIT) : (que_wq_rmw_count_down < RMW_LIMIT);
  wire que_wq_rmw_room_d = que_wq_rmw_keep ? (que_wq_rmw_count_q < RMW_PICK_LIMIT) :
      que_wq_col_rmw ? (que_wq_rmw_count_up < RMW_PICK_LIMIT) :
      (que_wq_rmw_count_down < RMW_PICK_LIMIT);

  // An RMW read picked in this cycle issues in the next, and one picked in the cycle before may
  // still raise the count then, so the pick keeps one place free. An RMW read in the pick
  // register therefore always has room in its bundle cycle.
  assign que_wq_rmw_room = que_wq_rmw_room_q;

  // ENTRY DECODES
  wire [N-1:0] que_wq_go_dec = {{(N - 1) {1'b0}}, que_wq_go} << que_wq_go_entry;
  wire [N-1:0] que_wq_wr_dec = {{(N - 1) {1'b0}}, que_wq_col_wr} << que_wq_col_entry;
  wire [N-1:0] que_wq_rmw_dec = {{(N - 1) {1'b0}}, que_wq_col_rmw} << que_wq_col_entry;
  wire [N-1:0] que_wq_done_dec = {{(N - 1) {1'b0}}, wdp_fill_done} << wdp_fill_done_entry;
  wire [N-1:0] que_wq_drop_dec = {{(N - 1) {1'b0}}, que_wq_drop} << wdp_fill_done_entry;
  wire [N-1:0] que_wq_fill_dec = {{(N - 1) {1'b0}}, rdp_fill_valid} << rdp_fill_entry;
  wire [N-1:0] que_wq_alloc_dec = que_wq_go_dec & {N{que_wq_go_alloc}};

  reg [N-1:0] que_wq_rd_match;
  reg [PV_MASK_W-1:0] que_wq_words;
  reg [PV_MASK_W-1:0] que_wq_full;
  reg [PV_MASK_W-1:0] que_wq_part;
  reg [PV_MASK_W-1:0] que_wq_scrub_want;
  reg [PV_LINE_W-1:0] que_wq_line;
  integer entry;

  // NEXT ENTRY STATE
  reg [N-1:0] que_wq_valid_d;
  reg [N-1:0] que_wq_pend_d;
  reg [N*PV_MASK_W-1:0] que_wq_scrub_d;
  reg [N-1:0] que_wq_capped_d;
  reg [N*PV_MASK_W-1:0] que_wq_keep_words;
  reg [N-1:0] que_wq_scrub_any_d;
  wire [N-1:0] que_wq_scrub_new_d = que_wq_alloc_dec & {N{que_wq_go_scrub}};
  wire [N-1:0] que_wq_keep_d = ~que_wq_scrub_new_d;

  always @(*) begin
    for (entry = 0; entry < N; entry = entry + 1) begin
      if (que_wq_alloc_dec[entry]) begin
        que_wq_valid_d[entry] = 1'b1;
      end else if (que_wq_wr_dec[entry] || que_wq_drop_dec[entry]) begin
        que_wq_valid_d[entry] = 1'b0;
      end else begin
        que_wq_valid_d[entry] = que_wq_valid_q[entry];
      end

      // RMW read in flight
      if (que_wq_alloc_dec[entry]) begin
        que_wq_pend_d[entry] = 1'b0;
      end else if (que_wq_rmw_dec[entry]) begin
        que_wq_pend_d[entry] = 1'b1;
      end else if (que_wq_done_dec[entry]) begin
        que_wq_pend_d[entry] = 1'b0;
      end else begin
        que_wq_pend_d[entry] = que_wq_pend_q[entry];
      end

      // A scrub word whose re-read is lost or uncorrectable is not read again, and pv_wdp
      // leaves it empty. A word the fill did not read stays. A merge in the fill's cycle adds
      // only its own scrub words.
      if (que_wq_alloc_dec[entry]) begin
        que_wq_scrub_d[entry*PV_MASK_W+:PV_MASK_W] = que_wq_go_scrub_mask;
      end else begin
        que_wq_scrub_d[entry*PV_MASK_W+:PV_MASK_W] = (que_wq_scrub_q[entry*PV_MASK_W+:PV_MASK_W] &
            ~(que_wq_fill_bad & {PV_MASK_W{que_wq_fill_dec[entry]}})) |
            (que_wq_go_scrub_mask & {PV_MASK_W{que_wq_go_dec[entry]}});
      end
      que_wq_keep_words[entry*PV_MASK_W+:PV_MASK_W] = {PV_MASK_W{que_wq_keep_d[entry]}};
      que_wq_scrub_any_d[entry] = |que_wq_scrub_d[entry*PV_MASK_W+:PV_MASK_W];

      // Age cap
      que_wq_capped_d[entry] = !que_wq_alloc_dec[entry] && que_wq_valid_q[entry] &&
          (que_wq_age_q[entry*PV_AGE_W+:PV_AGE_W] >= que_wq_age_cap);
    end
  end

  // View terms of the next cycle
  wire [N-1:0] que_wq_ready_pre_d = que_wq_valid_d & ~que_wq_pend_d & ~que_wq_war_hold &
      que_wq_keep_d;
  wire [N-1:0] que_wq_rmw_pre_d = que_wq_valid_d & ~que_wq_pend_d & que_wq_keep_d &
      {N{que_wq_rmw_free_d}};
  // A new scrub entry is live with no read in flight, so only the room and its words count.
  wire [N-1:0] que_wq_rmw_new_d = que_wq_scrub_new_d &
      {N{que_wq_rmw_free_d && (que_wq_go_scrub_mask != {PV_MASK_W{1'b0}})}};

  // ENTRY UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      que_wq_valid_q     <= {N{1'b0}};
      que_wq_line_q      <= {(N * PV_LINE_W) {1'b0}};
      que_wq_qos_q       <= {(N * PV_AXI_QOS_W) {1'b0}};
      que_wq_pend_q      <= {N{1'b0}};
      que_wq_scrub_q     <= {(N * PV_MASK_W) {1'b0}};
      que_wq_age_q       <= {(N * PV_AGE_W) {1'b0}};
      que_wq_alloc_q     <= {N{1'b0}};
      que_wq_scrub_new_q <= {N{1'b0}};
      que_wq_capped_q    <= {N{1'b0}};
      que_wq_merged_q    <= {N{1'b0}};
      que_wq_rest_q      <= {N{1'b0}};
    end else begin
      que_wq_valid_q     <= que_wq_valid_d;
      que_wq_pend_q      <= que_wq_pend_d;
      que_wq_scrub_q     <= que_wq_scrub_d;
      que_wq_alloc_q     <= que_wq_alloc_dec;
      que_wq_scrub_new_q <= que_wq_scrub_new_d;
      que_wq_capped_q    <= que_wq_capped_d;
      que_wq_merged_q    <= que_wq_go_dec & ~que_wq_alloc_dec;
      que_wq_rest_q      <= que_wq_out | que_wq_merged_q | que_wq_alloc_q | que_wq_alloc_dec;

      for (entry = 0; entry < N; entry = entry + 1) begin
        // Age
        if (que_wq_alloc_dec[entry]) begin
          que_wq_age_q[entry*PV_AGE_W+:PV_AGE_W] <= {PV_AGE_W{1'b0}};
        end else if (que_wq_valid_q[entry] &&
                     (que_wq_age_q[entry*PV_AGE_W+:PV_AGE_W] != {PV_AGE_W{1'b1}})) begin
          que_wq_age_q[entry*PV_AGE_W+:PV_AGE_W] <= que_wq_age_q[entry*PV_AGE_W+:PV_AGE_W] + 1'b1;
        end

        // Line and QoS
        if (que_wq_alloc_dec[entry]) begin
          que_wq_line_q[entry*PV_LINE_W+:PV_LINE_W] <= que_wq_go_line;
          que_wq_qos_q[entry*PV_AXI_QOS_W+:PV_AXI_QOS_W] <= que_wq_go_qos;
        end else if (que_wq_go_dec[entry] &&
                     (que_wq_go_qos > que_wq_qos_q[entry*PV_AXI_QOS_W+:PV_AXI_QOS_W])) begin
          que_wq_qos_q[entry*PV_AXI_QOS_W+:PV_AXI_QOS_W] <= que_wq_go_qos;
        end
      end
    end
  end

  // VIEW UPDATE
  // The entry terms of the view are registered from their next values, so that only the word
  // state of pv_wdp is left in front of the view outputs.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      que_wq_ready_pre_q   <= {N{1'b0}};
      que_wq_ready_scrub_q <= {N{1'b0}};
      que_wq_rmw_pre_q     <= {N{1'b0}};
      que_wq_rmw_scrub_q   <= {N{1'b0}};
      que_wq_rmw_new_q     <= {N{1'b0}};
      que_wq_scrub_keep_q  <= {(N * PV_MASK_W) {1'b0}};
      que_wq_scrub_all_q   <= {(N * PV_MASK_W) {1'b0}};
      que_wq_capped_view_q <= {N{1'b0}};
      que_wq_rmw_room_q    <= 1'b1;
    end else begin
      que_wq_ready_pre_q   <= que_wq_ready_pre_d;
      que_wq_ready_scrub_q <= que_wq_ready_pre_d & que_wq_scrub_any_d;
      que_wq_rmw_pre_q     <= que_wq_rmw_pre_d;
      que_wq_rmw_scrub_q   <= que_wq_rmw_pre_d & que_wq_scrub_any_d;
      que_wq_rmw_new_q     <= que_wq_rmw_new_d;
      que_wq_scrub_keep_q  <= que_wq_scrub_d & que_wq_keep_words;
      que_wq_scrub_all_q   <= que_wq_scrub_d & ~que_wq_keep_words;
      que_wq_capped_view_q <= que_wq_capped_d & que_wq_valid_d;
      que_wq_rmw_room_q    <= que_wq_rmw_room_d;
    end
  end

  // COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      que_wq_count_q     <= {(WQ_W + 1) {1'b0}};
      que_wq_rmw_count_q <= {(WQ_W + 1) {1'b0}};
    end else begin
      que_wq_count_q <= que_wq_count_q + {{WQ_W{1'b0}}, que_wq_alloc_now} -
          {{WQ_W{1'b0}}, que_wq_col_wr} - {{WQ_W{1'b0}}, que_wq_drop};
      que_wq_rmw_count_q <= que_wq_rmw_count_d;
    end
  end

  // LINE LOOKUPS
  always @(*) begin
    que_wq_rd_look_entry = {WQ_W{1'b0}};
    que_wq_wr_look_entry = {WQ_W{1'b0}};
    for (entry = 0; entry < N; entry = entry + 1) begin
      que_wq_rd_match[entry] = que_wq_valid_q[entry] &&
          (que_wq_line_q[entry*PV_LINE_W+:PV_LINE_W] == que_wq_rd_look_line);
      que_wq_wr_look_match[entry] = que_wq_valid_q[entry] &&
          (que_wq_line_q[entry*PV_LINE_W+:PV_LINE_W] == que_wq_wr_look_line);
      // At most one valid entry holds a line, so the OR is the encoder.
      if (que_wq_rd_match[entry]) begin
        que_wq_rd_look_entry = que_wq_rd_look_entry | entry[WQ_W-1:0];
      end
      if (que_wq_wr_look_match[entry]) begin
        que_wq_wr_look_entry = que_wq_wr_look_entry | entry[WQ_W-1:0];
      end
    end
  end

  assign que_wq_rd_look_hit = |que_wq_rd_match;
  assign que_wq_wr_look_hit = |que_wq_wr_look_match;

  // FREE ENTRY
  always @(*) begin
    que_wq_free_entry = {WQ_W{1'b0}};
    for (entry = N - 1; entry >= 0; entry = entry - 1) begin
      if (!que_wq_valid_q[entry]) begin
        que_wq_free_entry = entry[WQ_W-1:0];
      end
    end
  end

  assign que_wq_free_any = ~&que_wq_valid_q;

  // SCHEDULER VIEW
  // The words of an entry allocated by a scrub in the previous cycle are left out, and such an
  // entry wants exactly its scrub words. The word flags of pv_wdp arrive late, so every mask bit
  // has gates of its own, and the ready and RMW bits reduce the flags again beside them. The
  // partial words and the open scrub words are reduced as two terms, each gated by a flop of its
  // own, because the area mapping chains one reduction over all sixteen into four slow gates.
  always @(*) begin
    que_wq_rank_busy = {PV_RANKS{1'b0}};
    for (entry = 0; entry < N; entry = entry + 1) begin
      que_wq_line = que_wq_line_q[entry*PV_LINE_W+:PV_LINE_W];
      que_wq_words = wdp_word_any[entry*PV_WORDS+:PV_WORDS];
      que_wq_full = wdp_word_full[entry*PV_WORDS+:PV_WORDS];
      que_wq_part = wdp_word_part[entry*PV_WORDS+:PV_WORDS];

      // Masks
      que_wq_rmw_mask[entry*PV_MASK_W+:PV_MASK_W] =
          (que_wq_part & {PV_WORDS{!que_wq_scrub_new_q[entry]}}) |
          que_wq_scrub_all_q[entry*PV_MASK_W+:PV_MASK_W] |
          (que_wq_scrub_keep_q[entry*PV_MASK_W+:PV_MASK_W] & ~que_wq_full);
      que_wq_mask[entry*PV_MASK_W+:PV_MASK_W] =
          que_wq_words & {PV_WORDS{!que_wq_scrub_new_q[entry]}};

      // Ready and RMW
      que_wq_scrub_want = que_wq_scrub_q[entry*PV_MASK_W+:PV_MASK_W] & ~que_wq_full;
      que_wq_ready[entry] = que_wq_ready_pre_q[entry] && (que_wq_part == {PV_MASK_W{1'b0}}) &&
          (que_wq_words != {PV_MASK_W{1'b0}}) &&
          !(que_wq_ready_scrub_q[entry] && (que_wq_scrub_want != {PV_MASK_W{1'b0}}));
      que_wq_rmw[entry] = que_wq_rmw_new_q[entry] ||
          (que_wq_rmw_pre_q[entry] && (que_wq_part != {PV_MASK_W{1'b0}})) ||
          (que_wq_rmw_scrub_q[entry] && (que_wq_scrub_want != {PV_MASK_W{1'b0}}));

      que_wq_bank[entry*PV_BANK_W+:PV_BANK_W] = {
        que_wq_line[PV_LA_RANK_LSB+:PV_RANK_W],
        que_wq_line[PV_LA_BG_LSB+:PV_BG_W],
        que_wq_line[PV_LA_BA_LSB+:PV_BA_W]
      };
      que_wq_row[entry*PV_ROW_W+:PV_ROW_W] = que_wq_line[PV_LA_ROW_LSB+:PV_ROW_W];
      que_wq_col[entry*PV_COL_W+:PV_COL_W] = que_wq_line[PV_LA_COL_LSB+:PV_COL_W];
      if (que_wq_valid_q[entry]) begin
        que_wq_rank_busy[que_wq_line[PV_LA_RANK_LSB+:PV_RANK_W]] = 1'b1;
      end
    end
  end

  // PICK EXCLUSION
  // A merge changes the entry's words from the next cycle, so the entry a write in the
  // insertion stage targets is out of this cycle's pick, and pv_sch leaves it out of the next
  // one by comparing the mask and kind with its readiness. A new entry reaches the pick only in
  // its second cycle, so it takes no merge in its first two.
  assign que_wq_rest       = que_wq_rest_q;
  assign que_wq_out        = que_wq_busy & ~que_wq_rest_q;

  assign que_wq_valid      = que_wq_valid_q;
  assign que_wq_capped     = que_wq_capped_view_q;
  assign que_wq_capped_all = que_wq_capped_q;
  assign que_wq_alloc      = que_wq_alloc_q;
  assign que_wq_scrub_new  = que_wq_scrub_new_q;
  assign que_wq_qos        = que_wq_qos_q;
  assign que_wq_count      = que_wq_count_q;

endmodule
