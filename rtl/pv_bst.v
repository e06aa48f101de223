// Data bus occupancy and column command spacing at device clock resolution
module pv_bst (
    clk,
    rst_n,
    reg_cfg,
    sch_cmd_valid,
    sch_cmd_rank,
    sch_cmd_addr,
    bst_col_ahead,
    bst_col_now,
    bst_rank_quiet
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"
  `include "pv_timer.vh"
  `include "pv_sch_cand.vh"

  // Column class {kind, rank, bg}, kind 0 for RD and 1 for WR
  localparam CLASS_W = 1 + PV_RANK_W + PV_BG_W;

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  // Each unit reads only its own fields of the configuration bus.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_CFG_W-1:0] reg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // ISSUED BUNDLE
  input wire [PV_PHASES-1:0] sch_cmd_valid;
  input wire [PV_PHASES*PV_RANK_W-1:0] sch_cmd_rank;
  // Only the opcode, bank group and column mask are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_PHASES*PV_DFI_ADDR_W-1:0] sch_cmd_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // EARLIEST COLUMN PHASE PER CLASS
  output wire [PV_COL_CLASSES*PV_CODE_W-1:0] bst_col_ahead;  // two cycles on, without new bundles
  output wire [PV_COL_CLASSES*PV_CODE_W-1:0] bst_col_now;  // this cycle

  // RANK SUMMARY FOR PV_PWR
  output reg [PV_RANKS-1:0] bst_rank_quiet;

  // TIMING FIELDS
  wire    [PV_TIMER_W-1:0] cfg_tccd_s = {2'b00, reg_cfg[PV_CFG_TCCD_S+:PV_T_W]};
  wire    [PV_TIMER_W-1:0] cfg_tccd_l = {2'b00, reg_cfg[PV_CFG_TCCD_L+:PV_T_W]};
  wire    [PV_TIMER_W-1:0] cfg_twtr_s = {2'b00, reg_cfg[PV_CFG_TWTR_S+:PV_T_W]};
  wire    [PV_TIMER_W-1:0] cfg_twtr_l = {2'b00, reg_cfg[PV_CFG_TWTR_L+:PV_T_W]};
  wire    [PV_TIMER_W-1:0] cfg_trtw = {2'b00, reg_cfg[PV_CFG_TRTW+:PV_T_W]};
  wire    [PV_TIMER_W-1:0] cfg_trtrs = {2'b00, reg_cfg[PV_CFG_TRTRS+:PV_T_W]};
  wire    [PV_TIMER_W-1:0] cfg_cl = {2'b00, reg_cfg[PV_CFG_CL+:PV_T_W]};
  wire    [PV_TIMER_W-1:0] cfg_cwl = {2'b00, reg_cfg[PV_CFG_CWL+:PV_T_W]};

  // BURST LENGTH
  // Device clocks of a burst, (beats + 1) / 2, from a balanced popcount of the column mask.
  localparam CLOCKS_W = 3;
  localparam OFFSET_W = 3;  // phase plus burst clocks

  function automatic [CLOCKS_W-1:0] mask_clocks;
    input [PV_MASK_W-1:0] mask;
    reg [1:0] pair_lo;
    reg [1:0] pair_hi;
    reg [2:0] half_lo;
    reg [2:0] half_hi;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [3:0] beats;  // the rounded sum, halved by dropping its low bit
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      pair_lo = {1'b0, mask[0]} + {1'b0, mask[1]};
      pair_hi = {1'b0, mask[2]} + {1'b0, mask[3]};
      half_lo = {1'b0, pair_lo} + {1'b0, pair_hi};
      pair_lo = {1'b0, mask[4]} + {1'b0, mask[5]};
      pair_hi = {1'b0, mask[6]} + {1'b0, mask[7]};
      half_hi = {1'b0, pair_lo} + {1'b0, pair_hi};
      beats = {1'b0, half_lo} + {1'b0, half_hi} + 4'd1;
      mask_clocks = beats[3:1];
    end
  endfunction

  // COLUMN COMMAND PER PHASE
  // The issued bundle arrives late, so every phase is decoded and measured on its own and
  // the column phase is chosen last. The latest phase holding a column command wins.
  reg [PV_PHASES-1:0] phase_col;
  reg [PV_PHASES-1:0] phase_write;
  reg [PV_PHASES*OFFSET_W-1:0] phase_offset;
  reg [PV_PHASES-1:0] phase_last;
  reg [PV_OP_W-1:0] op;
  integer ph;

  always @(*) begin
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      op = sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_OP_LSB+:PV_OP_W];
      phase_col[ph] = sch_cmd_valid[ph] && ((op == PV_OP_RD) || (op == PV_OP_WR));
      phase_write[ph] = (op == PV_OP_WR);
      phase_offset[ph*OFFSET_W+:OFFSET_W] = ph[OFFSET_W-1:0] +
          mask_clocks(sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_CMASK_LSB+:PV_MASK_W]);
    end
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      phase_last[ph] = phase_col[ph] && ((phase_col >> ph) == {{(PV_PHASES - 1) {1'b0}}, 1'b1});
    end
  end

  // COLUMN COMMAND OF THE BUNDLE
  reg                    col_write;
  reg  [  PV_RANK_W-1:0] col_rank;
  reg  [    PV_BG_W-1:0] col_bg;
  reg  [ PV_PHASE_W-1:0] col_phase;
  reg  [   OFFSET_W-1:0] col_offset;
  wire                   col_valid = (phase_col != {PV_PHASES{1'b0}});

  always @(*) begin
    col_write  = 1'b0;
    col_rank   = {PV_RANK_W{1'b0}};
    col_bg     = {PV_BG_W{1'b0}};
    col_phase  = {PV_PHASE_W{1'b0}};
    col_offset = {OFFSET_W{1'b0}};
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      col_write  = col_write | (phase_last[ph] & phase_write[ph]);
      col_rank   = col_rank | ({PV_RANK_W{phase_last[ph]}} & sch_cmd_rank[ph*PV_RANK_W+:PV_RANK_W]);
      col_bg     = col_bg |
          ({PV_BG_W{phase_last[ph]}} & sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_BG_LSB+:PV_BG_W]);
      col_phase  = col_phase | ({PV_PHASE_W{phase_last[ph]}} & ph[PV_PHASE_W-1:0]);
      col_offset = col_offset | ({OFFSET_W{phase_last[ph]}} & phase_offset[ph*OFFSET_W+:OFFSET_W]);
    end
  end

  // LOADS SHARED BY THE CLASSES
  // The configuration sums are formed from flops, and the late column fields enter in the
  // last adder of each load.
  wire [PV_TIMER_W-1:0] col_start = {{(PV_TIMER_W - PV_PHASE_W) {1'b0}}, col_phase};
  wire [PV_TIMER_W-1:0] col_span = {{(PV_TIMER_W - OFFSET_W) {1'b0}}, col_offset};
  wire [PV_TIMER_W-1:0] ccd_l_load = col_start + cfg_tccd_l;
  wire [PV_TIMER_W-1:0] ccd_s_load = col_start + cfg_tccd_s;
  wire [PV_TIMER_W-1:0] wtr_l_base = cfg_cwl + cfg_twtr_l;
  wire [PV_TIMER_W-1:0] wtr_s_base = cfg_cwl + cfg_twtr_s;
  wire [PV_TIMER_W-1:0] wtr_l_load = col_span + wtr_l_base;
  wire [PV_TIMER_W-1:0] wtr_s_load = col_span + wtr_s_base;

  // Burst end of the issued command, counted from phase 0
  wire [PV_TIMER_W-1:0] end_rd = col_span + cfg_cl;
  wire [PV_TIMER_W-1:0] end_wr = col_span + cfg_cwl;
  wire [PV_TIMER_W-1:0] col_end = col_write ? end_wr : end_rd;

  // Data bus load per {next kind, same rank}: the burst end plus the larger of read-to-write
  // turnaround and rank switch, less the latency of the next command, saturated at zero.
  // The offset from the burst end is signed and formed for both kinds of issued command.
  localparam BUS_W = PV_TIMER_W + 1;
  reg [4*BUS_W-1:0] bus_base_rd;
  reg [4*BUS_W-1:0] bus_base_wr;
  reg [4*PV_TIMER_W-1:0] bus_load;
  reg [PV_TIMER_W-1:0] bus_gap;
  reg [BUS_W-1:0] bus_base;
  reg [BUS_W-1:0] bus_sum;
  integer bus_case;

  always @(*) begin
    for (bus_case = 0; bus_case < 4; bus_case = bus_case + 1) begin
      // bus_case[1]: next command writes, bus_case[0]: same rank
      bus_gap = bus_case[0] ? {PV_TIMER_W{1'b0}} : cfg_trtrs;
      bus_base_wr[bus_case*BUS_W+:BUS_W] = {1'b0, cfg_cwl + bus_gap} -
          {1'b0, (bus_case[1] ? cfg_cwl : cfg_cl)};
      if (bus_case[1] && (cfg_trtw > bus_gap)) begin
        bus_gap = cfg_trtw;
      end
      bus_base_rd[bus_case*BUS_W+:BUS_W] = {1'b0, cfg_cl + bus_gap} -
          {1'b0, (bus_case[1] ? cfg_cwl : cfg_cl)};
    end
    for (bus_case = 0; bus_case < 4; bus_case = bus_case + 1) begin
      bus_base = col_write ? bus_base_wr[bus_case*BUS_W+:BUS_W] :
          bus_base_rd[bus_case*BUS_W+:BUS_W];
      bus_sum = {1'b0, col_span} + bus_base;
      bus_load[bus_case*PV_TIMER_W+:PV_TIMER_W] = bus_sum[BUS_W-1] ? {PV_TIMER_W{1'b0}} :
          bus_sum[PV_TIMER_W-1:0];
    end
  end

  // CLASS TIMERS
  reg [PV_TIMER_W-1:0] class_t_q[PV_COL_CLASSES];
  reg [PV_TIMER_W-1:0] class_t_d[PV_COL_CLASSES];
  reg [PV_TIMER_W-1:0] load_ccd;
  reg [PV_TIMER_W-1:0] load_wtr;
  reg [PV_TIMER_W-1:0] load_bus;
  reg [CLASS_W-1:0] class_id;
  reg next_write;
  reg same_rank;
  reg same_bg;
  integer cls;

  always @(*) begin
    for (cls = 0; cls < PV_COL_CLASSES; cls = cls + 1) begin
      class_id   = cls[CLASS_W-1:0];
      next_write = class_id[CLASS_W-1];
      same_rank  = (class_id[PV_BG_W+:PV_RANK_W] == col_rank);
      same_bg    = (class_id[0+:PV_BG_W] == col_bg);

      // tCCD between commands of one kind on one rank
      load_ccd   = {PV_TIMER_W{1'b0}};
      if (same_rank && (next_write == col_write)) begin
        load_ccd = same_bg ? ccd_l_load : ccd_s_load;
      end

      // Write to read on one rank
      load_wtr = {PV_TIMER_W{1'b0}};
      if (same_rank && col_write && !next_write) begin
        load_wtr = same_bg ? wtr_l_load : wtr_s_load;
      end

      load_bus = bus_load[{next_write, same_rank}*PV_TIMER_W+:PV_TIMER_W];

      class_t_d[cls] = class_t_q[cls];
      if (col_valid) begin
        class_t_d[cls] =
            timer_max(timer_max(class_t_q[cls], load_ccd), timer_max(load_wtr, load_bus));
      end
    end
  end

  reg [PV_TIMER_W-1:0] class_t_n[PV_COL_CLASSES];

  always @(*) begin
    for (cls = 0; cls < PV_COL_CLASSES; cls = cls + 1) begin
      class_t_n[cls] = timer_step(class_t_d[cls]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (cls = 0; cls < PV_COL_CLASSES; cls = cls + 1) begin
        class_t_q[cls] <= {PV_TIMER_W{1'b0}};
      end
    end else begin
      for (cls = 0; cls < PV_COL_CLASSES; cls = cls + 1) begin
        class_t_q[cls] <= class_t_n[cls];
      end
    end
  end

  // CODES FROM THE TIMERS
  // Both codes come straight from the flops, like the bank codes, so the ahead code is exact
  // for two cycles on and the readiness stage adds the bundle of its own cycle.
  genvar gc;
  generate
    for (gc = 0; gc < PV_COL_CLASSES; gc = gc + 1) begin : g_code
      assign bst_col_now[gc*PV_CODE_W+:PV_CODE_W]   = code_now(class_t_q[gc]);
      assign bst_col_ahead[gc*PV_CODE_W+:PV_CODE_W] = code_ahead(class_t_q[gc]);
    end
  endgenerate

  // RANK BURST END
  reg [PV_TIMER_W-1:0] end_t_q[PV_RANKS];
  reg [PV_TIMER_W-1:0] end_t_d[PV_RANKS];
  reg [PV_TIMER_W-1:0] end_t_n[PV_RANKS];
  integer rank;

  always @(*) begin
    for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
      end_t_d[rank] = end_t_q[rank];
      if (col_valid && (col_rank == rank[PV_RANK_W-1:0])) begin
        end_t_d[rank] = timer_max(end_t_d[rank], col_end);
      end
      end_t_n[rank] = timer_step(end_t_d[rank]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bst_rank_quiet <= {PV_RANKS{1'b1}};
      for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
        end_t_q[rank] <= {PV_TIMER_W{1'b0}};
      end
    end else begin
      for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
        end_t_q[rank]        <= end_t_n[rank];
        bst_rank_quiet[rank] <= (end_t_n[rank] == {PV_TIMER_W{1'b0}});
      end
    end
  end

endmodule
