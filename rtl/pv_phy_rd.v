// Read enables, beat capture and burst realignment
module pv_phy_rd (
    clk,
    rst_n,
    reg_cfg,
    phy_rcmd_valid,
    phy_rcmd_phase,
    phy_rcmd_kind,
    phy_rcmd_dest,
    phy_rcmd_mask,
    phy_rcmd_line,
    dfi_rddata,
    dfi_rddata_valid,
    dfi_rddata_en,
    phy_rd_valid,
    phy_rd_kind,
    phy_rd_dest,
    phy_rd_mask,
    phy_rd_line,
    phy_rd_start,
    phy_rd_err,
    phy_rd_lanes,
    phy_err_event,
    phy_rd_pause,
    phy_rd_beat_cnt,
    phy_rd_busy
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"

  localparam RET_BURSTS = 2;  // bursts handed over in one cycle
  localparam RET_POS_W = 4;  // beat position in the previous and the current DFI cycle
  localparam SPAN = 64;  // future cycles of read enables, covers RDLAT up to 255 nCK
  localparam INFLIGHT = 64;  // read bursts between command and delivery
  localparam INFLIGHT_W = 6;
  localparam BANK_DEPTH = INFLIGHT / RET_BURSTS;
  localparam BANK_PTR_W = 5;
  localparam BANK_SEL_W = 1;
  localparam STAMP_W = 8;
  localparam COUNT_W = 4;
  localparam LANE_SEL_W = 3;
  localparam DESC_W = PV_KIND_W + PV_DEST_W + PV_MASK_W + PV_LINE_W + LANE_SEL_W + 2 + STAMP_W;

  input wire clk;
  input wire rst_n;
  // Each unit reads only its own fields of the configuration bus.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_CFG_W-1:0] reg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire phy_rcmd_valid;  // RD or RMW on the DFI this cycle
  input wire [PV_PHASE_W-1:0] phy_rcmd_phase;
  input wire [PV_KIND_W-1:0] phy_rcmd_kind;
  input wire [PV_DEST_W-1:0] phy_rcmd_dest;
  input wire [PV_MASK_W-1:0] phy_rcmd_mask;
  input wire [PV_LINE_W-1:0] phy_rcmd_line;
  input wire [PV_DFI_BEATS*PV_BEAT_W-1:0] dfi_rddata;
  input wire [PV_DFI_BEATS-1:0] dfi_rddata_valid;
  output reg [PV_DFI_BEATS-1:0] dfi_rddata_en;
  output reg [RET_BURSTS-1:0] phy_rd_valid;
  output reg [RET_BURSTS*PV_KIND_W-1:0] phy_rd_kind;
  output reg [RET_BURSTS*PV_DEST_W-1:0] phy_rd_dest;
  output reg [RET_BURSTS*PV_MASK_W-1:0] phy_rd_mask;
  output reg [RET_BURSTS*PV_LINE_W-1:0] phy_rd_line;
  output reg [RET_BURSTS*RET_POS_W-1:0] phy_rd_start;
  output reg [RET_BURSTS-1:0] phy_rd_err;
  output reg [PV_DFI_BEATS*PV_BEAT_W-1:0] phy_rd_lanes;
  output reg phy_err_event;
  output reg phy_rd_pause;
  output reg [3:0] phy_rd_beat_cnt;
  output wire phy_rd_busy;

  integer               lane;
  integer               stage;

  // LATENCY SPLIT
  wire    [ PV_T_W-1:0] rd_lat = reg_cfg[PV_CFG_RDLAT+:PV_T_W];
  wire    [        5:0] rd_lat_cycles = rd_lat[PV_T_W-1:2];
  wire    [        2:0] rd_lat_lane = {rd_lat[1:0], 1'b0};

  // CYCLE STAMP
  reg     [STAMP_W-1:0] rd_cycle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_cycle_q <= {STAMP_W{1'b0}};
    end else begin
      rd_cycle_q <= rd_cycle_q + 1'b1;
    end
  end

  // NEW BURST PLACEMENT
  reg [COUNT_W-1:0] rcmd_count;

  always @(*) begin
    rcmd_count = {COUNT_W{1'b0}};
    for (lane = 0; lane < PV_MASK_W; lane = lane + 1) begin
      rcmd_count = rcmd_count + {{(COUNT_W - 1) {1'b0}}, phy_rcmd_mask[lane]};
    end
  end

  wire [3:0] rcmd_lane_sum = {1'b0, rd_lat_lane} + {1'b0, phy_rcmd_phase, 1'b0};
  wire [2:0] rcmd_lane = rcmd_lane_sum[2:0];
  wire rcmd_wrap = rcmd_lane_sum[3];
  // Only the cycle carry of the last beat position is needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4:0] rcmd_end_sum = {1'b0, rcmd_lane_sum} + {1'b0, rcmd_count} - 5'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] rcmd_first = rd_cycle_q[1:0] + rd_lat_cycles[1:0] + {1'b0, rcmd_wrap};
  wire [STAMP_W-1:0] rcmd_last = rd_cycle_q + {2'b00, rd_lat_cycles} + {6'd0, rcmd_end_sum[4:3]};
  wire [PV_DFI_BEATS-1:0] rcmd_beats = ~({PV_DFI_BEATS{1'b1}} << rcmd_count);
  wire [2*PV_DFI_BEATS-1:0] rcmd_lanes = {{PV_DFI_BEATS{1'b0}}, rcmd_beats} << rcmd_lane;
  wire [PV_DFI_BEATS-1:0] rcmd_en_low = rcmd_lanes[PV_DFI_BEATS-1:0];
  wire [PV_DFI_BEATS-1:0] rcmd_en_high = rcmd_lanes[2*PV_DFI_BEATS-1:PV_DFI_BEATS];

  // ENABLE TIMELINE
  // Entry i holds the enables of the DFI cycle i + 1 cycles ahead. A burst placed
  // now starts RDLAT / 4 cycles ahead, one more on wrap, and the shift moves it two
  // entries down by the time it is stored.
  wire [6:0] rcmd_stage = {1'b0, rd_lat_cycles} + {6'd0, rcmd_wrap};
  reg [PV_DFI_BEATS-1:0] ren_q[0:SPAN-1];
  reg [PV_DFI_BEATS-1:0] ren_next[0:SPAN-1];
  reg ren_any;

  always @(*) begin
    ren_any = 1'b0;
    for (stage = 0; stage < SPAN; stage = stage + 1) begin
      if (stage + 1 < SPAN) begin
        ren_next[stage] = ren_q[stage+1];
      end else begin
        ren_next[stage] = {PV_DFI_BEATS{1'b0}};
      end
      if (phy_rcmd_valid && ({25'd0, rcmd_stage} == stage + 2)) begin
        ren_next[stage] = ren_next[stage] | rcmd_en_low;
      end
      if (phy_rcmd_valid && ({25'd0, rcmd_stage} == stage + 1)) begin
        ren_next[stage] = ren_next[stage] | rcmd_en_high;
      end
      ren_any = ren_any | (ren_q[stage] != {PV_DFI_BEATS{1'b0}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < SPAN; stage = stage + 1) begin
        ren_q[stage] <= {PV_DFI_BEATS{1'b0}};
      end
      dfi_rddata_en <= {PV_DFI_BEATS{1'b0}};
    end else begin
      for (stage = 0; stage < SPAN; stage = stage + 1) begin
        ren_q[stage] <= ren_next[stage];
      end
      dfi_rddata_en <= ren_q[0];
    end
  end

  // BURSTS IN FLIGHT
  // Descriptors go round-robin into two banks, so the two oldest bursts sit at
  // the bank heads and both can be delivered in one cycle.
  reg [BANK_SEL_W-1:0] desc_wr_bank_q;
  reg [BANK_SEL_W-1:0] desc_rd_bank_q;
  wire [RET_BURSTS-1:0] bank_valid;
  wire [RET_BURSTS*DESC_W-1:0] bank_head;
  wire [RET_BURSTS*(BANK_PTR_W+1)-1:0] bank_count;
  wire [RET_BURSTS-1:0] bank_pop;
  reg [INFLIGHT_W:0] desc_count;
  genvar bank_idx;

  wire [DESC_W-1:0] rcmd_desc = {
    phy_rcmd_kind, phy_rcmd_dest, phy_rcmd_mask, phy_rcmd_line, rcmd_lane, rcmd_first, rcmd_last
  };

  // Each bank holds half of the bursts in flight, and the round-robin
  // fill keeps them within one entry of each other.
  /* verilator lint_off PINCONNECTEMPTY */
  generate
    for (bank_idx = 0; bank_idx < RET_BURSTS; bank_idx = bank_idx + 1) begin : g_bank
      localparam [BANK_SEL_W-1:0] BANK_ID = bank_idx;

      pv_fifo #(
          .WIDTH(DESC_W),
          .DEPTH(BANK_DEPTH),
          .PTR_W(BANK_PTR_W)
      ) u_desc_fifo (
          .clk           (clk),
          .rst_n         (rst_n),
          .fifo_in_valid (phy_rcmd_valid && (desc_wr_bank_q == BANK_ID)),
          .fifo_in_ready (),
          .fifo_in_data  (rcmd_desc),
          .fifo_out_valid(bank_valid[bank_idx]),
          .fifo_out_ready(bank_pop[bank_idx]),
          .fifo_out_data (bank_head[bank_idx*DESC_W+:DESC_W]),
          .fifo_count    (bank_count[bank_idx*(BANK_PTR_W+1)+:BANK_PTR_W+1])
      );
    end
  endgenerate
  /* verilator lint_on PINCONNECTEMPTY */

  always @(*) begin : b_desc_count
    integer idx;

    desc_count = {(INFLIGHT_W + 1) {1'b0}};
    for (idx = 0; idx < RET_BURSTS; idx = idx + 1) begin
      desc_count = desc_count + {{(INFLIGHT_W - BANK_PTR_W) {1'b0}},
                                 bank_count[idx*(BANK_PTR_W+1)+:BANK_PTR_W+1]};
    end
  end

  // OLDEST BURSTS
  // Head h is the h-th oldest burst in flight, taken from bank desc_rd_bank_q + h.
  reg [RET_BURSTS-1:0] head_valid;
  reg [RET_BURSTS*DESC_W-1:0] head_desc;
  reg [BANK_SEL_W-1:0] head_bank;
  integer head;

  always @(*) begin
    for (head = 0; head < RET_BURSTS; head = head + 1) begin
      head_bank = desc_rd_bank_q + head[BANK_SEL_W-1:0];
      head_valid[head] = bank_valid[head_bank];
      head_desc[head*DESC_W+:DESC_W] = bank_head[head_bank*DESC_W+:DESC_W];
    end
  end

  // BEAT CHECK
  // The PHY must return exactly the lanes that were enabled.
  wire beat_error = (dfi_rddata_valid != dfi_rddata_en);
  wire flushing = phy_rd_pause | beat_error;

  // DELIVERY PICK
  // Bursts end in command order, so the due heads form a prefix. A burst is
  // delivered in the cycle after its last beat. Three bursts can end in one cycle
  // only when tRTRS is below 2 or tCCD_S or tCCD_L below 3, and then the third waits one cycle
  // at the head and is assembled from the previous cycle's lanes. A flush takes one
  // head a cycle.
  reg [RET_BURSTS-1:0] head_pop;
  reg [RET_BURSTS-1:0] head_now;  // first beat in the current cycle
  reg [RET_BURSTS*LANE_SEL_W-1:0] head_lane;
  reg [STAMP_W-1:0] head_wait;
  reg [1:0] head_first;
  reg [BANK_SEL_W:0] pop_count;
  reg pop_chain;

  always @(*) begin
    pop_chain = 1'b1;
    pop_count = {(BANK_SEL_W + 1) {1'b0}};
    for (head = 0; head < RET_BURSTS; head = head + 1) begin
      head_wait = head_desc[head*DESC_W+:STAMP_W] - rd_cycle_q;
      head_first = head_desc[head*DESC_W+STAMP_W+:2];
      head_lane[head*LANE_SEL_W+:LANE_SEL_W] = head_desc[head*DESC_W+STAMP_W+2+:LANE_SEL_W];
      head_now[head] = (head_first == rd_cycle_q[1:0]);
      pop_chain = pop_chain && head_valid[head] && (flushing ? (head == 0) :
          (head_wait[STAMP_W-1] || (head_wait == {STAMP_W{1'b0}})));
      head_pop[head] = pop_chain;
      pop_count = pop_count + {{BANK_SEL_W{1'b0}}, pop_chain};
    end
  end

  // Bank b holds head (b - desc_rd_bank_q).
  generate
    for (bank_idx = 0; bank_idx < RET_BURSTS; bank_idx = bank_idx + 1) begin : g_pop
      localparam [BANK_SEL_W-1:0] BANK_ID = bank_idx;
      wire [BANK_SEL_W-1:0] bank_head_idx = BANK_ID - desc_rd_bank_q;

      assign bank_pop[bank_idx] = head_pop[bank_head_idx];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wr_bank_q <= {BANK_SEL_W{1'b0}};
      desc_rd_bank_q <= {BANK_SEL_W{1'b0}};
    end else begin
      if (phy_rcmd_valid) begin
        desc_wr_bank_q <= desc_wr_bank_q + 1'b1;
      end
      desc_rd_bank_q <= desc_rd_bank_q + pop_count[BANK_SEL_W-1:0];
    end
  end

  // DELIVERY
  // The beats stay in their lanes. pv_rdp decodes each captured cycle once and
  // assembles every burst from the previous and the current cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_rd_valid <= {RET_BURSTS{1'b0}};
      phy_rd_err   <= {RET_BURSTS{1'b0}};
      phy_rd_kind  <= {(RET_BURSTS * PV_KIND_W) {1'b0}};
      phy_rd_dest  <= {(RET_BURSTS * PV_DEST_W) {1'b0}};
      phy_rd_mask  <= {(RET_BURSTS * PV_MASK_W) {1'b0}};
      phy_rd_line  <= {(RET_BURSTS * PV_LINE_W) {1'b0}};
      phy_rd_start <= {(RET_BURSTS * RET_POS_W) {1'b0}};
    end else begin
      phy_rd_valid <= head_pop;
      for (head = 0; head < RET_BURSTS; head = head + 1) begin
        if (head_pop[head]) begin
          phy_rd_err[head] <= flushing;
          {phy_rd_kind[head*PV_KIND_W+:PV_KIND_W], phy_rd_dest[head*PV_DEST_W+:PV_DEST_W],
           phy_rd_mask[head*PV_MASK_W+:PV_MASK_W], phy_rd_line[head*PV_LINE_W+:PV_LINE_W]} <=
              head_desc[head*DESC_W+STAMP_W+2+LANE_SEL_W+:DESC_W-STAMP_W-2-LANE_SEL_W];
          phy_rd_start[head*RET_POS_W+:RET_POS_W] <= {
            head_now[head], head_lane[head*LANE_SEL_W+:LANE_SEL_W]
          };
        end
      end
    end
  end

  always @(posedge clk) begin
    phy_rd_lanes <= dfi_rddata;
  end

  // ERROR AND PAUSE
  // The pause holds until no read is left anywhere between the command register
  // and the delivery register.
  wire rd_empty = !phy_rcmd_valid && (desc_count == {(INFLIGHT_W + 1) {1'b0}}) && !ren_any &&
      (dfi_rddata_en == {PV_DFI_BEATS{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_err_event <= 1'b0;
      phy_rd_pause  <= 1'b0;
    end else begin
      phy_err_event <= beat_error;
      phy_rd_pause  <= flushing && !(phy_rd_pause && rd_empty);
    end
  end

  // BEAT COUNT
  reg [3:0] rd_beats_seen;

  always @(*) begin
    rd_beats_seen = 4'd0;
    for (lane = 0; lane < PV_DFI_BEATS; lane = lane + 1) begin
      rd_beats_seen = rd_beats_seen + {3'd0, dfi_rddata_valid[lane]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_rd_beat_cnt <= 4'd0;
    end else begin
      phy_rd_beat_cnt <= rd_beats_seen;
    end
  end

  assign phy_rd_busy = !rd_empty || (phy_rd_valid != {RET_BURSTS{1'b0}});

endmodule
