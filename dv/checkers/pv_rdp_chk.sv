// Interface checks of pv_rdp, bound into the unit
module pv_rdp_chk #(
    parameter int SLOTS  = 128,
    parameter int SLOT_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,
    input logic que_rins_valid,
    input logic [1:0] que_rins_port,
    input logic [SLOT_W-1:0] que_rins_slot,
    input logic que_rins_new,
    input logic rdp_free_valid,
    input logic [SLOT_W-1:0] rdp_free_slot,
    input logic [3:0] rdp_port_room,
    input logic wdp_cpy_valid,
    input logic [2:0] cfifo_count,
    input logic [1:0] phy_rd_valid,
    input logic [3:0] phy_rd_kind,
    input logic [13:0] phy_rd_dest,
    input logic [1:0] arr_valid_s2,
    input logic [3:0] arr_kind_s2,
    input logic [13:0] arr_dest_s2,
    input logic [7:0] phy_rd_start,
    input logic [1:0] hold_valid_q,
    input logic [1:0] ent_valid_s2,
    input logic [3:0] ent_kind_s2,
    input logic [13:0] ent_dest_s2,
    input logic [15:0] ent_mask_s2,
    input logic [SLOTS*8-1:0] slot_mask_q,
    input logic [3:0] slot_gain,
    input logic [3:0] slot_table_full,
    input logic [SLOTS-1:0] rdp_slot_done,
    input logic [3:0] port_lrd_valid,
    input logic [4*SLOT_W-1:0] port_lrd_slot,
    input logic [3:0] rdp_lrd_ready,
    input logic rdp_skip_rd,
    input logic rdp_skip_next,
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
  a_skip_next: assert property (1'b1 |=> rdp_skip_rd == $past(rdp_skip_next));

  // RETURNS AND LINE READS
  for (genvar b = 0; b < 2; b++) begin : g_burst
    a_return_open: assert property (phy_rd_valid[b] && phy_rd_kind[b*2+:2] == KIND_RD |->
        !rdp_slot_done[phy_rd_dest[b*7+:SLOT_W]]);
  end
  a_distinct_slots: assert property (arr_valid_s2 == 2'b11 &&
      arr_kind_s2[1:0] == KIND_RD && arr_kind_s2[3:2] == KIND_RD |->
      arr_dest_s2[6:0] != arr_dest_s2[13:7]);

  // The second burst of a cycle starts in the current DFI cycle, after the first one ends.
  a_second_current: assert property (phy_rd_valid[1] |-> phy_rd_start[7]);
  // Beat 0 of a RD sits at beat position 2(T + RDLAT), always an even lane.
  for (genvar b = 0; b < 2; b++) begin : g_even
    a_start_even: assert property (phy_rd_valid[b] |-> !phy_rd_start[b*4]);
  end

  // At most w + 2 bursts arrive in w cycles and the write port takes one a cycle, so
  // the hold stage never has to take a third burst.
  a_bursts_per_cycle: assert property (hold_valid_q[1] |-> !arr_valid_s2[1]);
  a_hold_in_order: assert property (hold_valid_q[1] |-> hold_valid_q[0]);
  // A completion channel of the hold stage reports the burst's own words as the
  // delivered mask, which holds because a burst carries only words of its slot.
  for (genvar h = 0; h < 2; h++) begin : g_hold
    a_burst_in_slot: assert property (ent_valid_s2[h] && ent_kind_s2[h*2+:2] == KIND_RD |->
        (ent_mask_s2[h*8+:8] & ~slot_mask_q[ent_dest_s2[h*7+:SLOT_W]*8+:8]) == 8'd0);
  end
  c_hold_and_burst: cover property (hold_valid_q[0] && arr_valid_s2[0]);
  c_two_bursts: cover property (arr_valid_s2 == 2'b11);
  c_hold_two: cover property (hold_valid_q[1]);
  c_hold_two_and_burst: cover property (hold_valid_q[1] && arr_valid_s2[0]);
  c_two_enter: cover property (ent_valid_s2 == 2'b11);
  // A port with room always finds a free entry in its slot table.
  a_table_room: assert property ((slot_gain & slot_table_full) == 4'd0);
  a_grant_onehot: assert property ($onehot0(rdp_lrd_ready));
  a_grant_requested: assert property ((rdp_lrd_ready & ~port_lrd_valid) == 4'd0);
  for (genvar p = 0; p < 4; p++) begin : g_port
    a_lrd_done: assert property (port_lrd_valid[p] |->
        rdp_slot_done[port_lrd_slot[p*SLOT_W+:SLOT_W]]);
  end
endmodule

bind pv_rdp pv_rdp_chk #(
    .SLOTS(SLOTS)
) u_chk (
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
    .cfifo_count (u_cpy.cfifo_count),
    .phy_rd_valid,
    .phy_rd_kind,
    .phy_rd_dest,
    .arr_valid_s2(u_ret.arr_valid_s2),
    .arr_kind_s2 (u_ret.arr_kind_s2),
    .arr_dest_s2 (u_ret.arr_dest_s2),
    .phy_rd_start,
    .hold_valid_q,
    .ent_valid_s2,
    .ent_kind_s2,
    .ent_dest_s2,
    .ent_mask_s2,
    .slot_mask_q (u_buf.slot_mask_q),
    .slot_gain   (u_slot.port_gain),
    .slot_table_full({
      &u_slot.g_port[3].ent_valid_q,
      &u_slot.g_port[2].ent_valid_q,
      &u_slot.g_port[1].ent_valid_q,
      &u_slot.g_port[0].ent_valid_q
    }),
    .rdp_slot_done,
    .port_lrd_valid,
    .port_lrd_slot,
    .rdp_lrd_ready,
    .rdp_skip_rd,
    .rdp_skip_next,
    .cfifo_valid
);
