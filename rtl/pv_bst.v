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

  // COLUMN COMMAND OF THE BUNDLE
  reg                      col_valid;
  reg                      col_write;
  reg     [ PV_RANK_W-1:0] col_rank;
  reg     [   PV_BG_W-1:0] col_bg;
  reg     [PV_TIMER_W-1:0] col_phase;
  reg     [PV_TIMER_W-1:0] col_clocks;
  reg     [   PV_OP_W-1:0] op;
  integer                  ph;

  always @(*) begin
    col_valid  = 1'b0;
    col_write  = 1'b0;
    col_rank   = {PV_RANK_W{1'b0}};
    col_bg     = {PV_BG_W{1'b0}};
    col_phase  = {PV_TIMER_W{1'b0}};
    col_clocks = {PV_TIMER_W{1'b0}};
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      op = sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_OP_LSB+:PV_OP_W];
      if (sch_cmd_valid[ph] && ((op == PV_OP_RD) || (op == PV_OP_WR))) begin
        col_valid  = 1'b1;
        col_write  = (op == PV_OP_WR);
        col_rank   = sch_cmd_rank[ph*PV_RANK_W+:PV_RANK_W];
        col_bg     = sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_BG_LSB+:PV_BG_W];
        col_phase  = ph[PV_TIMER_W-1:0];
        col_clocks = burst_clocks(sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_CMASK_LSB+:PV_MASK_W]);
      end
    end
  end

  // Burst end of the issued command, counted from phase 0
  wire [PV_TIMER_W-1:0] col_latency = col_write ? cfg_cwl : cfg_cl;
  wire [PV_TIMER_W-1:0] col_end = col_phase + col_latency + col_clocks;

  // CLASS TIMERS
  reg [PV_TIMER_W-1:0] class_t_q[PV_COL_CLASSES];
  reg [PV_TIMER_W-1:0] class_t_d[PV_COL_CLASSES];
  reg [PV_TIMER_W-1:0] load_ccd;
  reg [PV_TIMER_W-1:0] load_wtr;
  reg [PV_TIMER_W-1:0] load_bus;
  reg [PV_TIMER_W-1:0] bus_gap;
  reg [PV_TIMER_W-1:0] bus_free;
  reg [PV_TIMER_W-1:0] next_latency;
  reg [CLASS_W-1:0] class_id;
  reg next_write;
  reg same_rank;
  reg same_bg;
  integer cls;

  always @(*) begin
    for (cls = 0; cls < PV_COL_CLASSES; cls = cls + 1) begin
      class_id     = cls[CLASS_W-1:0];
      next_write   = class_id[CLASS_W-1];
      same_rank    = (class_id[PV_BG_W+:PV_RANK_W] == col_rank);
      same_bg      = (class_id[0+:PV_BG_W] == col_bg);
      next_latency = next_write ? cfg_cwl : cfg_cl;

      // tCCD between commands of one kind on one rank
      load_ccd     = {PV_TIMER_W{1'b0}};
      if (same_rank && (next_write == col_write)) begin
        load_ccd = col_phase + (same_bg ? cfg_tccd_l : cfg_tccd_s);
      end

      // Write to read on one rank
      load_wtr = {PV_TIMER_W{1'b0}};
      if (same_rank && col_write && !next_write) begin
        load_wtr = col_phase + cfg_cwl + col_clocks + (same_bg ? cfg_twtr_l : cfg_twtr_s);
      end

      // Data bus, the larger of read-to-write turnaround and rank switch
      bus_gap = {PV_TIMER_W{1'b0}};
      if (!same_rank) begin
        bus_gap = cfg_trtrs;
      end
      if (!col_write && next_write && (cfg_trtw > bus_gap)) begin
        bus_gap = cfg_trtw;
      end
      bus_free = col_end + bus_gap;
      load_bus = (bus_free > next_latency) ? (bus_free - next_latency) : {PV_TIMER_W{1'b0}};

      class_t_d[cls] = class_t_q[cls];
      if (col_valid) begin
        class_t_d[cls] =
            timer_max(class_t_d[cls], timer_max(load_ccd, timer_max(load_wtr, load_bus)));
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
