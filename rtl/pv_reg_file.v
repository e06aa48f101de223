// Register file, counters and interrupt on the core clock
module pv_reg_file (
    clk,
    rst_n,
    reg_xreq,
    reg_xaddr,
    reg_xwrite,
    reg_xwdata,
    reg_xstrb,
    reg_xack,
    reg_xrdata,
    reg_xerr,
    reg_xlink,
    reg_xlinked,
    reg_cfg,
    reg_init_start,
    reg_upd_stop,
    irq,
    sch_quiet,
    pwr_quiet,
    phy_idle,
    pwr_init_done,
    pwr_sr_active,
    pwr_pd_rank,
    rdp_ce_valid,
    rdp_ce_line,
    rdp_ce_info,
    rdp_ue_valid,
    rdp_ue_line,
    rdp_ue_info,
    phy_err_event,
    que_scrub_drop,
    sch_act_valid,
    sch_act_mask,
    phy_rd_beat_cnt,
    phy_wr_beat_cnt
);

  `include "pv_cfg.vh"
  `include "pv_regs.vh"

  input wire clk;
  input wire rst_n;

  // CROSSING FROM THE APB SIDE
  input wire reg_xreq;
  input wire [PV_APB_ADDR_W-1:0] reg_xaddr;
  input wire reg_xwrite;
  input wire [PV_APB_DATA_W-1:0] reg_xwdata;
  input wire [3:0] reg_xstrb;
  output reg reg_xack;
  output reg [PV_APB_DATA_W-1:0] reg_xrdata;
  output reg reg_xerr;
  input wire reg_xlink;
  output wire reg_xlinked;

  // CONFIGURATION AND CONTROL
  output wire [PV_CFG_W-1:0] reg_cfg;
  output reg reg_init_start;
  output reg reg_upd_stop;
  output reg irq;

  // STATUS AND EVENTS
  input wire sch_quiet;
  input wire pwr_quiet;
  input wire phy_idle;
  input wire pwr_init_done;
  input wire pwr_sr_active;
  input wire [PV_RANKS-1:0] pwr_pd_rank;
  input wire rdp_ce_valid;
  input wire [PV_LINE_W-1:0] rdp_ce_line;
  input wire [15:0] rdp_ce_info;
  input wire rdp_ue_valid;
  input wire [PV_LINE_W-1:0] rdp_ue_line;
  input wire [15:0] rdp_ue_info;
  input wire phy_err_event;
  input wire que_scrub_drop;
  input wire sch_act_valid;
  input wire [PV_MASK_W-1:0] sch_act_mask;
  input wire [3:0] phy_rd_beat_cnt;
  input wire [3:0] phy_wr_beat_cnt;

  localparam DATA_W = PV_APB_DATA_W;
  localparam TIM_REGS = 8;
  localparam COUNTERS = 14;
  localparam CNT_CE = 0;
  localparam CNT_UE = 1;
  localparam CNT_PHY = 2;
  localparam CNT_DROP = 3;
  localparam CNT_ACT1 = 4;  // ACT_CNT1 to ACT_CNT8 in 4 to 11
  localparam CNT_RD = 12;
  localparam CNT_WR = 13;
  localparam [1:0] SETTLE_CYCLES = 2'd3;

  // Writable bits per timing register
  localparam [DATA_W-1:0] TIM5_BITS = 32'h0FFF_0FFF;
  localparam [DATA_W-1:0] TIM6_BITS = 32'h0FFF_FFFF;
  localparam [DATA_W-1:0] TIM7_BITS = 32'hFFFF_0FFF;
  localparam [DATA_W-1:0] SCHED_BITS = 32'h03FF_3F3F;

  // Reset values
  localparam [DATA_W-1:0] TIM0_RESET = {8'd74, 8'd52, 8'd22, 8'd22};
  localparam [DATA_W-1:0] TIM1_RESET = {8'd12, 8'd34, 8'd8, 8'd4};
  localparam [DATA_W-1:0] TIM2_RESET = {8'd4, 8'd8, 8'd4, 8'd24};
  localparam [DATA_W-1:0] TIM3_RESET = {8'd8, 8'd2, 8'd4, 8'd12};
  localparam [DATA_W-1:0] TIM4_RESET = {8'd16, 8'd22, 8'd16, 8'd22};
  localparam [DATA_W-1:0] TIM5_RESET = {4'd0, 12'd576, 4'd0, 12'd560};
  localparam [DATA_W-1:0] TIM6_RESET = {4'd0, 12'd128, 16'd6240};
  localparam [DATA_W-1:0] TIM7_RESET = {8'd8, 8'd10, 4'd0, 12'd576};
  localparam [DATA_W-1:0] PWR_RESET = 32'd64;
  localparam [DATA_W-1:0] SCHED_RESET = {6'd0, 10'd256, 2'd0, 6'd8, 2'd0, 6'd32};
  localparam [7:0] CTRL_RESET = 8'b1111_0000;  // REF_EN, SCRUB_EN, COAL_EN, PRED_EN

  integer idx;

  // CROSSING
  // The core reset alone resets this side. The APB side reaches it through plain
  // synchronizers, so an APB reset never moves a write enable between clk edges.
  wire xreq_sync;

  pv_sync #(
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_in (reg_xreq),
      .sync_out(xreq_sync)
  );

  pv_sync #(
      .RESET_VALUE(1'b0)
  ) u_link_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_in (reg_xlink),
      .sync_out(reg_xlinked)
  );

  wire xreq = xreq_sync && reg_xlinked;
  wire access = xreq && !reg_xack;
  wire wr_access = access && reg_xwrite;

  // Byte strobes as a bit mask
  wire [DATA_W-1:0] wr_bits = {
    {8{reg_xstrb[3]}}, {8{reg_xstrb[2]}}, {8{reg_xstrb[1]}}, {8{reg_xstrb[0]}}
  };
  wire [DATA_W-1:0] wr_data = reg_xwdata;

  // ADDRESS DECODE
  wire hit_ctrl = (reg_xaddr == PV_REG_CTRL);
  wire hit_irq_stat = (reg_xaddr == PV_REG_IRQ_STAT);
  wire hit_irq_en = (reg_xaddr == PV_REG_IRQ_EN);
  wire hit_pwr = (reg_xaddr == PV_REG_PWR);
  wire hit_mr = (reg_xaddr == PV_REG_MR);
  wire hit_qos = (reg_xaddr == PV_REG_QOS);
  wire hit_sched = (reg_xaddr == PV_REG_SCHED);
  wire hit_tim = (reg_xaddr[PV_APB_ADDR_W-1:5] == PV_REG_TIM0[PV_APB_ADDR_W-1:5]) &&
      (reg_xaddr[1:0] == 2'b00);
  wire [2:0] tim_index = reg_xaddr[4:2];
  reg hit_counter;
  reg [3:0] counter_index;

  always @(*) begin
    hit_counter   = 1'b1;
    counter_index = 4'd0;
    case (reg_xaddr)
      PV_REG_CE_CNT:   counter_index = CNT_CE;
      PV_REG_UE_CNT:   counter_index = CNT_UE;
      PV_REG_PHY_CNT:  counter_index = CNT_PHY;
      PV_REG_DROP_CNT: counter_index = CNT_DROP;
      PV_REG_RD_BEATS: counter_index = CNT_RD;
      PV_REG_WR_BEATS: counter_index = CNT_WR;
      default: begin
        if ((reg_xaddr[PV_APB_ADDR_W-1:5] == PV_REG_ACT_CNT1[PV_APB_ADDR_W-1:5]) &&
            (reg_xaddr[1:0] == 2'b00)) begin
          counter_index = CNT_ACT1[3:0] + {1'b0, reg_xaddr[4:2]};
        end else begin
          hit_counter = 1'b0;
        end
      end
    endcase
  end

  // CONTROL AND MODE
  reg [7:0] ctrl_q;
  reg [PV_IRQ_W-1:0] irq_stat_q;
  reg [PV_IRQ_W-1:0] irq_en_q;
  reg [DATA_W-1:0] pwr_q;
  reg [DATA_W-1:0] mr_q;
  reg [DATA_W-1:0] qos_q;
  reg [DATA_W-1:0] sched_q;
  reg [DATA_W-1:0] tim_shadow_q[0:TIM_REGS-1];
  reg [DATA_W-1:0] tim_active_q[0:TIM_REGS-1];
  wire [TIM_REGS*DATA_W-1:0] tim_reset = {
    TIM7_RESET, TIM6_RESET, TIM5_RESET, TIM4_RESET, TIM3_RESET, TIM2_RESET, TIM1_RESET, TIM0_RESET
  };
  wire [TIM_REGS*DATA_W-1:0] tim_bits = {TIM7_BITS, TIM6_BITS, TIM5_BITS, {5{32'hFFFF_FFFF}}};

  // UPDATE HANDSHAKE
  // The drain flags are only trusted a few cycles after the stop rises, once
  // every unit has seen it.
  reg [1:0] settle_q;
  wire upd_request = wr_access && hit_ctrl && reg_xstrb[0] && wr_data[PV_CTRL_UPDATE];
  wire upd_apply = reg_upd_stop && (settle_q == 2'd0) && sch_quiet && pwr_quiet && phy_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_upd_stop <= 1'b0;
      settle_q     <= 2'd0;
    end else begin
      if (upd_request && !reg_upd_stop) begin
        reg_upd_stop <= 1'b1;
        settle_q     <= SETTLE_CYCLES;
      end else if (upd_apply) begin
        reg_upd_stop <= 1'b0;
      end else if (settle_q != 2'd0) begin
        settle_q <= settle_q - 2'd1;
      end
    end
  end

  // REGISTER WRITES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q         <= CTRL_RESET;
      irq_en_q       <= {PV_IRQ_W{1'b0}};
      pwr_q          <= PWR_RESET;
      mr_q           <= {DATA_W{1'b0}};
      qos_q          <= {DATA_W{1'b0}};
      sched_q        <= SCHED_RESET;
      reg_init_start <= 1'b0;
      for (idx = 0; idx < TIM_REGS; idx = idx + 1) begin
        tim_shadow_q[idx] <= tim_reset[idx*DATA_W+:DATA_W];
        tim_active_q[idx] <= tim_reset[idx*DATA_W+:DATA_W];
      end
    end else begin
      reg_init_start <= wr_access && hit_ctrl && reg_xstrb[0] && wr_data[PV_CTRL_INIT];
      if (wr_access && hit_ctrl) begin
        ctrl_q[7:2] <= (ctrl_q[7:2] & ~wr_bits[7:2]) | (wr_data[7:2] & wr_bits[7:2]);
      end
      if (wr_access && hit_irq_en) begin
        irq_en_q <= (irq_en_q & ~wr_bits[PV_IRQ_W-1:0]) | (wr_data[PV_IRQ_W-1:0] & wr_bits[PV_IRQ_W-1:0]);
      end
      if (wr_access && hit_pwr) begin
        pwr_q <= (pwr_q & ~wr_bits) | (wr_data & wr_bits & 32'h0000_FFFF);
      end
      if (wr_access && hit_mr) begin
        mr_q <= (mr_q & ~wr_bits) | (wr_data & wr_bits);
      end
      if (wr_access && hit_qos) begin
        qos_q <= (qos_q & ~wr_bits) | (wr_data & wr_bits & 32'h000F_FFFF);
      end
      if (wr_access && hit_sched) begin
        sched_q <= (sched_q & ~wr_bits) | (wr_data & wr_bits & SCHED_BITS);
      end
      if (wr_access && hit_tim) begin
        tim_shadow_q[tim_index] <= (tim_shadow_q[tim_index] & ~wr_bits) |
            (wr_data & wr_bits & tim_bits[tim_index*DATA_W+:DATA_W]);
      end
      if (upd_apply) begin
        for (idx = 0; idx < TIM_REGS; idx = idx + 1) begin
          tim_active_q[idx] <= tim_shadow_q[idx];
        end
      end
    end
  end

  // EVENT REGISTER
  // Events are registered once before they reach the counters, to keep the
  // 32-bit adds off the paths from other units.
  reg                 ev_ce_q;
  reg                 ev_ue_q;
  reg                 ev_phy_q;
  reg                 ev_drop_q;
  reg                 ev_act_q;
  reg [          2:0] ev_act_index_q;
  reg [          3:0] ev_rd_beats_q;
  reg [          3:0] ev_wr_beats_q;
  reg [PV_MASK_W-1:0] act_sectors;

  // An empty mask opens all eight sectors, which counts as ACT_CNT8.
  always @(*) begin
    act_sectors = {PV_MASK_W{1'b0}};
    for (idx = 0; idx < PV_MASK_W; idx = idx + 1) begin
      act_sectors = act_sectors + {{(PV_MASK_W - 1) {1'b0}}, sch_act_mask[idx]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_ce_q        <= 1'b0;
      ev_ue_q        <= 1'b0;
      ev_phy_q       <= 1'b0;
      ev_drop_q      <= 1'b0;
      ev_act_q       <= 1'b0;
      ev_act_index_q <= 3'd0;
      ev_rd_beats_q  <= 4'd0;
      ev_wr_beats_q  <= 4'd0;
    end else begin
      ev_ce_q        <= rdp_ce_valid;
      ev_ue_q        <= rdp_ue_valid;
      ev_phy_q       <= phy_err_event;
      ev_drop_q      <= que_scrub_drop;
      ev_act_q       <= sch_act_valid;
      ev_act_index_q <= act_sectors[2:0] - 3'd1;
      ev_rd_beats_q  <= phy_rd_beat_cnt;
      ev_wr_beats_q  <= phy_wr_beat_cnt;
    end
  end

  // COUNTERS
  reg [DATA_W-1:0] counter_q  [0:COUNTERS-1];
  reg [       3:0] counter_inc[0:COUNTERS-1];
  reg [  DATA_W:0] counter_sum[0:COUNTERS-1];

  always @(*) begin
    for (idx = 0; idx < COUNTERS; idx = idx + 1) begin
      counter_inc[idx] = 4'd0;
    end
    counter_inc[CNT_CE]   = {3'd0, ev_ce_q};
    counter_inc[CNT_UE]   = {3'd0, ev_ue_q};
    counter_inc[CNT_PHY]  = {3'd0, ev_phy_q};
    counter_inc[CNT_DROP] = {3'd0, ev_drop_q};
    counter_inc[CNT_RD]   = ev_rd_beats_q;
    counter_inc[CNT_WR]   = ev_wr_beats_q;
    for (idx = 0; idx < PV_MASK_W; idx = idx + 1) begin
      counter_inc[CNT_ACT1+idx] = {3'd0, ev_act_q && (ev_act_index_q == idx[2:0])};
    end
    for (idx = 0; idx < COUNTERS; idx = idx + 1) begin
      counter_sum[idx] = {1'b0, counter_q[idx]} + {29'd0, counter_inc[idx]};
    end
  end

  // A write clears the counter, and an event in the same cycle counts after the clear.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (idx = 0; idx < COUNTERS; idx = idx + 1) begin
        counter_q[idx] <= {DATA_W{1'b0}};
      end
    end else begin
      for (idx = 0; idx < COUNTERS; idx = idx + 1) begin
        if (wr_access && hit_counter && (counter_index == idx[3:0])) begin
          counter_q[idx] <= {28'd0, counter_inc[idx]};
        end else if (counter_sum[idx][DATA_W]) begin
          counter_q[idx] <= {DATA_W{1'b1}};
        end else begin
          counter_q[idx] <= counter_sum[idx][DATA_W-1:0];
        end
      end
    end
  end

  // ERROR LOGS AND INTERRUPT
  reg [PV_LINE_W-1:0] ce_line_q;
  reg [15:0] ce_info_q;
  reg [PV_LINE_W-1:0] ue_line_q;
  reg [15:0] ue_info_q;
  wire [PV_IRQ_W-1:0] irq_set = {que_scrub_drop, phy_err_event, rdp_ue_valid, rdp_ce_valid};
  wire [PV_IRQ_W-1:0] irq_clear = (wr_access && hit_irq_stat && reg_xstrb[0]) ?
      wr_data[PV_IRQ_W-1:0] : {PV_IRQ_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_line_q  <= {PV_LINE_W{1'b0}};
      ce_info_q  <= 16'd0;
      ue_line_q  <= {PV_LINE_W{1'b0}};
      ue_info_q  <= 16'd0;
      irq_stat_q <= {PV_IRQ_W{1'b0}};
      irq        <= 1'b0;
    end else begin
      if (rdp_ce_valid) begin
        ce_line_q <= rdp_ce_line;
        ce_info_q <= rdp_ce_info;
      end
      if (rdp_ue_valid) begin
        ue_line_q <= rdp_ue_line;
        ue_info_q <= rdp_ue_info;
      end
      irq_stat_q <= (irq_stat_q & ~irq_clear) | irq_set;
      irq        <= |(irq_stat_q & irq_en_q);
    end
  end

  // READ MUX AND RESPONSE
  reg [DATA_W-1:0] rd_data;
  reg              rd_error;
  reg              ro_hit;

  always @(*) begin
    rd_data  = {DATA_W{1'b0}};
    rd_error = 1'b0;
    ro_hit   = 1'b0;
    case (reg_xaddr)
      PV_REG_ID: begin
        rd_data = PV_ID_VALUE;
        ro_hit  = 1'b1;
      end
      PV_REG_CTRL: rd_data = {24'd0, ctrl_q[7:2], 2'b00};
      PV_REG_STATUS: begin
        rd_data[PV_STAT_INIT_DONE] = pwr_init_done;
        rd_data[PV_STAT_UPD_BUSY] = reg_upd_stop;
        rd_data[PV_STAT_SR] = pwr_sr_active;
        rd_data[PV_STAT_PD_LSB+:PV_RANKS] = pwr_pd_rank;
        ro_hit = 1'b1;
      end
      PV_REG_IRQ_STAT: rd_data = {{(DATA_W - PV_IRQ_W) {1'b0}}, irq_stat_q};
      PV_REG_IRQ_EN: rd_data = {{(DATA_W - PV_IRQ_W) {1'b0}}, irq_en_q};
      PV_REG_PWR: rd_data = pwr_q;
      PV_REG_MR: rd_data = mr_q;
      PV_REG_QOS: rd_data = qos_q;
      PV_REG_SCHED: rd_data = sched_q;
      PV_REG_CE_ADDR: begin
        rd_data = {{(DATA_W - PV_LINE_W) {1'b0}}, ce_line_q};
        ro_hit  = 1'b1;
      end
      PV_REG_CE_INFO: begin
        rd_data = {16'd0, ce_info_q};
        ro_hit  = 1'b1;
      end
      PV_REG_UE_ADDR: begin
        rd_data = {{(DATA_W - PV_LINE_W) {1'b0}}, ue_line_q};
        ro_hit  = 1'b1;
      end
      PV_REG_UE_INFO: begin
        rd_data = {16'd0, ue_info_q};
        ro_hit  = 1'b1;
      end
      default: begin
        if (hit_tim) begin
          rd_data = tim_shadow_q[tim_index];
        end else if (hit_counter) begin
          rd_data = counter_q[counter_index];
        end else begin
          rd_error = 1'b1;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_xack <= 1'b0;
    end else if (access) begin
      reg_xack <= 1'b1;
    end else if (!xreq) begin
      reg_xack <= 1'b0;
    end
  end

  // The response keeps its value through a core reset, because the pclk side can
  // still take it in the two pclk cycles before it sees that reset.
  always @(posedge clk) begin
    if (access) begin
      reg_xrdata <= reg_xwrite ? {DATA_W{1'b0}} : rd_data;
      reg_xerr   <= rd_error || (reg_xwrite && ro_hit);
    end
  end

  // CONFIGURATION BUS
  assign reg_cfg[PV_CFG_TRCD+:32] = tim_active_q[0];
  assign reg_cfg[PV_CFG_TRRD_S+:32] = tim_active_q[1];
  assign reg_cfg[PV_CFG_TWR+:32] = tim_active_q[2];
  assign reg_cfg[PV_CFG_TWTR_L+:32] = tim_active_q[3];
  assign reg_cfg[PV_CFG_CL+:32] = tim_active_q[4];
  assign reg_cfg[PV_CFG_TXP+:PV_T_W] = tim_active_q[7][23:16];
  assign reg_cfg[PV_CFG_TCKE+:PV_T_W] = tim_active_q[7][31:24];
  assign reg_cfg[PV_CFG_TRFC+:PV_T12_W] = tim_active_q[5][11:0];
  assign reg_cfg[PV_CFG_TXS+:PV_T12_W] = tim_active_q[5][27:16];
  assign reg_cfg[PV_CFG_TREFI+:PV_T16_W] = tim_active_q[6][15:0];
  assign reg_cfg[PV_CFG_TZQ+:PV_T12_W] = tim_active_q[6][27:16];
  assign reg_cfg[PV_CFG_TXPR+:PV_T12_W] = tim_active_q[7][11:0];
  assign reg_cfg[PV_CFG_PD_IDLE+:PV_T16_W] = pwr_q[15:0];
  assign reg_cfg[PV_CFG_MR2+:PV_T16_W] = mr_q[15:0];
  assign reg_cfg[PV_CFG_MR3+:PV_T16_W] = mr_q[31:16];
  assign reg_cfg[PV_CFG_PRIO+:16] = qos_q[15:0];
  assign reg_cfg[PV_CFG_QOS_THR+:4] = qos_q[19:16];
  assign reg_cfg[PV_CFG_WM_HIGH+:6] = sched_q[5:0];
  assign reg_cfg[PV_CFG_WM_LOW+:6] = sched_q[13:8];
  assign reg_cfg[PV_CFG_AGE_CAP+:10] = sched_q[25:16];
  assign reg_cfg[PV_CFG_FULLROW] = ctrl_q[PV_CTRL_FULLROW];
  assign reg_cfg[PV_CFG_PD_EN] = ctrl_q[PV_CTRL_PD_EN];
  assign reg_cfg[PV_CFG_PRED_EN] = ctrl_q[PV_CTRL_PRED_EN];
  assign reg_cfg[PV_CFG_COAL_EN] = ctrl_q[PV_CTRL_COAL_EN];
  assign reg_cfg[PV_CFG_SCRUB_EN] = ctrl_q[PV_CTRL_SCRUB_EN];
  assign reg_cfg[PV_CFG_REF_EN] = ctrl_q[PV_CTRL_REF_EN];

endmodule
