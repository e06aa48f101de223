// Spacing a column command leaves every column class, from tables of the timing registers
module pv_sch_eff (
    clk,
    rst_n,
    reg_cfg,
    reg_upd_stop,
    eff_ready,
    table_fill,
    table_step,
    pick_valid,
    pick_write,
    pick_phase,
    pick_clocks,
    pick_effect,
    out_valid,
    out_write,
    out_phase,
    out_clocks,
    out_effect
);

  `include "pv_cfg.vh"
  `include "pv_regs.vh"
  `include "pv_timer.vh"

  localparam CLOCKS_W = 2;  // burst clocks minus one
  localparam RELATIONS = 8;  // {same rank, same bg, next write}
  localparam ENTRY_W = 4;  // {below 8, below 4, low bits} of the timer a cycle on
  localparam STEPS = 8;
  localparam STEP_W = 3;
  localparam [STEP_W-1:0] LAST_STEP = 3'd7;
  localparam CCD_KEYS = 2 * PV_PHASES;  // {same bg, phase}
  localparam WTR_KEYS = 2 * PV_PHASES << CLOCKS_W;  // {same bg, phase, clocks}
  localparam BUS_KEYS = 8 * PV_PHASES << CLOCKS_W;  // {earlier write, next write, same rank, phase, clocks}
  localparam WTR_LANES = WTR_KEYS / STEPS;
  localparam BUS_LANES = BUS_KEYS / STEPS;

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  // Each unit reads only its own fields of the configuration bus.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_CFG_W-1:0] reg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire reg_upd_stop;
  output reg eff_ready;  // tables hold the current timing registers
  output wire table_fill;  // the tables of every module take the keys of table_step
  output wire [STEP_W-1:0] table_step;

  // COLUMN COMMAND OF THE PICK REGISTER, CODES FOR THE CYCLE AFTER ITS BUNDLE
  // The codes are read from the tables a cycle after the pick. The tables never change under a
  // valid pick register, because a fill keeps issue closed in the cycle of the pick.
  input wire pick_valid;
  input wire pick_write;
  input wire [PV_PHASE_W-1:0] pick_phase;
  input wire [CLOCKS_W-1:0] pick_clocks;
  output reg [RELATIONS*PV_CODE_W-1:0] pick_effect;

  // COLUMN COMMAND OF THIS CYCLE'S BUNDLE, CODES TWO CYCLES ON
  input wire out_valid;
  input wire out_write;
  input wire [PV_PHASE_W-1:0] out_phase;
  input wire [CLOCKS_W-1:0] out_clocks;
  output reg [RELATIONS*PV_CODE_W-1:0] out_effect;

  localparam [PV_CODE_W-1:0] CODE_FREE = {1'b1, {PV_PHASE_W{1'b0}}};

  // TIMING FIELDS
  wire [PV_TIMER_W-1:0] cfg_tccd_s = {2'b00, reg_cfg[PV_CFG_TCCD_S+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_tccd_l = {2'b00, reg_cfg[PV_CFG_TCCD_L+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_twtr_s = {2'b00, reg_cfg[PV_CFG_TWTR_S+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_twtr_l = {2'b00, reg_cfg[PV_CFG_TWTR_L+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trtw = {2'b00, reg_cfg[PV_CFG_TRTW+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trtrs = {2'b00, reg_cfg[PV_CFG_TRTRS+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_cl = {2'b00, reg_cfg[PV_CFG_CL+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_cwl = {2'b00, reg_cfg[PV_CFG_CWL+:PV_T_W]};

  // Table entry of a timer value counted from the command's cycle
  function automatic [ENTRY_W-1:0] entry_of;
    input [PV_TIMER_W-1:0] value;
    reg [PV_TIMER_W-1:0] next;
    begin
      next = timer_step(value);
      entry_of = {(next < 2 * PV_PHASES), (next < PV_PHASES), next[PV_PHASE_W-1:0]};
    end
  endfunction

  function automatic [PV_CODE_W-1:0] code_one;
    /* verilator lint_off UNUSEDSIGNAL */
    input [ENTRY_W-1:0] entry;  // the cycle after needs no more than the code
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      code_one = entry[PV_CODE_W-1:0];
    end
  endfunction

  function automatic [PV_CODE_W-1:0] code_two;
    input [ENTRY_W-1:0] entry;
    begin
      code_two = {entry[ENTRY_W-1], entry[PV_CODE_OK] ? {PV_PHASE_W{1'b0}} : entry[PV_PHASE_W-1:0]};
    end
  endfunction

  // FILL SEQUENCE
  // The tables are rebuilt in STEPS cycles after reset and after every register update, and
  // issue waits for them. The copy of the timing registers lands as the stop falls, so the
  // rebuild starts only then.
  reg [STEP_W-1:0] step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q    <= {STEP_W{1'b0}};
      eff_ready <= 1'b0;
    end else if (reg_upd_stop) begin
      step_q    <= {STEP_W{1'b0}};
      eff_ready <= 1'b0;
    end else if (!eff_ready) begin
      step_q <= step_q + 1'b1;
      if (step_q == LAST_STEP) begin
        eff_ready <= 1'b1;
      end
    end
  end

  wire filling = !eff_ready && !reg_upd_stop;
  assign table_fill = filling;
  assign table_step = step_q;

  // EVALUATORS
  // One tCCD key, four tWTR keys and sixteen bus keys a step
  wire [ENTRY_W-1:0] ccd_entry;
  wire [WTR_LANES*ENTRY_W-1:0] wtr_entry;
  wire [BUS_LANES*ENTRY_W-1:0] bus_entry;

  wire [PV_TIMER_W-1:0] ccd_phase = {{(PV_TIMER_W - PV_PHASE_W) {1'b0}}, step_q[0+:PV_PHASE_W]};
  assign ccd_entry = entry_of(ccd_phase + (step_q[PV_PHASE_W] ? cfg_tccd_l : cfg_tccd_s));

  genvar lane;
  generate
    for (lane = 0; lane < WTR_LANES; lane = lane + 1) begin : g_wtr
      localparam [PV_TIMER_W-1:0] CLOCKS = lane + 1;
      wire [PV_TIMER_W-1:0] phase = {{(PV_TIMER_W - PV_PHASE_W) {1'b0}}, step_q[0+:PV_PHASE_W]};
      wire [PV_TIMER_W-1:0] wtr = step_q[PV_PHASE_W] ? cfg_twtr_l : cfg_twtr_s;
      assign wtr_entry[lane*ENTRY_W+:ENTRY_W] = entry_of(phase + cfg_cwl + CLOCKS + wtr);
    end

    for (lane = 0; lane < BUS_LANES; lane = lane + 1) begin : g_bus
      localparam [PV_TIMER_W-1:0] CLOCKS = (lane % (1 << CLOCKS_W)) + 1;
      localparam [PV_TIMER_W-1:0] PHASE = lane >> CLOCKS_W;
      wire same_rank = step_q[0];
      wire next_write = step_q[1];
      wire earlier_write = step_q[2];
      wire [PV_TIMER_W-1:0] next_latency = next_write ? cfg_cwl : cfg_cl;
      wire [PV_TIMER_W-1:0] rank_gap = same_rank ? {PV_TIMER_W{1'b0}} : cfg_trtrs;
      wire turn = !earlier_write && next_write && (cfg_trtw > rank_gap);
      wire [PV_TIMER_W-1:0] gap = turn ? cfg_trtw : rank_gap;
      wire [PV_TIMER_W-1:0] bus_free = PHASE + (earlier_write ? cfg_cwl : cfg_cl) + CLOCKS + gap;
      assign bus_entry[lane*ENTRY_W+:ENTRY_W] = entry_of(
          (bus_free > next_latency) ? (bus_free - next_latency) : {PV_TIMER_W{1'b0}}
      );
    end
  endgenerate

  // TABLES
  reg [ENTRY_W-1:0] ccd_table_q[CCD_KEYS];
  reg [ENTRY_W-1:0] wtr_table_q[WTR_KEYS];
  reg [ENTRY_W-1:0] bus_table_q[BUS_KEYS];
  integer key;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (key = 0; key < CCD_KEYS; key = key + 1) begin
        ccd_table_q[key] <= {ENTRY_W{1'b0}};
      end
      for (key = 0; key < WTR_KEYS; key = key + 1) begin
        wtr_table_q[key] <= {ENTRY_W{1'b0}};
      end
      for (key = 0; key < BUS_KEYS; key = key + 1) begin
        bus_table_q[key] <= {ENTRY_W{1'b0}};
      end
    end else if (filling) begin
      ccd_table_q[step_q] <= ccd_entry;
      for (key = 0; key < WTR_LANES; key = key + 1) begin
        wtr_table_q[{step_q, key[CLOCKS_W-1:0]}] <= wtr_entry[key*ENTRY_W+:ENTRY_W];
      end
      for (key = 0; key < BUS_LANES; key = key + 1) begin
        bus_table_q[{step_q, key[PV_PHASE_W+CLOCKS_W-1:0]}] <= bus_entry[key*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // EFFECT BY RELATION
  reg [ENTRY_W-1:0] bus_pick;
  reg [ENTRY_W-1:0] bus_out;
  reg [2:0] sel_bits;
  reg [PV_CODE_W-1:0] effect;
  integer sel;

  always @(*) begin
    for (sel = 0; sel < RELATIONS; sel = sel + 1) begin
      sel_bits = sel[2:0];

      bus_pick = bus_table_q[{pick_write, sel_bits[0], sel_bits[2], pick_phase, pick_clocks}];
      effect   = code_one(bus_pick);
      if (sel_bits[2] && (sel_bits[0] == pick_write)) begin
        effect = code_join(effect, code_one(ccd_table_q[{sel_bits[1], pick_phase}]));
      end
      if (sel_bits[2] && pick_write && !sel_bits[0]) begin
        effect = code_join(effect, code_one(wtr_table_q[{sel_bits[1], pick_phase, pick_clocks}]));
      end
      pick_effect[sel*PV_CODE_W+:PV_CODE_W] = pick_valid ? effect : CODE_FREE;

      bus_out = bus_table_q[{out_write, sel_bits[0], sel_bits[2], out_phase, out_clocks}];
      effect = code_two(bus_out);
      if (sel_bits[2] && (sel_bits[0] == out_write)) begin
        effect = code_join(effect, code_two(ccd_table_q[{sel_bits[1], out_phase}]));
      end
      if (sel_bits[2] && out_write && !sel_bits[0]) begin
        effect = code_join(effect, code_two(wtr_table_q[{sel_bits[1], out_phase, out_clocks}]));
      end
      out_effect[sel*PV_CODE_W+:PV_CODE_W] = out_valid ? effect : CODE_FREE;
    end
  end

endmodule
