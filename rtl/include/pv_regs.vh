// APB register map and the configuration bus

// OFFSETS
localparam PV_APB_ADDR_W = 12;
localparam PV_APB_DATA_W = 32;

localparam [11:0] PV_REG_ID        = 12'h000;
localparam [11:0] PV_REG_CTRL      = 12'h004;
localparam [11:0] PV_REG_STATUS    = 12'h008;
localparam [11:0] PV_REG_IRQ_STAT  = 12'h00C;
localparam [11:0] PV_REG_IRQ_EN    = 12'h010;
localparam [11:0] PV_REG_TIM0      = 12'h020;
localparam [11:0] PV_REG_TIM1      = 12'h024;
localparam [11:0] PV_REG_TIM2      = 12'h028;
localparam [11:0] PV_REG_TIM3      = 12'h02C;
localparam [11:0] PV_REG_TIM4      = 12'h030;
localparam [11:0] PV_REG_TIM5      = 12'h034;
localparam [11:0] PV_REG_TIM6      = 12'h038;
localparam [11:0] PV_REG_TIM7      = 12'h03C;
localparam [11:0] PV_REG_PWR       = 12'h040;
localparam [11:0] PV_REG_MR        = 12'h044;
localparam [11:0] PV_REG_QOS       = 12'h048;
localparam [11:0] PV_REG_SCHED     = 12'h04C;
localparam [11:0] PV_REG_CE_ADDR   = 12'h060;
localparam [11:0] PV_REG_CE_INFO   = 12'h064;
localparam [11:0] PV_REG_UE_ADDR   = 12'h068;
localparam [11:0] PV_REG_UE_INFO   = 12'h06C;
localparam [11:0] PV_REG_CE_CNT    = 12'h070;
localparam [11:0] PV_REG_UE_CNT    = 12'h074;
localparam [11:0] PV_REG_PHY_CNT   = 12'h078;
localparam [11:0] PV_REG_DROP_CNT  = 12'h07C;
localparam [11:0] PV_REG_ACT_CNT1  = 12'h080;   // eight counters, 0x080 to 0x09C, one per sector count
localparam [11:0] PV_REG_RD_BEATS  = 12'h0A0;
localparam [11:0] PV_REG_WR_BEATS  = 12'h0A4;

localparam [31:0] PV_ID_VALUE = 32'h5056_0100;

// CTRL FIELDS
localparam PV_CTRL_INIT    = 0;   // write 1 starts the init sequence
localparam PV_CTRL_UPDATE  = 1;   // write 1 copies the shadow timing registers
localparam PV_CTRL_FULLROW = 2;
localparam PV_CTRL_PD_EN   = 3;
localparam PV_CTRL_PRED_EN = 4;
localparam PV_CTRL_COAL_EN = 5;
localparam PV_CTRL_SCRUB_EN = 6;
localparam PV_CTRL_REF_EN  = 7;

// STATUS FIELDS
localparam PV_STAT_INIT_DONE = 0;
localparam PV_STAT_UPD_BUSY  = 1;
localparam PV_STAT_SR        = 2;
localparam PV_STAT_PD_LSB    = 4;   // one bit per rank

// INTERRUPT CAUSES
localparam PV_IRQ_W     = 4;
localparam PV_IRQ_CE    = 0;
localparam PV_IRQ_UE    = 1;
localparam PV_IRQ_PHY   = 2;
localparam PV_IRQ_DROP  = 3;

// CONFIGURATION BUS
// pv_reg drives one packed bus of the active register values. Timing fields count device clocks.
localparam PV_T_W = 8;
localparam PV_CFG_TRCD    = 0;
localparam PV_CFG_TRP     = 8;
localparam PV_CFG_TRAS    = 16;
localparam PV_CFG_TRC     = 24;
localparam PV_CFG_TRRD_S  = 32;
localparam PV_CFG_TRRD_L  = 40;
localparam PV_CFG_TFAW    = 48;
localparam PV_CFG_TRTP    = 56;
localparam PV_CFG_TWR     = 64;
localparam PV_CFG_TCCD_S  = 72;
localparam PV_CFG_TCCD_L  = 80;
localparam PV_CFG_TWTR_S  = 88;
localparam PV_CFG_TWTR_L  = 96;
localparam PV_CFG_TRTW    = 104;
localparam PV_CFG_TRTRS   = 112;
localparam PV_CFG_TMRD    = 120;
localparam PV_CFG_CL      = 128;
localparam PV_CFG_CWL     = 136;
localparam PV_CFG_RDLAT   = 144;
localparam PV_CFG_WRLAT   = 152;
localparam PV_CFG_TXP     = 160;
localparam PV_CFG_TCKE    = 168;
localparam PV_CFG_TRFC    = 176;   // 12 bits
localparam PV_CFG_TXS     = 188;   // 12 bits
localparam PV_CFG_TREFI   = 200;   // 16 bits
localparam PV_CFG_TZQ     = 216;   // 12 bits
localparam PV_CFG_TXPR    = 228;   // 12 bits
localparam PV_CFG_PD_IDLE = 240;   // 16 bits, controller cycles
localparam PV_CFG_MR2     = 256;   // 16 bits
localparam PV_CFG_MR3     = 272;   // 16 bits
localparam PV_CFG_PRIO    = 288;   // 4 bits per port
localparam PV_CFG_WM_HIGH = 304;   // 6 bits
localparam PV_CFG_WM_LOW  = 310;   // 6 bits
localparam PV_CFG_AGE_CAP = 316;   // 10 bits, controller cycles
localparam PV_CFG_FULLROW = 326;
localparam PV_CFG_PD_EN   = 327;
localparam PV_CFG_PRED_EN = 328;
localparam PV_CFG_COAL_EN = 329;
localparam PV_CFG_SCRUB_EN = 330;
localparam PV_CFG_REF_EN  = 331;
localparam PV_CFG_QOS_THR = 332;   // 4 bits, scheduler class threshold
localparam PV_CFG_W       = 336;

localparam PV_T12_W = 12;
localparam PV_T16_W = 16;
