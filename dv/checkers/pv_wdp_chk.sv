// Interface checks of pv_wdp, bound into the unit
module pv_wdp_chk (
    input logic clk,
    input logic rst_n,
    input logic que_wm_valid,
    input logic [5:0] que_wm_entry,
    input logic que_wm_alloc,
    input logic [63:0] que_wm_strb,
    input logic que_cpy_valid,
    input logic [5:0] que_cpy_entry,
    input logic rdp_fill_valid,
    input logic [5:0] rdp_fill_entry,
    input logic sch_col_valid,
    input logic [1:0] sch_col_kind,
    input logic [5:0] sch_col_entry,
    input logic [7:0] sch_col_mask,
    input logic [383:0] wdp_word_full,
    input logic [383:0] wdp_word_part,
    input logic [383:0] wdp_word_any,
    input logic [3071:0] byte_valid,
    input logic [383:0] poison,
    input logic wdp_wr_stall,
    input logic drain_rd_q,
    input logic fill_head_valid,
    input logic fill_go,
    input logic [5:0] fill_entry,
    input logic fill_phyerr,
    input logic [2:0] fill_count
);

  // Checks start at the first reset, because the state before it is random.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end
  localparam int WQ_DEPTH = 48;
  localparam int FILL_DEPTH = 4;
  localparam logic [1:0] KIND_WR = 2'd2;

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n || !reset_seen);

  // ENTRY RANGE
  a_merge_entry: assert property (que_wm_valid |-> que_wm_entry < WQ_DEPTH);
  a_copy_entry: assert property (que_cpy_valid |-> que_cpy_entry < WQ_DEPTH);
  a_fill_entry: assert property (rdp_fill_valid |-> rdp_fill_entry < WQ_DEPTH);
  a_drain_entry: assert property (sch_col_valid && sch_col_kind == KIND_WR |-> sch_col_entry < WQ_DEPTH);

  // READ PORT OWNERSHIP
  a_copy_not_in_drain: assert property (drain_rd_q |-> !que_cpy_valid);

  // FILL FIFO
  a_fill_room: assert property (rdp_fill_valid |-> fill_count < FILL_DEPTH);
  a_stall_honoured: assert property (wdp_wr_stall |-> !que_wm_valid);
  a_fill_progress: assert property (fill_head_valid |-> ##[0:2] !que_wm_valid);

  // REGISTERED WORD STATE
  // The word flops must match the reductions of the byte valid flops in every cycle.
  logic [383:0] plain_full, plain_part, plain_any;

  always_comb begin
    for (int word = 0; word < 384; word++) begin
      plain_full[word] = &byte_valid[word*8+:8];
      plain_part[word] = (|byte_valid[word*8+:8]) && !(&byte_valid[word*8+:8]);
      plain_any[word] = |byte_valid[word*8+:8];
    end
  end

  a_word_full: assert property (wdp_word_full == plain_full);
  a_word_part: assert property (wdp_word_part == plain_part);
  a_word_any: assert property (wdp_word_any == plain_any);

  // DRAIN OF FULL WORDS ONLY
  a_drain_full: assert property (sch_col_valid && sch_col_kind == KIND_WR |->
      (sch_col_mask & ~wdp_word_full[sch_col_entry*8+:8]) == 8'd0);

  // LOST FILL
  a_lost_fill_complete: assert property (fill_go && fill_phyerr |=>
      wdp_word_part[$past(fill_entry)*8+:8] == 8'd0);

  // POISON ONLY ON WRITTEN WORDS
  // A word leaves poisoned only when a write supplied one of its bytes, so that a scrub word
  // is never written poisoned. The drain's poison is read a cycle later but cannot change.
  logic [383:0] written_q;
  logic [7:0] merge_words;

  always_comb begin
    for (int word = 0; word < 8; word++) begin
      merge_words[word] = |que_wm_strb[word*8+:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      if (sch_col_valid && sch_col_kind == KIND_WR) begin
        written_q[sch_col_entry*8+:8] <= 8'd0;
      end
      if (que_wm_valid) begin
        written_q[que_wm_entry*8+:8] <= merge_words | (que_wm_alloc ? 8'd0 : written_q[que_wm_entry*8+:8]);
      end
    end
  end

  a_poison_written: assert property (sch_col_valid && sch_col_kind == KIND_WR |->
      (sch_col_mask & poison[sch_col_entry*8+:8] & ~written_q[sch_col_entry*8+:8]) == 8'd0);
endmodule

bind pv_wdp pv_wdp_chk u_chk (
    .clk,
    .rst_n,
    .que_wm_valid,
    .que_wm_entry,
    .que_wm_alloc,
    .que_wm_strb,
    .que_cpy_valid,
    .que_cpy_entry,
    .rdp_fill_valid,
    .rdp_fill_entry,
    .sch_col_valid,
    .sch_col_kind,
    .sch_col_entry,
    .sch_col_mask,
    .wdp_word_full,
    .wdp_word_part,
    .wdp_word_any,
    .byte_valid(wdp_byte_valid_q),
    .poison(wdp_poison_q),
    .wdp_wr_stall,
    .drain_rd_q,
    .fill_head_valid,
    .fill_go,
    .fill_entry,
    .fill_phyerr,
    .fill_count(u_fill_fifo.fifo_count)
);
