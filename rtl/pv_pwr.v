// Init, refresh, power-down and self-refresh control of the device
module pv_pwr (
    clk,
    rst_n,
    reg_cfg,
    reg_init_start,
    reg_upd_stop,
    bnk_rank_closed,
    bnk_rank_prea_ok,
    bst_rank_quiet,
    que_rank_pend,
    phy_init_complete,
    pwr_sr_req,
    pwr_cmd_valid,
    pwr_cmd_rank,
    pwr_cmd_addr,
    pwr_cmd_next,
    pwr_rank_block,
    pwr_block_next,
    pwr_init_done,
    pwr_quiet,
    pwr_cke,
    pwr_dram_rst_n,
    pwr_init_start,
    pwr_sr_active,
    pwr_pd_rank,
    pwr_sr_ack
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"

  input wire clk;
  input wire rst_n;
  input wire [PV_CFG_W-1:0] reg_cfg;
  input wire reg_init_start;
  input wire reg_upd_stop;
  input wire [PV_RANKS-1:0] bnk_rank_closed;
  input wire [PV_RANKS-1:0] bnk_rank_prea_ok;
  input wire [PV_RANKS-1:0] bst_rank_quiet;
  input wire [PV_RANKS-1:0] que_rank_pend;
  input wire phy_init_complete;
  input wire pwr_sr_req;  // asynchronous, from the SoC
  output reg pwr_cmd_valid;
  output reg [PV_RANK_W-1:0] pwr_cmd_rank;
  output reg [PV_DFI_ADDR_W-1:0] pwr_cmd_addr;
  output wire pwr_cmd_next;  // pwr_cmd_valid of the next cycle
  output wire [PV_RANKS-1:0] pwr_rank_block;
  output wire [PV_RANKS-1:0] pwr_block_next;  // pwr_rank_block of the next cycle
  output wire pwr_init_done;
  output reg pwr_quiet;
  output wire [PV_RANKS-1:0] pwr_cke;
  output wire pwr_dram_rst_n;
  output wire pwr_init_start;
  output wire pwr_sr_active;
  output wire [PV_RANKS-1:0] pwr_pd_rank;
  output wire pwr_sr_ack;

  // SELF-REFRESH REQUEST
  wire sr_want;

  pv_sync #(
      .RESET_VALUE(1'b0)
  ) u_sr_req_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_in (pwr_sr_req),
      .sync_out(sr_want)
  );

  // INIT SEQUENCE
  wire                     init_cmd_valid;
  wire [    PV_RANK_W-1:0] init_cmd_rank;
  wire [PV_DFI_ADDR_W-1:0] init_cmd_addr;
  wire                     init_cmd_next;
  wire [     PV_RANKS-1:0] init_rank_last;
  wire                     init_cke;

  pv_pwr_init u_init (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_cfg           (reg_cfg),
      .reg_init_start    (reg_init_start),
      .reg_upd_stop      (reg_upd_stop),
      .phy_init_complete (phy_init_complete),
      .pwr_init_cmd_valid(init_cmd_valid),
      .pwr_init_cmd_rank (init_cmd_rank),
      .pwr_init_cmd_addr (init_cmd_addr),
      .pwr_init_cmd_next (init_cmd_next),
      .pwr_init_rank_last(init_rank_last),
      .pwr_init_done     (pwr_init_done),
      .pwr_init_start    (pwr_init_start),
      .pwr_dram_rst_n    (pwr_dram_rst_n),
      .pwr_init_cke      (init_cke)
  );

  // REFRESH AND SELF-REFRESH
  wire                     ref_cmd_valid;
  wire [    PV_RANK_W-1:0] ref_cmd_rank;
  wire [PV_DFI_ADDR_W-1:0] ref_cmd_addr;
  wire                     ref_cmd_next;
  wire [     PV_RANKS-1:0] cke_off;

  pv_pwr_ref u_ref (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_cfg           (reg_cfg),
      .reg_upd_stop      (reg_upd_stop),
      .pwr_init_done     (pwr_init_done),
      .pwr_init_rank_last(init_rank_last),
      .pwr_sr_want       (sr_want),
      .bnk_rank_closed   (bnk_rank_closed),
      .bnk_rank_prea_ok  (bnk_rank_prea_ok),
      .bst_rank_quiet    (bst_rank_quiet),
      .que_rank_pend     (que_rank_pend),
      .pwr_ref_cmd_valid (ref_cmd_valid),
      .pwr_ref_cmd_rank  (ref_cmd_rank),
      .pwr_ref_cmd_addr  (ref_cmd_addr),
      .pwr_ref_cmd_next  (ref_cmd_next),
      .pwr_rank_block    (pwr_rank_block),
      .pwr_block_next    (pwr_block_next),
      .pwr_cke_off       (cke_off),
      .pwr_pd_rank       (pwr_pd_rank),
      .pwr_sr_active     (pwr_sr_active),
      .pwr_sr_ack        (pwr_sr_ack)
  );

  // COMMAND OUTPUT
  // The init sequence ends before refresh starts, so the two never issue together.
  always @(*) begin
    pwr_cmd_valid = init_cmd_valid | ref_cmd_valid;
    pwr_cmd_rank  = init_cmd_valid ? init_cmd_rank : ref_cmd_rank;
    pwr_cmd_addr  = init_cmd_valid ? init_cmd_addr : ref_cmd_addr;
  end

  assign pwr_cmd_next = init_cmd_next | ref_cmd_next;

  // Both sequencers decide a cycle ahead of pwr_cmd_next, so a command decided just before the
  // stop still issues in the cycle after the stop rises. Quiet waits for it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_quiet <= 1'b0;
    end else begin
      pwr_quiet <= reg_upd_stop && !pwr_cmd_next;
    end
  end

  assign pwr_cke = {PV_RANKS{init_cke}} & ~cke_off;

endmodule
