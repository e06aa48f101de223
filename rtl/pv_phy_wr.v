// Write beat placement at the programmed write latency
module pv_phy_wr (
    clk,
    rst_n,
    reg_cfg,
    phy_wcmd_valid,
    phy_wcmd_phase,
    phy_wcmd_mask,
    wdp_wb_valid,
    wdp_wb_beats,
    dfi_wrdata,
    dfi_wrdata_en,
    phy_wr_busy
);

  `include "pv_cfg.vh"
  `include "pv_regs.vh"

  input wire clk;
  input wire rst_n;
  // Each unit reads only its own fields of the configuration bus.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_CFG_W-1:0] reg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire phy_wcmd_valid;  // WR on the DFI this cycle
  input wire [PV_PHASE_W-1:0] phy_wcmd_phase;
  input wire [PV_MASK_W-1:0] phy_wcmd_mask;
  input wire wdp_wb_valid;
  input wire [PV_DFI_BEATS*PV_BEAT_W-1:0] wdp_wb_beats;
  output reg [PV_DFI_BEATS*PV_BEAT_W-1:0] dfi_wrdata;
  output reg [PV_DFI_BEATS-1:0] dfi_wrdata_en;
  output wire phy_wr_busy;

  localparam SLOTS = 64;  // covers WRLAT up to 255 nCK
  localparam SLOT_W = 6;
  localparam LANE_W = PV_BEAT_W;
  localparam LINE_W = PV_DFI_BEATS * PV_BEAT_W;
  localparam COUNT_W = 4;  // beats of one burst, 0 to 8
  localparam RAM_W = 64;
  localparam RAM_LANES = LINE_W / RAM_W;
  localparam CMD_W = SLOT_W + PV_PHASE_W + COUNT_W;

  integer lane;
  genvar ram_idx;

  // LATENCY SPLIT
  // Beat k of a WR on the DFI in cycle C at phase p lands at beat position
  // 8C + 2p + 2 WRLAT + k. WRLAT / 4 gives whole cycles and WRLAT mod 4 a lane pair.
  wire [PV_T_W-1:0] wr_lat = reg_cfg[PV_CFG_WRLAT+:PV_T_W];
  wire [SLOT_W-1:0] wr_lat_cycles = wr_lat[PV_T_W-1:2];
  wire [       1:0] wr_lat_pair = wr_lat[1:0];

  // CYCLE STAMP
  reg  [SLOT_W-1:0] wr_cycle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_cycle_q <= {SLOT_W{1'b0}};
    end else begin
      wr_cycle_q <= wr_cycle_q + 1'b1;
    end
  end

  // BEAT COUNT
  reg [COUNT_W-1:0] wcmd_count;

  always @(*) begin
    wcmd_count = {COUNT_W{1'b0}};
    for (lane = 0; lane < PV_MASK_W; lane = lane + 1) begin
      wcmd_count = wcmd_count + {{(COUNT_W - 1) {1'b0}}, phy_wcmd_mask[lane]};
    end
  end

  // COMMAND FIFO
  // Pairs each WR with its beats, which come from pv_wdp a cycle later.
  wire             cmdq_out_valid;
  wire [CMD_W-1:0] cmdq_out_data;
  // A WR's beats follow it by one cycle, so the FIFO never fills.
  /* verilator lint_off UNUSEDSIGNAL */
  wire             cmdq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      2:0] cmdq_count;

  pv_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(4),
      .PTR_W(2)
  ) u_cmd_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (phy_wcmd_valid),
      .fifo_in_ready (cmdq_in_ready),
      .fifo_in_data  ({wr_cycle_q, phy_wcmd_phase, wcmd_count}),
      .fifo_out_valid(cmdq_out_valid),
      .fifo_out_ready(wdp_wb_valid),
      .fifo_out_data (cmdq_out_data),
      .fifo_count    (cmdq_count)
  );

  wire [    SLOT_W-1:0] fill_slot = cmdq_out_data[CMD_W-1-:SLOT_W];
  wire [PV_PHASE_W-1:0] fill_phase = cmdq_out_data[COUNT_W+:PV_PHASE_W];
  wire [   COUNT_W-1:0] fill_count = cmdq_out_data[COUNT_W-1:0];
  wire                  fill_valid = wdp_wb_valid & cmdq_out_valid;

  // ROTATE TO THE LANDING LANE
  // Landing lanes are always even, so four rotations cover every case.
  wire [           1:0] fill_pair = wr_lat_pair + fill_phase;
  reg  [    LINE_W-1:0] fill_rotated;

  always @(*) begin
    case (fill_pair)
      2'd0: fill_rotated = wdp_wb_beats;
      2'd1: fill_rotated = {wdp_wb_beats[6*LANE_W-1:0], wdp_wb_beats[LINE_W-1:6*LANE_W]};
      2'd2: fill_rotated = {wdp_wb_beats[4*LANE_W-1:0], wdp_wb_beats[LINE_W-1:4*LANE_W]};
      default: fill_rotated = {wdp_wb_beats[2*LANE_W-1:0], wdp_wb_beats[LINE_W-1:2*LANE_W]};
    endcase
  end

  // SLOT FLAGS
  reg  [     SLOTS-1:0] slot_valid_q;
  reg  [PV_PHASE_W-1:0] slot_phase_q                                   [0:SLOTS-1];
  reg  [   COUNT_W-1:0] slot_count_q                                   [0:SLOTS-1];
  wire [    SLOT_W-1:0] drain_slot = wr_cycle_q + 6'd2 - wr_lat_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= {SLOTS{1'b0}};
    end else begin
      slot_valid_q[drain_slot] <= 1'b0;
      if (fill_valid) begin
        slot_valid_q[fill_slot] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fill_valid) begin
      slot_phase_q[fill_slot] <= fill_phase;
      slot_count_q[fill_slot] <= fill_count;
    end
  end

  // BEAT STORE
  wire [LINE_W-1:0] drain_data;

  generate
    for (ram_idx = 0; ram_idx < RAM_LANES; ram_idx = ram_idx + 1) begin : g_ram
      pv_ram_1r1w #(
          .DEPTH (SLOTS),
          .WIDTH (RAM_W),
          .ADDR_W(SLOT_W)
      ) u_ram (
          .clk        (clk),
          .ram_rd_en  (1'b1),
          .ram_rd_addr(drain_slot),
          .ram_rd_data(drain_data[ram_idx*RAM_W+:RAM_W]),
          .ram_wr_en  (fill_valid),
          .ram_wr_addr(fill_slot),
          .ram_wr_data(fill_rotated[ram_idx*RAM_W+:RAM_W]),
          .ram_wr_mask({RAM_W{1'b1}})
      );
    end
  endgenerate

  // DRAIN WINDOW
  // The drain stage holds the slot read last cycle, the window the two read before it.
  reg                  drain_valid_q;
  reg [PV_PHASE_W-1:0] drain_phase_q;
  reg [   COUNT_W-1:0] drain_count_q;
  reg [           2:1] win_valid_q;
  reg [PV_PHASE_W-1:0] win_phase_q   [1:2];
  reg [   COUNT_W-1:0] win_count_q   [1:2];
  reg [    LINE_W-1:0] win_data_q    [1:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid_q <= 1'b0;
      win_valid_q   <= 2'b00;
    end else begin
      drain_valid_q <= slot_valid_q[drain_slot];
      win_valid_q   <= {win_valid_q[1], drain_valid_q};
    end
  end

  always @(posedge clk) begin
    drain_phase_q  <= slot_phase_q[drain_slot];
    drain_count_q  <= slot_count_q[drain_slot];
    win_phase_q[1] <= drain_phase_q;
    win_count_q[1] <= drain_count_q;
    win_data_q[1]  <= drain_data;
    win_phase_q[2] <= win_phase_q[1];
    win_count_q[2] <= win_count_q[1];
    win_data_q[2]  <= win_data_q[1];
  end

  // LANE ENABLES
  function automatic wraps;
    input [1:0] lat_pair;
    input [PV_PHASE_W-1:0] phase;
    begin
      wraps = ({1'b0, lat_pair} + {1'b0, phase}) >= 3'd4;
    end
  endfunction

  // Lanes of the first cycle of a burst, or of the second when high is set
  function automatic [PV_DFI_BEATS-1:0] lane_part;
    input [1:0] lat_pair;
    input [PV_PHASE_W-1:0] phase;
    input [COUNT_W-1:0] count;
    input high;
    reg [2:0] first;
    reg [PV_DFI_BEATS-1:0] beats;
    reg [2*PV_DFI_BEATS-1:0] lanes;
    begin
      first = {lat_pair + phase, 1'b0};
      beats = ~({PV_DFI_BEATS{1'b1}} << count);
      lanes = {{PV_DFI_BEATS{1'b0}}, beats} << first;
      lane_part = high ? lanes[2*PV_DFI_BEATS-1:PV_DFI_BEATS] : lanes[PV_DFI_BEATS-1:0];
    end
  endfunction

  // A burst without wrap starts in the cycle after its slot is read, one with wrap a cycle later.
  wire drain_wraps = wraps(wr_lat_pair, drain_phase_q);
  wire win1_wraps = wraps(wr_lat_pair, win_phase_q[1]);
  wire win2_wraps = wraps(wr_lat_pair, win_phase_q[2]);
  wire [PV_DFI_BEATS-1:0] use_drain = (drain_valid_q && !drain_wraps) ? lane_part(
      wr_lat_pair, drain_phase_q, drain_count_q, 1'b0
  ) : {PV_DFI_BEATS{1'b0}};
  wire [PV_DFI_BEATS-1:0] use_win1 = !win_valid_q[1] ? {PV_DFI_BEATS{1'b0}} : lane_part(
      wr_lat_pair, win_phase_q[1], win_count_q[1], !win1_wraps
  );
  wire [PV_DFI_BEATS-1:0] use_win2 = (win_valid_q[2] && win2_wraps) ? lane_part(
      wr_lat_pair, win_phase_q[2], win_count_q[2], 1'b1
  ) : {PV_DFI_BEATS{1'b0}};

  // OUTPUT LANES
  reg [LINE_W-1:0] wrdata_next;

  always @(*) begin
    for (lane = 0; lane < PV_DFI_BEATS; lane = lane + 1) begin
      wrdata_next[lane*LANE_W+:LANE_W] =
          ({LANE_W{use_drain[lane]}} & drain_data[lane*LANE_W+:LANE_W]) |
          ({LANE_W{use_win1[lane]}} & win_data_q[1][lane*LANE_W+:LANE_W]) |
          ({LANE_W{use_win2[lane]}} & win_data_q[2][lane*LANE_W+:LANE_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfi_wrdata    <= {LINE_W{1'b0}};
      dfi_wrdata_en <= {PV_DFI_BEATS{1'b0}};
    end else begin
      dfi_wrdata    <= wrdata_next;
      dfi_wrdata_en <= use_drain | use_win1 | use_win2;
    end
  end

  assign phy_wr_busy = (cmdq_count != 3'd0) || (slot_valid_q != {SLOTS{1'b0}}) ||
      drain_valid_q || (win_valid_q != 2'b00);

endmodule
