// Read arbitration, sector predictor and per-port replay of reads that must wait
module pv_msk (
    clk,
    rst_n,
    reg_cfg,
    port_ar_valid,
    port_ar_line,
    port_ar_mask,
    port_ar_sig,
    port_ar_qos,
    port_ar_tag,
    msk_ar_ready,
    msk_ins_valid,
    msk_ins_port,
    msk_ins_line,
    msk_ins_mask,
    msk_ins_pred,
    msk_ins_qos,
    msk_ins_tag,
    msk_ins_kill,
    que_ins_fail,
    que_ins_wait,
    que_ins_wait_entry,
    que_rins_valid,
    que_rins_mask,
    que_wq_valid,
    wdp_fill_done,
    wdp_fill_done_entry,
    rdp_port_room,
    rdp_free_valid
);

  `include "pv_cfg.vh"
  `include "pv_regs.vh"

  // A failed read, and every younger read of its port already in the two
  // stages behind it, go to the replay FIFO, so three entries are enough.
  localparam HOLD_DEPTH = 3;
  localparam HOLD_PTR_W = 2;
  localparam REQ_W = PV_PRED_W + PV_LINE_W + PV_MASK_W + PV_AXI_QOS_W + PV_TAG_W;

  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_CFG_W-1:0] reg_cfg;  // age cap and PRED_EN
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PV_PORTS*PV_SIG_W-1:0] port_ar_sig;
  input wire [PV_PORTS-1:0] port_ar_valid;
  input wire [PV_PORTS*PV_LINE_W-1:0] port_ar_line;
  input wire [PV_PORTS*PV_MASK_W-1:0] port_ar_mask;
  input wire [PV_PORTS*PV_AXI_QOS_W-1:0] port_ar_qos;
  input wire [PV_PORTS*PV_TAG_W-1:0] port_ar_tag;
  output wire [PV_PORTS-1:0] msk_ar_ready;
  output wire msk_ins_valid;
  output wire [PV_PORT_W-1:0] msk_ins_port;
  output wire [PV_LINE_W-1:0] msk_ins_line;
  output wire [PV_MASK_W-1:0] msk_ins_mask;
  output wire [PV_MASK_W-1:0] msk_ins_pred;  // predicted words outside the demand
  output wire [PV_AXI_QOS_W-1:0] msk_ins_qos;
  output wire [PV_TAG_W-1:0] msk_ins_tag;
  output wire msk_ins_kill;  // an older read of the port waits for replay
  input wire que_ins_fail;
  input wire que_ins_wait;
  input wire [PV_WQ_W-1:0] que_ins_wait_entry;
  input wire que_rins_valid;  // the read in the entry-write stage is inserted
  input wire [PV_MASK_W-1:0] que_rins_mask;  // and this is its delivered mask
  input wire [PV_WQ_DEPTH-1:0] que_wq_valid;
  input wire wdp_fill_done;
  input wire [PV_WQ_W-1:0] wdp_fill_done_entry;
  input wire [PV_PORTS-1:0] rdp_port_room;
  input wire rdp_free_valid;

  // CAM STAGE AND INSERTION STAGE REGISTERS
  reg msk_valid_s2;
  reg msk_replay_s2;
  reg [PV_PORT_W-1:0] msk_port_s2;
  reg [REQ_W-1:0] msk_req_s2;
  wire [PV_PRED_W-1:0] msk_idx_s2;
  reg msk_valid_s3;
  reg msk_replay_s3;
  reg [PV_PORT_W-1:0] msk_port_s3;
  reg [REQ_W-1:0] msk_req_s3;

  // PER-PORT REPLAY STATE
  reg [PV_PORTS-1:0] msk_inflight_q;  // the replay head is in the pipeline
  reg [PV_PORTS-1:0] msk_wait_q;  // the head waits for an RMW fill
  reg [PV_PORTS*PV_WQ_W-1:0] msk_wait_entry_q;
  wire [PV_PORTS-1:0] msk_hold_valid;
  wire [PV_PORTS*REQ_W-1:0] msk_hold_req;
  wire [PV_PORTS-1:0] msk_hold_push;
  wire [PV_PORTS-1:0] msk_hold_pop;

  reg [PV_PORTS-1:0] msk_cand_valid;
  reg [PV_PORTS*REQ_W-1:0] msk_cand_req;
  reg [PV_PORTS*PV_AXI_QOS_W-1:0] msk_cand_qos;
  reg [PV_PORTS*PV_PRED_W-1:0] msk_cand_idx;
  wire [PV_PORTS-1:0] msk_grant;
  reg [PV_PORT_W-1:0] msk_grant_port;
  reg [REQ_W-1:0] msk_grant_req;
  integer port;

  // REPLAY FIFOS
  genvar hold_idx;
  generate
    for (hold_idx = 0; hold_idx < PV_PORTS; hold_idx = hold_idx + 1) begin : g_hold
      assign msk_hold_push[hold_idx] = msk_valid_s3 && que_ins_fail && !msk_replay_s3 &&
          (msk_port_s3 == hold_idx);
      assign msk_hold_pop[hold_idx] = msk_valid_s3 && !que_ins_fail && msk_replay_s3 &&
          (msk_port_s3 == hold_idx);

      // Sized so that a push never finds it full.
      /* verilator lint_off PINCONNECTEMPTY */
      pv_fifo #(
          .WIDTH(REQ_W),
          .DEPTH(HOLD_DEPTH),
          .PTR_W(HOLD_PTR_W)
      ) u_hold (
          .clk           (clk),
          .rst_n         (rst_n),
          .fifo_in_valid (msk_hold_push[hold_idx]),
          .fifo_in_ready (),
          .fifo_in_data  (msk_req_s3),
          .fifo_out_valid(msk_hold_valid[hold_idx]),
          .fifo_out_ready(msk_hold_pop[hold_idx]),
          .fifo_out_data (msk_hold_req[hold_idx*REQ_W+:REQ_W]),
          .fifo_count    ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // REPLAY HEAD STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msk_inflight_q   <= {PV_PORTS{1'b0}};
      msk_wait_q       <= {PV_PORTS{1'b0}};
      msk_wait_entry_q <= {(PV_PORTS * PV_WQ_W) {1'b0}};
    end else begin
      for (port = 0; port < PV_PORTS; port = port + 1) begin
        if (msk_grant[port] && msk_hold_valid[port]) begin
          msk_inflight_q[port] <= 1'b1;
        end else if (msk_valid_s3 && msk_replay_s3 && (msk_port_s3 == port[PV_PORT_W-1:0])) begin
          msk_inflight_q[port] <= 1'b0;
        end

        // A fill written in the cycle of the check releases the read at once.
        if (msk_valid_s3 && que_ins_wait && (msk_port_s3 == port[PV_PORT_W-1:0]) &&
            !(wdp_fill_done && (wdp_fill_done_entry == que_ins_wait_entry))) begin
          msk_wait_q[port] <= 1'b1;
          msk_wait_entry_q[port*PV_WQ_W+:PV_WQ_W] <= que_ins_wait_entry;
        end else if (msk_wait_q[port] &&
                     ((wdp_fill_done &&
                       (wdp_fill_done_entry == msk_wait_entry_q[port*PV_WQ_W+:PV_WQ_W])) ||
                      !que_wq_valid[msk_wait_entry_q[port*PV_WQ_W+:PV_WQ_W]])) begin
          msk_wait_q[port] <= 1'b0;
        end
      end
    end
  end

  // ARBITRATION CANDIDATES
  // The predictor index is folded from the signature here, so that the CAM stage holds
  // only the table read.
  always @(*) begin
    for (port = 0; port < PV_PORTS; port = port + 1) begin
      msk_cand_idx[port*PV_PRED_W+:PV_PRED_W] = port_ar_sig[port*PV_SIG_W+:PV_PRED_W] ^
          {2'b00, port_ar_sig[port*PV_SIG_W+PV_PRED_W+:PV_SIG_W-PV_PRED_W]};
      if (msk_hold_valid[port]) begin
        msk_cand_valid[port] = !msk_inflight_q[port] && !msk_wait_q[port] &&
            rdp_port_room[port] && rdp_free_valid;
        msk_cand_req[port*REQ_W+:REQ_W] = msk_hold_req[port*REQ_W+:REQ_W];
      end else begin
        msk_cand_valid[port] = port_ar_valid[port];
        msk_cand_req[port*REQ_W+:REQ_W] = {
          msk_cand_idx[port*PV_PRED_W+:PV_PRED_W],
          port_ar_line[port*PV_LINE_W+:PV_LINE_W],
          port_ar_mask[port*PV_MASK_W+:PV_MASK_W],
          port_ar_qos[port*PV_AXI_QOS_W+:PV_AXI_QOS_W],
          port_ar_tag[port*PV_TAG_W+:PV_TAG_W]
        };
      end
      msk_cand_qos[port*PV_AXI_QOS_W+:PV_AXI_QOS_W] =
          msk_cand_req[port*REQ_W+PV_TAG_W+:PV_AXI_QOS_W];
    end
  end

  pv_msk_arb u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (msk_cand_valid),
      .arb_qos    (msk_cand_qos),
      .arb_age_cap(reg_cfg[PV_CFG_AGE_CAP+:PV_AGE_W]),
      .arb_accept (1'b1),
      .arb_grant  (msk_grant)
  );

  assign msk_ar_ready = msk_grant & ~msk_hold_valid;

  always @(*) begin
    msk_grant_port = {PV_PORT_W{1'b0}};
    msk_grant_req  = {REQ_W{1'b0}};
    for (port = 0; port < PV_PORTS; port = port + 1) begin
      if (msk_grant[port]) begin
        msk_grant_port = port[PV_PORT_W-1:0];
        msk_grant_req  = msk_cand_req[port*REQ_W+:REQ_W];
      end
    end
  end

  // PIPELINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msk_valid_s2  <= 1'b0;
      msk_replay_s2 <= 1'b0;
      msk_port_s2   <= {PV_PORT_W{1'b0}};
      msk_valid_s3  <= 1'b0;
      msk_replay_s3 <= 1'b0;
      msk_port_s3   <= {PV_PORT_W{1'b0}};
    end else begin
      msk_valid_s2  <= |msk_grant;
      msk_replay_s2 <= |(msk_grant & msk_hold_valid);
      msk_port_s2   <= msk_grant_port;
      msk_valid_s3  <= msk_valid_s2;
      msk_replay_s3 <= msk_replay_s2;
      msk_port_s3   <= msk_port_s2;
    end
  end

  always @(posedge clk) begin
    msk_req_s2 <= msk_grant_req;
    msk_req_s3 <= msk_req_s2;
  end

  assign msk_ins_valid = msk_valid_s2;
  assign msk_ins_port = msk_port_s2;
  assign {msk_idx_s2, msk_ins_line, msk_ins_mask, msk_ins_qos, msk_ins_tag} = msk_req_s2;

  // Reads of a port enter the queue in AR order, so a read is turned back
  // while an older read of its port sits in the replay FIFO.
  assign msk_ins_kill = msk_valid_s3 && !msk_replay_s3 && msk_hold_valid[msk_port_s3];

  // PREDICTOR
  // The table is read in the CAM stage and trained from the insertion report, when the
  // delivered mask is known.
  wire [PV_PRED_W-1:0] msk_idx_s3 = msk_req_s3[REQ_W-1-:PV_PRED_W];
  wire [PV_LINE_W-1:0] msk_line_s3 = msk_req_s3[REQ_W-PV_PRED_W-1-:PV_LINE_W];
  wire [PV_MASK_W-1:0] msk_mask_s3 = msk_req_s3[PV_TAG_W+PV_AXI_QOS_W+:PV_MASK_W];

  pv_msk_pred u_pred (
      .clk             (clk),
      .rst_n           (rst_n),
      .pred_en         (reg_cfg[PV_CFG_PRED_EN]),
      .pred_look_idx   (msk_idx_s2),
      .pred_look_demand(msk_ins_mask),
      .pred_look_words (msk_ins_pred),
      .pred_ins_valid  (que_rins_valid),
      .pred_ins_line   (msk_line_s3),
      .pred_ins_idx    (msk_idx_s3),
      .pred_ins_demand (msk_mask_s3),
      .pred_ins_dlv    (que_rins_mask)
  );

endmodule
