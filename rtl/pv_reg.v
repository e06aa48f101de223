// APB4 register block with its clock crossing
module pv_reg (
    clk,
    rst_n,
    pclk,
    presetn,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_pready,
    apb_prdata,
    apb_pslverr,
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
  input wire pclk;
  input wire presetn;
  // APB4
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [PV_APB_ADDR_W-1:0] apb_paddr;
  input wire [PV_APB_DATA_W-1:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  // Protection attributes do not restrict any register.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire apb_pready;
  output wire [PV_APB_DATA_W-1:0] apb_prdata;
  output wire apb_pslverr;

  // CONFIGURATION AND CONTROL
  output wire [PV_CFG_W-1:0] reg_cfg;
  output wire reg_init_start;
  output wire reg_upd_stop;
  output wire irq;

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

  // CROSSING
  wire                     xreq;
  wire [PV_APB_ADDR_W-1:0] xaddr;
  wire                     xwrite;
  wire [PV_APB_DATA_W-1:0] xwdata;
  wire [              3:0] xstrb;
  wire                     xack;
  wire [PV_APB_DATA_W-1:0] xrdata;
  wire                     xerr;
  wire                     xlink;
  wire                     xlinked;

  // APB FRONT END
  pv_reg_apb u_apb (
      .pclk       (pclk),
      .presetn    (presetn),
      .core_rst_n (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pready (apb_pready),
      .apb_prdata (apb_prdata),
      .apb_pslverr(apb_pslverr),
      .reg_xreq   (xreq),
      .reg_xaddr  (xaddr),
      .reg_xwrite (xwrite),
      .reg_xwdata (xwdata),
      .reg_xstrb  (xstrb),
      .reg_xack   (xack),
      .reg_xrdata (xrdata),
      .reg_xerr   (xerr),
      .reg_xlink  (xlink),
      .reg_xlinked(xlinked)
  );

  // REGISTER FILE
  pv_reg_file u_file (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_xreq       (xreq),
      .reg_xaddr      (xaddr),
      .reg_xwrite     (xwrite),
      .reg_xwdata     (xwdata),
      .reg_xstrb      (xstrb),
      .reg_xack       (xack),
      .reg_xrdata     (xrdata),
      .reg_xerr       (xerr),
      .reg_xlink      (xlink),
      .reg_xlinked    (xlinked),
      .reg_cfg        (reg_cfg),
      .reg_init_start (reg_init_start),
      .reg_upd_stop   (reg_upd_stop),
      .irq            (irq),
      .sch_quiet      (sch_quiet),
      .pwr_quiet      (pwr_quiet),
      .phy_idle       (phy_idle),
      .pwr_init_done  (pwr_init_done),
      .pwr_sr_active  (pwr_sr_active),
      .pwr_pd_rank    (pwr_pd_rank),
      .rdp_ce_valid   (rdp_ce_valid),
      .rdp_ce_line    (rdp_ce_line),
      .rdp_ce_info    (rdp_ce_info),
      .rdp_ue_valid   (rdp_ue_valid),
      .rdp_ue_line    (rdp_ue_line),
      .rdp_ue_info    (rdp_ue_info),
      .phy_err_event  (phy_err_event),
      .que_scrub_drop (que_scrub_drop),
      .sch_act_valid  (sch_act_valid),
      .sch_act_mask   (sch_act_mask),
      .phy_rd_beat_cnt(phy_rd_beat_cnt),
      .phy_wr_beat_cnt(phy_wr_beat_cnt)
  );

endmodule
