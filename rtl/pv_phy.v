// DFI command, write and read interface of the controller
module pv_phy (
    clk,
    rst_n,
    reg_cfg,
    sch_cmd_valid,
    sch_cmd_rank,
    sch_cmd_addr,
    sch_col_valid,
    sch_col_phase,
    sch_col_kind,
    sch_col_dest,
    sch_col_mask,
    sch_col_line,
    wdp_wb_valid,
    wdp_wb_beats,
    pwr_cke,
    pwr_dram_rst_n,
    pwr_init_start,
    dfi_reset_n,
    dfi_cke,
    dfi_cs_n,
    dfi_address,
    dfi_wrdata,
    dfi_wrdata_en,
    dfi_rddata_en,
    dfi_rddata,
    dfi_rddata_valid,
    dfi_init_start,
    dfi_init_complete,
    phy_rd_valid,
    phy_rd_kind,
    phy_rd_dest,
    phy_rd_mask,
    phy_rd_line,
    phy_rd_start,
    phy_rd_err,
    phy_rd_lanes,
    phy_err_event,
    phy_rd_pause,
    phy_idle,
    phy_init_complete,
    phy_rd_beat_cnt,
    phy_wr_beat_cnt
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"

  localparam RET_BURSTS = 2;  // read bursts handed to pv_rdp in one cycle
  localparam RET_POS_W = 4;

  input wire clk;
  input wire rst_n;
  input wire [PV_CFG_W-1:0] reg_cfg;

  // COMMANDS FROM THE SCHEDULER
  input wire [PV_PHASES-1:0] sch_cmd_valid;
  input wire [PV_PHASES*PV_RANK_W-1:0] sch_cmd_rank;
  input wire [PV_PHASES*PV_DFI_ADDR_W-1:0] sch_cmd_addr;
  input wire sch_col_valid;
  input wire [PV_PHASE_W-1:0] sch_col_phase;
  input wire [PV_KIND_W-1:0] sch_col_kind;
  input wire [PV_DEST_W-1:0] sch_col_dest;
  input wire [PV_MASK_W-1:0] sch_col_mask;
  input wire [PV_LINE_W-1:0] sch_col_line;

  // WRITE BEATS
  input wire wdp_wb_valid;
  input wire [PV_DFI_BEATS*PV_BEAT_W-1:0] wdp_wb_beats;

  // POWER LEVELS
  input wire [PV_RANKS-1:0] pwr_cke;
  input wire pwr_dram_rst_n;
  input wire pwr_init_start;

  // DFI
  output reg dfi_reset_n;
  output reg [PV_RANKS-1:0] dfi_cke;
  output reg [PV_PHASES*PV_RANKS-1:0] dfi_cs_n;
  output reg [PV_PHASES*PV_DFI_ADDR_W-1:0] dfi_address;
  output wire [PV_DFI_BEATS*PV_BEAT_W-1:0] dfi_wrdata;
  output wire [PV_DFI_BEATS-1:0] dfi_wrdata_en;
  output wire [PV_DFI_BEATS-1:0] dfi_rddata_en;
  input wire [PV_DFI_BEATS*PV_BEAT_W-1:0] dfi_rddata;
  input wire [PV_DFI_BEATS-1:0] dfi_rddata_valid;
  output reg dfi_init_start;
  input wire dfi_init_complete;

  // READ RETURN AND STATUS
  output wire [RET_BURSTS-1:0] phy_rd_valid;
  output wire [RET_BURSTS*PV_KIND_W-1:0] phy_rd_kind;
  output wire [RET_BURSTS*PV_DEST_W-1:0] phy_rd_dest;
  output wire [RET_BURSTS*PV_MASK_W-1:0] phy_rd_mask;
  output wire [RET_BURSTS*PV_LINE_W-1:0] phy_rd_line;
  output wire [RET_BURSTS*RET_POS_W-1:0] phy_rd_start;
  output wire [RET_BURSTS-1:0] phy_rd_err;
  output wire [PV_DFI_BEATS*PV_BEAT_W-1:0] phy_rd_lanes;
  output wire phy_err_event;
  output wire phy_rd_pause;
  output reg phy_idle;
  output reg phy_init_complete;
  output wire [3:0] phy_rd_beat_cnt;
  output reg [3:0] phy_wr_beat_cnt;

  integer phase;
  integer lane;

  // COMMAND REGISTER
  reg [PV_PHASES*PV_RANKS-1:0] cs_n_next;
  reg [PV_PHASES*PV_DFI_ADDR_W-1:0] address_next;

  always @(*) begin
    for (phase = 0; phase < PV_PHASES; phase = phase + 1) begin
      cs_n_next[phase*PV_RANKS+:PV_RANKS] = ~({{(PV_RANKS - 1) {1'b0}}, sch_cmd_valid[phase]} <<
                                              sch_cmd_rank[phase*PV_RANK_W+:PV_RANK_W]);
      address_next[phase*PV_DFI_ADDR_W+:PV_DFI_ADDR_W] =
          sch_cmd_valid[phase] ? sch_cmd_addr[phase*PV_DFI_ADDR_W+:PV_DFI_ADDR_W] :
          {PV_DFI_ADDR_W{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfi_cs_n          <= {(PV_PHASES * PV_RANKS) {1'b1}};
      dfi_address       <= {(PV_PHASES * PV_DFI_ADDR_W) {1'b0}};
      dfi_cke           <= {PV_RANKS{1'b0}};
      dfi_reset_n       <= 1'b0;
      dfi_init_start    <= 1'b0;
      phy_init_complete <= 1'b0;
    end else begin
      dfi_cs_n          <= cs_n_next;
      dfi_address       <= address_next;
      dfi_cke           <= pwr_cke;
      dfi_reset_n       <= pwr_dram_rst_n;
      dfi_init_start    <= pwr_init_start;
      phy_init_complete <= dfi_init_complete;
    end
  end

  // COLUMN COMMAND REGISTER
  reg                  col_valid_q;
  reg [PV_PHASE_W-1:0] col_phase_q;
  reg [ PV_KIND_W-1:0] col_kind_q;
  reg [ PV_DEST_W-1:0] col_dest_q;
  reg [ PV_MASK_W-1:0] col_mask_q;
  reg [ PV_LINE_W-1:0] col_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_valid_q <= 1'b0;
      col_phase_q <= {PV_PHASE_W{1'b0}};
      col_kind_q  <= PV_KIND_RD;
      col_dest_q  <= {PV_DEST_W{1'b0}};
      col_mask_q  <= {PV_MASK_W{1'b0}};
      col_line_q  <= {PV_LINE_W{1'b0}};
    end else begin
      col_valid_q <= sch_col_valid;
      if (sch_col_valid) begin
        col_phase_q <= sch_col_phase;
        col_kind_q  <= sch_col_kind;
        col_dest_q  <= sch_col_dest;
        col_mask_q  <= sch_col_mask;
        col_line_q  <= sch_col_line;
      end
    end
  end

  wire col_write = col_valid_q && (col_kind_q == PV_KIND_WR);
  wire col_read = col_valid_q && (col_kind_q != PV_KIND_WR);

  // WRITE PATH
  wire wr_busy;

  pv_phy_wr u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_cfg       (reg_cfg),
      .phy_wcmd_valid(col_write),
      .phy_wcmd_phase(col_phase_q),
      .phy_wcmd_mask (col_mask_q),
      .wdp_wb_valid  (wdp_wb_valid),
      .wdp_wb_beats  (wdp_wb_beats),
      .dfi_wrdata    (dfi_wrdata),
      .dfi_wrdata_en (dfi_wrdata_en),
      .phy_wr_busy   (wr_busy)
  );

  // READ PATH
  wire rd_busy;

  pv_phy_rd u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_cfg         (reg_cfg),
      .phy_rcmd_valid  (col_read),
      .phy_rcmd_phase  (col_phase_q),
      .phy_rcmd_kind   (col_kind_q),
      .phy_rcmd_dest   (col_dest_q),
      .phy_rcmd_mask   (col_mask_q),
      .phy_rcmd_line   (col_line_q),
      .dfi_rddata      (dfi_rddata),
      .dfi_rddata_valid(dfi_rddata_valid),
      .dfi_rddata_en   (dfi_rddata_en),
      .phy_rd_valid    (phy_rd_valid),
      .phy_rd_kind     (phy_rd_kind),
      .phy_rd_dest     (phy_rd_dest),
      .phy_rd_mask     (phy_rd_mask),
      .phy_rd_line     (phy_rd_line),
      .phy_rd_start    (phy_rd_start),
      .phy_rd_err      (phy_rd_err),
      .phy_rd_lanes    (phy_rd_lanes),
      .phy_err_event   (phy_err_event),
      .phy_rd_pause    (phy_rd_pause),
      .phy_rd_beat_cnt (phy_rd_beat_cnt),
      .phy_rd_busy     (rd_busy)
  );

  // STATUS
  reg [3:0] wr_beats_sent;

  always @(*) begin
    wr_beats_sent = 4'd0;
    for (lane = 0; lane < PV_DFI_BEATS; lane = lane + 1) begin
      wr_beats_sent = wr_beats_sent + {3'd0, dfi_wrdata_en[lane]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_idle        <= 1'b0;
      phy_wr_beat_cnt <= 4'd0;
    end else begin
      phy_idle        <= !sch_col_valid && !col_valid_q && !wr_busy && !rd_busy;
      phy_wr_beat_cnt <= wr_beats_sent;
    end
  end

endmodule
