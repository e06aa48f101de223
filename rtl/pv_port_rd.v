// Read ID table, line fetch and R beat stream of one port
module pv_port_rd #(
    parameter PORT_INDEX = 0
) (
    clk,
    rst_n,
    ar_id,
    ar_alloc,
    rd_cam_ok,
    rd_cam_idx,
    split_ref_valid,
    split_ref_idx,
    link_valid,
    link_tag,
    link_idx,
    link_size,
    link_off,
    link_beats_m1,
    link_wmask,
    link_last,
    link_demand,
    link_fixed,
    rd_tag_rel_valid,
    rd_tag_rel,
    que_rins_valid,
    que_rins_port,
    que_rins_tag,
    que_rins_slot,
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
    axi_rvalid,
    axi_rready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_ruser
);

  // Each module uses a part of the shared configuration.
  /* verilator lint_off UNUSEDPARAM */
  `include "pv_cfg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PORT_ID_IDX_W = 4;
  localparam RET_BURSTS = 4;  // completion channels from pv_rdp
  localparam REL_DEPTH = 8;  // releases waiting for their slot to be done
  localparam REL_PTR_W = 3;
  localparam [REL_PTR_W:0] REL_LIMIT = 4'd5;
  // Three lines cover the pick-to-send time of a line read from the buffer, so
  // such lines also leave at one a cycle.
  localparam RB_DEPTH = 3;  // lines picked and not yet sent
  localparam RB_PTR_W = 2;
  localparam [RB_PTR_W-1:0] RB_LAST = RB_DEPTH - 1;
  localparam HALF_WORDS = PV_MASK_W / 2;  // words in one AXI beat

  // LINE INFO FIELDS
  localparam INFO_SIZE = 0;
  localparam INFO_OFF = 3;
  localparam INFO_BEATS = 9;  // beats in the line minus one
  localparam INFO_WMASK = 15;  // offset bits that wrap inside the line
  localparam INFO_LAST = 21;  // last line of the burst
  localparam INFO_DEMAND = 22;
  localparam INFO_FIXED = 30;  // error burst, zero data and SLVERR
  localparam INFO_W = 31;

  input wire clk;
  input wire rst_n;

  // ID LOOKUP AND LINK
  input wire [PV_AXI_ID_W-1:0] ar_id;
  input wire ar_alloc;
  output wire rd_cam_ok;
  output wire [PORT_ID_IDX_W-1:0] rd_cam_idx;
  input wire split_ref_valid;
  input wire [PORT_ID_IDX_W-1:0] split_ref_idx;
  input wire link_valid;
  input wire [PV_TAG_W-1:0] link_tag;
  input wire [PORT_ID_IDX_W-1:0] link_idx;
  input wire [PV_AXI_SIZE_W-1:0] link_size;
  input wire [PV_LINE_OFF_W-1:0] link_off;
  input wire [PV_LINE_OFF_W-1:0] link_beats_m1;
  input wire [PV_LINE_OFF_W-1:0] link_wmask;
  input wire link_last;
  input wire [PV_MASK_W-1:0] link_demand;
  input wire link_fixed;
  output wire rd_tag_rel_valid;
  output wire [PV_TAG_W-1:0] rd_tag_rel;

  // INSERTION AND DELIVERY
  input wire que_rins_valid;
  input wire [PV_PORT_W-1:0] que_rins_port;
  input wire [PV_TAG_W-1:0] que_rins_tag;
  input wire [PV_SLOT_W-1:0] que_rins_slot;
  input wire [PV_SLOTS-1:0] rdp_slot_done;
  input wire [RET_BURSTS-1:0] rdp_cpl_valid;
  input wire [RET_BURSTS*PV_SLOT_W-1:0] rdp_cpl_slot;
  input wire [RET_BURSTS*PV_LINE_DATA_W-1:0] rdp_cpl_data;
  input wire [RET_BURSTS*PV_MASK_W-1:0] rdp_cpl_err;
  input wire [RET_BURSTS*PV_MASK_W-1:0] rdp_cpl_mask;
  output wire port_lrd_valid;
  output wire [PV_SLOT_W-1:0] port_lrd_slot;
  input wire rdp_lrd_ready;
  // The lrd data is taken exactly one cycle after the grant, so its valid is
  // left to the bound assertions.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rdp_lrd_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PV_LINE_DATA_W-1:0] rdp_lrd_data;
  input wire [PV_MASK_W-1:0] rdp_lrd_err;
  input wire [PV_MASK_W-1:0] rdp_lrd_mask;
  output reg port_rel_valid;
  output reg [PV_SLOT_W-1:0] port_rel_slot;

  // AXI R
  output wire axi_rvalid;
  input wire axi_rready;
  output wire [PV_AXI_ID_W-1:0] axi_rid;
  output wire [PV_AXI_DATA_W-1:0] axi_rdata;
  output wire [1:0] axi_rresp;
  output wire axi_rlast;
  output wire [PV_AXI_RUSER_W-1:0] axi_ruser;

  wire [INFO_W-1:0] link_info = {
    link_fixed, link_demand, link_last, link_wmask, link_beats_m1, link_off, link_size
  };
  wire rins_here = que_rins_valid & (que_rins_port == PORT_INDEX[PV_PORT_W-1:0]);

  // ID TABLE
  // Each ID keeps its head line and the line behind it in flops. A pick moves the
  // second line to the head on the pick edge, so the ID can be picked again in the
  // next cycle. The line behind the new head is read from the tag table in that
  // next cycle, and goes straight to the head if the ID is picked once more.
  reg [PV_AXI_ID_W-1:0] id_axi_q[0:PV_PORT_IDS-1];
  reg [PV_TAG_W:0] id_count_q[0:PV_PORT_IDS-1];  // linked lines not yet picked
  reg [PV_TAG_W-1:0] id_head_q[0:PV_PORT_IDS-1];
  reg [PV_TAG_W-1:0] id_second_q[0:PV_PORT_IDS-1];
  reg [PV_TAG_W-1:0] id_tail_q[0:PV_PORT_IDS-1];
  reg [INFO_W-1:0] id_info_q[0:PV_PORT_IDS-1];  // head line
  reg [INFO_W-1:0] id_sinfo_q[0:PV_PORT_IDS-1];  // second line
  reg [PV_SLOT_W-1:0] id_slot_q[0:PV_PORT_IDS-1];  // head slot
  reg [PV_SLOT_W-1:0] id_sslot_q[0:PV_PORT_IDS-1];  // second slot
  reg [PV_PORT_IDS-1:0] id_ins_q;  // head inserted, slot known
  reg [PV_PORT_IDS-1:0] id_done_q;  // head slot done, one cycle late
  reg [PV_PORT_IDS-1:0] id_sins_q;  // second inserted
  reg [PV_PORT_IDS-1:0] id_sdone_q;  // second slot done, one cycle late
  reg [PV_PORT_IDS-1:0] id_refill_q;  // second line is read from the tag table now

  // TAG TABLE
  // Each tag keeps the slot of the line behind it, so that the refill finds the
  // slot of the new second line with one table read.
  reg [INFO_W-1:0] tag_info_q[0:PV_TAGS-1];
  reg [PV_TAG_W-1:0] tag_next_q[0:PV_TAGS-1];
  reg [PV_TAG_W-1:0] tag_prev_q[0:PV_TAGS-1];
  reg [PV_SLOT_W-1:0] tag_nslot_q[0:PV_TAGS-1];
  reg [PV_TAGS-1:0] tag_has_prev_q;
  reg [PV_TAGS-1:0] tag_nins_q;

  // ID LOOKUP
  reg [PV_PORT_IDS-1:0] id_live;
  reg [PV_PORT_IDS-1:0] id_hit;
  reg [PORT_ID_IDX_W-1:0] cam_hit_idx;
  reg [PORT_ID_IDX_W-1:0] cam_free_idx;

  always @(*) begin : b_cam
    integer idx;

    cam_hit_idx  = {PORT_ID_IDX_W{1'b0}};
    cam_free_idx = {PORT_ID_IDX_W{1'b0}};
    for (idx = PV_PORT_IDS - 1; idx >= 0; idx = idx - 1) begin
      id_live[idx] = (id_count_q[idx] != {(PV_TAG_W + 1) {1'b0}}) |
          (split_ref_valid & (split_ref_idx == idx[PORT_ID_IDX_W-1:0]));
      id_hit[idx] = id_live[idx] & (id_axi_q[idx] == ar_id);
      if (id_hit[idx]) begin
        cam_hit_idx = idx[PORT_ID_IDX_W-1:0];
      end
      if (!id_live[idx]) begin
        cam_free_idx = idx[PORT_ID_IDX_W-1:0];
      end
    end
  end

  assign rd_cam_ok  = (|id_hit) | ~(&id_live);
  assign rd_cam_idx = (|id_hit) ? cam_hit_idx : cam_free_idx;

  // HEAD READINESS
  reg                               lrd_req_q;
  reg                               lrd_wait_q;
  reg  [              PV_TAG_W-1:0] pick_tag_q;  // head after the last pick
  reg  [                RB_PTR_W:0] rb_credit_q;
  wire                              rb_pop;

  reg  [           PV_PORT_IDS-1:0] id_pop;
  reg  [           PV_PORT_IDS-1:0] id_link;
  reg  [           PV_PORT_IDS-1:0] head_from_link;
  reg  [           PV_PORT_IDS-1:0] head_from_second;
  reg  [           PV_PORT_IDS-1:0] head_from_refill;
  reg  [           PV_PORT_IDS-1:0] head_rins;
  reg  [           PV_PORT_IDS-1:0] second_from_link;
  reg  [           PV_PORT_IDS-1:0] second_from_refill;
  reg  [           PV_PORT_IDS-1:0] second_rins;
  reg  [           PV_PORT_IDS-1:0] second_here_rins;  // the second line is inserted now
  reg  [           PV_PORT_IDS-1:0] refill_next;
  reg  [           PV_PORT_IDS-1:0] id_fixed;
  reg  [           PV_PORT_IDS-1:0] id_cpl_hit;
  reg  [PV_PORT_IDS*RET_BURSTS-1:0] id_cpl_sel;  // channel that completes the head
  reg  [           PV_PORT_IDS-1:0] id_req;

  // A line taken straight from rdp_cpl or with no data enters the line buffer
  // in the pick cycle, so it must not overtake an lrd read still in flight. A
  // new lrd read may start in the cycle the one before it is granted.
  wire                              bypass_ok = ~lrd_req_q & ~lrd_wait_q;
  wire                              lrd_free = ~lrd_req_q | rdp_lrd_ready;

  always @(*) begin : b_ready
    integer idx;
    integer chan;

    for (idx = 0; idx < PV_PORT_IDS; idx = idx + 1) begin
      id_fixed[idx] = id_info_q[idx][INFO_FIXED];
      for (chan = 0; chan < RET_BURSTS; chan = chan + 1) begin
        id_cpl_sel[idx*RET_BURSTS+chan] = rdp_cpl_valid[chan] & id_ins_q[idx] &
            (id_slot_q[idx] == rdp_cpl_slot[chan*PV_SLOT_W+:PV_SLOT_W]);
      end
      id_cpl_hit[idx] = |id_cpl_sel[idx*RET_BURSTS+:RET_BURSTS];
      id_req[idx] = (id_count_q[idx] != {(PV_TAG_W + 1) {1'b0}}) &
          ((bypass_ok & (id_fixed[idx] | id_cpl_hit[idx])) | (lrd_free & id_done_q[idx]));
    end
  end

  // PICK
  wire [PV_PORT_IDS-1:0] id_grant;
  wire [REL_PTR_W:0] rel_count;
  wire credit_ok = ((rb_credit_q != RB_DEPTH[RB_PTR_W:0]) | rb_pop) & (rel_count <= REL_LIMIT);
  wire pick_fire = (|id_req) & credit_ok;

  pv_arb_rr #(
      .N(PV_PORT_IDS)
  ) u_id_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .arb_req   (id_req),
      .arb_accept(pick_fire),
      .arb_grant (id_grant)
  );

  reg [PV_AXI_ID_W-1:0] pick_axi;
  reg [PV_TAG_W-1:0] pick_head;
  reg [PV_TAG_W-1:0] pick_second;
  reg [INFO_W-1:0] pick_info;
  reg [PV_SLOT_W-1:0] pick_slot;
  reg pick_refill;
  reg pick_bypass;
  reg [RET_BURSTS-1:0] pick_cpl_sel;

  always @(*) begin : b_pick_mux
    integer idx;

    pick_axi     = {PV_AXI_ID_W{1'b0}};
    pick_head    = {PV_TAG_W{1'b0}};
    pick_second  = {PV_TAG_W{1'b0}};
    pick_info    = {INFO_W{1'b0}};
    pick_slot    = {PV_SLOT_W{1'b0}};
    pick_refill  = 1'b0;
    pick_bypass  = 1'b0;
    pick_cpl_sel = {RET_BURSTS{1'b0}};
    for (idx = 0; idx < PV_PORT_IDS; idx = idx + 1) begin
      if (id_grant[idx]) begin
        pick_axi = pick_axi | id_axi_q[idx];
        pick_head = pick_head | id_head_q[idx];
        pick_second = pick_second | id_second_q[idx];
        pick_info = pick_info | id_info_q[idx];
        pick_slot = pick_slot | id_slot_q[idx];
        pick_refill = pick_refill | id_refill_q[idx];
        pick_bypass = pick_bypass | id_fixed[idx] | id_cpl_hit[idx];
        pick_cpl_sel = pick_cpl_sel | id_cpl_sel[idx*RET_BURSTS+:RET_BURSTS];
      end
    end
  end

  wire pick_fixed = pick_info[INFO_FIXED];
  wire bypass_push = pick_fire & pick_bypass;
  wire lrd_load = pick_fire & ~pick_bypass;

  // REFILL
  // The line behind the head of the ID picked in the previous cycle, read from the
  // tag table with the slot of a line inserted in this cycle passed through.
  wire [PV_TAG_W-1:0] refill_tag = tag_next_q[pick_tag_q];
  wire [INFO_W-1:0] refill_info = tag_info_q[refill_tag];
  wire refill_rins = rins_here & (que_rins_tag == refill_tag);
  wire [PV_SLOT_W-1:0] refill_slot = refill_rins ? que_rins_slot : tag_nslot_q[pick_tag_q];
  wire refill_ins = refill_rins | tag_nins_q[pick_tag_q];
  wire refill_done = tag_nins_q[pick_tag_q] & rdp_slot_done[tag_nslot_q[pick_tag_q]];
  wire [PV_TAG_W-1:0] pick_tag_d = pick_refill ? refill_tag : pick_second;

  always @(posedge clk) begin
    if (pick_fire) begin
      pick_tag_q <= pick_tag_d;
    end
  end

  always @(*) begin : b_list_ops
    integer idx;

    for (idx = 0; idx < PV_PORT_IDS; idx = idx + 1) begin
      id_pop[idx] = pick_fire & id_grant[idx];
      id_link[idx] = link_valid & (link_idx == idx[PORT_ID_IDX_W-1:0]);
      head_from_link[idx] = id_link[idx] &
          ((id_pop[idx] & (id_count_q[idx] == 7'd1)) | (~id_pop[idx] & (id_count_q[idx] == 7'd0)));
      head_from_second[idx] = id_pop[idx] & (id_count_q[idx] > 7'd1) & ~id_refill_q[idx];
      head_from_refill[idx] = id_pop[idx] & (id_count_q[idx] > 7'd1) & id_refill_q[idx];
      head_rins[idx] = rins_here & ~id_pop[idx] & (id_count_q[idx] != 7'd0) &
          (que_rins_tag == id_head_q[idx]);
      second_from_link[idx] = id_link[idx] &
          ((id_pop[idx] & (id_count_q[idx] == 7'd2)) | (~id_pop[idx] & (id_count_q[idx] == 7'd1)));
      second_from_refill[idx] = ~id_pop[idx] & id_refill_q[idx];
      second_here_rins[idx] = rins_here & (que_rins_tag == id_second_q[idx]);
      second_rins[idx] = second_here_rins[idx] & ~id_pop[idx] & ~id_refill_q[idx] &
          (id_count_q[idx] > 7'd1);
      refill_next[idx] = id_pop[idx] & (id_count_q[idx] > 7'd2);
    end
  end

  // ID TABLE UPDATE
  always @(posedge clk or negedge rst_n) begin : b_id_ctrl
    integer idx;

    if (!rst_n) begin
      for (idx = 0; idx < PV_PORT_IDS; idx = idx + 1) begin
        id_count_q[idx] <= {(PV_TAG_W + 1) {1'b0}};
      end
      id_ins_q    <= {PV_PORT_IDS{1'b0}};
      id_done_q   <= {PV_PORT_IDS{1'b0}};
      id_sins_q   <= {PV_PORT_IDS{1'b0}};
      id_sdone_q  <= {PV_PORT_IDS{1'b0}};
      id_refill_q <= {PV_PORT_IDS{1'b0}};
    end else begin
      id_refill_q <= refill_next;
      for (idx = 0; idx < PV_PORT_IDS; idx = idx + 1) begin
        id_count_q[idx] <= id_count_q[idx] + {{PV_TAG_W{1'b0}}, id_link[idx]} -
            {{PV_TAG_W{1'b0}}, id_pop[idx]};

        // head state
        id_done_q[idx] <= id_ins_q[idx] & rdp_slot_done[id_slot_q[idx]];
        if (head_from_link[idx]) begin
          id_ins_q[idx]  <= 1'b0;
          id_done_q[idx] <= 1'b0;
        end else if (head_from_second[idx]) begin
          id_ins_q[idx]  <= second_here_rins[idx] | id_sins_q[idx];
          id_done_q[idx] <= id_sdone_q[idx];
        end else if (head_from_refill[idx]) begin
          id_ins_q[idx]  <= refill_ins;
          id_done_q[idx] <= refill_done;
        end else if (head_rins[idx]) begin
          id_ins_q[idx] <= 1'b1;
        end

        // second line state
        id_sdone_q[idx] <= id_sins_q[idx] & rdp_slot_done[id_sslot_q[idx]];
        if (second_from_link[idx]) begin
          id_sins_q[idx]  <= 1'b0;
          id_sdone_q[idx] <= 1'b0;
        end else if (second_from_refill[idx]) begin
          id_sins_q[idx]  <= refill_ins;
          id_sdone_q[idx] <= refill_done;
        end else if (second_rins[idx]) begin
          id_sins_q[idx] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : b_id_data
    integer idx;

    if (ar_alloc) begin
      id_axi_q[rd_cam_idx] <= ar_id;
    end

    for (idx = 0; idx < PV_PORT_IDS; idx = idx + 1) begin
      if (id_link[idx]) begin
        id_tail_q[idx] <= link_tag;
      end

      if (head_from_link[idx]) begin
        id_head_q[idx] <= link_tag;
        id_info_q[idx] <= link_info;
      end else if (head_from_second[idx]) begin
        id_head_q[idx] <= id_second_q[idx];
        id_info_q[idx] <= id_sinfo_q[idx];
        id_slot_q[idx] <= second_here_rins[idx] ? que_rins_slot : id_sslot_q[idx];
      end else if (head_from_refill[idx]) begin
        id_head_q[idx] <= refill_tag;
        id_info_q[idx] <= refill_info;
        id_slot_q[idx] <= refill_slot;
      end else if (head_rins[idx]) begin
        id_slot_q[idx] <= que_rins_slot;
      end

      if (second_from_link[idx]) begin
        id_second_q[idx] <= link_tag;
        id_sinfo_q[idx]  <= link_info;
      end else if (second_from_refill[idx]) begin
        id_second_q[idx] <= refill_tag;
        id_sinfo_q[idx]  <= refill_info;
        id_sslot_q[idx]  <= refill_slot;
      end else if (second_rins[idx]) begin
        id_sslot_q[idx] <= que_rins_slot;
      end
    end
  end

  // TAG TABLE UPDATE
  // A line that becomes a head has no line before it any more, so its insertion
  // must not write the slot into the table entry of a tag that may be reused.
  wire link_behind = link_valid & (id_count_q[link_idx] != 7'd0) &
      ~(id_pop[link_idx] & (id_count_q[link_idx] == 7'd1));
  wire rins_prev = rins_here & tag_has_prev_q[que_rins_tag];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_has_prev_q <= {PV_TAGS{1'b0}};
      tag_nins_q     <= {PV_TAGS{1'b0}};
    end else begin
      if (link_valid) begin
        tag_has_prev_q[link_tag] <= link_behind;
      end
      if (|(head_from_second | head_from_refill)) begin
        tag_has_prev_q[pick_tag_d] <= 1'b0;
      end
      if (link_behind) begin
        tag_nins_q[id_tail_q[link_idx]] <= 1'b0;
      end
      if (rins_prev) begin
        tag_nins_q[tag_prev_q[que_rins_tag]] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (link_valid) begin
      tag_info_q[link_tag] <= link_info;
      tag_prev_q[link_tag] <= id_tail_q[link_idx];
    end
    if (link_behind) begin
      tag_next_q[id_tail_q[link_idx]] <= link_tag;
    end
    if (rins_prev) begin
      tag_nslot_q[tag_prev_q[que_rins_tag]] <= que_rins_slot;
    end
  end

  // LINE READ FROM THE BUFFER
  // The request register takes a new line in the cycle its read is granted, and the
  // line moves to the wait register for the data of the next cycle.
  reg [PV_SLOT_W-1:0] lrd_slot_q;
  reg [INFO_W-1:0] lrd_info_q;
  reg [PV_TAG_W-1:0] lrd_tag_q;
  reg [PV_AXI_ID_W-1:0] lrd_axi_q;
  reg [PV_SLOT_W-1:0] lrdw_slot_q;
  reg [INFO_W-1:0] lrdw_info_q;
  reg [PV_TAG_W-1:0] lrdw_tag_q;
  reg [PV_AXI_ID_W-1:0] lrdw_axi_q;

  wire lrd_grant = lrd_req_q & rdp_lrd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrd_req_q  <= 1'b0;
      lrd_wait_q <= 1'b0;
    end else begin
      lrd_req_q  <= lrd_load | (lrd_req_q & ~rdp_lrd_ready);
      lrd_wait_q <= lrd_grant;
    end
  end

  always @(posedge clk) begin
    if (lrd_load) begin
      lrd_slot_q <= pick_slot;
      lrd_info_q <= pick_info;
      lrd_tag_q  <= pick_head;
      lrd_axi_q  <= pick_axi;
    end
    if (lrd_grant) begin
      lrdw_slot_q <= lrd_slot_q;
      lrdw_info_q <= lrd_info_q;
      lrdw_tag_q  <= lrd_tag_q;
      lrdw_axi_q  <= lrd_axi_q;
    end
  end

  assign port_lrd_valid = lrd_req_q;
  assign port_lrd_slot  = lrd_slot_q;

  // COMPLETION CHANNEL OF THE PICK
  reg [PV_LINE_DATA_W-1:0] cpl_data;
  reg [PV_MASK_W-1:0] cpl_err;
  reg [PV_MASK_W-1:0] cpl_mask;

  always @(*) begin : b_cpl_mux
    integer chan;

    cpl_data = {PV_LINE_DATA_W{1'b0}};
    cpl_err  = {PV_MASK_W{1'b0}};
    cpl_mask = {PV_MASK_W{1'b0}};
    for (chan = 0; chan < RET_BURSTS; chan = chan + 1) begin
      if (pick_cpl_sel[chan]) begin
        cpl_data = cpl_data | rdp_cpl_data[chan*PV_LINE_DATA_W+:PV_LINE_DATA_W];
        cpl_err  = cpl_err | rdp_cpl_err[chan*PV_MASK_W+:PV_MASK_W];
        cpl_mask = cpl_mask | rdp_cpl_mask[chan*PV_MASK_W+:PV_MASK_W];
      end
    end
  end

  // LINE BUFFER WRITE
  wire rb_push = bypass_push | lrd_wait_q;
  wire [INFO_W-1:0] push_info = lrd_wait_q ? lrdw_info_q : pick_info;
  wire push_fixed = push_info[INFO_FIXED];
  wire [PV_MASK_W-1:0] push_demand = push_info[INFO_DEMAND+:PV_MASK_W];
  wire [PV_LINE_DATA_W-1:0] push_data = lrd_wait_q ? rdp_lrd_data : cpl_data;
  wire [PV_MASK_W-1:0] push_err = lrd_wait_q ? rdp_lrd_err : cpl_err;
  wire [PV_MASK_W-1:0] push_mask = lrd_wait_q ? rdp_lrd_mask : cpl_mask;

  // Bad words outside the demand are dropped from the delivered mask.
  wire [PV_MASK_W-1:0] push_lost = push_err & ~push_demand;
  wire [PV_MASK_W-1:0] push_user = {PV_MASK_W{~push_fixed}} & push_mask & ~push_lost;
  wire [PV_MASK_W-1:0] push_bad = {PV_MASK_W{~push_fixed}} & push_err & push_demand;

  // RELEASE
  // A bypassed line can reach the port before pv_rdp has written its burst to the
  // buffer, when the burst waits for the write port behind others. Releases
  // therefore wait here in order until their slot is done.
  wire rel_push = lrd_wait_q | (bypass_push & ~pick_fixed);
  wire [PV_SLOT_W-1:0] rel_push_slot = lrd_wait_q ? lrdw_slot_q : pick_slot;
  wire rel_head_valid;
  wire [PV_SLOT_W-1:0] rel_head;
  wire rel_pop = rel_head_valid & rdp_slot_done[rel_head];

  // The pick keeps room for its own push and two line reads in flight.
  /* verilator lint_off PINCONNECTEMPTY */
  pv_fifo #(
      .WIDTH(PV_SLOT_W),
      .DEPTH(REL_DEPTH),
      .PTR_W(REL_PTR_W)
  ) u_rel_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (rel_push),
      .fifo_in_ready (),
      .fifo_in_data  (rel_push_slot),
      .fifo_out_valid(rel_head_valid),
      .fifo_out_ready(rel_pop),
      .fifo_out_data (rel_head),
      .fifo_count    (rel_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_rel_valid <= 1'b0;
    end else begin
      port_rel_valid <= rel_pop;
    end
  end

  always @(posedge clk) begin
    if (rel_pop) begin
      port_rel_slot <= rel_head;
    end
  end

  // LINE BUFFER
  reg [PV_LINE_DATA_W-1:0] rb_data_q[0:RB_DEPTH-1];
  reg [INFO_W-1:0] rb_info_q[0:RB_DEPTH-1];
  reg [PV_MASK_W-1:0] rb_user_q[0:RB_DEPTH-1];
  reg [PV_MASK_W-1:0] rb_bad_q[0:RB_DEPTH-1];
  reg [PV_TAG_W-1:0] rb_tag_q[0:RB_DEPTH-1];
  reg [PV_AXI_ID_W-1:0] rb_axi_q[0:RB_DEPTH-1];
  reg [RB_DEPTH-1:0] rb_full_q;
  reg [RB_PTR_W-1:0] rb_wr_q;
  reg [RB_PTR_W-1:0] rb_rd_q;

  wire [RB_PTR_W-1:0] rb_wr_next = (rb_wr_q == RB_LAST) ? {RB_PTR_W{1'b0}} : rb_wr_q + 1'b1;
  wire [RB_PTR_W-1:0] rb_rd_next = (rb_rd_q == RB_LAST) ? {RB_PTR_W{1'b0}} : rb_rd_q + 1'b1;

  always @(posedge clk) begin
    if (rb_push) begin
      rb_data_q[rb_wr_q] <= push_data;
      rb_info_q[rb_wr_q] <= push_info;
      rb_user_q[rb_wr_q] <= push_user;
      rb_bad_q[rb_wr_q]  <= push_bad;
      rb_tag_q[rb_wr_q]  <= lrd_wait_q ? lrdw_tag_q : pick_head;
      rb_axi_q[rb_wr_q]  <= lrd_wait_q ? lrdw_axi_q : pick_axi;
    end
  end

  // BEAT STREAM
  reg [PV_LINE_OFF_W-1:0] rb_beat_q;  // beats sent from the head line
  reg [PV_LINE_OFF_W-1:0] rb_off_q;  // byte offset of the next beat
  reg rb_first_q;

  wire [INFO_W-1:0] head_info = rb_info_q[rb_rd_q];
  wire [PV_AXI_SIZE_W-1:0] head_size = head_info[INFO_SIZE+:PV_AXI_SIZE_W];
  wire [PV_LINE_OFF_W-1:0] head_wmask = head_info[INFO_WMASK+:PV_LINE_OFF_W];
  wire [PV_LINE_OFF_W-1:0] head_beats_m1 = head_info[INFO_BEATS+:PV_LINE_OFF_W];
  wire [PV_LINE_DATA_W-1:0] head_data = rb_data_q[rb_rd_q];
  wire [PV_MASK_W-1:0] head_user = rb_user_q[rb_rd_q];

  wire [PV_LINE_OFF_W-1:0] beat_off = rb_first_q ? head_info[INFO_OFF+:PV_LINE_OFF_W] : rb_off_q;
  wire [PV_LINE_OFF_W-1:0] beat_lsbs = ~(6'h3F << head_size);
  wire [PV_LINE_OFF_W-1:0] beat_aoff = beat_off & ~beat_lsbs;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PV_LINE_OFF_W-1:0] beat_top = beat_aoff | beat_lsbs;  // last byte of the beat
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PV_LINE_OFF_W-1:0] beat_step = beat_aoff + beat_lsbs + 6'd1;
  wire [PV_LINE_OFF_W-1:0] beat_next = (beat_off & ~head_wmask) | (beat_step & head_wmask);
  wire [PV_MASK_W-1:0] beat_words = (8'hFF << beat_off[5:3]) & (8'hFF >> (3'd7 - beat_top[5:3]));
  wire beat_end = (rb_beat_q == head_beats_m1);
  wire beat_err = head_info[INFO_FIXED] | (|(beat_words & rb_bad_q[rb_rd_q]));

  assign axi_rvalid = rb_full_q[rb_rd_q];
  assign axi_rid = rb_axi_q[rb_rd_q];
  // Words outside the delivered mask read as zero. The mask is applied here
  // rather than at the buffer write, to keep the pick out of the data path.
  wire [HALF_WORDS-1:0] user_hi = head_user[PV_MASK_W-1:HALF_WORDS];
  wire [HALF_WORDS-1:0] beat_user = beat_off[5] ? user_hi : head_user[HALF_WORDS-1:0];
  wire [PV_AXI_DATA_W-1:0] data_hi = head_data[PV_LINE_DATA_W-1:PV_AXI_DATA_W];
  wire [PV_AXI_DATA_W-1:0] beat_data = beat_off[5] ? data_hi : head_data[PV_AXI_DATA_W-1:0];
  reg [PV_AXI_DATA_W-1:0] beat_keep;

  always @(*) begin : b_keep
    integer idx;

    for (idx = 0; idx < HALF_WORDS; idx = idx + 1) begin
      beat_keep[idx*PV_WORD_W+:PV_WORD_W] = {PV_WORD_W{beat_user[idx]}};
    end
  end

  assign axi_rdata = beat_data & beat_keep;
  assign axi_rresp = beat_err ? PV_RESP_SLVERR : PV_RESP_OKAY;
  assign axi_rlast = beat_end & head_info[INFO_LAST];
  assign axi_ruser = head_user;

  wire beat_take = axi_rvalid & axi_rready;
  assign rb_pop = beat_take & beat_end;
  assign rd_tag_rel_valid = rb_pop;
  assign rd_tag_rel = rb_tag_q[rb_rd_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_full_q   <= {RB_DEPTH{1'b0}};
      rb_wr_q     <= {RB_PTR_W{1'b0}};
      rb_rd_q     <= {RB_PTR_W{1'b0}};
      rb_credit_q <= {(RB_PTR_W + 1) {1'b0}};
      rb_beat_q   <= {PV_LINE_OFF_W{1'b0}};
      rb_first_q  <= 1'b1;
    end else begin
      rb_credit_q <= rb_credit_q + {{RB_PTR_W{1'b0}}, pick_fire} - {{RB_PTR_W{1'b0}}, rb_pop};
      // A push may refill the entry that is popped in the same cycle.
      if (rb_pop) begin
        rb_full_q[rb_rd_q] <= 1'b0;
        rb_rd_q <= rb_rd_next;
        rb_beat_q <= {PV_LINE_OFF_W{1'b0}};
        rb_first_q <= 1'b1;
      end else if (beat_take) begin
        rb_beat_q  <= rb_beat_q + 6'd1;
        rb_first_q <= 1'b0;
      end
      if (rb_push) begin
        rb_full_q[rb_wr_q] <= 1'b1;
        rb_wr_q <= rb_wr_next;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_take) begin
      rb_off_q <= beat_next;
    end
  end

endmodule
