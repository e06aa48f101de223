// Assertions on the DFI interface unit
module pv_phy_chk (
    input wire clk,
    input wire rst_n,
    input wire sch_col_valid,
    input wire [1:0] sch_col_kind,
    input wire [7:0] sch_col_mask,
    input wire wdp_wb_valid,
    input wire [3:0] sch_cmd_valid,
    input wire [15:0] dfi_cs_n,
    input wire [1:0] phy_rd_valid,
    input wire phy_rd_pause,
    input wire phy_err_event,
    input wire [7:0] dfi_rddata_en,
    input wire [7:0] dfi_rddata_valid,
    input wire [6:0] wr_cmdq_count,
    input wire [6:0] rd_desc_count,
    input wire wr_fill_valid,
    input wire wr_cmdq_valid
);

  // Checks start at the first reset, because the state before it is random.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // COMMANDS
  // At most one rank selected per phase
  genvar p;
  generate
    for (p = 0; p < 4; p = p + 1) begin : g_phase
      a_one_cs :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $countones(~dfi_cs_n[p*4+:4]) <= 1);
    end
  endgenerate

  a_col_mask :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) sch_col_valid |-> sch_col_mask != 8'h00);

  // WRITE BEATS
  // Every beat group pairs with a WR, and the pairing FIFO never overflows.
  a_wb_paired :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wdp_wb_valid |-> wr_cmdq_valid);
  a_wr_fifo :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) wr_cmdq_count <= 7'd4);

  // READ RETURN
  a_rd_fifo :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rd_desc_count <= 7'd64);
  // Bursts are handed over oldest first, so the valid bits form a prefix.
  a_rd_prefix :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      phy_rd_valid != 2'b10);
  c_two_bursts : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) phy_rd_valid[1]);

  // One column command a cycle lets at most w + 2 bursts end in any w cycles. A
  // consumer that takes one burst a cycle is then never more than two behind, which is
  // what the hold stage of pv_rdp is sized for.
  logic [2:0] rd_backlog;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_backlog <= 3'd0;
    end else if (rd_backlog + 3'(phy_rd_valid[0]) + 3'(phy_rd_valid[1]) != 3'd0) begin
      rd_backlog <= rd_backlog + 3'(phy_rd_valid[0]) + 3'(phy_rd_valid[1]) - 3'd1;
    end
  end

  a_rd_backlog :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rd_backlog <= 3'd2);

  // READ ERRORS
  // Every error cycle is reported, also while a flush runs. A pause that ends in
  // the cycle of an unexpected beat is not extended, because nothing is left to flush.
  wire beat_error = (dfi_rddata_valid != dfi_rddata_en);

  a_event_every_error :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_error |=> phy_err_event);
  a_event_only_error :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !beat_error |=> !phy_err_event);
  a_error_pauses :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) beat_error && !phy_rd_pause |=> phy_rd_pause);

  c_pause : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) $rose(phy_rd_pause));

endmodule

bind pv_phy pv_phy_chk u_phy_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .sch_col_valid   (sch_col_valid),
    .sch_col_kind    (sch_col_kind),
    .sch_col_mask    (sch_col_mask),
    .wdp_wb_valid    (wdp_wb_valid),
    .sch_cmd_valid   (sch_cmd_valid),
    .dfi_cs_n        (dfi_cs_n),
    .phy_rd_valid    (phy_rd_valid),
    .phy_rd_pause    (phy_rd_pause),
    .phy_err_event   (phy_err_event),
    .dfi_rddata_en   (dfi_rddata_en),
    .dfi_rddata_valid(dfi_rddata_valid),
    .wr_cmdq_count   ({4'd0, u_wr.cmdq_count}),
    .rd_desc_count   (u_rd.desc_count),
    .wr_fill_valid   (u_wr.fill_valid),
    .wr_cmdq_valid   (u_wr.cmdq_out_valid)
);
