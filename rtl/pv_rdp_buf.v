// Read-buffer slot state, write port, completion channels and line reads
module pv_rdp_buf (
    clk,
    rst_n,
    que_rins_valid,
    que_rins_slot,
    que_rins_new,
    que_rins_mask,
    que_rins_dram,
    ret_valid_s2,
    ret_fresh_s2,
    ret_kind_s2,
    ret_dest_s2,
    ret_mask_s2,
    ret_err_s2,
    ret_data_s2,
    ret_ue_s2,
    ent_valid_s2,
    ent_kind_s2,
    ent_dest_s2,
    ent_mask_s2,
    ent_err_s2,
    ent_ue_s2,
    hold_data_q,
    cfifo_valid,
    cfifo_slot,
    cfifo_mask,
    cfifo_poison,
    cfifo_data,
    cfifo_pop,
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
    rdp_lrd_mask
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"

  parameter SLOTS = PV_SLOTS;
  localparam SLOT_W = $clog2(SLOTS);
  localparam CPL_CHANNELS = 2;
  localparam HOLD_DEPTH = 2;

  input wire clk;
  input wire rst_n;

  // INSERTION REPORT
  input wire que_rins_valid;
  input wire [SLOT_W-1:0] que_rins_slot;
  input wire que_rins_new;
  input wire [PV_MASK_W-1:0] que_rins_mask;
  input wire [PV_MASK_W-1:0] que_rins_dram;

  // BURST AT THE WRITE PORT
  input wire ret_valid_s2;
  input wire ret_fresh_s2;
  input wire [PV_KIND_W-1:0] ret_kind_s2;
  // A read buffer with fewer slots than the destination field can name leaves its top bits unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_DEST_W-1:0] ret_dest_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PV_MASK_W-1:0] ret_mask_s2;
  input wire ret_err_s2;
  input wire [PV_LINE_DATA_W-1:0] ret_data_s2;
  input wire [PV_MASK_W-1:0] ret_ue_s2;

  // BURSTS ENTERING THE HOLD STAGE, ONE PER ENTRY
  input wire [HOLD_DEPTH-1:0] ent_valid_s2;
  input wire [HOLD_DEPTH*PV_KIND_W-1:0] ent_kind_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HOLD_DEPTH*PV_DEST_W-1:0] ent_dest_s2;  // top bits unused as in ret_dest_s2
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [HOLD_DEPTH*PV_MASK_W-1:0] ent_mask_s2;
  input wire [HOLD_DEPTH-1:0] ent_err_s2;
  input wire [HOLD_DEPTH*PV_MASK_W-1:0] ent_ue_s2;
  input wire [HOLD_DEPTH*PV_LINE_DATA_W-1:0] hold_data_q;

  // COPY FIFO HEAD
  input wire cfifo_valid;
  input wire [SLOT_W-1:0] cfifo_slot;
  input wire [PV_MASK_W-1:0] cfifo_mask;
  input wire [PV_MASK_W-1:0] cfifo_poison;
  input wire [PV_LINE_DATA_W-1:0] cfifo_data;
  output wire cfifo_pop;

  // LINE DELIVERY
  output wire [SLOTS-1:0] rdp_slot_done;
  output wire [CPL_CHANNELS-1:0] rdp_cpl_valid;
  output wire [CPL_CHANNELS*SLOT_W-1:0] rdp_cpl_slot;
  output wire [CPL_CHANNELS*PV_LINE_DATA_W-1:0] rdp_cpl_data;
  output wire [CPL_CHANNELS*PV_MASK_W-1:0] rdp_cpl_err;
  output wire [CPL_CHANNELS*PV_MASK_W-1:0] rdp_cpl_mask;
  input wire [PV_PORTS-1:0] port_lrd_valid;
  input wire [PV_PORTS*SLOT_W-1:0] port_lrd_slot;
  output wire [PV_PORTS-1:0] rdp_lrd_ready;
  output wire [PV_PORTS-1:0] rdp_lrd_valid;
  output wire [PV_LINE_DATA_W-1:0] rdp_lrd_data;  // undefined outside the mask
  output wire [PV_MASK_W-1:0] rdp_lrd_err;
  output wire [PV_MASK_W-1:0] rdp_lrd_mask;

  genvar slot_gen;
  genvar bit_gen;
  genvar lane_idx;

  // SLOT STATE
  // The masks and error bits are written when a slot is allocated, before anything
  // reads them, so only the done bits are reset.
  reg [SLOTS*PV_MASK_W-1:0] slot_mask_q;  // delivered mask
  reg [SLOTS*PV_MASK_W-1:0] slot_copy_q;  // words that DRAM will not bring
  reg [SLOTS*PV_MASK_W-1:0] slot_recv_q;  // words written so far
  reg [SLOTS*PV_MASK_W-1:0] slot_err_q;
  reg [SLOTS-1:0] slot_done_q;

  // Every field is also seen bit by bit across the slots, for the AND-OR lookups.
  wire [PV_MASK_W*SLOTS-1:0] mask_by_bit;
  wire [PV_MASK_W*SLOTS-1:0] copy_by_bit;
  wire [PV_MASK_W*SLOTS-1:0] recv_by_bit;
  wire [PV_MASK_W*SLOTS-1:0] err_by_bit;

  generate
    for (bit_gen = 0; bit_gen < PV_MASK_W; bit_gen = bit_gen + 1) begin : g_bit
      for (slot_gen = 0; slot_gen < SLOTS; slot_gen = slot_gen + 1) begin : g_slot
        assign mask_by_bit[bit_gen*SLOTS+slot_gen] = slot_mask_q[slot_gen*PV_MASK_W+bit_gen];
        assign copy_by_bit[bit_gen*SLOTS+slot_gen] = slot_copy_q[slot_gen*PV_MASK_W+bit_gen];
        assign recv_by_bit[bit_gen*SLOTS+slot_gen] = slot_recv_q[slot_gen*PV_MASK_W+bit_gen];
        assign err_by_bit[bit_gen*SLOTS+slot_gen]  = slot_err_q[slot_gen*PV_MASK_W+bit_gen];
      end
    end
  endgenerate

  // WRITE-PORT PICK
  // A DRAM return always takes the buffer write port. A copy waits for a cycle
  // with no burst, so that its completion can use the write channel.
  wire dram_wr = ret_valid_s2 & (ret_kind_s2 == PV_KIND_RD);
  assign cfifo_pop = cfifo_valid & ~ret_valid_s2;

  wire [SLOT_W-1:0] pick_slot = dram_wr ? ret_dest_s2[SLOT_W-1:0] : cfifo_slot;
  wire [PV_MASK_W-1:0] pick_wmask = dram_wr ? ret_mask_s2 : cfifo_mask;
  wire [PV_LINE_DATA_W-1:0] pick_data = dram_wr ? ret_data_s2 : cfifo_data;
  wire [PV_MASK_W-1:0] pick_err = dram_wr ?
      (ret_err_s2 ? {PV_MASK_W{1'b1}} : ret_ue_s2) : (cfifo_poison & cfifo_mask);
  wire pick_valid = dram_wr | cfifo_pop;

  // WRITE STAGE, CYCLE T+3
  reg wr_valid_s3;
  reg [SLOT_W-1:0] wr_slot_s3;
  reg [PV_MASK_W-1:0] wr_mask_s3;
  reg [PV_LINE_DATA_W-1:0] wr_data_s3;
  reg [PV_MASK_W-1:0] wr_err_s3;
  reg wr_done_s3;
  reg wr_dram_s3;
  reg [PV_MASK_W-1:0] wr_keep_s3;  // delivered mask once the burst is in

  // SLOT LOOKUPS
  wire [SLOTS-1:0] pick_hot;
  wire [HOLD_DEPTH*SLOTS-1:0] ent_hot;
  wire [SLOTS-1:0] lrd_hot;
  wire [SLOTS-1:0] ins_hot;
  wire [SLOTS-1:0] wr_hot;
  wire [HOLD_DEPTH*SLOT_W-1:0] ent_slot = {ent_dest_s2[PV_DEST_W+:SLOT_W], ent_dest_s2[0+:SLOT_W]};
  reg [SLOT_W-1:0] lrd_slot;
  wire [PV_MASK_W-1:0] pick_recv_q;
  wire [PV_MASK_W-1:0] pick_mask_q;
  wire [PV_MASK_W-1:0] pick_copy_q;
  wire [HOLD_DEPTH*PV_MASK_W-1:0] ent_copy_q;
  wire [PV_MASK_W-1:0] lrd_mask;
  wire [PV_MASK_W-1:0] lrd_err;

  pv_rdp_hot #(
      .SLOTS(SLOTS)
  ) u_pick_hot (
      .hot_slot(pick_slot),
      .hot_vec (pick_hot)
  );

  pv_rdp_hot #(
      .SLOTS(SLOTS)
  ) u_ent0_hot (
      .hot_slot(ent_slot[0+:SLOT_W]),
      .hot_vec (ent_hot[0+:SLOTS])
  );

  pv_rdp_hot #(
      .SLOTS(SLOTS)
  ) u_ent1_hot (
      .hot_slot(ent_slot[SLOT_W+:SLOT_W]),
      .hot_vec (ent_hot[SLOTS+:SLOTS])
  );

  pv_rdp_hot #(
      .SLOTS(SLOTS)
  ) u_lrd_hot (
      .hot_slot(lrd_slot),
      .hot_vec (lrd_hot)
  );

  pv_rdp_hot #(
      .SLOTS(SLOTS)
  ) u_ins_hot (
      .hot_slot(que_rins_slot),
      .hot_vec (ins_hot)
  );

  pv_rdp_hot #(
      .SLOTS(SLOTS)
  ) u_wr_hot (
      .hot_slot(wr_slot_s3),
      .hot_vec (wr_hot)
  );

  generate
    for (bit_gen = 0; bit_gen < PV_MASK_W; bit_gen = bit_gen + 1) begin : g_look
      assign pick_recv_q[bit_gen] = |(pick_hot & recv_by_bit[bit_gen*SLOTS+:SLOTS]);
      assign pick_mask_q[bit_gen] = |(pick_hot & mask_by_bit[bit_gen*SLOTS+:SLOTS]);
      assign pick_copy_q[bit_gen] = |(pick_hot & copy_by_bit[bit_gen*SLOTS+:SLOTS]);
      assign ent_copy_q[bit_gen] = |(ent_hot[0+:SLOTS] & copy_by_bit[bit_gen*SLOTS+:SLOTS]);
      assign ent_copy_q[PV_MASK_W+bit_gen] =
          |(ent_hot[SLOTS+:SLOTS] & copy_by_bit[bit_gen*SLOTS+:SLOTS]);
      assign lrd_mask[bit_gen] = |(lrd_hot & mask_by_bit[bit_gen*SLOTS+:SLOTS]);
      assign lrd_err[bit_gen] = |(lrd_hot & err_by_bit[bit_gen*SLOTS+:SLOTS]);
    end
  endgenerate

  // Slot of the write port. The write in the stage ahead and an insertion in this
  // cycle are not in the slot flops yet, so both are folded in here.
  reg [PV_MASK_W-1:0] pick_recv;
  reg [PV_MASK_W-1:0] pick_mask;
  reg [PV_MASK_W-1:0] pick_copy;

  always @(*) begin
    pick_recv = pick_recv_q;
    pick_mask = pick_mask_q;
    pick_copy = pick_copy_q;
    if (wr_valid_s3 && wr_slot_s3 == pick_slot) begin
      pick_recv = pick_recv | wr_mask_s3;
      if (wr_dram_s3) begin
        pick_mask = wr_keep_s3;
      end
    end
    if (que_rins_valid && que_rins_slot == pick_slot) begin
      pick_mask = que_rins_mask;
      pick_copy = que_rins_mask & ~que_rins_dram;
      if (que_rins_new) begin
        pick_recv = {PV_MASK_W{1'b0}};
      end
    end
  end

  // Words the slot expected from DRAM and the burst did not carry were predicted
  // words that the scheduler dropped. They leave the delivered mask.
  wire [PV_MASK_W-1:0] pick_keep = dram_wr ? (pick_mask & (pick_copy | pick_wmask)) : pick_mask;
  wire pick_done = (((pick_recv | pick_wmask) & pick_keep) == pick_keep);
  wire pick_whole = ((pick_wmask & pick_keep) == pick_keep);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s3 <= 1'b0;
      wr_done_s3  <= 1'b0;
      wr_dram_s3  <= 1'b0;
    end else begin
      wr_valid_s3 <= pick_valid;
      wr_done_s3  <= pick_valid & pick_done;
      wr_dram_s3  <= dram_wr;
    end
  end

  always @(posedge clk) begin
    if (pick_valid) begin
      wr_slot_s3 <= pick_slot;
      wr_mask_s3 <= pick_wmask;
      wr_data_s3 <= pick_data;
      wr_err_s3  <= pick_err;
      wr_keep_s3 <= pick_keep;
    end
  end

  // COMPLETION CHANNELS
  // A burst that carries every word of its slot goes to the ports in T+3. The write
  // channel takes the burst written in T+2, or a copy that fills its slot, and its
  // line is the write-stage register. A burst that enters hold entry 0 takes the hold
  // channel and one that enters entry 1 the write channel, each with the line of its
  // entry, so no line is stored twice. A burst enters entry 1 only when the write port
  // serves the hold stage, which leaves the write channel free.
  // A burst carries only words of its slot, so it fills the slot when the slot expects
  // nothing else, and then the burst's own words are the delivered mask.
  reg [HOLD_DEPTH*PV_MASK_W-1:0] ent_copy;
  reg [HOLD_DEPTH-1:0] ent_whole;

  always @(*) begin : b_ent_whole
    integer hold;

    for (hold = 0; hold < HOLD_DEPTH; hold = hold + 1) begin
      ent_copy[hold*PV_MASK_W+:PV_MASK_W] =
          (que_rins_valid && que_rins_slot == ent_slot[hold*SLOT_W+:SLOT_W]) ?
          (que_rins_mask & ~que_rins_dram) : ent_copy_q[hold*PV_MASK_W+:PV_MASK_W];
      ent_whole[hold] = ent_valid_s2[hold] &
          (ent_kind_s2[hold*PV_KIND_W+:PV_KIND_W] == PV_KIND_RD) &
          ((ent_copy[hold*PV_MASK_W+:PV_MASK_W] & ~ent_mask_s2[hold*PV_MASK_W+:PV_MASK_W]) ==
           {PV_MASK_W{1'b0}});
    end
  end

  wire write_whole = ((dram_wr & ret_fresh_s2) | cfifo_pop) & pick_whole;

  reg [CPL_CHANNELS-1:0] cpl_valid_q;
  reg cpl_from_hold_q;  // write channel carries the line of hold entry 1
  reg [CPL_CHANNELS*SLOT_W-1:0] cpl_slot_q;
  reg [CPL_CHANNELS*PV_MASK_W-1:0] cpl_err_q;
  reg [CPL_CHANNELS*PV_MASK_W-1:0] cpl_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_q <= {CPL_CHANNELS{1'b0}};
      cpl_from_hold_q <= 1'b0;
    end else begin
      cpl_valid_q <= {ent_whole[0], write_whole | ent_whole[1]};
      cpl_from_hold_q <= ent_whole[1];
    end
  end

  always @(posedge clk) begin
    if (write_whole) begin
      cpl_slot_q[SLOT_W-1:0] <= pick_slot;
      cpl_err_q[PV_MASK_W-1:0] <= pick_err;
      cpl_mask_q[PV_MASK_W-1:0] <= pick_keep;
    end else if (ent_whole[1]) begin
      cpl_slot_q[SLOT_W-1:0] <= ent_slot[SLOT_W+:SLOT_W];
      cpl_err_q[PV_MASK_W-1:0] <= ent_err_s2[1] ? {PV_MASK_W{1'b1}} :
          ent_ue_s2[PV_MASK_W+:PV_MASK_W];
      cpl_mask_q[PV_MASK_W-1:0] <= ent_mask_s2[PV_MASK_W+:PV_MASK_W];
    end
    if (ent_whole[0]) begin
      cpl_slot_q[SLOT_W+:SLOT_W] <= ent_slot[0+:SLOT_W];
      cpl_err_q[PV_MASK_W+:PV_MASK_W]  <= ent_err_s2[0] ? {PV_MASK_W{1'b1}} : ent_ue_s2[0+:PV_MASK_W];
      cpl_mask_q[PV_MASK_W+:PV_MASK_W] <= ent_mask_s2[0+:PV_MASK_W];
    end
  end

  assign rdp_cpl_valid = cpl_valid_q;
  assign rdp_cpl_slot  = cpl_slot_q;
  assign rdp_cpl_data  = {
    hold_data_q[0+:PV_LINE_DATA_W],
    cpl_from_hold_q ? hold_data_q[PV_LINE_DATA_W+:PV_LINE_DATA_W] : wr_data_s3
  };
  assign rdp_cpl_err   = cpl_err_q;
  assign rdp_cpl_mask  = cpl_mask_q;

  // SLOT STATE UPDATE
  wire ins_new = que_rins_valid & que_rins_new;
  wire wr_dram_hit = wr_valid_s3 & wr_dram_s3;

  always @(posedge clk or negedge rst_n) begin : b_done
    integer slot;

    if (!rst_n) begin
      slot_done_q <= {SLOTS{1'b0}};
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (ins_new && ins_hot[slot]) begin
          slot_done_q[slot] <= 1'b0;
        end else if (wr_valid_s3 && wr_done_s3 && wr_hot[slot]) begin
          slot_done_q[slot] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : b_state
    integer slot;

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (que_rins_valid && ins_hot[slot]) begin
        slot_mask_q[slot*PV_MASK_W+:PV_MASK_W] <= que_rins_mask;
        slot_copy_q[slot*PV_MASK_W+:PV_MASK_W] <= que_rins_mask & ~que_rins_dram;
      end else if (wr_dram_hit && wr_hot[slot]) begin
        slot_mask_q[slot*PV_MASK_W+:PV_MASK_W] <= wr_keep_s3;
      end
      if (ins_new && ins_hot[slot]) begin
        slot_recv_q[slot*PV_MASK_W+:PV_MASK_W] <= {PV_MASK_W{1'b0}};
        slot_err_q[slot*PV_MASK_W+:PV_MASK_W]  <= {PV_MASK_W{1'b0}};
      end else if (wr_valid_s3 && wr_hot[slot]) begin
        slot_recv_q[slot*PV_MASK_W+:PV_MASK_W] <= slot_recv_q[slot*PV_MASK_W+:PV_MASK_W] | wr_mask_s3;
        slot_err_q[slot*PV_MASK_W+:PV_MASK_W] <= slot_err_q[slot*PV_MASK_W+:PV_MASK_W] | wr_err_s3;
      end
    end
  end

  assign rdp_slot_done = slot_done_q;

  // LINE READ ARBITRATION
  wire [PV_PORTS-1:0] lrd_grant;

  pv_arb_rr #(
      .N(PV_PORTS)
  ) u_lrd_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .arb_req   (port_lrd_valid),
      .arb_accept(|port_lrd_valid),
      .arb_grant (lrd_grant)
  );

  // The grant is one-hot, so the slots are merged by AND-OR.
  always @(*) begin : b_lrd_slot
    integer port;

    lrd_slot = {SLOT_W{1'b0}};
    for (port = 0; port < PV_PORTS; port = port + 1) begin
      lrd_slot = lrd_slot | ({SLOT_W{lrd_grant[port]}} & port_lrd_slot[port*SLOT_W+:SLOT_W]);
    end
  end

  reg [ PV_PORTS-1:0] lrd_valid_q;
  reg [PV_MASK_W-1:0] lrd_mask_q;
  reg [PV_MASK_W-1:0] lrd_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrd_valid_q <= {PV_PORTS{1'b0}};
    end else begin
      lrd_valid_q <= lrd_grant;
    end
  end

  always @(posedge clk) begin
    if (|lrd_grant) begin
      lrd_mask_q <= lrd_mask;
      lrd_err_q  <= lrd_err;
    end
  end

  // READ BUFFER
  // Words outside the delivered mask keep whatever they held. The ports clear
  // them from the beats, so the read data is not masked here.
  generate
    for (lane_idx = 0; lane_idx < PV_WORDS; lane_idx = lane_idx + 1) begin : g_lane
      pv_ram_1r1w #(
          .DEPTH (SLOTS),
          .WIDTH (PV_WORD_W),
          .ADDR_W(SLOT_W)
      ) u_ram (
          .clk        (clk),
          .ram_rd_en  (|lrd_grant),
          .ram_rd_addr(lrd_slot),
          .ram_rd_data(rdp_lrd_data[lane_idx*PV_WORD_W+:PV_WORD_W]),
          .ram_wr_en  (wr_valid_s3 & wr_mask_s3[lane_idx]),
          .ram_wr_addr(wr_slot_s3),
          .ram_wr_data(wr_data_s3[lane_idx*PV_WORD_W+:PV_WORD_W]),
          .ram_wr_mask({PV_WORD_W{1'b1}})
      );
    end
  endgenerate

  assign rdp_lrd_ready = lrd_grant;
  assign rdp_lrd_valid = lrd_valid_q;
  assign rdp_lrd_err   = lrd_err_q;
  assign rdp_lrd_mask  = lrd_mask_q;

endmodule
