// Data bus occupancy, column spacing and DFI beat checks of the burst path
module pv_bst_chk (
    clk,
    rst_n,
    reg_cfg,
    sch_cmd_valid,
    sch_cmd_rank,
    sch_cmd_addr,
    bst_col_now,
    bst_rank_quiet
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"
  `include "pv_timer.vh"
  `include "pv_sch_cand.vh"
  `include "pv_chk_dfi.svh"

  localparam BURSTS = 32;  // bursts kept for the overlap check
  localparam CLASS_W = 1 + PV_RANK_W + PV_BG_W;

  input logic clk;
  input logic rst_n;
  input logic [PV_CFG_W-1:0] reg_cfg;
  input logic [PV_PHASES-1:0] sch_cmd_valid;
  input logic [PV_PHASES*PV_RANK_W-1:0] sch_cmd_rank;
  input logic [PV_PHASES*PV_DFI_ADDR_W-1:0] sch_cmd_addr;
  input logic [PV_COL_CLASSES*PV_CODE_W-1:0] bst_col_now;
  input logic [PV_RANKS-1:0] bst_rank_quiet;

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

  int t_ccd_s, t_ccd_l, t_wtr_s, t_wtr_l, t_rtw, t_rtrs, t_cl, t_cwl;

  assign t_ccd_s = int'(reg_cfg[PV_CFG_TCCD_S+:PV_T_W]);
  assign t_ccd_l = int'(reg_cfg[PV_CFG_TCCD_L+:PV_T_W]);
  assign t_wtr_s = int'(reg_cfg[PV_CFG_TWTR_S+:PV_T_W]);
  assign t_wtr_l = int'(reg_cfg[PV_CFG_TWTR_L+:PV_T_W]);
  assign t_rtw   = int'(reg_cfg[PV_CFG_TRTW+:PV_T_W]);
  assign t_rtrs  = int'(reg_cfg[PV_CFG_TRTRS+:PV_T_W]);
  assign t_cl    = int'(reg_cfg[PV_CFG_CL+:PV_T_W]);
  assign t_cwl   = int'(reg_cfg[PV_CFG_CWL+:PV_T_W]);

  // COLUMN COMMAND OF THE BUNDLE
  // Only valid RD and WR phases count, whatever the other phases carry.
  int col_count;
  int col_phase;
  logic col_write;
  logic [PV_RANK_W-1:0] col_rank;
  logic [PV_BG_W-1:0] col_bg;
  logic [PV_MASK_W-1:0] col_mask;
  int now;
  int burst_start;
  int burst_stop;
  int cycle_q;

  always_comb begin
    col_count = 0;
    col_phase = 0;
    col_write = 1'b0;
    col_rank  = '0;
    col_bg    = '0;
    col_mask  = '0;
    for (int ph = 0; ph < PV_PHASES; ph++) begin
      pv_chk_cmd_t cmd;
      cmd = pv_chk_decode(sch_cmd_valid[ph], sch_cmd_rank[ph*PV_RANK_W+:PV_RANK_W],
                          sch_cmd_addr[ph*PV_DFI_ADDR_W+:PV_DFI_ADDR_W]);
      if (cmd.is_col) begin
        col_count++;
        col_phase = ph;
        col_write = cmd.is_wr;
        col_rank  = cmd.rank;
        col_bg    = cmd.bg;
        col_mask  = cmd.cmask;
      end
    end
    now = PV_PHASES * cycle_q + col_phase;
    burst_start = now + (col_write ? t_cwl : t_cl);
    burst_stop = burst_start + ($countones(col_mask) + 1) / 2;
  end

  // BUS MODEL
  // Each burst holds the bus from T + CL or T + CWL for ceil(n/2) clocks. Gaps straddling an
  // update are checked with the smaller of the old and new values.
  int burst_start_q[BURSTS];
  int burst_stop_q[BURSTS];
  logic [PV_RANK_W-1:0] burst_rank_q[BURSTS];
  logic burst_write_q[BURSTS];
  int burst_rtw_q[BURSTS];
  int burst_rtrs_q[BURSTS];
  logic [BURSTS-1:0] burst_valid_q;
  int rank_end_q[PV_RANKS];
  int class_at_q[PV_COL_CLASSES];

  logic bus_overlap;
  logic rtw_short;
  logic rtrs_short;

  function automatic int smaller(int left, int right);
    return (left < right) ? left : right;
  endfunction

  always_comb begin
    bus_overlap = 1'b0;
    rtw_short   = 1'b0;
    rtrs_short  = 1'b0;
    for (int slot = 0; slot < BURSTS; slot++) begin
      int rtw;
      int rtrs;
      rtw  = smaller(burst_rtw_q[slot], t_rtw);
      rtrs = smaller(burst_rtrs_q[slot], t_rtrs);
      if (burst_valid_q[slot]) begin
        if ((burst_start < burst_stop_q[slot]) && (burst_start_q[slot] < burst_stop)) begin
          bus_overlap = 1'b1;
        end else if (burst_start_q[slot] < burst_start) begin
          // Earlier burst on the bus, then this one
          if (!burst_write_q[slot] && col_write && (burst_start - burst_stop_q[slot] < rtw)) begin
            rtw_short = 1'b1;
          end
          if ((burst_rank_q[slot] != col_rank) && (burst_start - burst_stop_q[slot] < rtrs)) begin
            rtrs_short = 1'b1;
          end
        end else begin
          // This burst lands ahead of an earlier command's burst
          if (!col_write && burst_write_q[slot] && (burst_start_q[slot] - burst_stop < rtw)) begin
            rtw_short = 1'b1;
          end
          if ((burst_rank_q[slot] != col_rank) && (burst_start_q[slot] - burst_stop < rtrs)) begin
            rtrs_short = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
      burst_valid_q <= '0;
      for (int slot = 0; slot < BURSTS; slot++) begin
        burst_start_q[slot] <= 0;
        burst_stop_q[slot] <= 0;
        burst_rank_q[slot] <= '0;
        burst_write_q[slot] <= 1'b0;
        burst_rtw_q[slot] <= 0;
        burst_rtrs_q[slot] <= 0;
      end
      for (int rank = 0; rank < PV_RANKS; rank++) begin
        rank_end_q[rank] <= 0;
      end
      for (int cls = 0; cls < PV_COL_CLASSES; cls++) begin
        class_at_q[cls] <= 0;
      end
    end else begin
      cycle_q <= cycle_q + 1;
      if (col_count != 0) begin
        for (int slot = 1; slot < BURSTS; slot++) begin
          burst_start_q[slot] <= burst_start_q[slot-1];
          burst_stop_q[slot] <= burst_stop_q[slot-1];
          burst_rank_q[slot] <= burst_rank_q[slot-1];
          burst_write_q[slot] <= burst_write_q[slot-1];
          burst_rtw_q[slot] <= burst_rtw_q[slot-1];
          burst_rtrs_q[slot] <= burst_rtrs_q[slot-1];
        end
        burst_valid_q <= {burst_valid_q[BURSTS-2:0], 1'b1};
        burst_start_q[0] <= burst_start;
        burst_stop_q[0] <= burst_stop;
        burst_rank_q[0] <= col_rank;
        burst_write_q[0] <= col_write;
        burst_rtw_q[0] <= t_rtw;
        burst_rtrs_q[0] <= t_rtrs;
        if (rank_end_q[col_rank] < burst_stop) begin
          rank_end_q[col_rank] <= burst_stop;
        end

        // tCCD within a kind and tWTR from a write to reads, per rank and bank group
        for (int cls = 0; cls < PV_COL_CLASSES; cls++) begin
          logic [CLASS_W-1:0] id;
          int limit;
          id = cls[CLASS_W-1:0];
          limit = class_at_q[cls];
          if (id[PV_BG_W+:PV_RANK_W] == col_rank) begin
            if (id[CLASS_W-1] == col_write) begin
              limit = now + ((id[0+:PV_BG_W] == col_bg) ? t_ccd_l : t_ccd_s);
            end
            if (col_write && !id[CLASS_W-1]) begin
              limit = burst_stop - burst_start + now + t_cwl +
                  ((id[0+:PV_BG_W] == col_bg) ? t_wtr_l : t_wtr_s);
            end
          end
          if (limit > class_at_q[cls]) begin
            class_at_q[cls] <= limit;
          end
        end
      end
    end
  end

  // BURSTS AND SPACING
  function automatic logic code_allows(logic [PV_CODE_W-1:0] code, int phase);
    return code[PV_CODE_OK] && (phase >= int'(code[PV_PHASE_W-1:0]));
  endfunction

  a_one_col :
  assert property (col_count <= 1);
  a_bus_overlap :
  assert property (col_count != 0 |-> !bus_overlap);
  a_bus_rtw :
  assert property (col_count != 0 |-> !rtw_short);
  a_bus_rtrs :
  assert property (col_count != 0 |-> !rtrs_short);
  a_col_time :
  assert property (col_count != 0 |-> now >= class_at_q[{col_write, col_rank, col_bg}]);
  a_col_now :
  assert property (col_count != 0 |->
      code_allows(bst_col_now[{col_write, col_rank, col_bg}*PV_CODE_W+:PV_CODE_W], col_phase));

  genvar gr;
  generate
    for (gr = 0; gr < PV_RANKS; gr = gr + 1) begin : g_rank
      a_rank_quiet :
      assert property (bst_rank_quiet[gr] |-> rank_end_q[gr] <= PV_PHASES * cycle_q);
    end
  endgenerate

endmodule

// DFI data enables against the issued column commands. Beat k of a burst issued at device
// time T is on lane position 2(T + WRLAT) + k for a WR and 2(T + RDLAT) + k for a RD, so the
// enables carry exactly popcount(mask) beats per burst.
module pv_bst_beat_chk (
    clk,
    rst_n,
    reg_cfg,
    sch_cmd_valid,
    sch_cmd_addr,
    dfi_wrdata_en,
    dfi_rddata_en
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"
  `include "pv_chk_dfi.svh"

  localparam POSITIONS = 4096;  // beat positions kept ahead, past the largest latency

  input logic clk;
  input logic rst_n;
  input logic [PV_CFG_W-1:0] reg_cfg;
  input logic [PV_PHASES-1:0] sch_cmd_valid;
  input logic [PV_PHASES*PV_DFI_ADDR_W-1:0] sch_cmd_addr;
  input logic [PV_DFI_BEATS-1:0] dfi_wrdata_en;
  input logic [PV_DFI_BEATS-1:0] dfi_rddata_en;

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

  int rd_lat, wr_lat;

  assign rd_lat = int'(reg_cfg[PV_CFG_RDLAT+:PV_T_W]);
  assign wr_lat = int'(reg_cfg[PV_CFG_WRLAT+:PV_T_W]);

  // EXPECTED ENABLES
  logic [POSITIONS-1:0] wr_beat_q;
  logic [POSITIONS-1:0] rd_beat_q;
  logic [PV_DFI_BEATS-1:0] wr_expect;
  logic [PV_DFI_BEATS-1:0] rd_expect;
  logic beat_taken;
  int cycle_q;

  always_comb begin
    for (int lane = 0; lane < PV_DFI_BEATS; lane++) begin
      wr_expect[lane] = wr_beat_q[(PV_DFI_BEATS*cycle_q+lane)%POSITIONS];
      rd_expect[lane] = rd_beat_q[(PV_DFI_BEATS*cycle_q+lane)%POSITIONS];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
      wr_beat_q <= '0;
      rd_beat_q <= '0;
      beat_taken <= 1'b0;
    end else begin
      logic [POSITIONS-1:0] wr_next;
      logic [POSITIONS-1:0] rd_next;
      logic taken;
      wr_next = wr_beat_q;
      rd_next = rd_beat_q;
      taken = 1'b0;
      for (int lane = 0; lane < PV_DFI_BEATS; lane++) begin
        wr_next[(PV_DFI_BEATS*cycle_q+lane)%POSITIONS] = 1'b0;
        rd_next[(PV_DFI_BEATS*cycle_q+lane)%POSITIONS] = 1'b0;
      end

      // The command of cycle N is on the DFI in cycle N+1, at T = 4(N+1) + phase
      for (int ph = 0; ph < PV_PHASES; ph++) begin
        pv_chk_cmd_t cmd;
        int first;
        int beats;
        cmd = pv_chk_decode(sch_cmd_valid[ph], {PV_RANK_W{1'b0}},
                            sch_cmd_addr[ph*PV_DFI_ADDR_W+:PV_DFI_ADDR_W]);
        beats = $countones(cmd.cmask);
        if (cmd.is_wr) begin
          first = 2 * (PV_PHASES * (cycle_q + 1) + ph + wr_lat);
          for (int beat = 0; beat < beats; beat++) begin
            taken = taken | wr_next[(first+beat)%POSITIONS];
            wr_next[(first+beat)%POSITIONS] = 1'b1;
          end
        end
        if (cmd.is_rd) begin
          first = 2 * (PV_PHASES * (cycle_q + 1) + ph + rd_lat);
          for (int beat = 0; beat < beats; beat++) begin
            taken = taken | rd_next[(first+beat)%POSITIONS];
            rd_next[(first+beat)%POSITIONS] = 1'b1;
          end
        end
      end
      cycle_q <= cycle_q + 1;
      wr_beat_q <= wr_next;
      rd_beat_q <= rd_next;
      beat_taken <= taken;
    end
  end

  a_wr_beats :
  assert property (dfi_wrdata_en == wr_expect);
  a_rd_beats :
  assert property (dfi_rddata_en == rd_expect);
  a_beat_single :
  assert property (!beat_taken);

endmodule

bind pv_bst pv_bst_chk u_bst_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .reg_cfg       (reg_cfg),
    .sch_cmd_valid (sch_cmd_valid),
    .sch_cmd_rank  (sch_cmd_rank),
    .sch_cmd_addr  (sch_cmd_addr),
    .bst_col_now   (bst_col_now),
    .bst_rank_quiet(bst_rank_quiet)
);

bind pv_phy pv_bst_beat_chk u_bst_beat_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .reg_cfg      (reg_cfg),
    .sch_cmd_valid(sch_cmd_valid),
    .sch_cmd_addr (sch_cmd_addr),
    .dfi_wrdata_en(dfi_wrdata_en),
    .dfi_rddata_en(dfi_rddata_en)
);
