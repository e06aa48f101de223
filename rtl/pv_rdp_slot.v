// Read-buffer slot references, allocation and per-port slot cap
module pv_rdp_slot (
    clk,
    rst_n,
    que_rins_valid,
    que_rins_port,
    que_rins_slot,
    que_rins_new,
    port_rel_valid,
    port_rel_slot,
    slot_hold,
    rdp_free_valid,
    rdp_free_slot,
    rdp_port_room
);

  `include "pv_cfg.vh"

  localparam REF_W = PV_TAG_W + 1;  // one port can hold every one of its tags on one slot
  localparam HELD_W = PV_SLOT_W + 1;

  input wire clk;
  input wire rst_n;
  input wire que_rins_valid;
  input wire [PV_PORT_W-1:0] que_rins_port;
  input wire [PV_SLOT_W-1:0] que_rins_slot;
  input wire que_rins_new;
  input wire [PV_PORTS-1:0] port_rel_valid;
  input wire [PV_PORTS*PV_SLOT_W-1:0] port_rel_slot;
  input wire [PV_SLOTS-1:0] slot_hold;  // a burst for the slot waits for the write port
  output wire rdp_free_valid;
  output wire [PV_SLOT_W-1:0] rdp_free_slot;
  output wire [PV_PORTS-1:0] rdp_port_room;

  integer slot_idx;
  integer port_idx;
  integer ref_idx;

  reg [PV_SLOTS*PV_PORTS*REF_W-1:0] slot_ref_q;  // references per slot and port
  reg [PV_PORTS*HELD_W-1:0] port_held_q;  // slots with a reference of the port
  reg [PV_PORTS-1:0] port_room_q;
  reg free_valid_q;
  reg [PV_SLOT_W-1:0] free_slot_q;

  // REFERENCE EVENTS
  reg [PV_PORTS-1:0] port_ins;
  reg [PV_PORTS-1:0] port_same;  // insertion and release hit one slot
  reg [REF_W-1:0] ins_ref;
  reg [REF_W-1:0] rel_ref;
  reg [PV_PORTS-1:0] port_gain;
  reg [PV_PORTS-1:0] port_lose;
  reg [PV_SLOT_W-1:0] rel_slot;

  always @(*) begin
    for (port_idx = 0; port_idx < PV_PORTS; port_idx = port_idx + 1) begin
      rel_slot = port_rel_slot[port_idx*PV_SLOT_W+:PV_SLOT_W];
      port_ins[port_idx] = que_rins_valid & (que_rins_port == port_idx[PV_PORT_W-1:0]);
      port_same[port_idx] = port_ins[port_idx] & port_rel_valid[port_idx] &
          (rel_slot == que_rins_slot);
      ins_ref = slot_ref_q[({que_rins_slot, port_idx[PV_PORT_W-1:0]})*REF_W+:REF_W];
      rel_ref = slot_ref_q[({rel_slot, port_idx[PV_PORT_W-1:0]})*REF_W+:REF_W];
      port_gain[port_idx] = port_ins[port_idx] & ~port_same[port_idx] & (ins_ref == {REF_W{1'b0}});
      port_lose[port_idx] = port_rel_valid[port_idx] & ~port_same[port_idx] &
          (rel_ref == {{(REF_W - 1) {1'b0}}, 1'b1});
    end
  end

  // REFERENCE COUNTS
  reg [PV_SLOTS*PV_PORTS-1:0] ref_inc;
  reg [PV_SLOTS*PV_PORTS-1:0] ref_dec;

  always @(*) begin
    for (slot_idx = 0; slot_idx < PV_SLOTS; slot_idx = slot_idx + 1) begin
      for (port_idx = 0; port_idx < PV_PORTS; port_idx = port_idx + 1) begin
        ref_inc[slot_idx*PV_PORTS+port_idx] = port_ins[port_idx] &
            (que_rins_slot == slot_idx[PV_SLOT_W-1:0]);
        ref_dec[slot_idx*PV_PORTS+port_idx] = port_rel_valid[port_idx] &
            (port_rel_slot[port_idx*PV_SLOT_W+:PV_SLOT_W] == slot_idx[PV_SLOT_W-1:0]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_ref_q <= {(PV_SLOTS * PV_PORTS * REF_W) {1'b0}};
    end else begin
      for (ref_idx = 0; ref_idx < PV_SLOTS * PV_PORTS; ref_idx = ref_idx + 1) begin
        if (ref_inc[ref_idx] && !ref_dec[ref_idx]) begin
          slot_ref_q[ref_idx*REF_W+:REF_W] <= slot_ref_q[ref_idx*REF_W+:REF_W] + 1'b1;
        end else if (ref_dec[ref_idx] && !ref_inc[ref_idx]) begin
          slot_ref_q[ref_idx*REF_W+:REF_W] <= slot_ref_q[ref_idx*REF_W+:REF_W] - 1'b1;
        end
      end
    end
  end

  // PORT SLOT COUNT AND ROOM
  reg [PV_PORTS*HELD_W-1:0] held_next;

  always @(*) begin
    for (port_idx = 0; port_idx < PV_PORTS; port_idx = port_idx + 1) begin
      held_next[port_idx*HELD_W+:HELD_W] = port_held_q[port_idx*HELD_W+:HELD_W];
      if (port_gain[port_idx] && !port_lose[port_idx]) begin
        held_next[port_idx*HELD_W+:HELD_W] = port_held_q[port_idx*HELD_W+:HELD_W] + 1'b1;
      end else if (port_lose[port_idx] && !port_gain[port_idx]) begin
        held_next[port_idx*HELD_W+:HELD_W] = port_held_q[port_idx*HELD_W+:HELD_W] - 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_held_q <= {(PV_PORTS * HELD_W) {1'b0}};
      port_room_q <= {PV_PORTS{1'b1}};
    end else begin
      port_held_q <= held_next;
      for (port_idx = 0; port_idx < PV_PORTS; port_idx = port_idx + 1) begin
        port_room_q[port_idx] <=
            (held_next[port_idx*HELD_W+:HELD_W] < PV_PORT_SLOT_CAP[HELD_W-1:0]);
      end
    end
  end

  // FREE SLOT PICK
  // The pick uses this cycle's busy set with the slot taken in this cycle removed.
  // A slot released in this cycle becomes a candidate one cycle later. A released
  // slot whose burst still waits in the return queue stays out until it is written.
  reg [PV_SLOTS-1:0] slot_free;
  wire [PV_SLOT_W-1:0] free_pick;
  wire free_any;
  wire alloc_now = que_rins_valid & que_rins_new;

  always @(*) begin
    for (slot_idx = 0; slot_idx < PV_SLOTS; slot_idx = slot_idx + 1) begin
      slot_free[slot_idx] = (slot_ref_q[slot_idx*PV_PORTS*REF_W+:PV_PORTS*REF_W] ==
                             {(PV_PORTS * REF_W) {1'b0}}) &
          ~slot_hold[slot_idx] & ~(alloc_now & (que_rins_slot == slot_idx[PV_SLOT_W-1:0]));
    end
  end

  // Lowest free slot, found by a binary tree. Node k joins nodes 2k and 2k+1, the leaves are
  // nodes PV_SLOTS to 2*PV_SLOTS-1, and the lower half wins.
  wire [2*PV_SLOTS-1:1] tree_any;
  wire [(2*PV_SLOTS)*PV_SLOT_W-1:PV_SLOT_W] tree_slot;
  genvar node;

  generate
    for (node = 0; node < PV_SLOTS; node = node + 1) begin : g_leaf
      localparam [PV_SLOT_W-1:0] SLOT = node;
      assign tree_any[PV_SLOTS+node] = slot_free[node];
      assign tree_slot[(PV_SLOTS+node)*PV_SLOT_W+:PV_SLOT_W] = SLOT;
    end
    for (node = 1; node < PV_SLOTS; node = node + 1) begin : g_join
      assign tree_any[node] = tree_any[2*node] | tree_any[2*node+1];
      assign tree_slot[node*PV_SLOT_W+:PV_SLOT_W] = tree_any[2*node] ?
          tree_slot[(2*node)*PV_SLOT_W+:PV_SLOT_W] : tree_slot[(2*node+1)*PV_SLOT_W+:PV_SLOT_W];
    end
  endgenerate

  assign free_any  = tree_any[1];
  assign free_pick = tree_slot[PV_SLOT_W+:PV_SLOT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_slot_q  <= {PV_SLOT_W{1'b0}};
    end else begin
      free_valid_q <= free_any;
      free_slot_q  <= free_pick;
    end
  end

  assign rdp_free_valid = free_valid_q;
  assign rdp_free_slot  = free_slot_q;
  assign rdp_port_room  = port_room_q;

endmodule
