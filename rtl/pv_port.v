// AXI4 slave port with read line splitting and a response tag pool
module pv_port #(
    parameter PORT_INDEX = 0
) (
    clk,
    rst_n,
    reg_cfg,
    axi_awvalid,
    axi_awready,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awlock,
    axi_awcache,
    axi_awprot,
    axi_awqos,
    axi_awuser,
    axi_wvalid,
    axi_wready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_bvalid,
    axi_bready,
    axi_bid,
    axi_bresp,
    axi_arvalid,
    axi_arready,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arlock,
    axi_arcache,
    axi_arprot,
    axi_arqos,
    axi_aruser,
    axi_rvalid,
    axi_rready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_ruser,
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
    que_aw_done,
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
    port_rel_slot
);

  // Each module uses a part of the shared configuration.
  /* verilator lint_off UNUSEDPARAM */
  `include "pv_cfg.vh"
  `include "pv_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PORT_ID_IDX_W = 4;  // index into the read ID table
  localparam RET_BURSTS = 4;  // completion channels from pv_rdp
  localparam [1:0] PORT_BURST_RESERVED = 2'b11;
  localparam [2:0] PORT_SIZE_MAX = 3'd5;  // log2 of the bus width in bytes

  // CLOCK, RESET AND CONFIGURATION
  input wire clk;
  input wire rst_n;
  // Only the port priority field is used.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_CFG_W-1:0] reg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // AXI WRITE ADDRESS, DATA AND RESPONSE
  input wire axi_awvalid;
  output wire axi_awready;
  input wire [PV_AXI_ID_W-1:0] axi_awid;
  input wire [PV_AXI_ADDR_W-1:0] axi_awaddr;
  input wire [PV_AXI_LEN_W-1:0] axi_awlen;
  input wire [PV_AXI_SIZE_W-1:0] axi_awsize;
  input wire [1:0] axi_awburst;
  // Exclusive accesses are served as normal ones, and the cache and protection
  // attributes do not change how a request is served. The beat count of the
  // burst ends a write, so WLAST is not needed either.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire axi_awlock;
  input wire [3:0] axi_awcache;
  input wire [2:0] axi_awprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PV_AXI_QOS_W-1:0] axi_awqos;
  input wire [PV_AXI_AWUSER_W-1:0] axi_awuser;
  input wire axi_wvalid;
  output wire axi_wready;
  input wire [PV_AXI_DATA_W-1:0] axi_wdata;
  input wire [PV_AXI_STRB_W-1:0] axi_wstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire axi_wlast;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire axi_bvalid;
  input wire axi_bready;
  output wire [PV_AXI_ID_W-1:0] axi_bid;
  output wire [1:0] axi_bresp;

  // AXI READ ADDRESS AND DATA
  input wire axi_arvalid;
  output wire axi_arready;
  input wire [PV_AXI_ID_W-1:0] axi_arid;
  input wire [PV_AXI_ADDR_W-1:0] axi_araddr;
  input wire [PV_AXI_LEN_W-1:0] axi_arlen;
  input wire [PV_AXI_SIZE_W-1:0] axi_arsize;
  input wire [1:0] axi_arburst;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire axi_arlock;
  input wire [3:0] axi_arcache;
  input wire [2:0] axi_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PV_AXI_QOS_W-1:0] axi_arqos;
  input wire [PV_AXI_ARUSER_W-1:0] axi_aruser;
  output wire axi_rvalid;
  input wire axi_rready;
  output wire [PV_AXI_ID_W-1:0] axi_rid;
  output wire [PV_AXI_DATA_W-1:0] axi_rdata;
  output wire [1:0] axi_rresp;
  output wire axi_rlast;
  output wire [PV_AXI_RUSER_W-1:0] axi_ruser;

  // READ LINES TO MSK
  output reg port_ar_valid;
  output wire [PV_LINE_W-1:0] port_ar_line;
  output wire [PV_MASK_W-1:0] port_ar_mask;
  output wire [PV_SIG_W-1:0] port_ar_sig;
  output wire [PV_AXI_QOS_W-1:0] port_ar_qos;
  output wire [PV_TAG_W-1:0] port_ar_tag;
  input wire msk_ar_ready;

  // WRITE LINES TO QUE
  output wire port_aw_valid;
  output wire [PV_LINE_W-1:0] port_aw_line;
  output wire [PV_LINE_STRB_W-1:0] port_aw_strb;
  output wire [PV_LINE_DATA_W-1:0] port_aw_data;
  output wire port_aw_poison;
  output wire [PV_AXI_QOS_W-1:0] port_aw_qos;
  input wire que_aw_ready;
  input wire que_aw_done;

  // READ INSERTION REPORT
  input wire que_rins_valid;
  input wire [PV_PORT_W-1:0] que_rins_port;
  input wire [PV_TAG_W-1:0] que_rins_tag;
  input wire [PV_SLOT_W-1:0] que_rins_slot;

  // LINE DELIVERY
  input wire [PV_SLOTS-1:0] rdp_slot_done;
  input wire [RET_BURSTS-1:0] rdp_cpl_valid;
  input wire [RET_BURSTS*PV_SLOT_W-1:0] rdp_cpl_slot;
  input wire [RET_BURSTS*PV_LINE_DATA_W-1:0] rdp_cpl_data;
  input wire [RET_BURSTS*PV_MASK_W-1:0] rdp_cpl_err;
  input wire [RET_BURSTS*PV_MASK_W-1:0] rdp_cpl_mask;
  output wire port_lrd_valid;
  output wire [PV_SLOT_W-1:0] port_lrd_slot;
  input wire rdp_lrd_ready;
  input wire rdp_lrd_valid;
  input wire [PV_LINE_DATA_W-1:0] rdp_lrd_data;
  input wire [PV_MASK_W-1:0] rdp_lrd_err;
  input wire [PV_MASK_W-1:0] rdp_lrd_mask;
  output wire port_rel_valid;
  output wire [PV_SLOT_W-1:0] port_rel_slot;

  wire [   PV_AXI_QOS_W-1:0] port_prio = reg_cfg[PV_CFG_PRIO+PV_AXI_QOS_W*PORT_INDEX+:PV_AXI_QOS_W];

  // AR SKID REGISTER
  // Every AXI ready is a flop that is reset low, so it stays low during reset and
  // for the first cycle after it. An AR that arrives while the split register is
  // busy waits here, and ARREADY is low for as long as it does. The register is
  // bypassed when empty, so an AR on an idle port reaches the split register in the
  // next cycle.
  reg                        ar_ready_q;
  reg                        skid_valid_q;
  reg  [    PV_AXI_ID_W-1:0] skid_id_q;
  reg  [  PV_AXI_ADDR_W-1:0] skid_addr_q;
  reg  [   PV_AXI_LEN_W-1:0] skid_len_q;
  reg  [  PV_AXI_SIZE_W-1:0] skid_size_q;
  reg  [                1:0] skid_burst_q;
  reg  [   PV_AXI_QOS_W-1:0] skid_qos_q;
  reg  [PV_AXI_ARUSER_W-1:0] skid_user_q;

  wire                       split_free;

  assign axi_arready = ar_ready_q;

  wire ar_accept = axi_arvalid & ar_ready_q;
  wire ar_take = split_free & (skid_valid_q | ar_accept);
  wire skid_valid_d = (skid_valid_q | ar_accept) & ~split_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_ready_q   <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      ar_ready_q   <= ~skid_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always @(posedge clk) begin
    if (ar_accept) begin
      skid_id_q    <= axi_arid;
      skid_addr_q  <= axi_araddr;
      skid_len_q   <= axi_arlen;
      skid_size_q  <= axi_arsize;
      skid_burst_q <= axi_arburst;
      skid_qos_q   <= axi_arqos;
      skid_user_q  <= axi_aruser;
    end
  end

  // AR DECODE
  wire [PV_AXI_ID_W-1:0] ar_id = skid_valid_q ? skid_id_q : axi_arid;
  wire [PV_AXI_ADDR_W-1:0] ar_addr = skid_valid_q ? skid_addr_q : axi_araddr;
  wire [PV_AXI_LEN_W-1:0] ar_len = skid_valid_q ? skid_len_q : axi_arlen;
  wire [PV_AXI_SIZE_W-1:0] ar_size = skid_valid_q ? skid_size_q : axi_arsize;
  wire [1:0] ar_burst = skid_valid_q ? skid_burst_q : axi_arburst;
  wire [PV_AXI_QOS_W-1:0] ar_qos_in = skid_valid_q ? skid_qos_q : axi_arqos;
  wire [PV_AXI_ARUSER_W-1:0] ar_user = skid_valid_q ? skid_user_q : axi_aruser;

  reg split_valid_q;
  wire rd_cam_ok;
  wire [PORT_ID_IDX_W-1:0] rd_cam_idx;

  wire ar_wrap = (ar_burst == PV_BURST_WRAP);
  wire ar_wrap_len_ok = (ar_len == 8'd1) | (ar_len == 8'd3) | (ar_len == 8'd7) | (ar_len == 8'd15);
  wire ar_err = (ar_burst == PV_BURST_FIXED) | (ar_burst == PORT_BURST_RESERVED) |
      (ar_size > PORT_SIZE_MAX) | (ar_wrap & ~ar_wrap_len_ok);
  wire [8:0] ar_cmask = {ar_len[3:0], 5'h1F} >> (PORT_SIZE_MAX - ar_size);
  wire [PV_AXI_QOS_W-1:0] ar_qos = (ar_qos_in > port_prio) ? ar_qos_in : port_prio;

  // SPLIT REGISTER
  reg [PV_AXI_ADDR_W-1:0] split_addr_q;  // address of the next beat
  reg [8:0] split_left_q;  // beats left in the burst
  reg [6:0] split_cap_q;  // beats that fit from the address to the line end
  reg [PV_AXI_SIZE_W-1:0] split_size_q;
  reg [5:0] split_lsbs_q;  // byte offset bits inside one beat
  reg split_wrap_q;
  reg split_in_line_q;  // wrap container inside one line
  reg [8:0] split_cmask_q;  // wrap container size minus one
  reg split_err_q;
  reg [PV_MASK_W-1:0] split_user_mask_q;
  reg [PV_SIG_W-1:0] split_sig_q;
  reg [PV_AXI_QOS_W-1:0] split_qos_q;
  reg [PORT_ID_IDX_W-1:0] split_idx_q;
  reg [PV_AXI_ID_W-1:0] split_id_q;
  reg split_idx_ok_q;  // the ID has its table entry

  // FIRST LINE OF A BURST
  wire [5:0] ar_lsbs = ~(6'h3F << ar_size);
  wire [5:0] ar_aoff = ar_addr[5:0] & ~ar_lsbs;
  wire ar_in_line = ar_wrap & (ar_cmask[8:6] == 3'd0);
  wire [6:0] ar_cap = (ar_err | ar_in_line) ? PV_LINE_BYTES[6:0] :
      ({1'b0, (~ar_aoff) >> ar_size} + 7'd1);

  // LINE OF THE NEXT BEAT
  // The end word of a line that does not finish the burst is always word 7, so
  // only the last line needs the span add.
  wire [5:0] split_off = split_addr_q[5:0];
  wire [5:0] split_aoff = split_off & ~split_lsbs_q;
  wire split_last = (split_left_q <= {2'b0, split_cap_q});
  wire [6:0] split_beats = split_last ? split_left_q[6:0] : split_cap_q;
  wire [5:0] split_beats_m1 = split_beats[5:0] - 6'd1;

  // Error lines carry up to 64 zero beats and make no request, so their span
  // and mask are never used. Only the word bits of the end offsets are read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [6:0] split_end = {1'b0, split_aoff} + (split_left_q[6:0] << split_size_q) - 7'd1;
  wire [5:0] split_cont_lo = split_off & ~split_cmask_q[5:0];
  wire [5:0] split_cont_hi = split_cont_lo | split_cmask_q[5:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] split_word_lo = split_in_line_q ? split_cont_lo[5:3] : split_off[5:3];
  wire [2:0] split_word_hi = split_in_line_q ? split_cont_hi[5:3] :
      (split_last ? split_end[5:3] : 3'd7);
  wire [PV_MASK_W-1:0] split_derived = (8'hFF << split_word_lo) & (8'hFF >> (3'd7 - split_word_hi));
  wire [PV_MASK_W-1:0] split_mask = (split_user_mask_q != 8'd0) ? split_user_mask_q : split_derived;
  wire [5:0] split_wmask = split_in_line_q ? split_cmask_q[5:0] : 6'h3F;

  // NEXT LINE
  wire [PV_LINE_W-1:0] split_line = split_addr_q[PV_AXI_ADDR_W-1:PV_LINE_OFF_W];
  wire [PV_LINE_W-1:0] split_line_inc = split_line + 1'b1;
  wire [8:0] split_wrap_low = (split_addr_q[8:0] & ~split_cmask_q) |
      ({split_line_inc[2:0], 6'd0} & split_cmask_q);
  wire [PV_AXI_ADDR_W-1:0] split_next_addr = split_wrap_q ?
      {split_addr_q[PV_AXI_ADDR_W-1:9], split_wrap_low} : {split_line_inc, 6'd0};

  // TAG POOL
  reg [PV_TAGS-1:0] tag_free_q;
  reg [PV_TAG_W-1:0] tag_pick_q;
  reg tag_ok_q;
  wire rd_tag_rel_valid;
  wire [PV_TAG_W-1:0] rd_tag_rel;

  wire split_go = (port_ar_valid & msk_ar_ready) |
      (split_valid_q & split_idx_ok_q & split_err_q & tag_ok_q);

  wire [PV_TAGS-1:0] tag_one = {{(PV_TAGS - 1) {1'b0}}, 1'b1};
  wire [PV_TAGS-1:0] tag_take = {PV_TAGS{split_go}} & (tag_one << tag_pick_q);
  wire [PV_TAGS-1:0] tag_give = {PV_TAGS{rd_tag_rel_valid}} & (tag_one << rd_tag_rel);
  wire [PV_TAGS-1:0] tag_free_d = (tag_free_q & ~tag_take) | tag_give;

  function [PV_TAG_W-1:0] first_tag;
    input [PV_TAGS-1:0] vec;
    integer idx;
    begin
      first_tag = {PV_TAG_W{1'b0}};
      for (idx = PV_TAGS - 1; idx >= 0; idx = idx - 1) begin
        if (vec[idx]) begin
          first_tag = idx[PV_TAG_W-1:0];
        end
      end
    end
  endfunction

  // The offered tag is held until pv_msk takes the line.
  wire [PV_TAG_W-1:0] tag_pick_d = first_tag(tag_free_d);
  wire tag_hold = port_ar_valid & ~msk_ar_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_free_q <= {PV_TAGS{1'b1}};
      tag_pick_q <= {PV_TAG_W{1'b0}};
      tag_ok_q   <= 1'b1;
    end else begin
      tag_free_q <= tag_free_d;
      if (!tag_hold) begin
        tag_pick_q <= tag_pick_d;
        tag_ok_q   <= |tag_free_d;
      end
    end
  end

  // SPLIT CONTROL
  wire split_done = split_go & split_last;
  wire split_valid_d = ar_take | (split_valid_q & ~split_done);
  wire split_err_d = ar_take ? ar_err : split_err_q;

  assign split_free = ~split_valid_q | split_done;

  // An AR with a new ID is taken while the ID table is full and waits here for a
  // free entry.
  wire split_id_wait = split_valid_q & ~split_idx_ok_q;
  wire [PV_AXI_ID_W-1:0] cam_id = split_id_wait ? split_id_q : ar_id;
  wire cam_alloc = ar_take | split_id_wait;
  wire split_idx_ok_d = cam_alloc ? rd_cam_ok : split_idx_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_valid_q  <= 1'b0;
      split_err_q    <= 1'b0;
      split_idx_ok_q <= 1'b0;
      port_ar_valid  <= 1'b0;
    end else begin
      split_valid_q <= split_valid_d;
      split_err_q <= split_err_d;
      split_idx_ok_q <= split_idx_ok_d;
      port_ar_valid <= split_valid_d & split_idx_ok_d & ~split_err_d & (|tag_free_d);
    end
  end

  always @(posedge clk) begin
    if (cam_alloc) begin
      split_idx_q <= rd_cam_idx;
    end

    if (ar_take) begin
      split_addr_q      <= ar_addr;
      split_left_q      <= {1'b0, ar_len} + 9'd1;
      split_cap_q       <= ar_cap;
      split_size_q      <= ar_size;
      split_lsbs_q      <= ar_lsbs;
      split_wrap_q      <= ar_wrap;
      split_in_line_q   <= ar_in_line;
      split_cmask_q     <= ar_wrap ? ar_cmask : 9'h1FF;
      split_user_mask_q <= ar_user[PV_ARUSER_MASK_LSB+:PV_MASK_W];
      split_sig_q       <= ar_user[PV_ARUSER_SIG_LSB+:PV_SIG_W];
      split_qos_q       <= ar_qos;
      split_id_q        <= ar_id;
    end else if (split_go && !split_last) begin
      split_addr_q <= split_next_addr;
      split_left_q <= split_left_q - {2'b0, split_beats};
      split_cap_q  <= split_err_q ? PV_LINE_BYTES[6:0] : (PV_LINE_BYTES[6:0] >> split_size_q);
    end
  end

  assign port_ar_line = split_line;
  assign port_ar_mask = split_mask;
  assign port_ar_sig  = split_sig_q;
  assign port_ar_qos  = split_qos_q;
  assign port_ar_tag  = tag_pick_q;

  // READ RESPONSES
  pv_port_rd #(
      .PORT_INDEX(PORT_INDEX)
  ) u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .ar_id           (cam_id),
      .ar_alloc        (cam_alloc & rd_cam_ok),
      .rd_cam_ok       (rd_cam_ok),
      .rd_cam_idx      (rd_cam_idx),
      .split_ref_valid (split_valid_q & split_idx_ok_q),
      .split_ref_idx   (split_idx_q),
      .link_valid      (split_go),
      .link_tag        (tag_pick_q),
      .link_idx        (split_idx_q),
      .link_size       (split_size_q),
      .link_off        (split_off),
      .link_beats_m1   (split_beats_m1),
      .link_wmask      (split_wmask),
      .link_last       (split_last),
      .link_demand     (split_mask),
      .link_fixed      (split_err_q),
      .rd_tag_rel_valid(rd_tag_rel_valid),
      .rd_tag_rel      (rd_tag_rel),
      .que_rins_valid  (que_rins_valid),
      .que_rins_port   (que_rins_port),
      .que_rins_tag    (que_rins_tag),
      .que_rins_slot   (que_rins_slot),
      .rdp_slot_done   (rdp_slot_done),
      .rdp_cpl_valid   (rdp_cpl_valid),
      .rdp_cpl_slot    (rdp_cpl_slot),
      .rdp_cpl_data    (rdp_cpl_data),
      .rdp_cpl_err     (rdp_cpl_err),
      .rdp_cpl_mask    (rdp_cpl_mask),
      .port_lrd_valid  (port_lrd_valid),
      .port_lrd_slot   (port_lrd_slot),
      .rdp_lrd_ready   (rdp_lrd_ready),
      .rdp_lrd_valid   (rdp_lrd_valid),
      .rdp_lrd_data    (rdp_lrd_data),
      .rdp_lrd_err     (rdp_lrd_err),
      .rdp_lrd_mask    (rdp_lrd_mask),
      .port_rel_valid  (port_rel_valid),
      .port_rel_slot   (port_rel_slot),
      .axi_rvalid      (axi_rvalid),
      .axi_rready      (axi_rready),
      .axi_rid         (axi_rid),
      .axi_rdata       (axi_rdata),
      .axi_rresp       (axi_rresp),
      .axi_rlast       (axi_rlast),
      .axi_ruser       (axi_ruser)
  );

  // WRITES
  pv_port_wr u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_prio     (port_prio),
      .axi_awvalid   (axi_awvalid),
      .axi_awready   (axi_awready),
      .axi_awid      (axi_awid),
      .axi_awaddr    (axi_awaddr),
      .axi_awlen     (axi_awlen),
      .axi_awsize    (axi_awsize),
      .axi_awburst   (axi_awburst),
      .axi_awqos     (axi_awqos),
      .axi_awuser    (axi_awuser),
      .axi_wvalid    (axi_wvalid),
      .axi_wready    (axi_wready),
      .axi_wdata     (axi_wdata),
      .axi_wstrb     (axi_wstrb),
      .axi_bvalid    (axi_bvalid),
      .axi_bready    (axi_bready),
      .axi_bid       (axi_bid),
      .axi_bresp     (axi_bresp),
      .port_aw_valid (port_aw_valid),
      .port_aw_line  (port_aw_line),
      .port_aw_strb  (port_aw_strb),
      .port_aw_data  (port_aw_data),
      .port_aw_poison(port_aw_poison),
      .port_aw_qos   (port_aw_qos),
      .que_aw_ready  (que_aw_ready),
      .que_aw_done   (que_aw_done)
  );

endmodule
