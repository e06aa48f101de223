// Handshake, tag and slot reference checks of pv_port, bound into every port
module pv_port_chk (
    clk,
    rst_n,
    port_ar_valid,
    port_ar_line,
    port_ar_mask,
    port_ar_sig,
    port_ar_qos,
    port_ar_tag,
    msk_ar_ready,
    port_aw_valid,
    port_aw_line,
    port_aw_strb,
    port_aw_data,
    port_aw_poison,
    port_aw_qos,
    que_aw_ready,
    tag_take,
    tag_take_tag,
    tag_rel_valid,
    tag_rel,
    que_rins_valid,
    que_rins_port,
    que_rins_slot,
    port_lrd_valid,
    rdp_lrd_ready,
    rdp_lrd_valid,
    port_rel_valid,
    port_rel_slot,
    ar_accept,
    skid_valid,
    rb_push,
    rb_full,
    rb_pop,
    rb_same
);

  `include "pv_cfg.vh"

  parameter PORT_INDEX = 0;

  localparam REF_W = PV_TAG_W + 1;

  input logic clk;
  input logic rst_n;
  input logic port_ar_valid;
  input logic [PV_LINE_W-1:0] port_ar_line;
  input logic [PV_MASK_W-1:0] port_ar_mask;
  input logic [PV_SIG_W-1:0] port_ar_sig;
  input logic [PV_AXI_QOS_W-1:0] port_ar_qos;
  input logic [PV_TAG_W-1:0] port_ar_tag;
  input logic msk_ar_ready;
  input logic port_aw_valid;
  input logic [PV_LINE_W-1:0] port_aw_line;
  input logic [PV_LINE_STRB_W-1:0] port_aw_strb;
  input logic [PV_LINE_DATA_W-1:0] port_aw_data;
  input logic port_aw_poison;
  input logic [PV_AXI_QOS_W-1:0] port_aw_qos;
  input logic que_aw_ready;
  input logic tag_take;  // a line of a burst takes a tag, FIXED lines included
  input logic [PV_TAG_W-1:0] tag_take_tag;
  input logic tag_rel_valid;
  input logic [PV_TAG_W-1:0] tag_rel;
  input logic que_rins_valid;
  input logic [PV_PORT_W-1:0] que_rins_port;
  input logic [PV_SLOT_W-1:0] que_rins_slot;
  input logic port_lrd_valid;
  input logic rdp_lrd_ready;
  input logic rdp_lrd_valid;
  input logic port_rel_valid;
  input logic [PV_SLOT_W-1:0] port_rel_slot;
  input logic ar_accept;  // AR handshake on the pins
  input logic skid_valid;  // an AR waits in the skid register
  input logic rb_push;  // a line enters the R line buffer
  input logic rb_full;  // the entry it is written to holds a line
  input logic rb_pop;  // the last beat of the oldest line is taken
  input logic rb_same;  // the entry written is the oldest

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

  // OPEN TAGS AND SLOT REFERENCES
  logic [PV_TAGS-1:0] tag_open_q;
  logic [REF_W-1:0] slot_refs_q[PV_SLOTS];
  logic own_insert;

  assign own_insert = que_rins_valid && (que_rins_port == PORT_INDEX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_open_q <= '0;
      for (int slot = 0; slot < PV_SLOTS; slot++) begin
        slot_refs_q[slot] <= '0;
      end
    end else begin
      if (tag_rel_valid) begin
        tag_open_q[tag_rel] <= 1'b0;
      end
      if (tag_take) begin
        tag_open_q[tag_take_tag] <= 1'b1;
      end
      for (int slot = 0; slot < PV_SLOTS; slot++) begin
        slot_refs_q[slot] <= slot_refs_q[slot] + (own_insert && (que_rins_slot == PV_SLOT_W'(slot))) -
            (port_rel_valid && (port_rel_slot == PV_SLOT_W'(slot)));
      end
    end
  end

  // HANDSHAKES
  a_ar_hold :
  assert property (port_ar_valid && !msk_ar_ready |=> port_ar_valid && $stable(
      {port_ar_line, port_ar_mask, port_ar_sig, port_ar_qos, port_ar_tag}
  ));
  a_ar_mask :
  assert property (port_ar_valid |-> port_ar_mask != '0);
  a_aw_hold :
  assert property (port_aw_valid && !que_aw_ready |=> port_aw_valid && $stable(
      {port_aw_line, port_aw_strb, port_aw_data, port_aw_poison, port_aw_qos}
  ));
  a_aw_strb :
  assert property (port_aw_valid |-> port_aw_strb != '0);

  // AR SKID REGISTER AND R LINE BUFFER
  a_ar_skid_free :
  assert property (ar_accept |-> !skid_valid);
  a_rb_room :
  assert property (rb_push |-> !rb_full || (rb_pop && rb_same));

  // TAGS
  a_tag_unique :
  assert property (tag_take |-> !tag_open_q[tag_take_tag]);
  a_tag_release_open :
  assert property (tag_rel_valid |-> tag_open_q[tag_rel]);

  // LINE READS AND RELEASES
  a_lrd_after_grant :
  assert property (port_lrd_valid && rdp_lrd_ready |=> rdp_lrd_valid);
  a_lrd_granted :
  assert property (rdp_lrd_valid |-> $past(port_lrd_valid && rdp_lrd_ready));
  a_rel_held :
  assert property (port_rel_valid |->
      (slot_refs_q[port_rel_slot] != '0) || (own_insert && (que_rins_slot == port_rel_slot)));

endmodule

bind pv_port pv_port_chk #(
    .PORT_INDEX(PORT_INDEX)
) u_port_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .port_ar_valid (port_ar_valid),
    .port_ar_line  (port_ar_line),
    .port_ar_mask  (port_ar_mask),
    .port_ar_sig   (port_ar_sig),
    .port_ar_qos   (port_ar_qos),
    .port_ar_tag   (port_ar_tag),
    .msk_ar_ready  (msk_ar_ready),
    .port_aw_valid (port_aw_valid),
    .port_aw_line  (port_aw_line),
    .port_aw_strb  (port_aw_strb),
    .port_aw_data  (port_aw_data),
    .port_aw_poison(port_aw_poison),
    .port_aw_qos   (port_aw_qos),
    .que_aw_ready  (que_aw_ready),
    .tag_take      (split_go),
    .tag_take_tag  (tag_pick_q),
    .tag_rel_valid (rd_tag_rel_valid),
    .tag_rel       (rd_tag_rel),
    .que_rins_valid(que_rins_valid),
    .que_rins_port (que_rins_port),
    .que_rins_slot (que_rins_slot),
    .port_lrd_valid(port_lrd_valid),
    .rdp_lrd_ready (rdp_lrd_ready),
    .rdp_lrd_valid (rdp_lrd_valid),
    .port_rel_valid(port_rel_valid),
    .port_rel_slot (port_rel_slot),
    .ar_accept     (ar_accept),
    .skid_valid    (skid_valid_q),
    .rb_push       (u_rd.rb_push),
    .rb_full       (u_rd.rb_full_q[u_rd.rb_wr_q]),
    .rb_pop        (u_rd.rb_pop),
    .rb_same       (u_rd.rb_rd_q == u_rd.rb_wr_q)
);
