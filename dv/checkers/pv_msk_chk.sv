// Arbitration, replay, read order and prediction checks of pv_msk, bound into the unit
module pv_msk_chk (
    clk,
    rst_n,
    port_ar_valid,
    port_ar_tag,
    msk_ar_ready,
    ins_valid,
    ins_port,
    ins_tag,
    que_ins_fail,
    pred_en,
    look_mask,
    look_pred,
    ins_demand,
    que_rins_valid,
    que_rins_mask,
    hold_valid,
    hold_push,
    hold_count
);

  `include "pv_cfg.vh"

  localparam HOLD_DEPTH = 3;
  localparam HOLD_COUNT_W = 3;

  input logic clk;
  input logic rst_n;
  input logic [PV_PORTS-1:0] port_ar_valid;
  input logic [PV_PORTS*PV_TAG_W-1:0] port_ar_tag;
  input logic [PV_PORTS-1:0] msk_ar_ready;
  input logic ins_valid;  // a read is in the entry-write stage of pv_que
  input logic [PV_PORT_W-1:0] ins_port;
  input logic [PV_TAG_W-1:0] ins_tag;
  input logic que_ins_fail;
  input logic pred_en;
  input logic [PV_MASK_W-1:0] look_mask;  // the read in the CAM stage
  input logic [PV_MASK_W-1:0] look_pred;
  input logic [PV_MASK_W-1:0] ins_demand;  // the read in the entry-write stage
  input logic que_rins_valid;
  input logic [PV_MASK_W-1:0] que_rins_mask;
  input logic [PV_PORTS-1:0] hold_valid;
  input logic [PV_PORTS-1:0] hold_push;
  input logic [PV_PORTS*HOLD_COUNT_W-1:0] hold_count;

  // Checks start at the first reset, because the state before it is random.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // ACCEPTED READS PER PORT, IN AR ORDER
  logic [PV_TAG_W-1:0] order_tag_q[PV_PORTS][PV_TAGS];
  logic [PV_TAG_W-1:0] order_head_q[PV_PORTS];
  logic [PV_TAG_W-1:0] order_tail_q[PV_PORTS];
  logic [PV_TAG_W:0] order_count_q[PV_PORTS];
  logic inserted;

  assign inserted = ins_valid && !que_ins_fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < PV_PORTS; port++) begin
        order_head_q[port]  <= '0;
        order_tail_q[port]  <= '0;
        order_count_q[port] <= '0;
      end
    end else begin
      for (int port = 0; port < PV_PORTS; port++) begin
        if (port_ar_valid[port] && msk_ar_ready[port]) begin
          order_tag_q[port][order_tail_q[port]] <= port_ar_tag[port*PV_TAG_W+:PV_TAG_W];
          order_tail_q[port] <= order_tail_q[port] + 1'b1;
        end
        if (inserted && (ins_port == PV_PORT_W'(port))) begin
          order_head_q[port] <= order_head_q[port] + 1'b1;
        end
        order_count_q[port] <= order_count_q[port] + (port_ar_valid[port] && msk_ar_ready[port]) -
            (inserted && (ins_port == PV_PORT_W'(port)));
      end
    end
  end

  // ARBITRATION
  a_grant_onehot :
  assert property ($onehot0(msk_ar_ready));
  a_grant_requested :
  assert property ((msk_ar_ready & ~port_ar_valid) == '0);

  // READ ORDER PER PORT
  a_insert_accepted :
  assert property (inserted |-> order_count_q[ins_port] != '0);
  a_insert_in_order :
  assert property (inserted |-> ins_tag == order_tag_q[ins_port][order_head_q[ins_port]]);

  // PREDICTION
  a_pred_outside_demand :
  assert property ((look_pred & look_mask) == '0);
  a_no_pred_when_off :
  assert property (!pred_en |-> look_pred == '0);
  a_report_in_stage :
  assert property (que_rins_valid |-> ins_valid && !que_ins_fail);
  a_delivered_covers_demand :
  assert property (que_rins_valid |-> (que_rins_mask & ins_demand) == ins_demand);

  for (genvar port = 0; port < PV_PORTS; port++) begin : g_port
    // A port with a read waiting for replay takes no new read.
    a_no_new_read :
    assert property (hold_valid[port] |-> !msk_ar_ready[port]);
    a_hold_room :
    assert property (hold_push[port] |-> hold_count[port*HOLD_COUNT_W+:HOLD_COUNT_W] < HOLD_DEPTH);
  end

endmodule

bind pv_msk pv_msk_chk u_msk_chk (
    .clk(clk),
    .rst_n(rst_n),
    .port_ar_valid(port_ar_valid),
    .port_ar_tag(port_ar_tag),
    .msk_ar_ready(msk_ar_ready),
    .ins_valid(msk_valid_s3),
    .ins_port(msk_port_s3),
    .ins_tag(msk_req_s3[PV_TAG_W-1:0]),
    .que_ins_fail(que_ins_fail),
    .pred_en(reg_cfg[PV_CFG_PRED_EN]),
    .look_mask(msk_ins_mask),
    .look_pred(msk_ins_pred),
    .ins_demand(msk_mask_s3),
    .que_rins_valid(que_rins_valid),
    .que_rins_mask(que_rins_mask),
    .hold_valid(msk_hold_valid),
    .hold_push(msk_hold_push),
    .hold_count({
      g_hold[3].u_hold.fifo_count,
      g_hold[2].u_hold.fifo_count,
      g_hold[1].u_hold.fifo_count,
      g_hold[0].u_hold.fifo_count
    })
);
