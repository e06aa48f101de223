// Spacing a column command leaves every column class, by the class's relation to it
module pv_sch_eff #(
    parameter CYCLES_ON = 2  // the cycle the codes are for, counted from the command's cycle
) (
    clk,
    rst_n,
    reg_cfg,
    col_valid,
    col_write,
    col_phase,
    col_clocks,
    col_effect
);

  `include "pv_cfg.vh"
  `include "pv_regs.vh"
  `include "pv_timer.vh"

  localparam CLOCKS_W = 2;  // burst clocks minus one
  localparam PRE_KEYS = PV_PHASES << CLOCKS_W;  // {phase, clocks}
  localparam WTR_KEYS = 2 * PRE_KEYS;  // {same bg, phase, clocks}
  localparam BUS_KEYS = 8 * PRE_KEYS;  // {earlier write, next write, same rank, phase, clocks}
  localparam KEY_W = CLOCKS_W + PV_PHASE_W + 3;
  localparam RELATIONS = 8;  // {same rank, same bg, next write}

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  // Each unit reads only its own fields of the configuration bus.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_CFG_W-1:0] reg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire col_valid;
  input wire col_write;
  input wire [PV_PHASE_W-1:0] col_phase;
  input wire [CLOCKS_W-1:0] col_clocks;
  output reg [RELATIONS*PV_CODE_W-1:0] col_effect;

  localparam [PV_CODE_W-1:0] CODE_FREE = {1'b1, {PV_PHASE_W{1'b0}}};

  // Code of a timer value in the cycle the codes are for
  function automatic [PV_CODE_W-1:0] code_on;
    input [PV_TIMER_W-1:0] value;
    begin
      if (CYCLES_ON == 2) begin
        code_on = code_ahead(value);
      end else begin
        code_on = code_now(timer_step(value));
      end
    end
  endfunction

  // TIMING FIELDS
  wire [PV_TIMER_W-1:0] cfg_tccd_s = {2'b00, reg_cfg[PV_CFG_TCCD_S+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_tccd_l = {2'b00, reg_cfg[PV_CFG_TCCD_L+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_twtr_s = {2'b00, reg_cfg[PV_CFG_TWTR_S+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_twtr_l = {2'b00, reg_cfg[PV_CFG_TWTR_L+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trtw = {2'b00, reg_cfg[PV_CFG_TRTW+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trtrs = {2'b00, reg_cfg[PV_CFG_TRTRS+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_cl = {2'b00, reg_cfg[PV_CFG_CL+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_cwl = {2'b00, reg_cfg[PV_CFG_CWL+:PV_T_W]};

  // CODE TABLES
  // Tabled a cycle early to keep the adders off the command path. Timing registers change only
  // while issue is stopped.
  reg [PV_CODE_W-1:0] ccd_table_q[2*PV_PHASES];  // by {same bg, phase}
  reg [PV_CODE_W-1:0] wtr_table_q[WTR_KEYS];
  reg [PV_CODE_W-1:0] bus_table_q[BUS_KEYS];
  reg [PV_CODE_W-1:0] ccd_table_d[2*PV_PHASES];
  reg [PV_CODE_W-1:0] wtr_table_d[WTR_KEYS];
  reg [PV_CODE_W-1:0] bus_table_d[BUS_KEYS];

  reg [KEY_W-1:0] key_bits;
  reg [PV_TIMER_W-1:0] key_phase;
  reg [PV_TIMER_W-1:0] key_clocks;
  reg [PV_TIMER_W-1:0] bus_gap;
  reg [PV_TIMER_W-1:0] bus_free;
  reg [PV_TIMER_W-1:0] next_latency;
  reg key_same_bg;
  reg key_earlier_write;
  reg key_next_write;
  reg key_same_rank;
  integer key;

  always @(*) begin
    for (key = 0; key < 2 * PV_PHASES; key = key + 1) begin
      key_bits = key[KEY_W-1:0];
      key_phase = {{(PV_TIMER_W - PV_PHASE_W) {1'b0}}, key_bits[0+:PV_PHASE_W]};
      key_same_bg = key_bits[PV_PHASE_W];
      ccd_table_d[key] = code_on(key_phase + (key_same_bg ? cfg_tccd_l : cfg_tccd_s));
    end
    for (key = 0; key < WTR_KEYS; key = key + 1) begin
      key_bits = key[KEY_W-1:0];
      key_phase = {{(PV_TIMER_W - PV_PHASE_W) {1'b0}}, key_bits[CLOCKS_W+:PV_PHASE_W]};
      key_clocks = {{(PV_TIMER_W - CLOCKS_W) {1'b0}}, key_bits[0+:CLOCKS_W]} + 1'b1;
      key_same_bg = key_bits[CLOCKS_W+PV_PHASE_W];
      wtr_table_d[key] = code_on(key_phase + cfg_cwl + key_clocks +
                                 (key_same_bg ? cfg_twtr_l : cfg_twtr_s));
    end
    for (key = 0; key < BUS_KEYS; key = key + 1) begin
      key_bits = key[KEY_W-1:0];
      key_phase = {{(PV_TIMER_W - PV_PHASE_W) {1'b0}}, key_bits[CLOCKS_W+:PV_PHASE_W]};
      key_clocks = {{(PV_TIMER_W - CLOCKS_W) {1'b0}}, key_bits[0+:CLOCKS_W]} + 1'b1;
      key_same_rank = key_bits[CLOCKS_W+PV_PHASE_W];
      key_next_write = key_bits[CLOCKS_W+PV_PHASE_W+1];
      key_earlier_write = key_bits[CLOCKS_W+PV_PHASE_W+2];
      next_latency = key_next_write ? cfg_cwl : cfg_cl;
      bus_gap = key_same_rank ? {PV_TIMER_W{1'b0}} : cfg_trtrs;
      if (!key_earlier_write && key_next_write && (cfg_trtw > bus_gap)) begin
        bus_gap = cfg_trtw;
      end
      bus_free = key_phase + (key_earlier_write ? cfg_cwl : cfg_cl) + key_clocks + bus_gap;
      bus_table_d[key] = code_on((bus_free > next_latency) ? (bus_free - next_latency) :
                                 {PV_TIMER_W{1'b0}});
    end
  end

  integer row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (row = 0; row < 2 * PV_PHASES; row = row + 1) begin
        ccd_table_q[row] <= {PV_CODE_W{1'b0}};
      end
      for (row = 0; row < WTR_KEYS; row = row + 1) begin
        wtr_table_q[row] <= {PV_CODE_W{1'b0}};
      end
      for (row = 0; row < BUS_KEYS; row = row + 1) begin
        bus_table_q[row] <= {PV_CODE_W{1'b0}};
      end
    end else begin
      for (row = 0; row < 2 * PV_PHASES; row = row + 1) begin
        ccd_table_q[row] <= ccd_table_d[row];
      end
      for (row = 0; row < WTR_KEYS; row = row + 1) begin
        wtr_table_q[row] <= wtr_table_d[row];
      end
      for (row = 0; row < BUS_KEYS; row = row + 1) begin
        bus_table_q[row] <= bus_table_d[row];
      end
    end
  end

  // EFFECT BY RELATION
  reg [PV_CODE_W-1:0] effect;
  reg [2:0] sel_bits;
  reg sel_same_rank;
  reg sel_same_bg;
  reg sel_write;
  integer sel;

  always @(*) begin
    for (sel = 0; sel < RELATIONS; sel = sel + 1) begin
      sel_bits = sel[2:0];
      sel_same_rank = sel_bits[2];
      sel_same_bg = sel_bits[1];
      sel_write = sel_bits[0];
      effect = bus_table_q[{col_write, sel_write, sel_same_rank, col_phase, col_clocks}];
      if (sel_same_rank && (sel_write == col_write)) begin
        effect = code_join(effect, ccd_table_q[{sel_same_bg, col_phase}]);
      end
      if (sel_same_rank && col_write && !sel_write) begin
        effect = code_join(effect, wtr_table_q[{sel_same_bg, col_phase, col_clocks}]);
      end
      col_effect[sel*PV_CODE_W+:PV_CODE_W] = col_valid ? effect : CODE_FREE;
    end
  end

endmodule
