// Queue and insertion checks of pv_que, bound into the unit
module pv_que_chk (
    clk,
    rst_n,
    que_rins_valid,
    que_rins_port,
    que_rins_new,
    que_rins_mask,
    que_rins_dram,
    ins_demand,
    rdp_free_valid,
    rdp_port_room,
    rdp_cfifo_ready,
    que_wm_valid,
    que_wm_entry,
    que_wm_alloc,
    que_wm_line,
    que_cpy_valid,
    que_cpy_entry,
    que_cpy_mask,
    wdp_word_full,
    wdp_word_part,
    wdp_fill_done,
    wdp_fill_done_entry,
    wdp_wr_stall,
    rdp_fill_valid,
    rdp_fill_entry,
    rdp_fill_mask,
    rdp_fill_ue,
    rdp_fill_phyerr,
    sch_col_valid,
    sch_col_kind,
    sch_col_entry,
    sch_pick_col_valid,
    sch_pick_col_wq,
    sch_pick_col_entry,
    que_ri_join_valid,
    que_ri_join_entry,
    que_wi_go,
    que_wi_go_alloc,
    que_wi_go_entry,
    que_wi_go_scrub_mask,
    que_rq_out,
    que_rq_new,
    que_rq_new_entry,
    que_wq_out,
    que_wq_ready,
    que_wq_valid,
    que_wq_line,
    que_wq_rmw,
    que_wq_rmw_room,
    que_rq_valid,
    que_rq_mask,
    que_rq_pred,
    que_wq_mask,
    que_wq_rmw_mask,
    que_wq_capped,
    wq_capped,
    wq_pend,
    wq_scrub,
    wq_scrub_new,
    wq_rmw_count,
    rq_valid_flops,
    rq_war,
    rq_war_entry,
    rq_rest,
    rq_join_cand,
    rq_join_entry,
    wi_busy,
    wi_busy_entry
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"

  parameter int RQ_DEPTH = PV_RQ_DEPTH;
  parameter int WQ_DEPTH = PV_WQ_DEPTH;
  localparam int RQ_W = $clog2(RQ_DEPTH);
  localparam int WQ_W = $clog2(WQ_DEPTH);

  input logic clk;
  input logic rst_n;
  input logic que_rins_valid;
  input logic [PV_PORT_W-1:0] que_rins_port;
  input logic que_rins_new;
  input logic [PV_MASK_W-1:0] que_rins_mask;
  input logic [PV_MASK_W-1:0] que_rins_dram;
  input logic [PV_MASK_W-1:0] ins_demand;  // demand of the read in the entry-write stage
  input logic rdp_free_valid;
  input logic [PV_PORTS-1:0] rdp_port_room;
  input logic rdp_cfifo_ready;
  input logic que_wm_valid;
  input logic [WQ_W-1:0] que_wm_entry;
  input logic que_wm_alloc;
  input logic [PV_LINE_W-1:0] que_wm_line;
  input logic que_cpy_valid;
  input logic [WQ_W-1:0] que_cpy_entry;
  input logic [PV_MASK_W-1:0] que_cpy_mask;
  input logic [WQ_DEPTH*PV_WORDS-1:0] wdp_word_full;
  input logic [WQ_DEPTH*PV_WORDS-1:0] wdp_word_part;
  input logic wdp_fill_done;
  input logic [WQ_W-1:0] wdp_fill_done_entry;
  input logic wdp_wr_stall;
  input logic rdp_fill_valid;
  input logic [WQ_W-1:0] rdp_fill_entry;
  input logic [PV_MASK_W-1:0] rdp_fill_mask;
  input logic [PV_MASK_W-1:0] rdp_fill_ue;
  input logic rdp_fill_phyerr;
  input logic sch_col_valid;
  input logic [PV_KIND_W-1:0] sch_col_kind;
  input logic [RQ_W-1:0] sch_col_entry;
  input logic sch_pick_col_valid;
  input logic sch_pick_col_wq;
  input logic [RQ_W-1:0] sch_pick_col_entry;
  input logic que_ri_join_valid;
  input logic [RQ_W-1:0] que_ri_join_entry;
  input logic que_wi_go;  // the write stage merges or allocates
  input logic que_wi_go_alloc;
  input logic [WQ_W-1:0] que_wi_go_entry;
  input logic [PV_MASK_W-1:0] que_wi_go_scrub_mask;
  input logic [RQ_DEPTH-1:0] que_rq_out;
  input logic que_rq_new;
  input logic [RQ_W-1:0] que_rq_new_entry;
  input logic [WQ_DEPTH-1:0] que_wq_out;
  input logic [WQ_DEPTH-1:0] que_wq_ready;
  input logic [WQ_DEPTH-1:0] que_wq_valid;
  input logic [WQ_DEPTH*PV_LINE_W-1:0] que_wq_line;
  input logic [WQ_DEPTH-1:0] que_wq_rmw;
  input logic que_wq_rmw_room;
  input logic [RQ_DEPTH-1:0] que_rq_valid;
  input logic [RQ_DEPTH*PV_MASK_W-1:0] que_rq_mask;
  input logic [RQ_DEPTH*PV_MASK_W-1:0] que_rq_pred;
  input logic [WQ_DEPTH*PV_MASK_W-1:0] que_wq_mask;
  input logic [WQ_DEPTH*PV_MASK_W-1:0] que_wq_rmw_mask;
  input logic [WQ_DEPTH-1:0] que_wq_capped;
  input logic [WQ_DEPTH-1:0] wq_capped;
  input logic [WQ_DEPTH-1:0] wq_pend;  // entry flops the view is recomputed from
  input logic [WQ_DEPTH*PV_MASK_W-1:0] wq_scrub;
  input logic [WQ_DEPTH-1:0] wq_scrub_new;
  input logic [WQ_W:0] wq_rmw_count;
  input logic [RQ_DEPTH-1:0] rq_valid_flops;
  input logic [RQ_DEPTH-1:0] rq_war;
  input logic [RQ_DEPTH*WQ_W-1:0] rq_war_entry;
  input logic [RQ_DEPTH-1:0] rq_rest;
  input logic rq_join_cand;  // join candidate of the read insertion stage
  input logic [RQ_W-1:0] rq_join_entry;
  input logic wi_busy;  // write insertion stage hits an entry
  input logic [WQ_W-1:0] wi_busy_entry;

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

  logic col_wr;
  logic col_rmw;
  logic [WQ_W-1:0] col_entry;
  logic [WQ_DEPTH-1:0] rmw_open_q;
  logic [WQ_W+1:0] rmw_count_q;
  logic line_twice;
  logic rq_pred_bad;

  assign col_wr = sch_col_valid && (sch_col_kind == PV_KIND_WR);
  assign col_rmw = sch_col_valid && (sch_col_kind == PV_KIND_RMW);
  assign col_entry = sch_col_entry[WQ_W-1:0];

  // RMW READS IN FLIGHT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_open_q  <= '0;
      rmw_count_q <= '0;
    end else begin
      if (wdp_fill_done) begin
        rmw_open_q[wdp_fill_done_entry] <= 1'b0;
      end
      if (col_rmw) begin
        rmw_open_q[col_entry] <= 1'b1;
      end
      rmw_count_q <= rmw_count_q + col_rmw - wdp_fill_done;
    end
  end

  // OPEN ENTRIES BY LINE
  always_comb begin
    line_twice = 1'b0;
    for (int first = 0; first < WQ_DEPTH; first++) begin
      for (int second = first + 1; second < WQ_DEPTH; second++) begin
        if (que_wq_valid[first] && que_wq_valid[second] &&
            (que_wq_line[first*PV_LINE_W+:PV_LINE_W] == que_wq_line[second*PV_LINE_W+:PV_LINE_W])) begin
          line_twice = 1'b1;
        end
      end
    end
  end

  a_one_entry_per_line :
  assert property (!line_twice);

  // DEMAND AND PREDICTED WORDS OF READ ENTRIES
  always_comb begin
    rq_pred_bad = 1'b0;
    for (int entry = 0; entry < RQ_DEPTH; entry++) begin
      if (que_rq_valid[entry] && ((que_rq_mask[entry*PV_MASK_W+:PV_MASK_W] == '0) ||
          ((que_rq_mask[entry*PV_MASK_W+:PV_MASK_W] & que_rq_pred[entry*PV_MASK_W+:PV_MASK_W]) != '0))) begin
        rq_pred_bad = 1'b1;
      end
    end
  end

  a_entry_demand_apart :
  assert property (!rq_pred_bad);
  a_delivered_covers_demand :
  assert property (que_rins_valid |-> (que_rins_mask & ins_demand) == ins_demand);
  a_dram_words_delivered :
  assert property (que_rins_valid |-> (que_rins_dram & ~que_rins_mask) == '0);
  a_dram_words_not_copied :
  assert property (que_rins_valid && que_cpy_valid |-> (que_rins_dram & que_cpy_mask) == '0);

  // READ INSERTION
  a_new_slot_free :
  assert property (que_rins_valid && que_rins_new |-> rdp_free_valid);
  a_port_room :
  assert property (que_rins_valid |-> rdp_port_room[que_rins_port]);

  // MERGE AND ALLOCATION
  a_alloc_free_entry :
  assert property (que_wm_valid && que_wm_alloc |-> !que_wq_valid[que_wm_entry]);
  a_merge_open_entry :
  assert property (que_wm_valid && !que_wm_alloc |->
      que_wq_valid[que_wm_entry] &&
      (que_wq_line[que_wm_entry*PV_LINE_W+:PV_LINE_W] == que_wm_line));
  a_merge_not_picked :
  assert property (que_wm_valid && !que_wm_alloc |-> !(col_wr && (col_entry == que_wm_entry)));
  a_merge_not_held :
  assert property (que_wm_valid && !que_wm_alloc |->
      !(sch_pick_col_valid && sch_pick_col_wq && (sch_pick_col_entry[WQ_W-1:0] == que_wm_entry)));
  a_join_not_held :
  assert property (que_ri_join_valid |->
      !(sch_pick_col_valid && !sch_pick_col_wq && (sch_pick_col_entry == que_ri_join_entry)));
  a_merge_not_stalled :
  assert property (wdp_wr_stall |-> !que_wm_valid);

  // PICK EXCLUSION
  // An entry that a join or merge changes in this cycle is out of this cycle's pick, and pv_sch
  // leaves it out of the next one by its readiness compare. An entry out of the previous pick
  // takes no join or merge, and neither does a new one: a read entry is new in the cycle after
  // it is written, a write entry in that cycle and the next, because its readiness comes a
  // cycle later. So joins and merges keep an entry out of at most two picks in a row.
  logic merge;
  logic [RQ_DEPTH-1:0] rq_join_dec, rq_new_dec;
  logic [RQ_DEPTH-1:0] rq_out_q, rq_join_q, rq_join2_q, rq_new_q;
  logic [RQ_DEPTH-1:0] rq_excl, rq_excl_q, rq_excl2_q;
  logic [WQ_DEPTH-1:0] wq_merge_dec, wq_alloc_dec;
  logic [WQ_DEPTH-1:0] wq_out_q, wq_merge_q, wq_merge2_q, wq_alloc_q, wq_alloc2_q;
  logic [WQ_DEPTH-1:0] wq_excl, wq_excl_q, wq_excl2_q;

  assign merge = que_wi_go && !que_wi_go_alloc;
  assign rq_join_dec = que_ri_join_valid ? (RQ_DEPTH'(1) << que_ri_join_entry) : '0;
  assign rq_new_dec = que_rq_new ? (RQ_DEPTH'(1) << que_rq_new_entry) : '0;
  assign wq_merge_dec = merge ? (WQ_DEPTH'(1) << que_wi_go_entry) : '0;
  assign wq_alloc_dec = (que_wi_go && que_wi_go_alloc) ? (WQ_DEPTH'(1) << que_wi_go_entry) : '0;
  assign rq_excl = que_rq_valid & (que_rq_out | rq_join_q);
  assign wq_excl = que_wq_valid & (que_wq_out | wq_merge_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_out_q    <= '0;
      rq_join_q   <= '0;
      rq_join2_q  <= '0;
      rq_new_q    <= '0;
      rq_excl_q   <= '0;
      rq_excl2_q  <= '0;
      wq_out_q    <= '0;
      wq_merge_q  <= '0;
      wq_merge2_q <= '0;
      wq_alloc_q  <= '0;
      wq_alloc2_q <= '0;
      wq_excl_q   <= '0;
      wq_excl2_q  <= '0;
    end else begin
      rq_out_q    <= que_rq_out;
      rq_join_q   <= rq_join_dec;
      rq_join2_q  <= rq_join_q;
      rq_new_q    <= rq_new_dec;
      rq_excl_q   <= rq_excl;
      rq_excl2_q  <= rq_excl_q;
      wq_out_q    <= que_wq_out;
      wq_merge_q  <= wq_merge_dec;
      wq_merge2_q <= wq_merge_q;
      wq_alloc_q  <= wq_alloc_dec;
      wq_alloc2_q <= wq_alloc_q;
      wq_excl_q   <= wq_excl;
      wq_excl2_q  <= wq_excl_q;
    end
  end

  a_join_out :
  assert property ((rq_join_dec & ~que_rq_out) == '0);
  a_merge_out :
  assert property ((wq_merge_dec & ~que_wq_out) == '0);
  a_join_rested :
  assert property ((rq_join_dec & (rq_out_q | rq_join2_q | rq_new_q)) == '0);
  a_merge_rested :
  assert property ((wq_merge_dec & (wq_out_q | wq_merge2_q | wq_alloc_q | wq_alloc2_q)) == '0);
  a_read_out_run :
  assert property ((rq_excl & rq_excl_q & rq_excl2_q) == '0);
  a_write_out_run :
  assert property ((wq_excl & wq_excl_q & wq_excl2_q) == '0);
  a_new_read_free :
  assert property (que_rq_new |-> !que_rq_valid[que_rq_new_entry]);

  // A fill completes or frees an entry whose RMW read is in flight, which is not offered
  a_fill_not_offered :
  assert property (wdp_fill_done |->
      !que_wq_ready[wdp_fill_done_entry] && !que_wq_rmw[wdp_fill_done_entry]);

  // REGISTERED VIEW
  // The view outputs come from flops written with next values. Each is compared here with its
  // plain form, computed from the entry flops and the word state of this cycle. A read holds
  // its write through the cycle after it issues.
  logic [RQ_DEPTH-1:0] rd_issued_q;
  logic [WQ_DEPTH-1:0] war_hold;
  logic [WQ_DEPTH-1:0] plain_ready, plain_rmw, plain_idle;
  logic [WQ_DEPTH*PV_MASK_W-1:0] plain_mask, plain_rmw_mask;
  logic [WQ_DEPTH-1:0] plain_wq_out;
  logic [RQ_DEPTH-1:0] plain_rq_out;

  always_comb begin
    logic [PV_MASK_W-1:0] keep, full, part, want, bytes;
    war_hold = '0;
    for (int entry = 0; entry < RQ_DEPTH; entry++) begin
      if ((rq_valid_flops[entry] || rd_issued_q[entry]) && rq_war[entry]) begin
        war_hold[rq_war_entry[entry*WQ_W+:WQ_W]] = 1'b1;
      end
    end
    for (int entry = 0; entry < WQ_DEPTH; entry++) begin
      keep = {PV_MASK_W{!wq_scrub_new[entry]}};
      full = wdp_word_full[entry*PV_WORDS+:PV_WORDS] & keep;
      part = wdp_word_part[entry*PV_WORDS+:PV_WORDS] & keep;
      bytes = full | part;
      want = part | (wq_scrub[entry*PV_MASK_W+:PV_MASK_W] & ~full);
      plain_ready[entry] = que_wq_valid[entry] && !wq_pend[entry] && (want == '0) && (bytes != '0) &&
          !war_hold[entry];
      plain_rmw[entry] = que_wq_valid[entry] && !wq_pend[entry] && (want != '0) &&
          (wq_rmw_count < PV_FILL_DEPTH);
      plain_idle[entry] = que_wq_valid[entry] && !wq_pend[entry] && (want == '0) && (bytes == '0);
      plain_mask[entry*PV_MASK_W+:PV_MASK_W] = bytes;
      plain_rmw_mask[entry*PV_MASK_W+:PV_MASK_W] = want;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_issued_q <= '0;
    end else begin
      rd_issued_q <= (sch_col_valid && (sch_col_kind == PV_KIND_RD)) ? (RQ_DEPTH'(1) << sch_col_entry) : '0;
    end
  end

  a_read_issue_valid :
  assert property (sch_col_valid && (sch_col_kind == PV_KIND_RD) |-> que_rq_valid[sch_col_entry]);

  assign plain_wq_out = (wi_busy ? (WQ_DEPTH'(1) << wi_busy_entry) : '0) &
      ~(wq_out_q | wq_merge2_q | wq_alloc_q | wq_alloc2_q);
  assign plain_rq_out = (rq_join_cand ? (RQ_DEPTH'(1) << rq_join_entry) : '0) & ~rq_rest;

  a_view_ready :
  assert property (que_wq_ready == plain_ready);
  a_view_rmw :
  assert property (que_wq_rmw == plain_rmw);
  a_view_mask :
  assert property (que_wq_mask == plain_mask);
  a_view_rmw_mask :
  assert property (que_wq_rmw_mask == plain_rmw_mask);
  a_view_capped :
  assert property (que_wq_capped == (wq_capped & que_wq_valid));
  a_view_write_out :
  assert property (que_wq_out == plain_wq_out);
  a_view_read_out :
  assert property (que_rq_out == plain_rq_out);

  // A live write entry with no fill in flight shows words or wants a read. A scrub-only entry
  // whose re-read left it empty is freed by the fill.
  a_entry_not_idle :
  assert property (plain_idle == '0);

  // COPIES
  a_copy_not_after_wr :
  assert property (col_wr |=> !que_cpy_valid);
  a_copy_room :
  assert property (que_cpy_valid |-> rdp_cfifo_ready);
  a_copy_full_words :
  assert property (que_cpy_valid |->
      que_wq_valid[que_cpy_entry] &&
      ((que_cpy_mask & ~wdp_word_full[que_cpy_entry*PV_WORDS+:PV_WORDS]) == '0));

  // COLUMN COMMANDS ON WRITE ENTRIES
  a_rmw_depth :
  assert property (rmw_count_q <= PV_FILL_DEPTH);
  a_rmw_offer_room :
  assert property (que_wq_rmw != '0 |-> rmw_count_q < PV_FILL_DEPTH);
  a_rmw_pick_room :
  assert property (que_wq_rmw_room == (rmw_count_q < PV_FILL_DEPTH - 1));
  a_rmw_issue_room :
  assert property (col_rmw |-> rmw_count_q < PV_FILL_DEPTH);
  a_rmw_single :
  assert property (col_rmw |-> que_wq_valid[col_entry] && !rmw_open_q[col_entry]);
  a_fill_expected :
  assert property (wdp_fill_done |-> rmw_open_q[wdp_fill_done_entry]);
  a_wr_no_rmw :
  assert property (col_wr |-> que_wq_valid[col_entry] && !rmw_open_q[col_entry]);
  a_wr_full_words :
  assert property (col_wr |-> wdp_word_part[col_entry*PV_WORDS+:PV_WORDS] == '0);

  // SCRUB WORDS OF A BAD FILL
  // A scrub word whose re-read is lost or uncorrectable is not read again. A scrub merged in
  // the fill's cycle may ask for it anew. A scrub word the fill did not read stays, and an
  // entry that still holds one is not freed by the fill.
  logic [PV_MASK_W-1:0] fill_bad;
  logic [PV_MASK_W-1:0] fill_rescrub;
  logic [PV_MASK_W-1:0] fill_unread;

  assign fill_bad = rdp_fill_ue | (rdp_fill_mask & {PV_MASK_W{rdp_fill_phyerr}});
  assign fill_rescrub = (que_wi_go && (que_wi_go_entry == rdp_fill_entry)) ? que_wi_go_scrub_mask : '0;
  assign fill_unread = wq_scrub[rdp_fill_entry*PV_MASK_W+:PV_MASK_W] & ~rdp_fill_mask;

  a_bad_scrub_dropped :
  assert property (rdp_fill_valid |=>
      (wq_scrub[$past(rdp_fill_entry)*PV_MASK_W+:PV_MASK_W] & $past(fill_bad & ~fill_rescrub)) == '0);
  a_unread_scrub_kept :
  assert property (rdp_fill_valid |=>
      (wq_scrub[$past(rdp_fill_entry)*PV_MASK_W+:PV_MASK_W] & $past(fill_unread)) == $past(fill_unread));
  a_scrub_entry_kept :
  assert property (wdp_fill_done && (wq_scrub[wdp_fill_done_entry*PV_MASK_W+:PV_MASK_W] != '0) |=>
      que_wq_valid[$past(wdp_fill_done_entry)]);

endmodule

bind pv_que pv_que_chk #(
    .RQ_DEPTH(RQ_DEPTH),
    .WQ_DEPTH(WQ_DEPTH)
) u_que_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .que_rins_valid     (que_rins_valid),
    .que_rins_port      (que_rins_port),
    .que_rins_new       (que_rins_new),
    .que_rins_mask      (que_rins_mask),
    .que_rins_dram      (que_rins_dram),
    .ins_demand         (u_rins.que_ri_mask_s3),
    .rdp_free_valid     (rdp_free_valid),
    .rdp_port_room      (rdp_port_room),
    .rdp_cfifo_ready    (rdp_cfifo_ready),
    .que_wm_valid       (que_wm_valid),
    .que_wm_entry       (que_wm_entry),
    .que_wm_alloc       (que_wm_alloc),
    .que_wm_line        (que_wi_go_line),
    .que_cpy_valid      (que_cpy_valid),
    .que_cpy_entry      (que_cpy_entry),
    .que_cpy_mask       (que_cpy_mask),
    .wdp_word_full      (wdp_word_full),
    .wdp_word_part      (wdp_word_part),
    .wdp_fill_done      (wdp_fill_done),
    .wdp_fill_done_entry(wdp_fill_done_entry),
    .wdp_wr_stall       (wdp_wr_stall),
    .rdp_fill_valid     (rdp_fill_valid),
    .rdp_fill_entry     (rdp_fill_entry),
    .rdp_fill_mask      (rdp_fill_mask),
    .rdp_fill_ue        (rdp_fill_ue),
    .rdp_fill_phyerr    (rdp_fill_phyerr),
    .sch_col_valid      (sch_col_valid),
    .sch_col_kind       (sch_col_kind),
    .sch_col_entry      (sch_col_entry),
    .sch_pick_col_valid (sch_pick_col_valid),
    .sch_pick_col_wq    (sch_pick_col_wq),
    .sch_pick_col_entry (sch_pick_col_entry),
    .que_ri_join_valid  (que_ri_join_valid),
    .que_ri_join_entry  (que_ri_join_entry),
    .que_wi_go          (que_wi_go),
    .que_wi_go_alloc    (que_wi_go_alloc),
    .que_wi_go_entry    (que_wi_go_entry),
    .que_wi_go_scrub_mask(que_wi_go_scrub_mask),
    .que_rq_out         (que_rq_out),
    .que_rq_new         (que_rq_new),
    .que_rq_new_entry   (que_rq_new_entry),
    .que_wq_out         (que_wq_out),
    .que_wq_ready       (que_wq_ready),
    .que_wq_valid       (que_wq_valid),
    .que_wq_line        (u_wq.que_wq_line_q),
    .que_wq_rmw         (que_wq_rmw),
    .que_wq_rmw_room    (que_wq_rmw_room),
    .que_rq_valid       (que_rq_valid),
    .que_rq_mask        (que_rq_mask),
    .que_rq_pred        (que_rq_pred),
    .que_wq_mask        (que_wq_mask),
    .que_wq_rmw_mask    (que_wq_rmw_mask),
    .que_wq_capped      (que_wq_capped),
    .wq_capped          (u_wq.que_wq_capped_q),
    .wq_pend            (u_wq.que_wq_pend_q),
    .wq_scrub           (u_wq.que_wq_scrub_q),
    .wq_scrub_new       (u_wq.que_wq_scrub_new_q),
    .wq_rmw_count       (u_wq.que_wq_rmw_count_q),
    .rq_valid_flops     (u_rq.que_rq_valid_q),
    .rq_war             (u_rq.que_rq_war_q),
    .rq_war_entry       (u_rq.que_rq_war_entry_q),
    .rq_rest            (u_rq.que_rq_rest_q),
    .rq_join_cand       (u_rins.que_ri_join_cand_s3),
    .rq_join_entry      (u_rins.que_ri_coal_entry_s3),
    .wi_busy            (u_wins.que_wi_valid_s3 && u_wins.que_wi_hit),
    .wi_busy_entry      (u_wins.que_wi_hit_entry)
);
