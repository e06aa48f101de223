// Write buffer with merge, RMW fill, drain encode and forwarding copy
module pv_wdp (
    clk,
    rst_n,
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
    rdp_fill_valid,
    rdp_fill_entry,
    rdp_fill_mask,
    rdp_fill_data,
    rdp_fill_ue,
    rdp_fill_phyerr,
    sch_col_valid,
    sch_col_kind,
    sch_col_entry,
    sch_col_mask,
    wdp_word_full,
    wdp_word_part,
    wdp_word_any,
    wdp_fill_done,
    wdp_fill_done_entry,
    wdp_wr_stall,
    wdp_cpy_valid,
    wdp_cpy_slot,
    wdp_cpy_mask,
    wdp_cpy_data,
    wdp_cpy_poison,
    wdp_wb_valid,
    wdp_wb_beats
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"

  localparam FILL_W = PV_WQ_W + PV_MASK_W + PV_LINE_DATA_W + PV_MASK_W + 1;
  localparam FILL_PTR_W = 2;
  localparam BEAT_SEL_W = 3;
  localparam ENTRY_LOW_W = 3;
  localparam ENTRY_HIGH_W = PV_WQ_W - ENTRY_LOW_W;

  input wire clk;
  input wire rst_n;

  // MERGE
  input wire que_wm_valid;
  input wire [PV_WQ_W-1:0] que_wm_entry;
  input wire que_wm_alloc;
  input wire [PV_LINE_STRB_W-1:0] que_wm_strb;
  input wire [PV_LINE_DATA_W-1:0] que_wm_data;
  input wire que_wm_poison;

  // COPY REQUEST
  input wire que_cpy_valid;
  input wire [PV_WQ_W-1:0] que_cpy_entry;
  input wire [PV_SLOT_W-1:0] que_cpy_slot;
  input wire [PV_MASK_W-1:0] que_cpy_mask;

  // RMW FILL
  input wire rdp_fill_valid;
  input wire [PV_WQ_W-1:0] rdp_fill_entry;
  input wire [PV_MASK_W-1:0] rdp_fill_mask;
  input wire [PV_LINE_DATA_W-1:0] rdp_fill_data;
  input wire [PV_MASK_W-1:0] rdp_fill_ue;
  input wire rdp_fill_phyerr;

  // WRITE COLUMN COMMAND
  input wire sch_col_valid;
  input wire [PV_KIND_W-1:0] sch_col_kind;
  input wire [PV_RQ_W-1:0] sch_col_entry;
  input wire [PV_MASK_W-1:0] sch_col_mask;

  // ENTRY STATE TO QUE
  output wire [PV_WQ_DEPTH*PV_WORDS-1:0] wdp_word_full;
  output wire [PV_WQ_DEPTH*PV_WORDS-1:0] wdp_word_part;
  output wire [PV_WQ_DEPTH*PV_WORDS-1:0] wdp_word_any;  // some byte valid
  output wire wdp_fill_done;
  output wire [PV_WQ_W-1:0] wdp_fill_done_entry;
  output wire wdp_wr_stall;

  // COPY TO RDP
  output wire wdp_cpy_valid;
  output wire [PV_SLOT_W-1:0] wdp_cpy_slot;
  output wire [PV_MASK_W-1:0] wdp_cpy_mask;
  output wire [PV_LINE_DATA_W-1:0] wdp_cpy_data;
  output wire [PV_MASK_W-1:0] wdp_cpy_poison;

  // WRITE BEATS TO PHY
  output wire wdp_wb_valid;
  output wire [PV_DFI_BEATS*PV_BEAT_W-1:0] wdp_wb_beats;

  integer entry_idx;
  integer word_idx;
  integer beat_idx;
  integer byte_idx;
  genvar lane_idx;

  // ENTRY STATE
  // The byte valid flops miss the clear of the drain in the cycle before, which drain_clear_q
  // holds. wdp_byte_valid_q is the byte valid with that clear applied, under the name that
  // pv_wdp_chk binds.
  reg [PV_WQ_DEPTH*PV_LINE_STRB_W-1:0] byte_kept_q;
  reg [PV_WQ_DEPTH-1:0] drain_clear_q;
  reg [PV_WQ_DEPTH*PV_LINE_STRB_W-1:0] wdp_byte_valid_q;
  reg [PV_WQ_DEPTH*PV_WORDS-1:0] wdp_poison_q;

  always @(*) begin
    for (entry_idx = 0; entry_idx < PV_WQ_DEPTH; entry_idx = entry_idx + 1) begin
      wdp_byte_valid_q[entry_idx*PV_LINE_STRB_W+:PV_LINE_STRB_W] =
          byte_kept_q[entry_idx*PV_LINE_STRB_W+:PV_LINE_STRB_W] &
          ~{PV_LINE_STRB_W{drain_clear_q[entry_idx]}};
    end
  end

  // FILL FIFO
  wire fill_head_valid;
  wire [FILL_W-1:0] fill_head;
  wire fill_go;
  wire [PV_WQ_W-1:0] fill_entry;
  wire [PV_MASK_W-1:0] fill_mask;
  wire [PV_LINE_DATA_W-1:0] fill_data;
  wire [PV_MASK_W-1:0] fill_ue;
  wire fill_phyerr;

  // The return path cannot stall, so the fill FIFO leaves ready and count open. pv_que keeps
  // at most PV_FILL_DEPTH RMW reads in flight and counts each one until wdp_fill_done.
  // verilator lint_off PINCONNECTEMPTY
  pv_fifo #(
      .WIDTH(FILL_W),
      .DEPTH(PV_FILL_DEPTH),
      .PTR_W(FILL_PTR_W)
  ) u_fill_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (rdp_fill_valid),
      .fifo_in_ready (),
      .fifo_in_data  ({rdp_fill_entry, rdp_fill_mask, rdp_fill_data, rdp_fill_ue, rdp_fill_phyerr}),
      .fifo_out_valid(fill_head_valid),
      .fifo_out_ready(fill_go),
      .fifo_out_data (fill_head),
      .fifo_count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign {fill_entry, fill_mask, fill_data, fill_ue, fill_phyerr} = fill_head;

  // Merges own the write port, and a fill takes it only in a cycle without one.
  assign fill_go = fill_head_valid & ~que_wm_valid;

  // FILL BYTE ENABLES
  reg [PV_LINE_STRB_W-1:0] fill_old_valid;
  reg [PV_MASK_W-1:0] fill_old_poison;
  reg [PV_LINE_STRB_W-1:0] fill_byte_en;
  reg [PV_MASK_W-1:0] fill_new_poison;
  reg [PV_MASK_W-1:0] fill_old_any;
  reg [PV_MASK_W-1:0] fill_word;

  always @(*) begin
    fill_old_valid  = {PV_LINE_STRB_W{1'b0}};
    fill_old_poison = {PV_MASK_W{1'b0}};
    for (entry_idx = 0; entry_idx < PV_WQ_DEPTH; entry_idx = entry_idx + 1) begin
      if (fill_entry == entry_idx[PV_WQ_W-1:0]) begin
        fill_old_valid  = wdp_byte_valid_q[entry_idx*PV_LINE_STRB_W+:PV_LINE_STRB_W];
        fill_old_poison = wdp_poison_q[entry_idx*PV_WORDS+:PV_WORDS];
      end
    end
    // A lost fill completes every partial word of the entry, also one merged after the RMW
    // read was picked, so that the entry drains without another read. A word with no valid
    // byte takes no lost or uncorrectable data, so that a scrub word is never written poisoned.
    for (word_idx = 0; word_idx < PV_WORDS; word_idx = word_idx + 1) begin
      fill_old_any[word_idx] = |fill_old_valid[word_idx*PV_WORD_BYTES+:PV_WORD_BYTES];
      fill_word[word_idx] = fill_phyerr ? fill_old_any[word_idx] :
          fill_mask[word_idx] & (fill_old_any[word_idx] | ~fill_ue[word_idx]);
      fill_byte_en[word_idx*PV_WORD_BYTES+:PV_WORD_BYTES] =
          ~fill_old_valid[word_idx*PV_WORD_BYTES+:PV_WORD_BYTES] &
          {PV_WORD_BYTES{fill_word[word_idx]}};
      fill_new_poison[word_idx] = fill_old_poison[word_idx] |
          ((|fill_byte_en[word_idx*PV_WORD_BYTES+:PV_WORD_BYTES]) &
           (fill_ue[word_idx] | fill_phyerr));
    end
  end

  // MERGE POISON
  reg [PV_MASK_W-1:0] merge_old_poison;
  reg [PV_MASK_W-1:0] merge_new_poison;
  reg [PV_WORD_BYTES-1:0] merge_word_strb;

  always @(*) begin
    merge_old_poison = {PV_MASK_W{1'b0}};
    for (entry_idx = 0; entry_idx < PV_WQ_DEPTH; entry_idx = entry_idx + 1) begin
      if (que_wm_entry == entry_idx[PV_WQ_W-1:0]) begin
        merge_old_poison = wdp_poison_q[entry_idx*PV_WORDS+:PV_WORDS];
      end
    end
    if (que_wm_alloc) begin
      merge_old_poison = {PV_MASK_W{1'b0}};
    end
    for (word_idx = 0; word_idx < PV_WORDS; word_idx = word_idx + 1) begin
      merge_word_strb = que_wm_strb[word_idx*PV_WORD_BYTES+:PV_WORD_BYTES];
      if (&merge_word_strb && !que_wm_poison) begin
        merge_new_poison[word_idx] = 1'b0;
      end else if (|merge_word_strb) begin
        merge_new_poison[word_idx] = merge_old_poison[word_idx] | que_wm_poison;
      end else begin
        merge_new_poison[word_idx] = merge_old_poison[word_idx];
      end
    end
  end

  // DRAIN COMMAND REGISTER
  // The entry and mask load in every cycle and are read only under drain_rd_q, so that the late
  // column mask goes straight into its flops.
  reg                  drain_rd_q;
  reg  [  PV_WQ_W-1:0] drain_entry_q;
  reg  [PV_MASK_W-1:0] drain_mask_q;
  wire                 drain_start = sch_col_valid & (sch_col_kind == PV_KIND_WR);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_rd_q    <= 1'b0;
      drain_entry_q <= {PV_WQ_W{1'b0}};
      drain_mask_q  <= {PV_MASK_W{1'b0}};
    end else begin
      drain_rd_q    <= drain_start;
      drain_entry_q <= sch_col_entry[PV_WQ_W-1:0];
      drain_mask_q  <= sch_col_mask;
    end
  end

  // MERGE AND FILL BYTE VALID
  reg [PV_WQ_DEPTH*PV_LINE_STRB_W-1:0] written_byte_valid;
  reg [PV_WQ_DEPTH-1:0] write_hit;

  always @(*) begin
    for (entry_idx = 0; entry_idx < PV_WQ_DEPTH; entry_idx = entry_idx + 1) begin
      write_hit[entry_idx] = 1'b1;
      if (que_wm_valid && que_wm_entry == entry_idx[PV_WQ_W-1:0]) begin
        if (que_wm_alloc) begin
          written_byte_valid[entry_idx*PV_LINE_STRB_W+:PV_LINE_STRB_W] = que_wm_strb;
        end else begin
          written_byte_valid[entry_idx*PV_LINE_STRB_W+:PV_LINE_STRB_W] =
              wdp_byte_valid_q[entry_idx*PV_LINE_STRB_W+:PV_LINE_STRB_W] | que_wm_strb;
        end
      end else if (fill_go && fill_entry == entry_idx[PV_WQ_W-1:0]) begin
        written_byte_valid[entry_idx*PV_LINE_STRB_W+:PV_LINE_STRB_W] =
            wdp_byte_valid_q[entry_idx*PV_LINE_STRB_W+:PV_LINE_STRB_W] | fill_byte_en;
      end else begin
        write_hit[entry_idx] = 1'b0;
        written_byte_valid[entry_idx*PV_LINE_STRB_W+:PV_LINE_STRB_W] =
            wdp_byte_valid_q[entry_idx*PV_LINE_STRB_W+:PV_LINE_STRB_W];
      end
    end
  end

  // DRAIN CLEAR
  // The column command arrives late, so its clear is decoded beside the entry state and reaches
  // only the word flops and drain_clear_q. A merge or fill of the same entry still wins.
  reg [(1<<ENTRY_LOW_W)-1:0] drain_low_hit;  // drain start and low entry bits
  reg [(1<<ENTRY_HIGH_W)-1:0] drain_high_hit;
  reg [PV_WQ_DEPTH-1:0] drain_clear;
  reg [PV_WQ_DEPTH*PV_WORDS-1:0] drain_word_clear;

  always @(*) begin
    for (entry_idx = 0; entry_idx < (1 << ENTRY_LOW_W); entry_idx = entry_idx + 1) begin
      drain_low_hit[entry_idx] = drain_start &
          (sch_col_entry[ENTRY_LOW_W-1:0] == entry_idx[ENTRY_LOW_W-1:0]);
    end
    for (entry_idx = 0; entry_idx < (1 << ENTRY_HIGH_W); entry_idx = entry_idx + 1) begin
      drain_high_hit[entry_idx] =
          (sch_col_entry[PV_WQ_W-1:ENTRY_LOW_W] == entry_idx[ENTRY_HIGH_W-1:0]);
    end
    for (entry_idx = 0; entry_idx < PV_WQ_DEPTH; entry_idx = entry_idx + 1) begin
      drain_clear[entry_idx] = drain_low_hit[entry_idx%(1<<ENTRY_LOW_W)] &
          drain_high_hit[entry_idx>>ENTRY_LOW_W] & ~write_hit[entry_idx];
      drain_word_clear[entry_idx*PV_WORDS+:PV_WORDS] = {PV_WORDS{drain_clear[entry_idx]}};
    end
  end

  // WORD STATE
  // Full and partial words are registered from the next byte valid bits, so that pv_que sees
  // them straight from flops.
  reg [PV_WQ_DEPTH*PV_WORDS-1:0] wdp_word_full_q;
  reg [PV_WQ_DEPTH*PV_WORDS-1:0] wdp_word_part_q;
  reg [PV_WQ_DEPTH*PV_WORDS-1:0] wdp_word_any_q;

  genvar entry_gen;
  genvar word_gen;
  generate
    for (entry_gen = 0; entry_gen < PV_WQ_DEPTH; entry_gen = entry_gen + 1) begin : g_entry
      for (word_gen = 0; word_gen < PV_WORDS; word_gen = word_gen + 1) begin : g_word
        wire [PV_WORD_BYTES-1:0] word_valid =
            written_byte_valid[entry_gen*PV_LINE_STRB_W+word_gen*PV_WORD_BYTES+:PV_WORD_BYTES];
        wire word_clear = drain_word_clear[entry_gen*PV_WORDS+word_gen];
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            wdp_word_full_q[entry_gen*PV_WORDS+word_gen] <= 1'b0;
            wdp_word_part_q[entry_gen*PV_WORDS+word_gen] <= 1'b0;
            wdp_word_any_q[entry_gen*PV_WORDS+word_gen]  <= 1'b0;
          end else begin
            wdp_word_full_q[entry_gen*PV_WORDS+word_gen] <= (&word_valid) & ~word_clear;
            wdp_word_part_q[entry_gen*PV_WORDS+word_gen] <=
                (|word_valid) & ~(&word_valid) & ~word_clear;
            wdp_word_any_q[entry_gen*PV_WORDS+word_gen]  <= (|word_valid) & ~word_clear;
          end
        end
      end
    end
  endgenerate

  // BYTE VALID AND POISON
  // A drained entry is left empty, because a scrub allocates without a merge.
  // Its poison is kept one cycle longer for the drain read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_kept_q   <= {(PV_WQ_DEPTH * PV_LINE_STRB_W) {1'b0}};
      drain_clear_q <= {PV_WQ_DEPTH{1'b0}};
      wdp_poison_q  <= {(PV_WQ_DEPTH * PV_WORDS) {1'b0}};
    end else begin
      byte_kept_q   <= written_byte_valid;
      drain_clear_q <= drain_clear;
      for (entry_idx = 0; entry_idx < PV_WQ_DEPTH; entry_idx = entry_idx + 1) begin
        if (que_wm_valid && que_wm_entry == entry_idx[PV_WQ_W-1:0]) begin
          wdp_poison_q[entry_idx*PV_WORDS+:PV_WORDS] <= merge_new_poison;
        end else if (fill_go && fill_entry == entry_idx[PV_WQ_W-1:0]) begin
          wdp_poison_q[entry_idx*PV_WORDS+:PV_WORDS] <= fill_new_poison;
        end else if (drain_rd_q && drain_entry_q == entry_idx[PV_WQ_W-1:0]) begin
          wdp_poison_q[entry_idx*PV_WORDS+:PV_WORDS] <= {PV_WORDS{1'b0}};
        end
      end
    end
  end

  assign wdp_word_full = wdp_word_full_q;
  assign wdp_word_part = wdp_word_part_q;
  assign wdp_word_any  = wdp_word_any_q;

  // FILL DONE AND STALL
  reg               wdp_fill_done_q;
  reg [PV_WQ_W-1:0] wdp_fill_done_entry_q;
  reg               wdp_wr_stall_q;

  // A fill that lost the port to a merge asks pv_que for a free cycle next.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdp_fill_done_q       <= 1'b0;
      wdp_fill_done_entry_q <= {PV_WQ_W{1'b0}};
      wdp_wr_stall_q        <= 1'b0;
    end else begin
      wdp_fill_done_q <= fill_go;
      if (fill_go) begin
        wdp_fill_done_entry_q <= fill_entry;
      end
      wdp_wr_stall_q <= fill_head_valid & que_wm_valid;
    end
  end

  assign wdp_fill_done       = wdp_fill_done_q;
  assign wdp_fill_done_entry = wdp_fill_done_entry_q;
  assign wdp_wr_stall        = wdp_wr_stall_q;

  // RAM WRITE PORT
  wire                      ram_wr_en = que_wm_valid | fill_go;
  wire [       PV_WQ_W-1:0] ram_wr_addr = que_wm_valid ? que_wm_entry : fill_entry;
  wire [PV_LINE_DATA_W-1:0] ram_wr_data = que_wm_valid ? que_wm_data : fill_data;
  wire [PV_LINE_STRB_W-1:0] ram_wr_byte_en = que_wm_valid ? que_wm_strb : fill_byte_en;
  reg  [PV_LINE_DATA_W-1:0] ram_wr_mask;

  always @(*) begin
    for (byte_idx = 0; byte_idx < PV_LINE_STRB_W; byte_idx = byte_idx + 1) begin
      ram_wr_mask[byte_idx*8+:8] = {8{ram_wr_byte_en[byte_idx]}};
    end
  end

  // RAM READ PORT
  // The drain owns the read port in the cycle after its column command, and pv_que
  // never asks for a copy in that cycle.
  wire                      ram_rd_en = drain_rd_q | que_cpy_valid;
  wire [       PV_WQ_W-1:0] ram_rd_addr = drain_rd_q ? drain_entry_q : que_cpy_entry;
  wire [PV_LINE_DATA_W-1:0] ram_rd_data;

  generate
    for (lane_idx = 0; lane_idx < PV_WORDS; lane_idx = lane_idx + 1) begin : g_lane
      pv_ram_1r1w #(
          .DEPTH (PV_WQ_DEPTH),
          .WIDTH (PV_WORD_W),
          .ADDR_W(PV_WQ_W)
      ) u_ram (
          .clk        (clk),
          .ram_rd_en  (ram_rd_en),
          .ram_rd_addr(ram_rd_addr),
          .ram_rd_data(ram_rd_data[lane_idx*PV_WORD_W+:PV_WORD_W]),
          .ram_wr_en  (ram_wr_en),
          .ram_wr_addr(ram_wr_addr),
          .ram_wr_data(ram_wr_data[lane_idx*PV_WORD_W+:PV_WORD_W]),
          .ram_wr_mask(ram_wr_mask[lane_idx*PV_WORD_W+:PV_WORD_W])
      );
    end
  endgenerate

  // READ-CYCLE POISON LOOKUP
  reg [PV_MASK_W-1:0] drain_poison;
  reg [PV_MASK_W-1:0] cpy_poison;

  always @(*) begin
    drain_poison = {PV_MASK_W{1'b0}};
    cpy_poison   = {PV_MASK_W{1'b0}};
    for (entry_idx = 0; entry_idx < PV_WQ_DEPTH; entry_idx = entry_idx + 1) begin
      if (drain_entry_q == entry_idx[PV_WQ_W-1:0]) begin
        drain_poison = wdp_poison_q[entry_idx*PV_WORDS+:PV_WORDS];
      end
      if (que_cpy_entry == entry_idx[PV_WQ_W-1:0]) begin
        cpy_poison = wdp_poison_q[entry_idx*PV_WORDS+:PV_WORDS];
      end
    end
  end

  // BEAT ORDER
  // Beat k carries the k-th set word of the mask.
  reg [PV_DFI_BEATS*BEAT_SEL_W-1:0] drain_sel;
  reg [PV_DFI_BEATS-1:0] drain_beat_en;
  reg [BEAT_SEL_W:0] drain_rank;

  always @(*) begin
    drain_sel     = {(PV_DFI_BEATS * BEAT_SEL_W) {1'b0}};
    drain_beat_en = {PV_DFI_BEATS{1'b0}};
    drain_rank    = {(BEAT_SEL_W + 1) {1'b0}};
    for (word_idx = 0; word_idx < PV_WORDS; word_idx = word_idx + 1) begin
      for (beat_idx = 0; beat_idx < PV_DFI_BEATS; beat_idx = beat_idx + 1) begin
        if (drain_mask_q[word_idx] && drain_rank == beat_idx[BEAT_SEL_W:0]) begin
          drain_sel[beat_idx*BEAT_SEL_W+:BEAT_SEL_W] = word_idx[BEAT_SEL_W-1:0];
          drain_beat_en[beat_idx] = 1'b1;
        end
      end
      drain_rank = drain_rank + {{BEAT_SEL_W{1'b0}}, drain_mask_q[word_idx]};
    end
  end

  // DRAIN AND COPY STAGE
  reg                                wb_valid_q;
  reg  [PV_DFI_BEATS*BEAT_SEL_W-1:0] wb_sel_q;
  reg  [           PV_DFI_BEATS-1:0] wb_beat_en_q;
  reg  [              PV_MASK_W-1:0] wb_poison_q;
  reg                                cpy_valid_q;
  reg  [              PV_SLOT_W-1:0] cpy_slot_q;
  reg  [              PV_MASK_W-1:0] cpy_mask_q;
  reg  [              PV_MASK_W-1:0] cpy_poison_q;
  wire                               cpy_take = que_cpy_valid & ~drain_rd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q   <= 1'b0;
      wb_sel_q     <= {(PV_DFI_BEATS * BEAT_SEL_W) {1'b0}};
      wb_beat_en_q <= {PV_DFI_BEATS{1'b0}};
      wb_poison_q  <= {PV_MASK_W{1'b0}};
      cpy_valid_q  <= 1'b0;
      cpy_slot_q   <= {PV_SLOT_W{1'b0}};
      cpy_mask_q   <= {PV_MASK_W{1'b0}};
      cpy_poison_q <= {PV_MASK_W{1'b0}};
    end else begin
      wb_valid_q  <= drain_rd_q;
      cpy_valid_q <= cpy_take;
      if (drain_rd_q) begin
        wb_sel_q     <= drain_sel;
        wb_beat_en_q <= drain_beat_en;
        wb_poison_q  <= drain_poison;
      end
      if (cpy_take) begin
        cpy_slot_q   <= que_cpy_slot;
        cpy_mask_q   <= que_cpy_mask;
        cpy_poison_q <= cpy_poison & que_cpy_mask;
      end
    end
  end

  assign wdp_cpy_valid  = cpy_valid_q;
  assign wdp_cpy_slot   = cpy_slot_q;
  assign wdp_cpy_mask   = cpy_mask_q;
  assign wdp_cpy_data   = ram_rd_data;
  assign wdp_cpy_poison = cpy_poison_q;

  // ENCODE
  // The beats leave straight from the RAM output register through the beat mux and the
  // encoder, so pv_phy must register them before placing them.
  generate
    for (lane_idx = 0; lane_idx < PV_DFI_BEATS; lane_idx = lane_idx + 1) begin : g_beat
      wire [BEAT_SEL_W-1:0] beat_word = wb_sel_q[lane_idx*BEAT_SEL_W+:BEAT_SEL_W];
      reg  [ PV_WORD_W-1:0] beat_data;
      reg                   beat_poison;
      wire [ PV_BEAT_W-1:0] beat_code;

      always @(*) begin
        beat_data   = {PV_WORD_W{1'b0}};
        beat_poison = 1'b0;
        for (word_idx = 0; word_idx < PV_WORDS; word_idx = word_idx + 1) begin
          if (beat_word == word_idx[BEAT_SEL_W-1:0]) begin
            beat_data   = ram_rd_data[word_idx*PV_WORD_W+:PV_WORD_W];
            beat_poison = wb_poison_q[word_idx];
          end
        end
      end

      pv_secded_enc u_enc (
          .enc_data  (beat_data),
          .enc_poison(beat_poison),
          .enc_beat  (beat_code)
      );

      assign wdp_wb_beats[lane_idx*PV_BEAT_W+:PV_BEAT_W] =
          wb_beat_en_q[lane_idx] ? beat_code : {PV_BEAT_W{1'b0}};
    end
  endgenerate

  assign wdp_wb_valid = wb_valid_q;

endmodule
