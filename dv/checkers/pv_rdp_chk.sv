// Interface checks of pv_rdp, bound into the unit
module pv_rdp_chk (
    input logic clk,
    input logic rst_n,
    input logic que_rins_valid,
    input logic [1:0] que_rins_port,
    input logic [6:0] que_rins_slot,
    input logic que_rins_new,
    input logic rdp_free_valid,
    input logic [6:0] rdp_free_slot,
    input logic [3:0] rdp_port_room,
    input logic wdp_cpy_valid,
    input logic [2:0] cfifo_count,
    input logic [3:0] phy_rd_valid,
    input logic [7:0] phy_rd_kind,
    input logic [27:0] phy_rd_dest,
    input logic [3:0] arr_valid_s2,
    input logic [7:0] arr_kind_s2,
    input logic [27:0] arr_dest_s2,
    input logic [2:0] rq_count_q,
    input logic [2:0] rq_push_count,
    input logic rq_busy,
    input logic [127:0] rdp_slot_done,
    input logic [3:0] port_lrd_valid,
    input logic [27:0] port_lrd_slot,
    input logic [3:0] rdp_lrd_ready,
    input logic rdp_skip_rd,
    input logic cfifo_valid
);

  // Checks start at the first reset, because the state before it is random.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end
  localparam int CFIFO_DEPTH = 4;
  localparam logic [1:0] KIND_RD = 2'd0;

  default clocking @(posedge clk); endclocking
  default disable iff (!rst_n || !reset_seen);

  // INSERTION
  a_new_slot: assert property (que_rins_valid && que_rins_new |->
      rdp_free_valid && que_rins_slot == rdp_free_slot);
  a_room: assert property (que_rins_valid |-> rdp_port_room[que_rins_port]);

  // COPY FIFO
  a_cfifo_room: assert property (wdp_cpy_valid |-> cfifo_count < CFIFO_DEPTH);
  a_skip_waits: assert property (rdp_skip_rd |-> cfifo_valid);

  // RETURNS AND LINE READS
  for (genvar b = 0; b < 4; b++) begin : g_burst
    a_return_open: assert property (phy_rd_valid[b] && phy_rd_kind[b*2+:2] == KIND_RD |->
        !rdp_slot_done[phy_rd_dest[b*7+:7]]);
    for (genvar c = b + 1; c < 4; c++) begin : g_other
      a_distinct_slots: assert property (arr_valid_s2[b] && arr_valid_s2[c] &&
          arr_kind_s2[b*2+:2] == KIND_RD && arr_kind_s2[c*2+:2] == KIND_RD |->
          arr_dest_s2[b*7+:7] != arr_dest_s2[c*7+:7]);
    end
  end

  // The return queue never overflows and a queued burst always leaves one a cycle.
  a_rq_room: assert property ({1'b0, rq_count_q} + {1'b0, rq_push_count} - {3'd0, rq_busy} <= 4'd4);
  c_rq_two: cover property (rq_count_q >= 3'd2);
  a_grant_onehot: assert property ($onehot0(rdp_lrd_ready));
  a_grant_requested: assert property ((rdp_lrd_ready & ~port_lrd_valid) == 4'd0);
  for (genvar p = 0; p < 4; p++) begin : g_port
    a_lrd_done: assert property (port_lrd_valid[p] |-> rdp_slot_done[port_lrd_slot[p*7+:7]]);
  end
endmodule

bind pv_rdp pv_rdp_chk u_chk (
    .clk,
    .rst_n,
    .que_rins_valid,
    .que_rins_port,
    .que_rins_slot,
    .que_rins_new,
    .rdp_free_valid,
    .rdp_free_slot,
    .rdp_port_room,
    .wdp_cpy_valid,
    .cfifo_count,
    .phy_rd_valid,
    .phy_rd_kind,
    .phy_rd_dest,
    .arr_valid_s2,
    .arr_kind_s2,
    .arr_dest_s2,
    .rq_count_q,
    .rq_push_count,
    .rq_busy,
    .rdp_slot_done,
    .port_lrd_valid,
    .port_lrd_slot,
    .rdp_lrd_ready,
    .rdp_skip_rd,
    .cfifo_valid
);
