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
    phy_rd_beats,
    phy_rd_err,
    phy_err_event,
    phy_rd_pause,
    phy_rd_beat_cnt,
    phy_rd_busy
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"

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
  output reg phy_rd_valid;
  output reg [PV_KIND_W-1:0] phy_rd_kind;
  output reg [PV_DEST_W-1:0] phy_rd_dest;
  output reg [PV_MASK_W-1:0] phy_rd_mask;
  output reg [PV_LINE_W-1:0] phy_rd_line;
  output reg [PV_DFI_BEATS*PV_BEAT_W-1:0] phy_rd_beats;
  output reg phy_rd_err;
  output reg phy_err_event;
  output reg phy_rd_pause;
  output reg [3:0] phy_rd_beat_cnt;
  output wire phy_rd_busy;

  localparam SPAN = 64;  // future cycles of read enables, covers RDLAT up to 255 nCK
  localparam INFLIGHT = 64;  // read bursts between command and delivery
  localparam INFLIGHT_W = 6;
  localparam STAMP_W = 8;
  localparam COUNT_W = 4;
  localparam LANE_W = PV_BEAT_W;
  localparam LINE_W = PV_DFI_BEATS * PV_BEAT_W;
  localparam HISTORY = 3;  // captured cycles kept behind the current one
  localparam WIN_LANES = (HISTORY + 2) * PV_DFI_BEATS;
  localparam DESC_W = PV_KIND_W + PV_DEST_W + PV_MASK_W + PV_LINE_W + 2 + COUNT_W + 2 + STAMP_W;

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
  wire                desc_out_valid;
  wire [  DESC_W-1:0] desc_out_data;
  // Deep enough for every read in flight up to an RDLAT of 236 nCK.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                desc_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [INFLIGHT_W:0] desc_count;
  wire                desc_pop;

  pv_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(INFLIGHT),
      .PTR_W(INFLIGHT_W)
  ) u_desc_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .fifo_in_valid(phy_rcmd_valid),
      .fifo_in_ready(desc_in_ready),
      .fifo_in_data({
        phy_rcmd_kind,
        phy_rcmd_dest,
        phy_rcmd_mask,
        phy_rcmd_line,
        rcmd_lane[2:1],
        rcmd_count,
        rcmd_first,
        rcmd_last
      }),
      .fifo_out_valid(desc_out_valid),
      .fifo_out_ready(desc_pop),
      .fifo_out_data(desc_out_data),
      .fifo_count(desc_count)
  );

  wire [PV_KIND_W-1:0] head_kind;
  wire [PV_DEST_W-1:0] head_dest;
  wire [PV_MASK_W-1:0] head_mask;
  wire [PV_LINE_W-1:0] head_line;
  wire [          1:0] head_pair;  // first lane of the burst, in lane pairs
  wire [  COUNT_W-1:0] head_count;
  wire [          1:0] head_first;  // low bits of the cycle of the first beat
  wire [  STAMP_W-1:0] head_last;

  assign {head_kind, head_dest, head_mask, head_line, head_pair, head_count, head_first, head_last} =
      desc_out_data;

  // BEAT CHECK
  // The PHY must return exactly the lanes that were enabled. Further errors are
  // not reported while the return path is being flushed.
  wire beat_error = (dfi_rddata_valid != dfi_rddata_en);
  wire flushing = phy_rd_pause | beat_error;
  wire [STAMP_W-1:0] head_wait = head_last - rd_cycle_q;
  wire head_due = desc_out_valid && (head_wait[STAMP_W-1] || (head_wait == {STAMP_W{1'b0}}));

  assign desc_pop = desc_out_valid && (flushing || head_due);

  // CAPTURE HISTORY
  reg [LINE_W-1:0] history_q[1:HISTORY];

  always @(posedge clk) begin
    history_q[1] <= dfi_rddata;
    for (stage = 2; stage <= HISTORY; stage = stage + 1) begin
      history_q[stage] <= history_q[stage-1];
    end
  end

  // REALIGN
  // A burst is delivered at most two cycles after its last beat, so its first
  // beat lies in the current cycle or one of the three before it.
  wire [WIN_LANES*LANE_W-1:0] window = {
    {LINE_W{1'b0}}, dfi_rddata, history_q[1], history_q[2], history_q[3]
  };
  wire [1:0] head_age = head_first - rd_cycle_q[1:0] + HISTORY[1:0];
  wire [3:0] head_pick = {head_age, head_pair};
  wire [LINE_W-1:0] head_beats = window[head_pick*2*LANE_W+:LINE_W];
  reg [LINE_W-1:0] head_beats_used;

  always @(*) begin
    for (lane = 0; lane < PV_DFI_BEATS; lane = lane + 1) begin
      head_beats_used[lane*LANE_W+:LANE_W] =
          (lane < head_count) ? head_beats[lane*LANE_W+:LANE_W] : {LANE_W{1'b0}};
    end
  end

  // DELIVERY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_rd_valid <= 1'b0;
      phy_rd_err   <= 1'b0;
      phy_rd_kind  <= {PV_KIND_W{1'b0}};
      phy_rd_dest  <= {PV_DEST_W{1'b0}};
      phy_rd_mask  <= {PV_MASK_W{1'b0}};
      phy_rd_line  <= {PV_LINE_W{1'b0}};
    end else begin
      phy_rd_valid <= desc_pop;
      if (desc_pop) begin
        phy_rd_err  <= flushing;
        phy_rd_kind <= head_kind;
        phy_rd_dest <= head_dest;
        phy_rd_mask <= head_mask;
        phy_rd_line <= head_line;
      end
    end
  end

  always @(posedge clk) begin
    if (desc_pop) begin
      phy_rd_beats <= head_beats_used;
    end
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
      phy_err_event <= beat_error && !phy_rd_pause;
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

  assign phy_rd_busy = !rd_empty || phy_rd_valid;

endmodule
