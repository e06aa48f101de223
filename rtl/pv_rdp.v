// Read return path with ECC decode, read buffer and line delivery
module pv_rdp (
    clk,
    rst_n,
    que_rins_valid,
    que_rins_port,
    que_rins_slot,
    que_rins_new,
    que_rins_mask,
    que_rins_dram,
    rdp_free_valid,
    rdp_free_slot,
    rdp_port_room,
    rdp_cfifo_ready,
    wdp_cpy_valid,
    wdp_cpy_slot,
    wdp_cpy_mask,
    wdp_cpy_data,
    wdp_cpy_poison,
    rdp_skip_rd,
    rdp_skip_next,
    phy_rd_valid,
    phy_rd_kind,
    phy_rd_dest,
    phy_rd_mask,
    phy_rd_line,
    phy_rd_start,
    phy_rd_err,
    phy_rd_lanes,
    rdp_slot_done,
    rdp_cpl_valid,
    rdp_cpl_slot,
    rdp_cpl_data,
    rdp_cpl_err,
    rdp_cpl_mask,
    port_lrd_valid,
    port_lrd_slot,
    rdp_lrd_ready,
    rdp_lrd_valid,
    rdp_lrd_data,
    rdp_lrd_err,
    rdp_lrd_mask,
    port_rel_valid,
    port_rel_slot,
    rdp_fill_valid,
    rdp_fill_entry,
    rdp_fill_mask,
    rdp_fill_data,
    rdp_fill_ue,
    rdp_fill_phyerr,
    rdp_scrub_valid,
    rdp_scrub_line,
    rdp_scrub_mask,
    rdp_ce_valid,
    rdp_ce_line,
    rdp_ce_info,
    rdp_ue_valid,
    rdp_ue_line,
    rdp_ue_info
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"

  parameter SLOTS = PV_SLOTS;  // read-buffer lines, a power of two from 16 to 128
  localparam SLOT_W = $clog2(SLOTS);
  localparam INFO_W = 16;
  localparam WORD_SEL_W = 3;
  localparam RET_BURSTS = 2;  // read bursts handed over in one cycle
  localparam HOLD_DEPTH = 2;  // bursts waiting for the write port
  localparam RET_POS_W = 4;

  input wire clk;
  input wire rst_n;

  // INSERTION REPORT AND SLOTS
  input wire que_rins_valid;
  input wire [PV_PORT_W-1:0] que_rins_port;
  input wire [SLOT_W-1:0] que_rins_slot;
  input wire que_rins_new;
  input wire [PV_MASK_W-1:0] que_rins_mask;
  input wire [PV_MASK_W-1:0] que_rins_dram;
  output wire rdp_free_valid;
  output wire [SLOT_W-1:0] rdp_free_slot;
  output wire [PV_PORTS-1:0] rdp_port_room;
  output wire rdp_cfifo_ready;

  // FORWARDED COPY
  input wire wdp_cpy_valid;
  input wire [SLOT_W-1:0] wdp_cpy_slot;
  input wire [PV_MASK_W-1:0] wdp_cpy_mask;
  input wire [PV_LINE_DATA_W-1:0] wdp_cpy_data;
  input wire [PV_MASK_W-1:0] wdp_cpy_poison;
  output wire rdp_skip_rd;
  output wire rdp_skip_next;  // rdp_skip_rd of the next cycle

  // READ BURSTS FROM PHY
  input wire [RET_BURSTS-1:0] phy_rd_valid;
  input wire [RET_BURSTS*PV_KIND_W-1:0] phy_rd_kind;
  input wire [RET_BURSTS*PV_DEST_W-1:0] phy_rd_dest;
  input wire [RET_BURSTS*PV_MASK_W-1:0] phy_rd_mask;
  input wire [RET_BURSTS*PV_LINE_W-1:0] phy_rd_line;
  input wire [RET_BURSTS*RET_POS_W-1:0] phy_rd_start;
  input wire [RET_BURSTS-1:0] phy_rd_err;
  input wire [PV_DFI_BEATS*PV_BEAT_W-1:0] phy_rd_lanes;

  // LINE DELIVERY
  output wire [SLOTS-1:0] rdp_slot_done;
  output wire [RET_BURSTS-1:0] rdp_cpl_valid;
  output wire [RET_BURSTS*SLOT_W-1:0] rdp_cpl_slot;
  output wire [RET_BURSTS*PV_LINE_DATA_W-1:0] rdp_cpl_data;
  output wire [RET_BURSTS*PV_MASK_W-1:0] rdp_cpl_err;
  output wire [RET_BURSTS*PV_MASK_W-1:0] rdp_cpl_mask;
  input wire [PV_PORTS-1:0] port_lrd_valid;
  input wire [PV_PORTS*SLOT_W-1:0] port_lrd_slot;
  output wire [PV_PORTS-1:0] rdp_lrd_ready;
  output wire [PV_PORTS-1:0] rdp_lrd_valid;
  output wire [PV_LINE_DATA_W-1:0] rdp_lrd_data;
  output wire [PV_MASK_W-1:0] rdp_lrd_err;
  output wire [PV_MASK_W-1:0] rdp_lrd_mask;
  input wire [PV_PORTS-1:0] port_rel_valid;
  input wire [PV_PORTS*SLOT_W-1:0] port_rel_slot;

  // RMW FILL AND SCRUB
  output wire rdp_fill_valid;
  output wire [PV_WQ_W-1:0] rdp_fill_entry;
  output wire [PV_MASK_W-1:0] rdp_fill_mask;
  output wire [PV_LINE_DATA_W-1:0] rdp_fill_data;
  output wire [PV_MASK_W-1:0] rdp_fill_ue;
  output wire rdp_fill_phyerr;
  output wire rdp_scrub_valid;
  output wire [PV_LINE_W-1:0] rdp_scrub_line;
  output wire [PV_MASK_W-1:0] rdp_scrub_mask;

  // ERROR EVENTS
  output wire rdp_ce_valid;
  output wire [PV_LINE_W-1:0] rdp_ce_line;
  output wire [INFO_W-1:0] rdp_ce_info;
  output wire rdp_ue_valid;
  output wire [PV_LINE_W-1:0] rdp_ue_line;
  output wire [INFO_W-1:0] rdp_ue_info;

  integer                           word_idx;

  // RETURN FRONT END
  wire                              ret_valid_s2;
  wire                              ret_fresh_s2;
  wire    [          PV_KIND_W-1:0] ret_kind_s2;
  wire    [          PV_DEST_W-1:0] ret_dest_s2;
  wire    [          PV_MASK_W-1:0] ret_mask_s2;
  wire    [          PV_LINE_W-1:0] ret_line_s2;
  wire                              ret_err_s2;
  wire    [     PV_LINE_DATA_W-1:0] ret_data_s2;
  wire    [          PV_MASK_W-1:0] ret_ce_s2;
  wire    [          PV_MASK_W-1:0] ret_ue_s2;
  wire    [          PV_MASK_W-1:0] ret_poison_s2;
  wire    [PV_WORDS*PV_CHECK_W-1:0] ret_syndrome_s2;
  wire    [         HOLD_DEPTH-1:0] ent_valid_s2;
  wire    [HOLD_DEPTH*PV_KIND_W-1:0] ent_kind_s2;
  wire    [HOLD_DEPTH*PV_DEST_W-1:0] ent_dest_s2;
  wire    [HOLD_DEPTH*PV_MASK_W-1:0] ent_mask_s2;
  wire    [         HOLD_DEPTH-1:0] ent_err_s2;
  wire    [HOLD_DEPTH*PV_MASK_W-1:0] ent_ue_s2;
  wire    [         HOLD_DEPTH-1:0] hold_valid_q;
  wire    [HOLD_DEPTH*PV_KIND_W-1:0] hold_kind_q;
  // A read buffer with fewer slots than the destination field can name leaves its top bits unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [HOLD_DEPTH*PV_DEST_W-1:0] hold_dest_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [HOLD_DEPTH*PV_LINE_DATA_W-1:0] hold_data_q;

  pv_rdp_ret u_ret (
      .clk            (clk),
      .rst_n          (rst_n),
      .phy_rd_valid   (phy_rd_valid),
      .phy_rd_kind    (phy_rd_kind),
      .phy_rd_dest    (phy_rd_dest),
      .phy_rd_mask    (phy_rd_mask),
      .phy_rd_line    (phy_rd_line),
      .phy_rd_start   (phy_rd_start),
      .phy_rd_err     (phy_rd_err),
      .phy_rd_lanes   (phy_rd_lanes),
      .ret_valid_s2   (ret_valid_s2),
      .ret_fresh_s2   (ret_fresh_s2),
      .ret_kind_s2    (ret_kind_s2),
      .ret_dest_s2    (ret_dest_s2),
      .ret_mask_s2    (ret_mask_s2),
      .ret_line_s2    (ret_line_s2),
      .ret_err_s2     (ret_err_s2),
      .ret_data_s2    (ret_data_s2),
      .ret_ce_s2      (ret_ce_s2),
      .ret_ue_s2      (ret_ue_s2),
      .ret_poison_s2  (ret_poison_s2),
      .ret_syndrome_s2(ret_syndrome_s2),
      .ent_valid_s2   (ent_valid_s2),
      .ent_kind_s2    (ent_kind_s2),
      .ent_dest_s2    (ent_dest_s2),
      .ent_mask_s2    (ent_mask_s2),
      .ent_err_s2     (ent_err_s2),
      .ent_ue_s2      (ent_ue_s2),
      .hold_valid_q   (hold_valid_q),
      .hold_kind_q    (hold_kind_q),
      .hold_dest_q    (hold_dest_q),
      .hold_data_q    (hold_data_q)
  );

  // SLOT REFERENCES
  // A slot whose burst waits in the hold stage is not handed out again.
  pv_rdp_slot #(
      .SLOTS(SLOTS)
  ) u_slot (
      .clk            (clk),
      .rst_n          (rst_n),
      .que_rins_valid (que_rins_valid),
      .que_rins_port  (que_rins_port),
      .que_rins_slot  (que_rins_slot),
      .que_rins_new   (que_rins_new),
      .port_rel_valid (port_rel_valid),
      .port_rel_slot  (port_rel_slot),
      .slot_hold_valid({
        hold_valid_q[1] & (hold_kind_q[PV_KIND_W+:PV_KIND_W] == PV_KIND_RD),
        hold_valid_q[0] & (hold_kind_q[0+:PV_KIND_W] == PV_KIND_RD)
      }),
      .slot_hold_slot({
        hold_dest_q[PV_DEST_W+:SLOT_W], hold_dest_q[0+:SLOT_W]
      }),
      .rdp_free_valid (rdp_free_valid),
      .rdp_free_slot  (rdp_free_slot),
      .rdp_port_room  (rdp_port_room)
  );

  // COPY FIFO
  wire                      cfifo_valid;
  wire [        SLOT_W-1:0] cfifo_slot;
  wire [     PV_MASK_W-1:0] cfifo_mask;
  wire [     PV_MASK_W-1:0] cfifo_poison;
  wire [PV_LINE_DATA_W-1:0] cfifo_data;
  wire                      cfifo_pop;

  pv_rdp_cpy #(
      .SLOTS(SLOTS)
  ) u_cpy (
      .clk            (clk),
      .rst_n          (rst_n),
      .wdp_cpy_valid  (wdp_cpy_valid),
      .wdp_cpy_slot   (wdp_cpy_slot),
      .wdp_cpy_mask   (wdp_cpy_mask),
      .wdp_cpy_data   (wdp_cpy_data),
      .wdp_cpy_poison (wdp_cpy_poison),
      .rdp_cfifo_ready(rdp_cfifo_ready),
      .rdp_skip_rd    (rdp_skip_rd),
      .rdp_skip_next  (rdp_skip_next),
      .cfifo_valid    (cfifo_valid),
      .cfifo_slot     (cfifo_slot),
      .cfifo_mask     (cfifo_mask),
      .cfifo_poison   (cfifo_poison),
      .cfifo_data     (cfifo_data),
      .cfifo_pop      (cfifo_pop)
  );

  // READ BUFFER AND DELIVERY
  pv_rdp_buf #(
      .SLOTS(SLOTS)
  ) u_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .que_rins_valid(que_rins_valid),
      .que_rins_slot (que_rins_slot),
      .que_rins_new  (que_rins_new),
      .que_rins_mask (que_rins_mask),
      .que_rins_dram (que_rins_dram),
      .ret_valid_s2  (ret_valid_s2),
      .ret_fresh_s2  (ret_fresh_s2),
      .ret_kind_s2   (ret_kind_s2),
      .ret_dest_s2   (ret_dest_s2),
      .ret_mask_s2   (ret_mask_s2),
      .ret_err_s2    (ret_err_s2),
      .ret_data_s2   (ret_data_s2),
      .ret_ue_s2     (ret_ue_s2),
      .ent_valid_s2  (ent_valid_s2),
      .ent_kind_s2   (ent_kind_s2),
      .ent_dest_s2   (ent_dest_s2),
      .ent_mask_s2   (ent_mask_s2),
      .ent_err_s2    (ent_err_s2),
      .ent_ue_s2     (ent_ue_s2),
      .hold_data_q   (hold_data_q),
      .cfifo_valid   (cfifo_valid),
      .cfifo_slot    (cfifo_slot),
      .cfifo_mask    (cfifo_mask),
      .cfifo_poison  (cfifo_poison),
      .cfifo_data    (cfifo_data),
      .cfifo_pop     (cfifo_pop),
      .rdp_slot_done (rdp_slot_done),
      .rdp_cpl_valid (rdp_cpl_valid),
      .rdp_cpl_slot  (rdp_cpl_slot),
      .rdp_cpl_data  (rdp_cpl_data),
      .rdp_cpl_err   (rdp_cpl_err),
      .rdp_cpl_mask  (rdp_cpl_mask),
      .port_lrd_valid(port_lrd_valid),
      .port_lrd_slot (port_lrd_slot),
      .rdp_lrd_ready (rdp_lrd_ready),
      .rdp_lrd_valid (rdp_lrd_valid),
      .rdp_lrd_data  (rdp_lrd_data),
      .rdp_lrd_err   (rdp_lrd_err),
      .rdp_lrd_mask  (rdp_lrd_mask)
  );

  // RMW FILL
  assign rdp_fill_valid  = ret_valid_s2 & (ret_kind_s2 == PV_KIND_RMW);
  assign rdp_fill_entry  = ret_dest_s2[PV_WQ_W-1:0];
  assign rdp_fill_mask   = ret_mask_s2;
  assign rdp_fill_data   = ret_data_s2;
  assign rdp_fill_ue     = ret_ue_s2;
  assign rdp_fill_phyerr = ret_err_s2;

  // ERROR EVENTS
  // The lowest failing word of a burst is logged. A burst lost to a PHY error logs nothing
  // here because pv_phy reports the event itself.
  reg                  ce_any;
  reg                  ue_any;
  reg [WORD_SEL_W-1:0] ce_word;
  reg [WORD_SEL_W-1:0] ue_word;
  reg [PV_CHECK_W-1:0] ce_syndrome;
  reg [PV_CHECK_W-1:0] ue_syndrome;
  reg                  ue_poison;

  always @(*) begin
    ce_any      = 1'b0;
    ue_any      = 1'b0;
    ce_word     = {WORD_SEL_W{1'b0}};
    ue_word     = {WORD_SEL_W{1'b0}};
    ce_syndrome = {PV_CHECK_W{1'b0}};
    ue_syndrome = {PV_CHECK_W{1'b0}};
    ue_poison   = 1'b0;
    for (word_idx = PV_WORDS - 1; word_idx >= 0; word_idx = word_idx - 1) begin
      if (ret_ce_s2[word_idx]) begin
        ce_any      = 1'b1;
        ce_word     = word_idx[WORD_SEL_W-1:0];
        ce_syndrome = ret_syndrome_s2[word_idx*PV_CHECK_W+:PV_CHECK_W];
      end
      if (ret_ue_s2[word_idx]) begin
        ue_any      = 1'b1;
        ue_word     = word_idx[WORD_SEL_W-1:0];
        ue_syndrome = ret_syndrome_s2[word_idx*PV_CHECK_W+:PV_CHECK_W];
        ue_poison   = ret_poison_s2[word_idx];
      end
    end
  end

  reg                  ce_valid_q;
  reg  [PV_LINE_W-1:0] ce_line_q;
  reg  [   INFO_W-1:0] ce_info_q;
  reg                  ue_valid_q;
  reg  [PV_LINE_W-1:0] ue_line_q;
  reg  [   INFO_W-1:0] ue_info_q;
  wire                 event_ok = ret_valid_s2 & ~ret_err_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_valid_q <= 1'b0;
      ce_line_q  <= {PV_LINE_W{1'b0}};
      ce_info_q  <= {INFO_W{1'b0}};
      ue_valid_q <= 1'b0;
      ue_line_q  <= {PV_LINE_W{1'b0}};
      ue_info_q  <= {INFO_W{1'b0}};
    end else begin
      ce_valid_q <= event_ok & ce_any;
      ue_valid_q <= event_ok & ue_any;
      if (event_ok && ce_any) begin
        ce_line_q <= ret_line_s2;
        ce_info_q <= {4'd0, 1'b0, ce_word, ce_syndrome};
      end
      if (event_ok && ue_any) begin
        ue_line_q <= ret_line_s2;
        ue_info_q <= {4'd0, ue_poison, ue_word, ue_syndrome};
      end
    end
  end

  assign rdp_ce_valid = ce_valid_q;
  assign rdp_ce_line  = ce_line_q;
  assign rdp_ce_info  = ce_info_q;
  assign rdp_ue_valid = ue_valid_q;
  assign rdp_ue_line  = ue_line_q;
  assign rdp_ue_info  = ue_info_q;

  // SCRUB REQUEST
  // Only a burst for an AXI read asks, and pv_que applies the scrub enable.
  reg                  scrub_valid_q;
  reg  [PV_LINE_W-1:0] scrub_line_q;
  reg  [PV_MASK_W-1:0] scrub_mask_q;
  wire                 scrub_ask = event_ok & ce_any & (ret_kind_s2 == PV_KIND_RD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_valid_q <= 1'b0;
      scrub_line_q  <= {PV_LINE_W{1'b0}};
      scrub_mask_q  <= {PV_MASK_W{1'b0}};
    end else begin
      scrub_valid_q <= scrub_ask;
      if (scrub_ask) begin
        scrub_line_q <= ret_line_s2;
        scrub_mask_q <= ret_ce_s2;
      end
    end
  end

  assign rdp_scrub_valid = scrub_valid_q;
  assign rdp_scrub_line  = scrub_line_q;
  assign rdp_scrub_mask  = scrub_mask_q;

endmodule
