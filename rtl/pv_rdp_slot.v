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
    slot_hold_valid,
    slot_hold_slot,
    rdp_free_valid,
    rdp_free_slot,
    rdp_port_room
);

  `include "pv_cfg.vh"

  parameter SLOTS = PV_SLOTS;
  localparam SLOT_W = $clog2(SLOTS);
  localparam REF_W = PV_TAG_W + 1;  // one port can hold every one of its tags on one slot
  // The cap shrinks with a smaller buffer, so the caps of the four ports still fit in it.
  localparam ENTRIES = PV_PORT_SLOT_CAP * SLOTS / PV_SLOTS;  // slots one port can hold
  localparam ENTRY_W = $clog2(ENTRIES);
  localparam HELD_W = ENTRY_W + 1;
  localparam HOLD_DEPTH = 2;  // bursts waiting for the write port

  input wire clk;
  input wire rst_n;
  input wire que_rins_valid;
  input wire [PV_PORT_W-1:0] que_rins_port;
  input wire [SLOT_W-1:0] que_rins_slot;
  input wire que_rins_new;
  input wire [PV_PORTS-1:0] port_rel_valid;
  input wire [PV_PORTS*SLOT_W-1:0] port_rel_slot;
  input wire [HOLD_DEPTH-1:0] slot_hold_valid;  // a burst for the slot waits for the write port
  input wire [HOLD_DEPTH*SLOT_W-1:0] slot_hold_slot;
  output wire rdp_free_valid;
  output wire [SLOT_W-1:0] rdp_free_slot;
  output wire [PV_PORTS-1:0] rdp_port_room;

  genvar port;
  genvar node;

  // SLOTS HELD BY EACH PORT
  // Every port keeps its held slots in a table with one entry for each slot it may hold,
  // each with the slot and the port's count of references to it. The port's room
  // guarantees a free entry for every insertion, so the table never overflows.
  reg [SLOTS*PV_PORTS-1:0] slot_port_q;  // slot has a reference of the port, {slot, port}
  wire [PV_PORTS-1:0] port_gain;
  wire [PV_PORTS-1:0] port_lose;

  generate
    for (port = 0; port < PV_PORTS; port = port + 1) begin : g_port
      localparam [PV_PORT_W-1:0] PORT_ID = port;

      reg [ENTRIES-1:0] ent_valid_q;
      reg [ENTRIES*SLOT_W-1:0] ent_slot_q;
      reg [ENTRIES*REF_W-1:0] ent_count_q;
      reg [HELD_W-1:0] held_q;
      reg room_q;

      // REFERENCE EVENTS
      wire [SLOT_W-1:0] rel_slot = port_rel_slot[port*SLOT_W+:SLOT_W];
      wire ins = que_rins_valid & (que_rins_port == PORT_ID);
      wire rel = port_rel_valid[port];
      wire same = ins & rel & (rel_slot == que_rins_slot);  // no change to the count
      reg [ENTRIES-1:0] ins_match;
      reg [ENTRIES-1:0] rel_match;
      reg [REF_W-1:0] ins_count;
      reg [REF_W-1:0] rel_count;
      integer entry;

      // Matches are one-hot, so the counts are merged by AND-OR.
      always @(*) begin
        ins_count = {REF_W{1'b0}};
        rel_count = {REF_W{1'b0}};
        for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
          ins_match[entry] = ent_valid_q[entry] &
              (ent_slot_q[entry*SLOT_W+:SLOT_W] == que_rins_slot);
          rel_match[entry] = ent_valid_q[entry] & (ent_slot_q[entry*SLOT_W+:SLOT_W] == rel_slot);
          ins_count = ins_count | ({REF_W{ins_match[entry]}} & ent_count_q[entry*REF_W+:REF_W]);
          rel_count = rel_count | ({REF_W{rel_match[entry]}} & ent_count_q[entry*REF_W+:REF_W]);
        end
      end

      wire gain = ins & ~(|ins_match);
      wire lose = rel & ~same & (rel_count == {{(REF_W - 1) {1'b0}}, 1'b1});
      wire [REF_W-1:0] ins_count_next = ins_count + 1'b1;
      wire [REF_W-1:0] rel_count_next = rel_count - 1'b1;

      // FREE ENTRY
      // Lowest free entry by a binary tree, as for the free slot below.
      // The root flag is left unused, because the port's room keeps an entry free.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [2*ENTRIES-1:1] etree_any;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [(2*ENTRIES)*ENTRY_W-1:ENTRY_W] etree_idx;
      genvar enode;

      for (enode = 0; enode < ENTRIES; enode = enode + 1) begin : g_eleaf
        localparam [ENTRY_W-1:0] ENTRY_ID = enode;
        assign etree_any[ENTRIES+enode] = ~ent_valid_q[enode];
        assign etree_idx[(ENTRIES+enode)*ENTRY_W+:ENTRY_W] = ENTRY_ID;
      end
      for (enode = 1; enode < ENTRIES; enode = enode + 1) begin : g_ejoin
        assign etree_any[enode] = etree_any[2*enode] | etree_any[2*enode+1];
        assign etree_idx[enode*ENTRY_W+:ENTRY_W] = etree_any[2*enode] ?
            etree_idx[(2*enode)*ENTRY_W+:ENTRY_W] : etree_idx[(2*enode+1)*ENTRY_W+:ENTRY_W];
      end

      wire [ENTRY_W-1:0] alloc_idx = etree_idx[ENTRY_W+:ENTRY_W];

      // ENTRY UPDATE
      // An insertion and a release of one slot in one cycle leave it as it is. The
      // allocated entry is free, so it is never the released one. The slot and count
      // of an entry are written when it is allocated, so only the valid bits are reset.
      integer upd;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ent_valid_q <= {ENTRIES{1'b0}};
        end else begin
          for (upd = 0; upd < ENTRIES; upd = upd + 1) begin
            if (gain && alloc_idx == upd[ENTRY_W-1:0]) begin
              ent_valid_q[upd] <= 1'b1;
            end else if (lose && rel_match[upd]) begin
              ent_valid_q[upd] <= 1'b0;
            end
          end
        end
      end

      integer data_upd;

      always @(posedge clk) begin
        for (data_upd = 0; data_upd < ENTRIES; data_upd = data_upd + 1) begin
          if (gain && alloc_idx == data_upd[ENTRY_W-1:0]) begin
            ent_slot_q[data_upd*SLOT_W+:SLOT_W] <= que_rins_slot;
            ent_count_q[data_upd*REF_W+:REF_W]  <= {{(REF_W - 1) {1'b0}}, 1'b1};
          end else if (ins && !same && ins_match[data_upd]) begin
            ent_count_q[data_upd*REF_W+:REF_W] <= ins_count_next;
          end else if (rel && !same && rel_match[data_upd]) begin
            ent_count_q[data_upd*REF_W+:REF_W] <= rel_count_next;
          end
        end
      end

      // HELD COUNT AND ROOM
      reg [HELD_W-1:0] held_next;

      always @(*) begin
        held_next = held_q;
        if (gain && !lose) begin
          held_next = held_q + 1'b1;
        end else if (lose && !gain) begin
          held_next = held_q - 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q <= {HELD_W{1'b0}};
          room_q <= 1'b1;
        end else begin
          held_q <= held_next;
          room_q <= (held_next < ENTRIES[HELD_W-1:0]);
        end
      end

      assign port_gain[port] = gain;
      assign port_lose[port] = lose;
      assign rdp_port_room[port] = room_q;
    end
  endgenerate

  // SLOT OWNERSHIP
  wire [SLOTS-1:0] ins_hot;
  wire [HOLD_DEPTH*SLOTS-1:0] hold_hot;
  genvar hold;
  wire [PV_PORTS*SLOTS-1:0] rel_hot;

  pv_rdp_hot #(
      .SLOTS(SLOTS)
  ) u_ins_hot (
      .hot_slot(que_rins_slot),
      .hot_vec (ins_hot)
  );

  generate
    for (hold = 0; hold < HOLD_DEPTH; hold = hold + 1) begin : g_hold_hot
      pv_rdp_hot #(
          .SLOTS(SLOTS)
      ) u_hold_hot (
          .hot_slot(slot_hold_slot[hold*SLOT_W+:SLOT_W]),
          .hot_vec (hold_hot[hold*SLOTS+:SLOTS])
      );
    end
  endgenerate

  generate
    for (port = 0; port < PV_PORTS; port = port + 1) begin : g_rel_hot
      pv_rdp_hot #(
          .SLOTS(SLOTS)
      ) u_rel_hot (
          .hot_slot(port_rel_slot[port*SLOT_W+:SLOT_W]),
          .hot_vec (rel_hot[port*SLOTS+:SLOTS])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin : b_own
    integer slot;
    integer owner;

    if (!rst_n) begin
      slot_port_q <= {(SLOTS * PV_PORTS) {1'b0}};
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        for (owner = 0; owner < PV_PORTS; owner = owner + 1) begin
          if (port_gain[owner] && ins_hot[slot]) begin
            slot_port_q[slot*PV_PORTS+owner] <= 1'b1;
          end else if (port_lose[owner] && rel_hot[owner*SLOTS+slot]) begin
            slot_port_q[slot*PV_PORTS+owner] <= 1'b0;
          end
        end
      end
    end
  end

  // FREE SLOT PICK
  // The pick uses this cycle's busy set with the slot taken in this cycle removed.
  // A slot released in this cycle becomes a candidate one cycle later. A released
  // slot whose burst still waits in the hold stage stays out until it is written.
  reg [SLOTS-1:0] slot_free;
  wire [SLOT_W-1:0] free_pick;
  wire free_any;
  wire alloc_now = que_rins_valid & que_rins_new;
  reg free_valid_q;
  reg [SLOT_W-1:0] free_slot_q;

  always @(*) begin : b_free
    integer slot;

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_free[slot] = (slot_port_q[slot*PV_PORTS+:PV_PORTS] == {PV_PORTS{1'b0}}) &
          ~(slot_hold_valid[0] & hold_hot[slot]) &
          ~(slot_hold_valid[1] & hold_hot[SLOTS+slot]) & ~(alloc_now & ins_hot[slot]);
    end
  end

  // Lowest free slot, found by a binary tree. Node k joins nodes 2k and 2k+1, the leaves are
  // nodes SLOTS to 2*SLOTS-1, and the lower half wins.
  wire [2*SLOTS-1:1] tree_any;
  wire [(2*SLOTS)*SLOT_W-1:SLOT_W] tree_slot;

  generate
    for (node = 0; node < SLOTS; node = node + 1) begin : g_leaf
      localparam [SLOT_W-1:0] SLOT = node;
      assign tree_any[SLOTS+node] = slot_free[node];
      assign tree_slot[(SLOTS+node)*SLOT_W+:SLOT_W] = SLOT;
    end
    for (node = 1; node < SLOTS; node = node + 1) begin : g_join
      assign tree_any[node] = tree_any[2*node] | tree_any[2*node+1];
      assign tree_slot[node*SLOT_W+:SLOT_W] = tree_any[2*node] ?
          tree_slot[(2*node)*SLOT_W+:SLOT_W] : tree_slot[(2*node+1)*SLOT_W+:SLOT_W];
    end
  endgenerate

  assign free_any  = tree_any[1];
  assign free_pick = tree_slot[SLOT_W+:SLOT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
    end else begin
      free_valid_q <= free_any;
    end
  end

  always @(posedge clk) begin
    free_slot_q <= free_pick;
  end

  assign rdp_free_valid = free_valid_q;
  assign rdp_free_slot  = free_slot_q;

endmodule
