// Four-port AXI4 controller for one channel of sectored DRAM
module pv_top (
    // CORE CLOCK AND RESET
    input  wire         clk,
    input  wire         rst_n,

    // AXI4 SLAVE PORTS, PORT p IN SLICE p
    input  wire [  4-1:0] axi_awvalid,
    output wire [  4-1:0] axi_awready,
    input  wire [4*8-1:0] axi_awid,
    input  wire [4*35-1:0] axi_awaddr,
    input  wire [4*8-1:0] axi_awlen,
    input  wire [4*3-1:0] axi_awsize,
    input  wire [4*2-1:0] axi_awburst,
    input  wire [  4-1:0] axi_awlock,
    input  wire [4*4-1:0] axi_awcache,
    input  wire [4*3-1:0] axi_awprot,
    input  wire [4*4-1:0] axi_awqos,
    input  wire [4*9-1:0] axi_awuser,
    input  wire [  4-1:0] axi_wvalid,
    output wire [  4-1:0] axi_wready,
    input  wire [4*256-1:0] axi_wdata,
    input  wire [4*32-1:0] axi_wstrb,
    input  wire [  4-1:0] axi_wlast,
    output wire [  4-1:0] axi_bvalid,
    input  wire [  4-1:0] axi_bready,
    output wire [4*8-1:0] axi_bid,
    output wire [4*2-1:0] axi_bresp,
    input  wire [  4-1:0] axi_arvalid,
    output wire [  4-1:0] axi_arready,
    input  wire [4*8-1:0] axi_arid,
    input  wire [4*35-1:0] axi_araddr,
    input  wire [4*8-1:0] axi_arlen,
    input  wire [4*3-1:0] axi_arsize,
    input  wire [4*2-1:0] axi_arburst,
    input  wire [  4-1:0] axi_arlock,
    input  wire [4*4-1:0] axi_arcache,
    input  wire [4*3-1:0] axi_arprot,
    input  wire [4*4-1:0] axi_arqos,
    input  wire [4*24-1:0] axi_aruser,
    output wire [  4-1:0] axi_rvalid,
    input  wire [  4-1:0] axi_rready,
    output wire [4*8-1:0] axi_rid,
    output wire [4*256-1:0] axi_rdata,
    output wire [4*2-1:0] axi_rresp,
    output wire [  4-1:0] axi_rlast,
    output wire [4*8-1:0] axi_ruser,

    // APB4 ON ITS OWN CLOCK
    input  wire         pclk,
    input  wire         presetn,
    input  wire         apb_psel,
    input  wire         apb_penable,
    input  wire         apb_pwrite,
    input  wire [ 11:0] apb_paddr,
    input  wire [ 31:0] apb_pwdata,
    input  wire [  3:0] apb_pstrb,
    input  wire [  2:0] apb_pprot,
    output wire         apb_pready,
    output wire [ 31:0] apb_prdata,
    output wire         apb_pslverr,

    // DFI, PHASE p OF A CYCLE IN SLICE p
    output wire         dfi_reset_n,
    output wire [  3:0] dfi_cke,
    output wire [4*4-1:0] dfi_cs_n,
    output wire [4*24-1:0] dfi_address,
    output wire [8*72-1:0] dfi_wrdata,
    output wire [  7:0] dfi_wrdata_en,
    output wire [  7:0] dfi_rddata_en,
    input  wire [8*72-1:0] dfi_rddata,
    input  wire [  7:0] dfi_rddata_valid,
    output wire         dfi_init_start,
    input  wire         dfi_init_complete,

    // SOC POWER CONTROLLER AND INTERRUPT
    input  wire         pwr_sr_req,
    output wire         pwr_sr_ack,
    output wire         irq
);

`include "pv_cfg.vh"
`include "pv_cmd.vh"
`include "pv_regs.vh"
`include "pv_sch_cand.vh"
`include "pv_timer.vh"

  localparam RET_BURSTS = 2;  // read bursts from pv_phy and completions from pv_rdp a cycle
  localparam PORT_CPL = 4;  // completion channels of pv_port
  localparam RET_POS_W = 4;

  // RESETS
  wire core_rst_n;
  wire apb_rst_n;

  pv_rst_sync u_core_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_rst_n)
  );

  pv_rst_sync u_apb_rst_sync (
      .clk      (pclk),
      .rst_in_n (presetn),
      .rst_out_n(apb_rst_n)
  );

  // CONFIGURATION
  wire [PV_CFG_W-1:0] reg_cfg;
  wire                reg_init_start;
  wire                reg_upd_stop;

  // PORT TO MSK, READ LINES
  wire [PV_PORTS-1:0]            port_ar_valid;
  wire [PV_PORTS*PV_LINE_W-1:0]  port_ar_line;
  wire [PV_PORTS*PV_MASK_W-1:0]  port_ar_mask;
  wire [PV_PORTS*PV_SIG_W-1:0]   port_ar_sig;
  wire [PV_PORTS*PV_AXI_QOS_W-1:0] port_ar_qos;
  wire [PV_PORTS*PV_TAG_W-1:0]   port_ar_tag;
  wire [PV_PORTS-1:0]            msk_ar_ready;

  // PORT TO QUE, WRITE LINES
  wire [PV_PORTS-1:0]               port_aw_valid;
  wire [PV_PORTS*PV_LINE_W-1:0]     port_aw_line;
  wire [PV_PORTS*PV_LINE_STRB_W-1:0] port_aw_strb;
  wire [PV_PORTS*PV_LINE_DATA_W-1:0] port_aw_data;
  wire [PV_PORTS-1:0]               port_aw_poison;
  wire [PV_PORTS*PV_AXI_QOS_W-1:0]  port_aw_qos;
  wire [PV_PORTS-1:0]               que_aw_ready;
  wire [PV_PORTS-1:0]               que_aw_done;

  // READ INSERTION REPORT, QUE TO PORTS AND RDP
  wire                 que_rins_valid;
  wire [PV_PORT_W-1:0] que_rins_port;
  wire [ PV_TAG_W-1:0] que_rins_tag;
  wire [PV_SLOT_W-1:0] que_rins_slot;
  wire                 que_rins_new;
  wire [PV_MASK_W-1:0] que_rins_mask;
  wire [PV_MASK_W-1:0] que_rins_dram;

  // SLOT AVAILABILITY, RDP TO QUE
  wire                 rdp_free_valid;
  wire [PV_SLOT_W-1:0] rdp_free_slot;
  wire [ PV_PORTS-1:0] rdp_port_room;
  wire                 rdp_cfifo_ready;

  // LINE DELIVERY, RDP AND PORTS
  wire [     PV_SLOTS-1:0] rdp_slot_done;
  wire [               RET_BURSTS-1:0] rdp_cpl_valid;
  wire [     RET_BURSTS*PV_SLOT_W-1:0] rdp_cpl_slot;
  wire [RET_BURSTS*PV_LINE_DATA_W-1:0] rdp_cpl_data;
  wire [     RET_BURSTS*PV_MASK_W-1:0] rdp_cpl_err;
  wire [     RET_BURSTS*PV_MASK_W-1:0] rdp_cpl_mask;
  wire [                 PORT_CPL-1:0] port_cpl_valid;
  wire [       PORT_CPL*PV_SLOT_W-1:0] port_cpl_slot;
  wire [  PORT_CPL*PV_LINE_DATA_W-1:0] port_cpl_data;
  wire [       PORT_CPL*PV_MASK_W-1:0] port_cpl_err;
  wire [       PORT_CPL*PV_MASK_W-1:0] port_cpl_mask;
  wire [     PV_PORTS-1:0] port_lrd_valid;
  wire [PV_PORTS*PV_SLOT_W-1:0] port_lrd_slot;
  wire [     PV_PORTS-1:0] rdp_lrd_ready;
  wire [     PV_PORTS-1:0] rdp_lrd_valid;
  wire [PV_LINE_DATA_W-1:0] rdp_lrd_data;
  wire [    PV_MASK_W-1:0] rdp_lrd_err;
  wire [    PV_MASK_W-1:0] rdp_lrd_mask;
  wire [     PV_PORTS-1:0] port_rel_valid;
  wire [PV_PORTS*PV_SLOT_W-1:0] port_rel_slot;

  // WRITE BUFFER, QUE AND WDP
  wire                      que_wm_valid;
  wire [      PV_WQ_W-1:0]  que_wm_entry;
  wire                      que_wm_alloc;
  wire [PV_LINE_STRB_W-1:0] que_wm_strb;
  wire [PV_LINE_DATA_W-1:0] que_wm_data;
  wire                      que_wm_poison;
  wire                      que_cpy_valid;
  wire [      PV_WQ_W-1:0]  que_cpy_entry;
  wire [    PV_SLOT_W-1:0]  que_cpy_slot;
  wire [    PV_MASK_W-1:0]  que_cpy_mask;
  wire [PV_WQ_DEPTH*PV_WORDS-1:0] wdp_word_full;
  wire [PV_WQ_DEPTH*PV_WORDS-1:0] wdp_word_part;
  wire [PV_WQ_DEPTH*PV_WORDS-1:0] wdp_word_any;
  wire                      wdp_fill_done;
  wire [      PV_WQ_W-1:0]  wdp_fill_done_entry;
  wire                      wdp_wr_stall;

  // COPY FIFO, WDP TO RDP
  wire                      wdp_cpy_valid;
  wire [    PV_SLOT_W-1:0]  wdp_cpy_slot;
  wire [    PV_MASK_W-1:0]  wdp_cpy_mask;
  wire [PV_LINE_DATA_W-1:0] wdp_cpy_data;
  wire [    PV_MASK_W-1:0]  wdp_cpy_poison;

  // RMW FILL, RDP TO WDP AND QUE
  wire                      rdp_fill_valid;
  wire [      PV_WQ_W-1:0]  rdp_fill_entry;
  wire [    PV_MASK_W-1:0]  rdp_fill_mask;
  wire [PV_LINE_DATA_W-1:0] rdp_fill_data;
  wire [    PV_MASK_W-1:0]  rdp_fill_ue;
  wire                      rdp_fill_phyerr;

  // SCRUB REQUEST, RDP TO QUE
  wire                 rdp_scrub_valid;
  wire [PV_LINE_W-1:0] rdp_scrub_line;
  wire [PV_MASK_W-1:0] rdp_scrub_mask;
  wire                 que_scrub_drop;

  // QUEUE VIEW, QUE TO SCH
  wire [PV_RQ_DEPTH-1:0]            que_rq_valid;
  wire [PV_RQ_DEPTH-1:0]            que_rq_out;
  wire [PV_RQ_DEPTH-1:0]            que_rq_capped;
  wire [PV_RQ_DEPTH-1:0]            que_rq_both;
  wire [PV_RQ_DEPTH*PV_BANK_W-1:0]  que_rq_bank;
  wire [PV_RQ_DEPTH*PV_ROW_W-1:0]   que_rq_row;
  wire [PV_RQ_DEPTH*PV_COL_W-1:0]   que_rq_col;
  wire [PV_RQ_DEPTH*PV_MASK_W-1:0]  que_rq_mask;
  wire [PV_RQ_DEPTH*PV_MASK_W-1:0]  que_rq_pred;
  wire [PV_RQ_DEPTH*PV_SLOT_W-1:0]  que_rq_slot;
  wire [PV_RQ_DEPTH*PV_AXI_QOS_W-1:0] que_rq_qos;
  wire                              que_rq_new;
  wire [PV_RQ_W-1:0]                que_rq_new_entry;
  wire [PV_BANK_W-1:0]              que_rq_new_bank;
  wire [PV_ROW_W-1:0]               que_rq_new_row;
  wire [PV_MASK_W-1:0]              que_rq_new_mask;
  wire [PV_MASK_W-1:0]              que_rq_new_pred;
  wire [PV_AXI_QOS_W-1:0]           que_rq_new_qos;
  wire [PV_WQ_DEPTH-1:0]            que_wq_valid;
  wire [PV_WQ_DEPTH-1:0]            que_wq_out;
  wire [PV_WQ_DEPTH-1:0]            que_wq_ready;
  wire [PV_WQ_DEPTH-1:0]            que_wq_rmw;
  wire                              que_wq_rmw_room;
  wire [PV_WQ_DEPTH-1:0]            que_wq_capped;
  wire [PV_WQ_DEPTH-1:0]            que_wq_alloc;
  wire [PV_WQ_DEPTH*PV_BANK_W-1:0]  que_wq_bank;
  wire [PV_WQ_DEPTH*PV_ROW_W-1:0]   que_wq_row;
  wire [PV_WQ_DEPTH*PV_COL_W-1:0]   que_wq_col;
  wire [PV_WQ_DEPTH*PV_MASK_W-1:0]  que_wq_mask;
  wire [PV_WQ_DEPTH*PV_MASK_W-1:0]  que_wq_rmw_mask;
  wire [PV_WQ_DEPTH*PV_AXI_QOS_W-1:0] que_wq_qos;
  wire [PV_WQ_W:0]                  que_wq_count;
  wire [PV_RANKS-1:0]               que_rank_pend;

  // ISSUED COMMANDS, SCH TO PHY AND THE DATA PATH
  wire [PV_PHASES-1:0]               sch_cmd_valid;
  wire [PV_PHASES*PV_RANK_W-1:0]     sch_cmd_rank;
  wire [PV_PHASES*PV_DFI_ADDR_W-1:0] sch_cmd_addr;
  wire                  sch_col_valid;
  wire [PV_PHASE_W-1:0] sch_col_phase;
  wire [ PV_KIND_W-1:0] sch_col_kind;
  wire [   PV_RQ_W-1:0] sch_col_entry;
  wire [ PV_DEST_W-1:0] sch_col_dest;
  wire [ PV_MASK_W-1:0] sch_col_mask;
  wire [ PV_LINE_W-1:0] sch_col_line;
  wire                  sch_pick_col_valid;
  wire                  sch_pick_col_wq;
  wire [   PV_RQ_W-1:0] sch_pick_col_entry;
  wire                  sch_act_valid;
  wire [ PV_MASK_W-1:0] sch_act_mask;
  wire                  sch_quiet;

  // POWER AND REFRESH
  wire                     pwr_cmd_valid;
  wire [    PV_RANK_W-1:0] pwr_cmd_rank;
  wire [PV_DFI_ADDR_W-1:0] pwr_cmd_addr;
  wire                     pwr_cmd_next;
  wire [     PV_RANKS-1:0] pwr_rank_block;
  wire [     PV_RANKS-1:0] pwr_block_next;
  wire                     pwr_init_done;
  wire                     pwr_quiet;
  wire [     PV_RANKS-1:0] pwr_cke;
  wire                     pwr_dram_rst_n;
  wire                     pwr_init_start;
  wire                     pwr_sr_active;
  wire [     PV_RANKS-1:0] pwr_pd_rank;
  wire [     PV_RANKS-1:0] bnk_rank_closed;
  wire [     PV_RANKS-1:0] bnk_rank_prea_ok;
  wire [     PV_RANKS-1:0] bst_rank_quiet;

  // DATA BEATS AND RETURN PATH
  wire                        wdp_wb_valid;
  wire [PV_DFI_BEATS*PV_BEAT_W-1:0] wdp_wb_beats;
  wire [           RET_BURSTS-1:0] phy_rd_valid;
  wire [ RET_BURSTS*PV_KIND_W-1:0] phy_rd_kind;
  wire [ RET_BURSTS*PV_DEST_W-1:0] phy_rd_dest;
  wire [ RET_BURSTS*PV_MASK_W-1:0] phy_rd_mask;
  wire [ RET_BURSTS*PV_LINE_W-1:0] phy_rd_line;
  wire [ RET_BURSTS*RET_POS_W-1:0] phy_rd_start;
  wire [           RET_BURSTS-1:0] phy_rd_err;
  wire [PV_DFI_BEATS*PV_BEAT_W-1:0] phy_rd_lanes;
  wire                        phy_err_event;
  wire                        phy_rd_pause;
  wire                        phy_idle;
  wire                        phy_init_complete;
  wire [                 3:0] phy_rd_beat_cnt;
  wire [                 3:0] phy_wr_beat_cnt;
  wire                        rdp_skip_rd;
  wire                        rdp_skip_next;

  // ERROR EVENTS TO REG
  wire                 rdp_ce_valid;
  wire [PV_LINE_W-1:0] rdp_ce_line;
  wire [         15:0] rdp_ce_info;
  wire                 rdp_ue_valid;
  wire [PV_LINE_W-1:0] rdp_ue_line;
  wire [         15:0] rdp_ue_info;

  // COMPLETION CHANNELS TO THE PORTS
  // pv_port takes four channels and pv_rdp drives two, so the others are tied off.
  assign port_cpl_valid = {{(PORT_CPL - RET_BURSTS) {1'b0}}, rdp_cpl_valid};
  assign port_cpl_slot  = {{((PORT_CPL - RET_BURSTS) * PV_SLOT_W) {1'b0}}, rdp_cpl_slot};
  assign port_cpl_data  = {{((PORT_CPL - RET_BURSTS) * PV_LINE_DATA_W) {1'b0}}, rdp_cpl_data};
  assign port_cpl_err   = {{((PORT_CPL - RET_BURSTS) * PV_MASK_W) {1'b0}}, rdp_cpl_err};
  assign port_cpl_mask  = {{((PORT_CPL - RET_BURSTS) * PV_MASK_W) {1'b0}}, rdp_cpl_mask};

  // AXI PORTS
  genvar port_idx;
  generate
    for (port_idx = 0; port_idx < PV_PORTS; port_idx = port_idx + 1) begin : g_port
      pv_port #(
          .PORT_INDEX(port_idx)
      ) u_port (
          .clk           (clk),
          .rst_n         (core_rst_n),
          .reg_cfg       (reg_cfg),
          .axi_awvalid   (axi_awvalid[port_idx]),
          .axi_awready   (axi_awready[port_idx]),
          .axi_awid      (axi_awid[port_idx*8+:8]),
          .axi_awaddr    (axi_awaddr[port_idx*35+:35]),
          .axi_awlen     (axi_awlen[port_idx*8+:8]),
          .axi_awsize    (axi_awsize[port_idx*3+:3]),
          .axi_awburst   (axi_awburst[port_idx*2+:2]),
          .axi_awlock    (axi_awlock[port_idx]),
          .axi_awcache   (axi_awcache[port_idx*4+:4]),
          .axi_awprot    (axi_awprot[port_idx*3+:3]),
          .axi_awqos     (axi_awqos[port_idx*4+:4]),
          .axi_awuser    (axi_awuser[port_idx*9+:9]),
          .axi_wvalid    (axi_wvalid[port_idx]),
          .axi_wready    (axi_wready[port_idx]),
          .axi_wdata     (axi_wdata[port_idx*256+:256]),
          .axi_wstrb     (axi_wstrb[port_idx*32+:32]),
          .axi_wlast     (axi_wlast[port_idx]),
          .axi_bvalid    (axi_bvalid[port_idx]),
          .axi_bready    (axi_bready[port_idx]),
          .axi_bid       (axi_bid[port_idx*8+:8]),
          .axi_bresp     (axi_bresp[port_idx*2+:2]),
          .axi_arvalid   (axi_arvalid[port_idx]),
          .axi_arready   (axi_arready[port_idx]),
          .axi_arid      (axi_arid[port_idx*8+:8]),
          .axi_araddr    (axi_araddr[port_idx*35+:35]),
          .axi_arlen     (axi_arlen[port_idx*8+:8]),
          .axi_arsize    (axi_arsize[port_idx*3+:3]),
          .axi_arburst   (axi_arburst[port_idx*2+:2]),
          .axi_arlock    (axi_arlock[port_idx]),
          .axi_arcache   (axi_arcache[port_idx*4+:4]),
          .axi_arprot    (axi_arprot[port_idx*3+:3]),
          .axi_arqos     (axi_arqos[port_idx*4+:4]),
          .axi_aruser    (axi_aruser[port_idx*24+:24]),
          .axi_rvalid    (axi_rvalid[port_idx]),
          .axi_rready    (axi_rready[port_idx]),
          .axi_rid       (axi_rid[port_idx*8+:8]),
          .axi_rdata     (axi_rdata[port_idx*256+:256]),
          .axi_rresp     (axi_rresp[port_idx*2+:2]),
          .axi_rlast     (axi_rlast[port_idx]),
          .axi_ruser     (axi_ruser[port_idx*8+:8]),
          .port_ar_valid (port_ar_valid[port_idx]),
          .port_ar_line  (port_ar_line[port_idx*PV_LINE_W+:PV_LINE_W]),
          .port_ar_mask  (port_ar_mask[port_idx*PV_MASK_W+:PV_MASK_W]),
          .port_ar_sig   (port_ar_sig[port_idx*PV_SIG_W+:PV_SIG_W]),
          .port_ar_qos   (port_ar_qos[port_idx*PV_AXI_QOS_W+:PV_AXI_QOS_W]),
          .port_ar_tag   (port_ar_tag[port_idx*PV_TAG_W+:PV_TAG_W]),
          .msk_ar_ready  (msk_ar_ready[port_idx]),
          .port_aw_valid (port_aw_valid[port_idx]),
          .port_aw_line  (port_aw_line[port_idx*PV_LINE_W+:PV_LINE_W]),
          .port_aw_strb  (port_aw_strb[port_idx*PV_LINE_STRB_W+:PV_LINE_STRB_W]),
          .port_aw_data  (port_aw_data[port_idx*PV_LINE_DATA_W+:PV_LINE_DATA_W]),
          .port_aw_poison(port_aw_poison[port_idx]),
          .port_aw_qos   (port_aw_qos[port_idx*PV_AXI_QOS_W+:PV_AXI_QOS_W]),
          .que_aw_ready  (que_aw_ready[port_idx]),
          .que_aw_done   (que_aw_done[port_idx]),
          .que_rins_valid(que_rins_valid),
          .que_rins_port (que_rins_port),
          .que_rins_tag  (que_rins_tag),
          .que_rins_slot (que_rins_slot),
          .rdp_slot_done (rdp_slot_done),
          .rdp_cpl_valid (port_cpl_valid),
          .rdp_cpl_slot  (port_cpl_slot),
          .rdp_cpl_data  (port_cpl_data),
          .rdp_cpl_err   (port_cpl_err),
          .rdp_cpl_mask  (port_cpl_mask),
          .port_lrd_valid(port_lrd_valid[port_idx]),
          .port_lrd_slot (port_lrd_slot[port_idx*PV_SLOT_W+:PV_SLOT_W]),
          .rdp_lrd_ready (rdp_lrd_ready[port_idx]),
          .rdp_lrd_valid (rdp_lrd_valid[port_idx]),
          .rdp_lrd_data  (rdp_lrd_data),
          .rdp_lrd_err   (rdp_lrd_err),
          .rdp_lrd_mask  (rdp_lrd_mask),
          .port_rel_valid(port_rel_valid[port_idx]),
          .port_rel_slot (port_rel_slot[port_idx*PV_SLOT_W+:PV_SLOT_W])
      );
    end
  endgenerate

  // READ INSERTION, MSK TO QUE
  wire                    msk_ins_valid;
  wire [   PV_PORT_W-1:0] msk_ins_port;
  wire [   PV_LINE_W-1:0] msk_ins_line;
  wire [   PV_MASK_W-1:0] msk_ins_mask;
  wire [   PV_MASK_W-1:0] msk_ins_pred;
  wire [PV_AXI_QOS_W-1:0] msk_ins_qos;
  wire [    PV_TAG_W-1:0] msk_ins_tag;
  wire                    msk_ins_kill;
  wire                    que_ins_fail;
  wire                    que_ins_wait;
  wire [     PV_WQ_W-1:0] que_ins_wait_entry;

  // READ ARBITRATION AND PREDICTOR
  pv_msk u_msk (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .reg_cfg            (reg_cfg),
      .port_ar_valid      (port_ar_valid),
      .port_ar_line       (port_ar_line),
      .port_ar_mask       (port_ar_mask),
      .port_ar_sig        (port_ar_sig),
      .port_ar_qos        (port_ar_qos),
      .port_ar_tag        (port_ar_tag),
      .msk_ar_ready       (msk_ar_ready),
      .msk_ins_valid      (msk_ins_valid),
      .msk_ins_port       (msk_ins_port),
      .msk_ins_line       (msk_ins_line),
      .msk_ins_mask       (msk_ins_mask),
      .msk_ins_pred       (msk_ins_pred),
      .msk_ins_qos        (msk_ins_qos),
      .msk_ins_tag        (msk_ins_tag),
      .msk_ins_kill       (msk_ins_kill),
      .que_ins_fail       (que_ins_fail),
      .que_ins_wait       (que_ins_wait),
      .que_ins_wait_entry (que_ins_wait_entry),
      .que_rins_valid     (que_rins_valid),
      .que_rins_mask      (que_rins_mask),
      .que_wq_valid       (que_wq_valid),
      .wdp_fill_done      (wdp_fill_done),
      .wdp_fill_done_entry(wdp_fill_done_entry),
      .rdp_port_room      (rdp_port_room),
      .rdp_free_valid     (rdp_free_valid)
  );

  // READ AND WRITE QUEUES
  pv_que u_que (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .reg_cfg            (reg_cfg),
      .port_aw_valid      (port_aw_valid),
      .port_aw_line       (port_aw_line),
      .port_aw_strb       (port_aw_strb),
      .port_aw_data       (port_aw_data),
      .port_aw_poison     (port_aw_poison),
      .port_aw_qos        (port_aw_qos),
      .que_aw_ready       (que_aw_ready),
      .que_aw_done        (que_aw_done),
      .msk_ins_valid      (msk_ins_valid),
      .msk_ins_port       (msk_ins_port),
      .msk_ins_line       (msk_ins_line),
      .msk_ins_mask       (msk_ins_mask),
      .msk_ins_pred       (msk_ins_pred),
      .msk_ins_qos        (msk_ins_qos),
      .msk_ins_tag        (msk_ins_tag),
      .msk_ins_kill       (msk_ins_kill),
      .que_ins_fail       (que_ins_fail),
      .que_ins_wait       (que_ins_wait),
      .que_ins_wait_entry (que_ins_wait_entry),
      .que_rins_valid     (que_rins_valid),
      .que_rins_port      (que_rins_port),
      .que_rins_tag       (que_rins_tag),
      .que_rins_slot      (que_rins_slot),
      .que_rins_new       (que_rins_new),
      .que_rins_mask      (que_rins_mask),
      .que_rins_dram      (que_rins_dram),
      .rdp_free_valid     (rdp_free_valid),
      .rdp_free_slot      (rdp_free_slot),
      .rdp_port_room      (rdp_port_room),
      .rdp_cfifo_ready    (rdp_cfifo_ready),
      .que_wm_valid       (que_wm_valid),
      .que_wm_entry       (que_wm_entry),
      .que_wm_alloc       (que_wm_alloc),
      .que_wm_strb        (que_wm_strb),
      .que_wm_data        (que_wm_data),
      .que_wm_poison      (que_wm_poison),
      .que_cpy_valid      (que_cpy_valid),
      .que_cpy_entry      (que_cpy_entry),
      .que_cpy_slot       (que_cpy_slot),
      .que_cpy_mask       (que_cpy_mask),
      .wdp_word_full      (wdp_word_full),
      .wdp_word_part      (wdp_word_part),
      .wdp_word_any       (wdp_word_any),
      .wdp_fill_done      (wdp_fill_done),
      .wdp_fill_done_entry(wdp_fill_done_entry),
      .wdp_wr_stall       (wdp_wr_stall),
      .rdp_fill_valid     (rdp_fill_valid),
      .rdp_fill_entry     (rdp_fill_entry),
      .rdp_fill_mask      (rdp_fill_mask),
      .rdp_fill_ue        (rdp_fill_ue),
      .rdp_fill_phyerr    (rdp_fill_phyerr),
      .rdp_scrub_valid    (rdp_scrub_valid),
      .rdp_scrub_line     (rdp_scrub_line),
      .rdp_scrub_mask     (rdp_scrub_mask),
      .que_scrub_drop     (que_scrub_drop),
      .sch_col_valid      (sch_col_valid),
      .sch_col_kind       (sch_col_kind),
      .sch_col_entry      (sch_col_entry),
      .sch_pick_col_valid (sch_pick_col_valid),
      .sch_pick_col_wq    (sch_pick_col_wq),
      .sch_pick_col_entry (sch_pick_col_entry),
      .que_rq_valid       (que_rq_valid),
      .que_rq_out         (que_rq_out),
      .que_rq_capped      (que_rq_capped),
      .que_rq_both        (que_rq_both),
      .que_rq_bank        (que_rq_bank),
      .que_rq_row         (que_rq_row),
      .que_rq_col         (que_rq_col),
      .que_rq_mask        (que_rq_mask),
      .que_rq_pred        (que_rq_pred),
      .que_rq_slot        (que_rq_slot),
      .que_rq_qos         (que_rq_qos),
      .que_rq_new         (que_rq_new),
      .que_rq_new_entry   (que_rq_new_entry),
      .que_rq_new_bank    (que_rq_new_bank),
      .que_rq_new_row     (que_rq_new_row),
      .que_rq_new_mask    (que_rq_new_mask),
      .que_rq_new_pred    (que_rq_new_pred),
      .que_rq_new_qos     (que_rq_new_qos),
      .que_wq_valid       (que_wq_valid),
      .que_wq_out         (que_wq_out),
      .que_wq_ready       (que_wq_ready),
      .que_wq_rmw         (que_wq_rmw),
      .que_wq_rmw_room    (que_wq_rmw_room),
      .que_wq_capped      (que_wq_capped),
      .que_wq_alloc       (que_wq_alloc),
      .que_wq_bank        (que_wq_bank),
      .que_wq_row         (que_wq_row),
      .que_wq_col         (que_wq_col),
      .que_wq_mask        (que_wq_mask),
      .que_wq_rmw_mask    (que_wq_rmw_mask),
      .que_wq_qos         (que_wq_qos),
      .que_wq_count       (que_wq_count),
      .que_rank_pend      (que_rank_pend)
  );

  // WRITE DATA PATH
  pv_wdp u_wdp (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .que_wm_valid       (que_wm_valid),
      .que_wm_entry       (que_wm_entry),
      .que_wm_alloc       (que_wm_alloc),
      .que_wm_strb        (que_wm_strb),
      .que_wm_data        (que_wm_data),
      .que_wm_poison      (que_wm_poison),
      .que_cpy_valid      (que_cpy_valid),
      .que_cpy_entry      (que_cpy_entry),
      .que_cpy_slot       (que_cpy_slot),
      .que_cpy_mask       (que_cpy_mask),
      .rdp_fill_valid     (rdp_fill_valid),
      .rdp_fill_entry     (rdp_fill_entry),
      .rdp_fill_mask      (rdp_fill_mask),
      .rdp_fill_data      (rdp_fill_data),
      .rdp_fill_ue        (rdp_fill_ue),
      .rdp_fill_phyerr    (rdp_fill_phyerr),
      .sch_col_valid      (sch_col_valid),
      .sch_col_kind       (sch_col_kind),
      .sch_col_entry      (sch_col_entry),
      .sch_col_mask       (sch_col_mask),
      .wdp_word_full      (wdp_word_full),
      .wdp_word_part      (wdp_word_part),
      .wdp_word_any       (wdp_word_any),
      .wdp_fill_done      (wdp_fill_done),
      .wdp_fill_done_entry(wdp_fill_done_entry),
      .wdp_wr_stall       (wdp_wr_stall),
      .wdp_cpy_valid      (wdp_cpy_valid),
      .wdp_cpy_slot       (wdp_cpy_slot),
      .wdp_cpy_mask       (wdp_cpy_mask),
      .wdp_cpy_data       (wdp_cpy_data),
      .wdp_cpy_poison     (wdp_cpy_poison),
      .wdp_wb_valid       (wdp_wb_valid),
      .wdp_wb_beats       (wdp_wb_beats)
  );

  // READ DATA PATH
  pv_rdp u_rdp (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .que_rins_valid (que_rins_valid),
      .que_rins_port  (que_rins_port),
      .que_rins_slot  (que_rins_slot),
      .que_rins_new   (que_rins_new),
      .que_rins_mask  (que_rins_mask),
      .que_rins_dram  (que_rins_dram),
      .rdp_free_valid (rdp_free_valid),
      .rdp_free_slot  (rdp_free_slot),
      .rdp_port_room  (rdp_port_room),
      .rdp_cfifo_ready(rdp_cfifo_ready),
      .wdp_cpy_valid  (wdp_cpy_valid),
      .wdp_cpy_slot   (wdp_cpy_slot),
      .wdp_cpy_mask   (wdp_cpy_mask),
      .wdp_cpy_data   (wdp_cpy_data),
      .wdp_cpy_poison (wdp_cpy_poison),
      .rdp_skip_rd    (rdp_skip_rd),
      .rdp_skip_next  (rdp_skip_next),
      .phy_rd_valid   (phy_rd_valid),
      .phy_rd_kind    (phy_rd_kind),
      .phy_rd_dest    (phy_rd_dest),
      .phy_rd_mask    (phy_rd_mask),
      .phy_rd_line    (phy_rd_line),
      .phy_rd_start   (phy_rd_start),
      .phy_rd_err     (phy_rd_err),
      .phy_rd_lanes   (phy_rd_lanes),
      .rdp_slot_done  (rdp_slot_done),
      .rdp_cpl_valid  (rdp_cpl_valid),
      .rdp_cpl_slot   (rdp_cpl_slot),
      .rdp_cpl_data   (rdp_cpl_data),
      .rdp_cpl_err    (rdp_cpl_err),
      .rdp_cpl_mask   (rdp_cpl_mask),
      .port_lrd_valid (port_lrd_valid),
      .port_lrd_slot  (port_lrd_slot),
      .rdp_lrd_ready  (rdp_lrd_ready),
      .rdp_lrd_valid  (rdp_lrd_valid),
      .rdp_lrd_data   (rdp_lrd_data),
      .rdp_lrd_err    (rdp_lrd_err),
      .rdp_lrd_mask   (rdp_lrd_mask),
      .port_rel_valid (port_rel_valid),
      .port_rel_slot  (port_rel_slot),
      .rdp_fill_valid (rdp_fill_valid),
      .rdp_fill_entry (rdp_fill_entry),
      .rdp_fill_mask  (rdp_fill_mask),
      .rdp_fill_data  (rdp_fill_data),
      .rdp_fill_ue    (rdp_fill_ue),
      .rdp_fill_phyerr(rdp_fill_phyerr),
      .rdp_scrub_valid(rdp_scrub_valid),
      .rdp_scrub_line (rdp_scrub_line),
      .rdp_scrub_mask (rdp_scrub_mask),
      .rdp_ce_valid   (rdp_ce_valid),
      .rdp_ce_line    (rdp_ce_line),
      .rdp_ce_info    (rdp_ce_info),
      .rdp_ue_valid   (rdp_ue_valid),
      .rdp_ue_line    (rdp_ue_line),
      .rdp_ue_info    (rdp_ue_info)
  );

  // SCHEDULER STATE, BNK, ACT AND BST TO SCH
  wire [                      PV_BANKS-1:0] bnk_open;
  wire [             PV_BANKS*PV_ROW_W-1:0] bnk_row;
  wire [            PV_BANKS*PV_MASK_W-1:0] bnk_open_mask;
  wire [                      PV_BANKS-1:0] bnk_lat_valid;
  wire [            PV_BANKS*PV_MASK_W-1:0] bnk_lat_mask;
  wire [             PV_BANKS*PV_ROW_W-1:0] bnk_lat_row;
  wire [            PV_BANKS*PV_CODE_W-1:0] bnk_col_ahead;
  wire [            PV_BANKS*PV_CODE_W-1:0] bnk_act_ahead;
  wire [            PV_BANKS*PV_CODE_W-1:0] bnk_pre_ahead;
  wire [            PV_BANKS*PV_CODE_W-1:0] bnk_col_now;
  wire [            PV_BANKS*PV_CODE_W-1:0] bnk_act_now;
  wire [            PV_BANKS*PV_CODE_W-1:0] bnk_pre_now;
  wire [      PV_COL_CLASSES*PV_CODE_W-1:0] bst_col_ahead;
  wire [      PV_COL_CLASSES*PV_CODE_W-1:0] bst_col_now;
  wire [       PV_RRD_GROUPS*PV_CODE_W-1:0] act_rrd_ahead;
  wire [       PV_RRD_GROUPS*PV_CODE_W-1:0] act_rrd_now;
  wire [PV_RANKS*2*PV_MASK_W*PV_CODE_W-1:0] act_fit_ahead;
  wire [  PV_RANKS*PV_MASK_W*PV_CODE_W-1:0] act_fit_now;
  wire [                      PV_RANKS-1:0] act_hold;
  wire [                      PV_RANKS-1:0] sch_starve;
  wire [                      PV_ROW_W-1:0] sch_pre_row;

  // SCHEDULER
  pv_sch u_sch (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .reg_cfg           (reg_cfg),
      .reg_upd_stop      (reg_upd_stop),
      .que_rq_valid      (que_rq_valid),
      .que_rq_out        (que_rq_out),
      .que_rq_capped     (que_rq_capped),
      .que_rq_both       (que_rq_both),
      .que_rq_bank       (que_rq_bank),
      .que_rq_row        (que_rq_row),
      .que_rq_col        (que_rq_col),
      .que_rq_mask       (que_rq_mask),
      .que_rq_pred       (que_rq_pred),
      .que_rq_slot       (que_rq_slot),
      .que_rq_qos        (que_rq_qos),
      .que_rq_new        (que_rq_new),
      .que_rq_new_entry  (que_rq_new_entry),
      .que_rq_new_bank   (que_rq_new_bank),
      .que_rq_new_row    (que_rq_new_row),
      .que_rq_new_mask   (que_rq_new_mask),
      .que_rq_new_pred   (que_rq_new_pred),
      .que_rq_new_qos    (que_rq_new_qos),
      .que_wq_valid      (que_wq_valid),
      .que_wq_out        (que_wq_out),
      .que_wq_ready      (que_wq_ready),
      .que_wq_rmw        (que_wq_rmw),
      .que_wq_capped     (que_wq_capped),
      .que_wq_alloc      (que_wq_alloc),
      .que_wq_bank       (que_wq_bank),
      .que_wq_row        (que_wq_row),
      .que_wq_col        (que_wq_col),
      .que_wq_mask       (que_wq_mask),
      .que_wq_rmw_mask   (que_wq_rmw_mask),
      .que_wq_qos        (que_wq_qos),
      .que_wq_count      (que_wq_count),
      .pwr_cmd_valid     (pwr_cmd_valid),
      .pwr_cmd_rank      (pwr_cmd_rank),
      .pwr_cmd_addr      (pwr_cmd_addr),
      .pwr_rank_block    (pwr_rank_block),
      .pwr_init_done     (pwr_init_done),
      .rdp_skip_rd       (rdp_skip_rd),
      .phy_rd_pause      (phy_rd_pause),
      .que_wq_rmw_room   (que_wq_rmw_room),
      .rdp_skip_next     (rdp_skip_next),
      .pwr_cmd_next      (pwr_cmd_next),
      .pwr_block_next    (pwr_block_next),
      .bnk_open          (bnk_open),
      .bnk_row           (bnk_row),
      .bnk_open_mask     (bnk_open_mask),
      .bnk_lat_valid     (bnk_lat_valid),
      .bnk_lat_mask      (bnk_lat_mask),
      .bnk_lat_row       (bnk_lat_row),
      .bnk_col_ahead     (bnk_col_ahead),
      .bnk_act_ahead     (bnk_act_ahead),
      .bnk_pre_ahead     (bnk_pre_ahead),
      .bnk_col_now       (bnk_col_now),
      .bnk_act_now       (bnk_act_now),
      .bnk_pre_now       (bnk_pre_now),
      .bst_col_ahead     (bst_col_ahead),
      .bst_col_now       (bst_col_now),
      .act_rrd_ahead     (act_rrd_ahead),
      .act_rrd_now       (act_rrd_now),
      .act_fit_ahead     (act_fit_ahead),
      .act_fit_now       (act_fit_now),
      .act_hold          (act_hold),
      .sch_starve        (sch_starve),
      .sch_cmd_valid     (sch_cmd_valid),
      .sch_cmd_rank      (sch_cmd_rank),
      .sch_cmd_addr      (sch_cmd_addr),
      .sch_col_valid     (sch_col_valid),
      .sch_col_phase     (sch_col_phase),
      .sch_col_kind      (sch_col_kind),
      .sch_col_entry     (sch_col_entry),
      .sch_col_dest      (sch_col_dest),
      .sch_col_mask      (sch_col_mask),
      .sch_col_line      (sch_col_line),
      .sch_act_valid     (sch_act_valid),
      .sch_act_mask      (sch_act_mask),
      .sch_pre_row       (sch_pre_row),
      .sch_pick_col_valid(sch_pick_col_valid),
      .sch_pick_col_wq   (sch_pick_col_wq),
      .sch_pick_col_entry(sch_pick_col_entry),
      .sch_quiet         (sch_quiet)
  );

  // BANK STATE
  pv_bnk u_bnk (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .reg_cfg         (reg_cfg),
      .sch_cmd_valid   (sch_cmd_valid),
      .sch_cmd_rank    (sch_cmd_rank),
      .sch_cmd_addr    (sch_cmd_addr),
      .sch_pre_row     (sch_pre_row),
      .bnk_open        (bnk_open),
      .bnk_row         (bnk_row),
      .bnk_open_mask   (bnk_open_mask),
      .bnk_lat_valid   (bnk_lat_valid),
      .bnk_lat_mask    (bnk_lat_mask),
      .bnk_lat_row     (bnk_lat_row),
      .bnk_col_ahead   (bnk_col_ahead),
      .bnk_act_ahead   (bnk_act_ahead),
      .bnk_pre_ahead   (bnk_pre_ahead),
      .bnk_col_now     (bnk_col_now),
      .bnk_act_now     (bnk_act_now),
      .bnk_pre_now     (bnk_pre_now),
      .bnk_rank_closed (bnk_rank_closed),
      .bnk_rank_prea_ok(bnk_rank_prea_ok)
  );

  // ACTIVATION WINDOW
  pv_act u_act (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .reg_cfg         (reg_cfg),
      .sch_cmd_valid   (sch_cmd_valid),
      .sch_cmd_rank    (sch_cmd_rank),
      .sch_cmd_addr    (sch_cmd_addr),
      .sch_act_valid   (sch_act_valid),
      .sch_act_mask    (sch_act_mask),
      .sch_starve      (sch_starve),
      .act_rrd_ahead   (act_rrd_ahead),
      .act_rrd_now     (act_rrd_now),
      .act_fit_ahead   (act_fit_ahead),
      .act_fit_now     (act_fit_now),
      .act_hold        (act_hold)
  );

  // DATA BUS
  pv_bst u_bst (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .reg_cfg       (reg_cfg),
      .sch_cmd_valid (sch_cmd_valid),
      .sch_cmd_rank  (sch_cmd_rank),
      .sch_cmd_addr  (sch_cmd_addr),
      .bst_col_ahead (bst_col_ahead),
      .bst_col_now   (bst_col_now),
      .bst_rank_quiet(bst_rank_quiet)
  );

  // DFI INTERFACE
  pv_phy u_phy (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .reg_cfg          (reg_cfg),
      .sch_cmd_valid    (sch_cmd_valid),
      .sch_cmd_rank     (sch_cmd_rank),
      .sch_cmd_addr     (sch_cmd_addr),
      .sch_col_valid    (sch_col_valid),
      .sch_col_phase    (sch_col_phase),
      .sch_col_kind     (sch_col_kind),
      .sch_col_dest     (sch_col_dest),
      .sch_col_mask     (sch_col_mask),
      .sch_col_line     (sch_col_line),
      .wdp_wb_valid     (wdp_wb_valid),
      .wdp_wb_beats     (wdp_wb_beats),
      .pwr_cke          (pwr_cke),
      .pwr_dram_rst_n   (pwr_dram_rst_n),
      .pwr_init_start   (pwr_init_start),
      .dfi_reset_n      (dfi_reset_n),
      .dfi_cke          (dfi_cke),
      .dfi_cs_n         (dfi_cs_n),
      .dfi_address      (dfi_address),
      .dfi_wrdata       (dfi_wrdata),
      .dfi_wrdata_en    (dfi_wrdata_en),
      .dfi_rddata_en    (dfi_rddata_en),
      .dfi_rddata       (dfi_rddata),
      .dfi_rddata_valid (dfi_rddata_valid),
      .dfi_init_start   (dfi_init_start),
      .dfi_init_complete(dfi_init_complete),
      .phy_rd_valid     (phy_rd_valid),
      .phy_rd_kind      (phy_rd_kind),
      .phy_rd_dest      (phy_rd_dest),
      .phy_rd_mask      (phy_rd_mask),
      .phy_rd_line      (phy_rd_line),
      .phy_rd_start     (phy_rd_start),
      .phy_rd_err       (phy_rd_err),
      .phy_rd_lanes     (phy_rd_lanes),
      .phy_err_event    (phy_err_event),
      .phy_rd_pause     (phy_rd_pause),
      .phy_idle         (phy_idle),
      .phy_init_complete(phy_init_complete),
      .phy_rd_beat_cnt  (phy_rd_beat_cnt),
      .phy_wr_beat_cnt  (phy_wr_beat_cnt)
  );

  // INIT, REFRESH AND SELF-REFRESH
  pv_pwr u_pwr (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .reg_cfg          (reg_cfg),
      .reg_init_start   (reg_init_start),
      .reg_upd_stop     (reg_upd_stop),
      .bnk_rank_closed  (bnk_rank_closed),
      .bnk_rank_prea_ok (bnk_rank_prea_ok),
      .bst_rank_quiet   (bst_rank_quiet),
      .que_rank_pend    (que_rank_pend),
      .phy_init_complete(phy_init_complete),
      .pwr_sr_req       (pwr_sr_req),
      .pwr_cmd_valid    (pwr_cmd_valid),
      .pwr_cmd_rank     (pwr_cmd_rank),
      .pwr_cmd_addr     (pwr_cmd_addr),
      .pwr_cmd_next     (pwr_cmd_next),
      .pwr_rank_block   (pwr_rank_block),
      .pwr_block_next   (pwr_block_next),
      .pwr_init_done    (pwr_init_done),
      .pwr_quiet        (pwr_quiet),
      .pwr_cke          (pwr_cke),
      .pwr_dram_rst_n   (pwr_dram_rst_n),
      .pwr_init_start   (pwr_init_start),
      .pwr_sr_active    (pwr_sr_active),
      .pwr_pd_rank      (pwr_pd_rank),
      .pwr_sr_ack       (pwr_sr_ack)
  );

  // REGISTERS
  pv_reg u_reg (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .pclk           (pclk),
      .presetn        (apb_rst_n),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (apb_pprot),
      .apb_pready     (apb_pready),
      .apb_prdata     (apb_prdata),
      .apb_pslverr    (apb_pslverr),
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
