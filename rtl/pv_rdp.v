// Read return path with ECC decode, read buffer and line delivery
module pv_rdp (
    clk,
    rst_n,
    que_rins_valid,
    que_rins_port,
    que_rins_slot,
    que_rins_new,
    que_rins_mask,
    que_rins_dram,
    rdp_free_valid,
    rdp_free_slot,
    rdp_port_room,
    rdp_cfifo_ready,
    wdp_cpy_valid,
    wdp_cpy_slot,
    wdp_cpy_mask,
    wdp_cpy_data,
    wdp_cpy_poison,
    rdp_skip_rd,
    phy_rd_valid,
    phy_rd_kind,
    phy_rd_dest,
    phy_rd_mask,
    phy_rd_line,
    phy_rd_start,
    phy_rd_err,
    phy_rd_lanes,
    rdp_slot_done,
    rdp_cpl_valid,
    rdp_cpl_slot,
    rdp_cpl_data,
    rdp_cpl_err,
    rdp_cpl_mask,
    port_lrd_valid,
    port_lrd_slot,
    rdp_lrd_ready,
    rdp_lrd_valid,
    rdp_lrd_data,
    rdp_lrd_err,
    rdp_lrd_mask,
    port_rel_valid,
    port_rel_slot,
    rdp_fill_valid,
    rdp_fill_entry,
    rdp_fill_mask,
    rdp_fill_data,
    rdp_fill_ue,
    rdp_fill_phyerr,
    rdp_scrub_valid,
    rdp_scrub_line,
    rdp_scrub_mask,
    rdp_ce_valid,
    rdp_ce_line,
    rdp_ce_info,
    rdp_ue_valid,
    rdp_ue_line,
    rdp_ue_info
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"

  localparam CFIFO_W = PV_SLOT_W + PV_MASK_W + PV_MASK_W + PV_LINE_DATA_W;
  localparam CFIFO_PTR_W = 2;
  localparam WAIT_W = 3;
  localparam [WAIT_W-1:0] SKIP_WAIT = 3'd4;  // copy wait that raises rdp_skip_rd
  localparam INFO_W = 16;
  localparam WORD_SEL_W = 3;
  localparam RET_BURSTS = 4;  // read bursts that can arrive in one cycle
  localparam RET_POS_W = 4;
  localparam WIN_LANES = 2 * PV_DFI_BEATS;
  localparam ITEM_W = PV_KIND_W + PV_DEST_W + PV_MASK_W + PV_LINE_W + 1 + PV_LINE_DATA_W +
      3 * PV_MASK_W + PV_WORDS * PV_CHECK_W;
  localparam RQ_DEPTH = 4;
  localparam RQ_PTR_W = 2;

  input wire clk;
  input wire rst_n;

  // INSERTION REPORT AND SLOTS
  input wire que_rins_valid;
  input wire [PV_PORT_W-1:0] que_rins_port;
  input wire [PV_SLOT_W-1:0] que_rins_slot;
  input wire que_rins_new;
  input wire [PV_MASK_W-1:0] que_rins_mask;
  input wire [PV_MASK_W-1:0] que_rins_dram;
  output wire rdp_free_valid;
  output wire [PV_SLOT_W-1:0] rdp_free_slot;
  output wire [PV_PORTS-1:0] rdp_port_room;
  output wire rdp_cfifo_ready;

  // FORWARDED COPY
  input wire wdp_cpy_valid;
  input wire [PV_SLOT_W-1:0] wdp_cpy_slot;
  input wire [PV_MASK_W-1:0] wdp_cpy_mask;
  input wire [PV_LINE_DATA_W-1:0] wdp_cpy_data;
  input wire [PV_MASK_W-1:0] wdp_cpy_poison;
  output wire rdp_skip_rd;

  // READ BURSTS FROM PHY
  input wire [RET_BURSTS-1:0] phy_rd_valid;
  input wire [RET_BURSTS*PV_KIND_W-1:0] phy_rd_kind;
  input wire [RET_BURSTS*PV_DEST_W-1:0] phy_rd_dest;
  input wire [RET_BURSTS*PV_MASK_W-1:0] phy_rd_mask;
  input wire [RET_BURSTS*PV_LINE_W-1:0] phy_rd_line;
  input wire [RET_BURSTS*RET_POS_W-1:0] phy_rd_start;
  input wire [RET_BURSTS-1:0] phy_rd_err;
  input wire [PV_DFI_BEATS*PV_BEAT_W-1:0] phy_rd_lanes;

  // LINE DELIVERY
  output wire [PV_SLOTS-1:0] rdp_slot_done;
  output reg [RET_BURSTS-1:0] rdp_cpl_valid;
  output reg [RET_BURSTS*PV_SLOT_W-1:0] rdp_cpl_slot;
  output reg [RET_BURSTS*PV_LINE_DATA_W-1:0] rdp_cpl_data;
  output reg [RET_BURSTS*PV_MASK_W-1:0] rdp_cpl_err;
  output reg [RET_BURSTS*PV_MASK_W-1:0] rdp_cpl_mask;
  input wire [PV_PORTS-1:0] port_lrd_valid;
  input wire [PV_PORTS*PV_SLOT_W-1:0] port_lrd_slot;
  output wire [PV_PORTS-1:0] rdp_lrd_ready;
  output wire [PV_PORTS-1:0] rdp_lrd_valid;
  output wire [PV_LINE_DATA_W-1:0] rdp_lrd_data;
  output wire [PV_MASK_W-1:0] rdp_lrd_err;
  output wire [PV_MASK_W-1:0] rdp_lrd_mask;
  input wire [PV_PORTS-1:0] port_rel_valid;
  input wire [PV_PORTS*PV_SLOT_W-1:0] port_rel_slot;

  // RMW FILL AND SCRUB
  output wire rdp_fill_valid;
  output wire [PV_WQ_W-1:0] rdp_fill_entry;
  output wire [PV_MASK_W-1:0] rdp_fill_mask;
  output wire [PV_LINE_DATA_W-1:0] rdp_fill_data;
  output wire [PV_MASK_W-1:0] rdp_fill_ue;
  output wire rdp_fill_phyerr;
  output wire rdp_scrub_valid;
  output wire [PV_LINE_W-1:0] rdp_scrub_line;
  output wire [PV_MASK_W-1:0] rdp_scrub_mask;

  // ERROR EVENTS
  output wire rdp_ce_valid;
  output wire [PV_LINE_W-1:0] rdp_ce_line;
  output wire [INFO_W-1:0] rdp_ce_info;
  output wire rdp_ue_valid;
  output wire [PV_LINE_W-1:0] rdp_ue_line;
  output wire [INFO_W-1:0] rdp_ue_info;

  integer slot_idx;
  integer word_idx;
  genvar lane_idx;

  // SLOT REFERENCES
  wire [PV_SLOTS-1:0] rq_hold;

  pv_rdp_slot u_slot (
      .clk           (clk),
      .rst_n         (rst_n),
      .que_rins_valid(que_rins_valid),
      .que_rins_port (que_rins_port),
      .que_rins_slot (que_rins_slot),
      .que_rins_new  (que_rins_new),
      .port_rel_valid(port_rel_valid),
      .port_rel_slot (port_rel_slot),
      .slot_hold     (rq_hold),
      .rdp_free_valid(rdp_free_valid),
      .rdp_free_slot (rdp_free_slot),
      .rdp_port_room (rdp_port_room)
  );

  // LANE DECODE, CYCLE T+1
  // Every captured cycle is decoded once, whatever bursts it holds. A burst that
  // ends in this cycle may have started in the one before, so two decoded cycles
  // are kept.
  wire [PV_DFI_BEATS*PV_WORD_W-1:0] lane_data;
  wire [PV_DFI_BEATS-1:0] lane_ce;
  wire [PV_DFI_BEATS-1:0] lane_ue;
  wire [PV_DFI_BEATS-1:0] lane_poison;
  wire [PV_DFI_BEATS*PV_CHECK_W-1:0] lane_syndrome;

  generate
    for (lane_idx = 0; lane_idx < PV_DFI_BEATS; lane_idx = lane_idx + 1) begin : g_dec
      pv_secded_dec u_secded (
          .dec_beat    (phy_rd_lanes[lane_idx*PV_BEAT_W+:PV_BEAT_W]),
          .dec_data    (lane_data[lane_idx*PV_WORD_W+:PV_WORD_W]),
          .dec_ce      (lane_ce[lane_idx]),
          .dec_ue      (lane_ue[lane_idx]),
          .dec_poison  (lane_poison[lane_idx]),
          .dec_syndrome(lane_syndrome[lane_idx*PV_CHECK_W+:PV_CHECK_W])
      );
    end
  endgenerate

  // DECODED WINDOW, CYCLE T+2
  // Lanes 0 to 7 hold the previous DFI cycle and lanes 8 to 15 the current one.
  reg [WIN_LANES*PV_WORD_W-1:0] win_data_s2;
  reg [WIN_LANES-1:0] win_ce_s2;
  reg [WIN_LANES-1:0] win_ue_s2;
  reg [WIN_LANES-1:0] win_poison_s2;
  reg [WIN_LANES*PV_CHECK_W-1:0] win_syndrome_s2;

  always @(posedge clk) begin
    win_data_s2 <= {lane_data, win_data_s2[WIN_LANES*PV_WORD_W-1:PV_DFI_BEATS*PV_WORD_W]};
    win_ce_s2 <= {lane_ce, win_ce_s2[WIN_LANES-1:PV_DFI_BEATS]};
    win_ue_s2 <= {lane_ue, win_ue_s2[WIN_LANES-1:PV_DFI_BEATS]};
    win_poison_s2 <= {lane_poison, win_poison_s2[WIN_LANES-1:PV_DFI_BEATS]};
    win_syndrome_s2 <= {
      lane_syndrome, win_syndrome_s2[WIN_LANES*PV_CHECK_W-1:PV_DFI_BEATS*PV_CHECK_W]
    };
  end

  // ARRIVALS, CYCLE T+2
  reg [RET_BURSTS-1:0] arr_valid_s2;
  reg [RET_BURSTS*PV_KIND_W-1:0] arr_kind_s2;
  reg [RET_BURSTS*PV_DEST_W-1:0] arr_dest_s2;
  reg [RET_BURSTS*PV_MASK_W-1:0] arr_mask_s2;
  reg [RET_BURSTS*PV_LINE_W-1:0] arr_line_s2;
  reg [RET_BURSTS*RET_POS_W-1:0] arr_start_s2;
  reg [RET_BURSTS-1:0] arr_err_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arr_valid_s2 <= {RET_BURSTS{1'b0}};
      arr_kind_s2  <= {(RET_BURSTS * PV_KIND_W) {1'b0}};
      arr_dest_s2  <= {(RET_BURSTS * PV_DEST_W) {1'b0}};
      arr_mask_s2  <= {(RET_BURSTS * PV_MASK_W) {1'b0}};
      arr_line_s2  <= {(RET_BURSTS * PV_LINE_W) {1'b0}};
      arr_start_s2 <= {(RET_BURSTS * RET_POS_W) {1'b0}};
      arr_err_s2   <= {RET_BURSTS{1'b0}};
    end else begin
      arr_valid_s2 <= phy_rd_valid;
      if (phy_rd_valid != {RET_BURSTS{1'b0}}) begin
        arr_kind_s2  <= phy_rd_kind;
        arr_dest_s2  <= phy_rd_dest;
        arr_mask_s2  <= phy_rd_mask;
        arr_line_s2  <= phy_rd_line;
        arr_start_s2 <= phy_rd_start;
        arr_err_s2   <= phy_rd_err;
      end
    end
  end

  // WORD ASSEMBLY
  wire [RET_BURSTS*PV_LINE_DATA_W-1:0] arr_data;
  wire [RET_BURSTS*PV_MASK_W-1:0] arr_ce;
  wire [RET_BURSTS*PV_MASK_W-1:0] arr_ue;
  wire [RET_BURSTS*PV_MASK_W-1:0] arr_poison;
  wire [RET_BURSTS*PV_WORDS*PV_CHECK_W-1:0] arr_syndrome;
  wire [RET_BURSTS*ITEM_W-1:0] arr_item;
  genvar burst_idx;

  generate
    for (burst_idx = 0; burst_idx < RET_BURSTS; burst_idx = burst_idx + 1) begin : g_asm
      pv_rdp_dec u_dec (
          .dec_start        (arr_start_s2[burst_idx*RET_POS_W+:RET_POS_W]),
          .dec_mask         (arr_mask_s2[burst_idx*PV_MASK_W+:PV_MASK_W]),
          .win_data         (win_data_s2),
          .win_ce           (win_ce_s2),
          .win_ue           (win_ue_s2),
          .win_poison       (win_poison_s2),
          .win_syndrome     (win_syndrome_s2),
          .dec_line_data    (arr_data[burst_idx*PV_LINE_DATA_W+:PV_LINE_DATA_W]),
          .dec_word_ce      (arr_ce[burst_idx*PV_MASK_W+:PV_MASK_W]),
          .dec_word_ue      (arr_ue[burst_idx*PV_MASK_W+:PV_MASK_W]),
          .dec_word_poison  (arr_poison[burst_idx*PV_MASK_W+:PV_MASK_W]),
          .dec_word_syndrome(arr_syndrome[burst_idx*PV_WORDS*PV_CHECK_W+:PV_WORDS*PV_CHECK_W])
      );

      assign arr_item[burst_idx*ITEM_W+:ITEM_W] = {
        arr_kind_s2[burst_idx*PV_KIND_W+:PV_KIND_W],
        arr_dest_s2[burst_idx*PV_DEST_W+:PV_DEST_W],
        arr_mask_s2[burst_idx*PV_MASK_W+:PV_MASK_W],
        arr_line_s2[burst_idx*PV_LINE_W+:PV_LINE_W],
        arr_err_s2[burst_idx],
        arr_data[burst_idx*PV_LINE_DATA_W+:PV_LINE_DATA_W],
        arr_ce[burst_idx*PV_MASK_W+:PV_MASK_W],
        arr_ue[burst_idx*PV_MASK_W+:PV_MASK_W],
        arr_poison[burst_idx*PV_MASK_W+:PV_MASK_W],
        arr_syndrome[burst_idx*PV_WORDS*PV_CHECK_W+:PV_WORDS*PV_CHECK_W]
      };
    end
  endgenerate

  // RETURN QUEUE
  // The buffer write port, the slot state, the ECC events, the fill and the scrub
  // take one burst a cycle. When several arrive together, the later ones wait here
  // in order, while the bypass below hands every one of them to the ports at once.
  // pv_sch issues one column command a cycle, so no more than two bursts wait.
  reg [ITEM_W-1:0] rq_mem_q[0:RQ_DEPTH-1];
  reg [RQ_PTR_W-1:0] rq_rd_q;
  reg [RQ_PTR_W-1:0] rq_wr_q;
  reg [RQ_PTR_W:0] rq_count_q;
  reg [RQ_PTR_W:0] rq_push_count;
  reg [RQ_DEPTH-1:0] rq_write;
  reg [PV_SLOTS-1:0] rq_hold_vec;
  reg [RQ_PTR_W-1:0] rq_entry_off;
  reg [PV_KIND_W-1:0] rq_entry_kind;
  reg [PV_SLOT_W-1:0] rq_entry_slot;
  integer rq_idx;

  wire rq_busy = (rq_count_q != {(RQ_PTR_W + 1) {1'b0}});
  wire rq_skip = ~rq_busy;  // arrival 0 goes straight to the write stage

  always @(*) begin
    rq_push_count = {(RQ_PTR_W + 1) {1'b0}};
    for (rq_idx = 0; rq_idx < RET_BURSTS; rq_idx = rq_idx + 1) begin
      if (arr_valid_s2[rq_idx] && !(rq_skip && rq_idx == 0)) begin
        rq_push_count = rq_push_count + 1'b1;
      end
    end

    // Entry e takes the arrival that is e - rq_wr_q places into this cycle's pushes.
    for (rq_idx = 0; rq_idx < RQ_DEPTH; rq_idx = rq_idx + 1) begin
      rq_entry_off = rq_idx[RQ_PTR_W-1:0] - rq_wr_q;
      rq_write[rq_idx] = ({1'b0, rq_entry_off} < rq_push_count);
    end

    // Slots with a burst still queued are not handed out again.
    rq_hold_vec = {PV_SLOTS{1'b0}};
    for (rq_idx = 0; rq_idx < RQ_DEPTH; rq_idx = rq_idx + 1) begin
      rq_entry_off = rq_idx[RQ_PTR_W-1:0] - rq_rd_q;
      rq_entry_kind = rq_mem_q[rq_idx][ITEM_W-1-:PV_KIND_W];
      rq_entry_slot = rq_mem_q[rq_idx][ITEM_W-PV_KIND_W-PV_DEST_W+:PV_SLOT_W];
      if (({1'b0, rq_entry_off} < rq_count_q) && (rq_entry_kind == PV_KIND_RD)) begin
        rq_hold_vec[rq_entry_slot] = 1'b1;
      end
    end
  end

  assign rq_hold = rq_hold_vec;

  always @(posedge clk) begin : b_rq_mem
    integer idx;
    reg [RQ_PTR_W-1:0] off;
    reg [RQ_PTR_W-1:0] src;

    for (idx = 0; idx < RQ_DEPTH; idx = idx + 1) begin
      off = idx[RQ_PTR_W-1:0] - rq_wr_q;
      src = off + {{(RQ_PTR_W - 1) {1'b0}}, rq_skip};
      if (rq_write[idx]) begin
        rq_mem_q[idx] <= arr_item[src*ITEM_W+:ITEM_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_rd_q    <= {RQ_PTR_W{1'b0}};
      rq_wr_q    <= {RQ_PTR_W{1'b0}};
      rq_count_q <= {(RQ_PTR_W + 1) {1'b0}};
    end else begin
      rq_wr_q    <= rq_wr_q + rq_push_count[RQ_PTR_W-1:0];
      rq_rd_q    <= rq_rd_q + {{(RQ_PTR_W - 1) {1'b0}}, rq_busy};
      rq_count_q <= rq_count_q + rq_push_count - {{RQ_PTR_W{1'b0}}, rq_busy};
    end
  end

  // WRITE-STAGE BURST, CYCLE T+2
  wire                           ret_valid_s2 = rq_busy | arr_valid_s2[0];
  wire [             ITEM_W-1:0] ret_item = rq_busy ? rq_mem_q[rq_rd_q] : arr_item[ITEM_W-1:0];
  wire [          PV_KIND_W-1:0] ret_kind_s2;
  wire [          PV_DEST_W-1:0] ret_dest_s2;
  wire [          PV_MASK_W-1:0] ret_mask_s2;
  wire [          PV_LINE_W-1:0] ret_line_s2;
  wire                           ret_err_s2;
  wire [     PV_LINE_DATA_W-1:0] ret_data_s2;
  wire [          PV_MASK_W-1:0] ret_ce_s2;
  wire [          PV_MASK_W-1:0] ret_ue_s2;
  wire [          PV_MASK_W-1:0] ret_poison_s2;
  wire [PV_WORDS*PV_CHECK_W-1:0] ret_syndrome_s2;

  assign {ret_kind_s2, ret_dest_s2, ret_mask_s2, ret_line_s2, ret_err_s2, ret_data_s2, ret_ce_s2,
          ret_ue_s2, ret_poison_s2, ret_syndrome_s2} = ret_item;

  // RMW FILL
  assign rdp_fill_valid  = ret_valid_s2 & (ret_kind_s2 == PV_KIND_RMW);
  assign rdp_fill_entry  = ret_dest_s2[PV_WQ_W-1:0];
  assign rdp_fill_mask   = ret_mask_s2;
  assign rdp_fill_data   = ret_data_s2;
  assign rdp_fill_ue     = ret_ue_s2;
  assign rdp_fill_phyerr = ret_err_s2;

  // COPY FIFO
  wire                      cfifo_valid;
  wire [       CFIFO_W-1:0] cfifo_head;
  wire                      cfifo_pop;
  wire [     CFIFO_PTR_W:0] cfifo_count;
  wire [     PV_SLOT_W-1:0] cfifo_slot;
  wire [     PV_MASK_W-1:0] cfifo_mask;
  wire [     PV_MASK_W-1:0] cfifo_poison;
  wire [PV_LINE_DATA_W-1:0] cfifo_data;

  // Input ready stays open because rdp_cfifo_ready reserves the room a cycle ahead.
  // verilator lint_off PINCONNECTEMPTY
  pv_fifo #(
      .WIDTH(CFIFO_W),
      .DEPTH(PV_CFIFO_DEPTH),
      .PTR_W(CFIFO_PTR_W)
  ) u_copy_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (wdp_cpy_valid),
      .fifo_in_ready (),
      .fifo_in_data  ({wdp_cpy_slot, wdp_cpy_mask, wdp_cpy_poison, wdp_cpy_data}),
      .fifo_out_valid(cfifo_valid),
      .fifo_out_ready(cfifo_pop),
      .fifo_out_data (cfifo_head),
      .fifo_count    (cfifo_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign {cfifo_slot, cfifo_mask, cfifo_poison, cfifo_data} = cfifo_head;

  // Words outside the copy mask are cleared so that a completion shows zero there.
  reg [PV_LINE_DATA_W-1:0] cfifo_keep;

  always @(*) begin
    for (word_idx = 0; word_idx < PV_WORDS; word_idx = word_idx + 1) begin
      cfifo_keep[word_idx*PV_WORD_W+:PV_WORD_W] = {PV_WORD_W{cfifo_mask[word_idx]}};
    end
  end

  // A copy is asked for one cycle before it arrives, so the ready flop keeps a place
  // for the request that may be made while it is high.
  reg cfifo_ready_q;
  wire [CFIFO_PTR_W:0] cfifo_count_next = cfifo_count + {{CFIFO_PTR_W{1'b0}}, wdp_cpy_valid} -
      {{CFIFO_PTR_W{1'b0}}, cfifo_pop};
  wire [CFIFO_PTR_W+1:0] cfifo_claim = {1'b0, cfifo_count_next} +
      {{(CFIFO_PTR_W + 1) {1'b0}}, cfifo_ready_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfifo_ready_q <= 1'b0;
    end else begin
      cfifo_ready_q <= (cfifo_claim < PV_CFIFO_DEPTH[CFIFO_PTR_W+1:0]);
    end
  end

  assign rdp_cfifo_ready = cfifo_ready_q;

  // SLOT STATE
  reg [PV_SLOTS*PV_MASK_W-1:0] slot_mask_q;  // delivered mask
  reg [PV_SLOTS*PV_MASK_W-1:0] slot_dram_q;  // words expected from DRAM
  reg [PV_SLOTS*PV_MASK_W-1:0] slot_recv_q;  // words written so far
  reg [PV_SLOTS*PV_MASK_W-1:0] slot_err_q;
  reg [PV_SLOTS-1:0] slot_done_q;

  // WRITE-PORT PICK
  // A DRAM return always takes the buffer write port. A copy waits for a cycle with
  // no burst at all, so that its completion can use bypass channel 0.
  wire dram_wr = ret_valid_s2 & (ret_kind_s2 == PV_KIND_RD);
  assign cfifo_pop = cfifo_valid & ~ret_valid_s2 & (arr_valid_s2 == {RET_BURSTS{1'b0}});

  wire [PV_SLOT_W-1:0] pick_slot = dram_wr ? ret_dest_s2[PV_SLOT_W-1:0] : cfifo_slot;
  wire [PV_MASK_W-1:0] pick_wmask = dram_wr ? ret_mask_s2 : cfifo_mask;
  wire [PV_LINE_DATA_W-1:0] pick_data = dram_wr ? ret_data_s2 : (cfifo_data & cfifo_keep);
  wire [PV_MASK_W-1:0] pick_err = dram_wr ?
      (ret_err_s2 ? {PV_MASK_W{1'b1}} : ret_ue_s2) : (cfifo_poison & cfifo_mask);
  wire pick_valid = dram_wr | cfifo_pop;

  // WRITE STAGE, CYCLE T+3
  reg wr_valid_s3;
  reg [PV_SLOT_W-1:0] wr_slot_s3;
  reg [PV_MASK_W-1:0] wr_mask_s3;
  reg [PV_LINE_DATA_W-1:0] wr_data_s3;
  reg [PV_MASK_W-1:0] wr_err_s3;
  reg wr_done_s3;
  reg wr_dram_s3;
  reg [PV_MASK_W-1:0] wr_keep_s3;  // delivered mask once the burst is in

  // Completion of the picked slot. The write in the stage ahead and an insertion in this
  // cycle are not in the slot flops yet, so both are folded in here.
  reg [PV_MASK_W-1:0] pick_recv;
  reg [PV_MASK_W-1:0] pick_mask;
  reg [PV_MASK_W-1:0] pick_dram;
  reg [PV_MASK_W-1:0] pick_old_err;

  always @(*) begin
    pick_recv    = slot_recv_q[pick_slot*PV_MASK_W+:PV_MASK_W];
    pick_mask    = slot_mask_q[pick_slot*PV_MASK_W+:PV_MASK_W];
    pick_dram    = slot_dram_q[pick_slot*PV_MASK_W+:PV_MASK_W];
    pick_old_err = slot_err_q[pick_slot*PV_MASK_W+:PV_MASK_W];
    if (wr_valid_s3 && wr_slot_s3 == pick_slot) begin
      pick_recv    = pick_recv | wr_mask_s3;
      pick_old_err = pick_old_err | wr_err_s3;
      if (wr_dram_s3) begin
        pick_mask = wr_keep_s3;
      end
    end
    if (que_rins_valid && que_rins_slot == pick_slot) begin
      pick_mask = que_rins_mask;
      pick_dram = que_rins_dram;
      if (que_rins_new) begin
        pick_recv    = {PV_MASK_W{1'b0}};
        pick_old_err = {PV_MASK_W{1'b0}};
      end
    end
  end

  // Words the slot expected from DRAM and the burst did not carry were predicted
  // words that the scheduler dropped. They leave the delivered mask.
  wire [PV_MASK_W-1:0] pick_keep = dram_wr ? (pick_mask & ~(pick_dram & ~pick_wmask)) : pick_mask;
  wire pick_done = (((pick_recv | pick_wmask) & pick_keep) == pick_keep);
  wire pick_whole = ((pick_wmask & pick_keep) == pick_keep);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s3 <= 1'b0;
      wr_slot_s3  <= {PV_SLOT_W{1'b0}};
      wr_mask_s3  <= {PV_MASK_W{1'b0}};
      wr_data_s3  <= {PV_LINE_DATA_W{1'b0}};
      wr_err_s3   <= {PV_MASK_W{1'b0}};
      wr_done_s3  <= 1'b0;
      wr_dram_s3  <= 1'b0;
      wr_keep_s3  <= {PV_MASK_W{1'b0}};
    end else begin
      wr_valid_s3 <= pick_valid;
      wr_done_s3  <= pick_valid & pick_done;
      wr_dram_s3  <= dram_wr;
      if (pick_valid) begin
        wr_slot_s3 <= pick_slot;
        wr_mask_s3 <= pick_wmask;
        wr_data_s3 <= pick_data;
        wr_err_s3  <= pick_err;
        wr_keep_s3 <= pick_keep;
      end
    end
  end

  // BYPASS, CYCLE T+2
  // Every arriving burst that carries all the words of its slot goes to the ports
  // on its own channel in T+3, whether or not it takes the write port now. Channel 0
  // also carries a copy that fills its slot, which only goes in a cycle without
  // arrivals.
  reg [RET_BURSTS*PV_MASK_W-1:0] byp_keep;
  reg [RET_BURSTS-1:0] byp_whole;
  reg [PV_SLOT_W-1:0] byp_slot;
  reg [PV_MASK_W-1:0] byp_mask;
  reg [PV_MASK_W-1:0] byp_dram;
  reg [PV_MASK_W-1:0] byp_wmask;
  integer burst;

  always @(*) begin
    for (burst = 0; burst < RET_BURSTS; burst = burst + 1) begin
      byp_slot  = arr_dest_s2[burst*PV_DEST_W+:PV_SLOT_W];
      byp_wmask = arr_mask_s2[burst*PV_MASK_W+:PV_MASK_W];
      byp_mask  = slot_mask_q[byp_slot*PV_MASK_W+:PV_MASK_W];
      byp_dram  = slot_dram_q[byp_slot*PV_MASK_W+:PV_MASK_W];
      if (que_rins_valid && que_rins_slot == byp_slot) begin
        byp_mask = que_rins_mask;
        byp_dram = que_rins_dram;
      end
      byp_keep[burst*PV_MASK_W+:PV_MASK_W] = byp_mask & ~(byp_dram & ~byp_wmask);
      byp_whole[burst] = arr_valid_s2[burst] &&
          (arr_kind_s2[burst*PV_KIND_W+:PV_KIND_W] == PV_KIND_RD) &&
          ((byp_wmask & byp_keep[burst*PV_MASK_W+:PV_MASK_W]) ==
           byp_keep[burst*PV_MASK_W+:PV_MASK_W]);
    end
  end

  wire copy_whole = cfifo_pop & pick_whole;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdp_cpl_valid <= {RET_BURSTS{1'b0}};
      rdp_cpl_slot  <= {(RET_BURSTS * PV_SLOT_W) {1'b0}};
      rdp_cpl_err   <= {(RET_BURSTS * PV_MASK_W) {1'b0}};
      rdp_cpl_mask  <= {(RET_BURSTS * PV_MASK_W) {1'b0}};
    end else begin
      rdp_cpl_valid <= byp_whole | {{(RET_BURSTS - 1) {1'b0}}, copy_whole};
      for (burst = 0; burst < RET_BURSTS; burst = burst + 1) begin
        if (byp_whole[burst]) begin
          rdp_cpl_slot[burst*PV_SLOT_W+:PV_SLOT_W] <= arr_dest_s2[burst*PV_DEST_W+:PV_SLOT_W];
          rdp_cpl_err[burst*PV_MASK_W+:PV_MASK_W] <= arr_err_s2[burst] ? {PV_MASK_W{1'b1}} :
              arr_ue[burst*PV_MASK_W+:PV_MASK_W];
          rdp_cpl_mask[burst*PV_MASK_W+:PV_MASK_W] <= byp_keep[burst*PV_MASK_W+:PV_MASK_W];
        end
      end
      if (copy_whole) begin
        rdp_cpl_slot[PV_SLOT_W-1:0] <= pick_slot;
        rdp_cpl_err[PV_MASK_W-1:0]  <= pick_old_err | pick_err;
        rdp_cpl_mask[PV_MASK_W-1:0] <= pick_keep;
      end
    end
  end

  always @(posedge clk) begin
    for (burst = 0; burst < RET_BURSTS; burst = burst + 1) begin
      if (byp_whole[burst]) begin
        rdp_cpl_data[burst*PV_LINE_DATA_W+:PV_LINE_DATA_W] <=
            arr_data[burst*PV_LINE_DATA_W+:PV_LINE_DATA_W];
      end
    end
    if (copy_whole) begin
      rdp_cpl_data[PV_LINE_DATA_W-1:0] <= pick_data;
    end
  end

  // SLOT STATE UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_mask_q <= {(PV_SLOTS * PV_MASK_W) {1'b0}};
      slot_dram_q <= {(PV_SLOTS * PV_MASK_W) {1'b0}};
      slot_recv_q <= {(PV_SLOTS * PV_MASK_W) {1'b0}};
      slot_err_q  <= {(PV_SLOTS * PV_MASK_W) {1'b0}};
      slot_done_q <= {PV_SLOTS{1'b0}};
    end else begin
      for (slot_idx = 0; slot_idx < PV_SLOTS; slot_idx = slot_idx + 1) begin
        if (que_rins_valid && que_rins_slot == slot_idx[PV_SLOT_W-1:0]) begin
          slot_mask_q[slot_idx*PV_MASK_W+:PV_MASK_W] <= que_rins_mask;
          slot_dram_q[slot_idx*PV_MASK_W+:PV_MASK_W] <= que_rins_dram;
        end else if (wr_valid_s3 && wr_dram_s3 && wr_slot_s3 == slot_idx[PV_SLOT_W-1:0]) begin
          slot_mask_q[slot_idx*PV_MASK_W+:PV_MASK_W] <= wr_keep_s3;
        end
        if (que_rins_valid && que_rins_new && que_rins_slot == slot_idx[PV_SLOT_W-1:0]) begin
          slot_recv_q[slot_idx*PV_MASK_W+:PV_MASK_W] <= {PV_MASK_W{1'b0}};
          slot_err_q[slot_idx*PV_MASK_W+:PV_MASK_W]  <= {PV_MASK_W{1'b0}};
          slot_done_q[slot_idx]                      <= 1'b0;
        end else if (wr_valid_s3 && wr_slot_s3 == slot_idx[PV_SLOT_W-1:0]) begin
          slot_recv_q[slot_idx*PV_MASK_W+:PV_MASK_W] <=
              slot_recv_q[slot_idx*PV_MASK_W+:PV_MASK_W] | wr_mask_s3;
          slot_err_q[slot_idx*PV_MASK_W+:PV_MASK_W] <=
              slot_err_q[slot_idx*PV_MASK_W+:PV_MASK_W] | wr_err_s3;
          if (wr_done_s3) begin
            slot_done_q[slot_idx] <= 1'b1;
          end
        end
      end
    end
  end

  assign rdp_slot_done = slot_done_q;

  // COPY WAIT AND SKIP
  reg [WAIT_W-1:0] cfifo_wait_q;
  reg              skip_rd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfifo_wait_q <= {WAIT_W{1'b0}};
      skip_rd_q    <= 1'b0;
    end else begin
      if (!cfifo_valid || cfifo_pop) begin
        cfifo_wait_q <= {WAIT_W{1'b0}};
      end else if (cfifo_wait_q != SKIP_WAIT) begin
        cfifo_wait_q <= cfifo_wait_q + 1'b1;
      end
      skip_rd_q <= cfifo_valid & ~cfifo_pop & (cfifo_wait_q + 1'b1 >= SKIP_WAIT);
    end
  end

  assign rdp_skip_rd = skip_rd_q;

  // LINE READ ARBITRATION
  wire [PV_PORTS-1:0] lrd_grant;
  reg [PV_SLOT_W-1:0] lrd_slot;
  reg [PV_MASK_W-1:0] lrd_mask;
  reg [PV_MASK_W-1:0] lrd_err;
  integer port_idx;

  pv_arb_rr #(
      .N(PV_PORTS)
  ) u_lrd_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .arb_req   (port_lrd_valid),
      .arb_accept(|port_lrd_valid),
      .arb_grant (lrd_grant)
  );

  always @(*) begin
    lrd_slot = {PV_SLOT_W{1'b0}};
    for (port_idx = 0; port_idx < PV_PORTS; port_idx = port_idx + 1) begin
      if (lrd_grant[port_idx]) begin
        lrd_slot = port_lrd_slot[port_idx*PV_SLOT_W+:PV_SLOT_W];
      end
    end
    lrd_mask = slot_mask_q[lrd_slot*PV_MASK_W+:PV_MASK_W];
    lrd_err  = slot_err_q[lrd_slot*PV_MASK_W+:PV_MASK_W];
  end

  reg [ PV_PORTS-1:0] lrd_valid_q;
  reg [PV_MASK_W-1:0] lrd_mask_q;
  reg [PV_MASK_W-1:0] lrd_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrd_valid_q <= {PV_PORTS{1'b0}};
      lrd_mask_q  <= {PV_MASK_W{1'b0}};
      lrd_err_q   <= {PV_MASK_W{1'b0}};
    end else begin
      lrd_valid_q <= lrd_grant;
      if (|lrd_grant) begin
        lrd_mask_q <= lrd_mask;
        lrd_err_q  <= lrd_err;
      end
    end
  end

  // READ BUFFER
  wire [PV_LINE_DATA_W-1:0] buf_rd_data;
  reg  [PV_LINE_DATA_W-1:0] lrd_word_keep;

  generate
    for (lane_idx = 0; lane_idx < PV_WORDS; lane_idx = lane_idx + 1) begin : g_lane
      pv_ram_1r1w #(
          .DEPTH (PV_SLOTS),
          .WIDTH (PV_WORD_W),
          .ADDR_W(PV_SLOT_W)
      ) u_ram (
          .clk        (clk),
          .ram_rd_en  (|lrd_grant),
          .ram_rd_addr(lrd_slot),
          .ram_rd_data(buf_rd_data[lane_idx*PV_WORD_W+:PV_WORD_W]),
          .ram_wr_en  (wr_valid_s3 & wr_mask_s3[lane_idx]),
          .ram_wr_addr(wr_slot_s3),
          .ram_wr_data(wr_data_s3[lane_idx*PV_WORD_W+:PV_WORD_W]),
          .ram_wr_mask({PV_WORD_W{1'b1}})
      );
    end
  endgenerate

  // Words outside the delivered mask were never written, so they read as zero.
  always @(*) begin
    for (word_idx = 0; word_idx < PV_WORDS; word_idx = word_idx + 1) begin
      lrd_word_keep[word_idx*PV_WORD_W+:PV_WORD_W] = {PV_WORD_W{lrd_mask_q[word_idx]}};
    end
  end

  assign rdp_lrd_ready = lrd_grant;
  assign rdp_lrd_valid = lrd_valid_q;
  assign rdp_lrd_data  = buf_rd_data & lrd_word_keep;
  assign rdp_lrd_err   = lrd_err_q;
  assign rdp_lrd_mask  = lrd_mask_q;

  // ERROR EVENTS
  // The lowest failing word of a burst is logged. A burst lost to a PHY error logs nothing
  // here because pv_phy reports the event itself.
  reg                  ce_any;
  reg                  ue_any;
  reg [WORD_SEL_W-1:0] ce_word;
  reg [WORD_SEL_W-1:0] ue_word;
  reg [PV_CHECK_W-1:0] ce_syndrome;
  reg [PV_CHECK_W-1:0] ue_syndrome;
  reg                  ue_poison;

  always @(*) begin
    ce_any      = 1'b0;
    ue_any      = 1'b0;
    ce_word     = {WORD_SEL_W{1'b0}};
    ue_word     = {WORD_SEL_W{1'b0}};
    ce_syndrome = {PV_CHECK_W{1'b0}};
    ue_syndrome = {PV_CHECK_W{1'b0}};
    ue_poison   = 1'b0;
    for (word_idx = PV_WORDS - 1; word_idx >= 0; word_idx = word_idx - 1) begin
      if (ret_ce_s2[word_idx]) begin
        ce_any      = 1'b1;
        ce_word     = word_idx[WORD_SEL_W-1:0];
        ce_syndrome = ret_syndrome_s2[word_idx*PV_CHECK_W+:PV_CHECK_W];
      end
      if (ret_ue_s2[word_idx]) begin
        ue_any      = 1'b1;
        ue_word     = word_idx[WORD_SEL_W-1:0];
        ue_syndrome = ret_syndrome_s2[word_idx*PV_CHECK_W+:PV_CHECK_W];
        ue_poison   = ret_poison_s2[word_idx];
      end
    end
  end

  reg                  ce_valid_q;
  reg  [PV_LINE_W-1:0] ce_line_q;
  reg  [   INFO_W-1:0] ce_info_q;
  reg                  ue_valid_q;
  reg  [PV_LINE_W-1:0] ue_line_q;
  reg  [   INFO_W-1:0] ue_info_q;
  wire                 event_ok = ret_valid_s2 & ~ret_err_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_valid_q <= 1'b0;
      ce_line_q  <= {PV_LINE_W{1'b0}};
      ce_info_q  <= {INFO_W{1'b0}};
      ue_valid_q <= 1'b0;
      ue_line_q  <= {PV_LINE_W{1'b0}};
      ue_info_q  <= {INFO_W{1'b0}};
    end else begin
      ce_valid_q <= event_ok & ce_any;
      ue_valid_q <= event_ok & ue_any;
      if (event_ok && ce_any) begin
        ce_line_q <= ret_line_s2;
        ce_info_q <= {4'd0, 1'b0, ce_word, ce_syndrome};
      end
      if (event_ok && ue_any) begin
        ue_line_q <= ret_line_s2;
        ue_info_q <= {4'd0, ue_poison, ue_word, ue_syndrome};
      end
    end
  end

  assign rdp_ce_valid = ce_valid_q;
  assign rdp_ce_line  = ce_line_q;
  assign rdp_ce_info  = ce_info_q;
  assign rdp_ue_valid = ue_valid_q;
  assign rdp_ue_line  = ue_line_q;
  assign rdp_ue_info  = ue_info_q;

  // SCRUB REQUEST
  // Only a burst for an AXI read asks, and pv_que applies the scrub enable.
  reg                  scrub_valid_q;
  reg  [PV_LINE_W-1:0] scrub_line_q;
  reg  [PV_MASK_W-1:0] scrub_mask_q;
  wire                 scrub_ask = event_ok & ce_any & (ret_kind_s2 == PV_KIND_RD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_valid_q <= 1'b0;
      scrub_line_q  <= {PV_LINE_W{1'b0}};
      scrub_mask_q  <= {PV_MASK_W{1'b0}};
    end else begin
      scrub_valid_q <= scrub_ask;
      if (scrub_ask) begin
        scrub_line_q <= ret_line_s2;
        scrub_mask_q <= ret_ce_s2;
      end
    end
  end

  assign rdp_scrub_valid = scrub_valid_q;
  assign rdp_scrub_line  = scrub_line_q;
  assign rdp_scrub_mask  = scrub_mask_q;

endmodule
