module pv_top_checker
  import pv_tb_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                pclk,
    input logic                presetn,
    input logic                apb_pready,

    // AXI, PORT p IN SLICE p
    input logic [3:0]          axi_awvalid,
    input logic [3:0]          axi_awready,
    input logic [3:0]          axi_wvalid,
    input logic [3:0]          axi_wready,
    input logic [3:0]          axi_arvalid,
    input logic [3:0]          axi_arready,
    input logic [3:0]          axi_rvalid,
    input logic [3:0]          axi_rready,
    input logic [4*8-1:0]      axi_rid,
    input logic [4*256-1:0]    axi_rdata,
    input logic [4*2-1:0]      axi_rresp,
    input logic [3:0]          axi_rlast,
    input logic [4*8-1:0]      axi_ruser,
    input logic [3:0]          axi_bvalid,
    input logic [3:0]          axi_bready,
    input logic [4*8-1:0]      axi_bid,
    input logic [4*2-1:0]      axi_bresp,

    // DFI, POWER AND INTERRUPT
    input logic                dfi_reset_n,
    input logic [3:0]          dfi_cke,
    input logic                dfi_init_start,
    input logic                pwr_sr_ack,
    input logic                irq,
    input logic [15:0]         dfi_cs_n,
    input logic [95:0]         dfi_address,
    input logic [7:0]          dfi_wrdata_en,
    input logic [7:0]          dfi_rddata_en,

    // UNIT INTERFACES
    input logic [PV_CFG_W-1:0]               reg_cfg,
    input logic [PV_PORTS-1:0]               port_ar_valid,
    input logic [PV_PORTS*PV_LINE_W-1:0]     port_ar_line,
    input logic [PV_PORTS*PV_MASK_W-1:0]     port_ar_mask,
    input logic [PV_PORTS-1:0]               msk_ar_ready,
    input logic [PV_PORTS-1:0]               port_aw_valid,
    input logic [PV_PORTS*PV_LINE_W-1:0]     port_aw_line,
    input logic [PV_PORTS*PV_LINE_STRB_W-1:0] port_aw_strb,
    input logic [PV_PORTS-1:0]               que_aw_ready,
    input logic [PV_PORTS-1:0]               que_aw_done,
    input logic                              que_rins_valid,
    input logic [PV_PORT_W-1:0]              que_rins_port,
    input logic [PV_SLOT_W-1:0]              que_rins_slot,
    input logic                              que_rins_new,
    input logic [PV_SLOTS-1:0]               rdp_slot_done,
    input logic [PV_PORTS-1:0]               port_rel_valid,
    input logic [PV_PORTS*PV_SLOT_W-1:0]     port_rel_slot,
    input logic [PV_WQ_DEPTH-1:0]            que_wq_valid,
    input logic [PV_WQ_DEPTH-1:0]            que_wq_alloc,
    input logic [PV_WQ_DEPTH*PV_BANK_W-1:0]  que_wq_bank,
    input logic [PV_WQ_DEPTH*PV_ROW_W-1:0]   que_wq_row,
    input logic [PV_WQ_DEPTH*PV_COL_W-1:0]   que_wq_col,
    input logic                              sch_col_valid,
    input logic [PV_KIND_W-1:0]              sch_col_kind,
    input logic [PV_RQ_W-1:0]                sch_col_entry,
    input logic                              reg_upd_stop
);

  localparam int RING = 1024;

  // RESET AND ITS SYNCHRONIZED RELEASE
  // Nothing is checked before the first edge that can apply the reset, since flops start random.
  logic [1:0] release_count;
  logic       in_reset;
  logic [1:0] edge_count = 0;

  always @(posedge clk) if (edge_count != 2'd2) edge_count <= edge_count + 1;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) release_count <= 0;
    else if (release_count != 2'd2) release_count <= release_count + 1;

  assign in_reset = !rst_n || release_count != 2'd2;

  a_reset_outputs: assert property (@(posedge clk) disable iff (edge_count != 2'd2)
      in_reset |-> !dfi_reset_n && dfi_cke == 0 && dfi_wrdata_en == 0 && dfi_rddata_en == 0 &&
                   !dfi_init_start && dfi_cs_n == 16'hFFFF && !pwr_sr_ack && !irq)
    else tb_fail("checker", "DFI, acknowledge or interrupt active in core reset");

  a_dram_reset: assert property (@(posedge clk) disable iff (!rst_n)
      !dfi_reset_n |-> dfi_cke == 0 && dfi_cs_n == 16'hFFFF)
    else tb_fail("checker", "command or CKE while dfi_reset_n is low");

  // APB RESET AND ITS RELEASE
  logic [1:0] apb_release_count;

  always @(posedge pclk or negedge presetn)
    if (!presetn) apb_release_count <= 0;
    else if (apb_release_count != 2'd2) apb_release_count <= apb_release_count + 1;

  logic [1:0] pclk_edges = 0;

  always @(posedge pclk) if (pclk_edges != 2'd2) pclk_edges <= pclk_edges + 1;

  a_apb_reset: assert property (@(posedge pclk) disable iff (pclk_edges != 2'd2) (!presetn || apb_release_count != 2'd2) |-> !apb_pready)
    else tb_fail("checker", "PREADY high in APB reset");

  // AXI RESPONSE CHANNELS
  genvar p;
  generate
    for (p = 0; p < 4; p++) begin : g_port
      a_r_hold: assert property (@(posedge clk) disable iff (!rst_n)
          axi_rvalid[p] && !axi_rready[p] |=> axi_rvalid[p] &&
          $stable(axi_rid[8*p+:8]) && $stable(axi_rdata[256*p+:256]) && $stable(axi_rresp[2*p+:2]) &&
          $stable(axi_rlast[p]) && $stable(axi_ruser[8*p+:8]))
        else tb_fail("checker", $sformatf("port %0d R changed before RREADY", p));

      a_b_hold: assert property (@(posedge clk) disable iff (!rst_n)
          axi_bvalid[p] && !axi_bready[p] |=> axi_bvalid[p] && $stable(axi_bid[8*p+:8]) && $stable(axi_bresp[2*p+:2]))
        else tb_fail("checker", $sformatf("port %0d B changed before BREADY", p));

      a_reset_quiet: assert property (@(posedge clk) disable iff (edge_count != 2'd2)
          in_reset |-> !axi_awready[p] && !axi_wready[p] && !axi_arready[p] && !axi_rvalid[p] && !axi_bvalid[p])
        else tb_fail("checker", $sformatf("port %0d active while the core is in reset", p));

      a_ar_line_hold: assert property (@(posedge clk) disable iff (!rst_n)
          port_ar_valid[p] && !msk_ar_ready[p] |=> port_ar_valid[p] &&
          $stable(port_ar_line[PV_LINE_W*p+:PV_LINE_W]) && $stable(port_ar_mask[PV_MASK_W*p+:PV_MASK_W]))
        else tb_fail("checker", $sformatf("port %0d read line request dropped before its grant", p));

      a_ar_mask: assert property (@(posedge clk) disable iff (!rst_n)
          port_ar_valid[p] |-> port_ar_mask[PV_MASK_W*p+:PV_MASK_W] != 0)
        else tb_fail("checker", $sformatf("port %0d read line with an empty mask", p));

      a_aw_line_hold: assert property (@(posedge clk) disable iff (!rst_n)
          port_aw_valid[p] && !que_aw_ready[p] |=> port_aw_valid[p] &&
          $stable(port_aw_line[PV_LINE_W*p+:PV_LINE_W]) && $stable(port_aw_strb[PV_LINE_STRB_W*p+:PV_LINE_STRB_W]))
        else tb_fail("checker", $sformatf("port %0d write line dropped before que_aw_ready", p));

      a_aw_strb: assert property (@(posedge clk) disable iff (!rst_n)
          port_aw_valid[p] |-> port_aw_strb[PV_LINE_STRB_W*p+:PV_LINE_STRB_W] != 0)
        else tb_fail("checker", $sformatf("port %0d write line with no byte enabled", p));
    end
  endgenerate

  // DATA BEATS AGAINST THE ISSUED MASKS
  logic [7:0] rd_due[RING];
  logic [7:0] wr_due[RING];
  logic [63:0] cycle_count;
  logic [7:0] rd_due_now;
  logic [7:0] wr_due_now;

  assign rd_due_now = rd_due[cycle_count % RING];
  assign wr_due_now = wr_due[cycle_count % RING];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= 0;
      for (int i = 0; i < RING; i++) begin
        rd_due[i] = 0;
        wr_due[i] = 0;
      end
    end else begin
      rd_due[cycle_count % RING] = 0;
      wr_due[cycle_count % RING] = 0;
      for (int ph = 0; ph < 4; ph++) begin
        automatic logic [23:0] address = dfi_address[24*ph+:24];
        if (dfi_cs_n[4*ph+:4] != 4'hF && (address[3:0] == PV_OP_RD || address[3:0] == PV_OP_WR)) begin
          automatic int k = 0;
          automatic longint t = 4 * longint'(cycle_count) + ph;
          automatic int latency = (address[3:0] == PV_OP_RD) ? int'(reg_cfg[PV_CFG_RDLAT+:8]) : int'(reg_cfg[PV_CFG_WRLAT+:8]);
          for (int w = 0; w < 8; w++)
            if (address[PV_DA_CMASK_LSB+w]) begin
              automatic longint pos = 2 * (t + latency) + k;
              if (address[3:0] == PV_OP_RD) rd_due[(pos / 8) % RING][pos % 8] = 1'b1;
              else wr_due[(pos / 8) % RING][pos % 8] = 1'b1;
              k++;
            end
        end
      end
      cycle_count <= cycle_count + 1;
    end
  end

  a_rd_beats: assert property (@(posedge clk) disable iff (!rst_n) dfi_rddata_en == rd_due_now)
    else tb_fail("checker", $sformatf("dfi_rddata_en %02x, issued masks want %02x", dfi_rddata_en, rd_due_now));
  a_wr_beats: assert property (@(posedge clk) disable iff (!rst_n) dfi_wrdata_en == wr_due_now)
    else tb_fail("checker", $sformatf("dfi_wrdata_en %02x, issued masks want %02x", dfi_wrdata_en, wr_due_now));

  // SECTOR ACTIVATIONS IN tFAW
  // Each ACT keeps the tFAW it was issued under, and a window that straddles an update is
  // checked with the smaller of that and the current value.
  logic [7:0]  latch_mask[64];
  logic        latch_valid[64];
  longint      act_time[4][$];
  int          act_cost[4][$];
  int          act_faw[4][$];
  logic [3:0]  faw_over;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      faw_over <= 0;
      for (int b = 0; b < 64; b++) latch_valid[b] = 0;
      for (int r = 0; r < 4; r++) begin
        act_time[r].delete();
        act_cost[r].delete();
        act_faw[r].delete();
      end
    end else begin
      automatic logic [3:0] over = 0;
      for (int ph = 0; ph < 4; ph++) begin
        automatic logic [3:0] cs = dfi_cs_n[4*ph+:4];
        automatic logic [23:0] address = dfi_address[24*ph+:24];
        automatic int rank = !cs[0] ? 0 : !cs[1] ? 1 : !cs[2] ? 2 : 3;
        automatic int bank = rank * 16 + int'(address[5:4]) * 4 + int'(address[7:6]);
        automatic longint t = 4 * longint'(cycle_count) + ph;
        if (cs == 4'hF) continue;
        case (address[3:0])
          PV_OP_PRE: begin
            latch_mask[bank] = address[15:8];
            latch_valid[bank] = 1;
          end
          PV_OP_PREA, PV_OP_REF, PV_OP_SRE, PV_OP_SRX:
            for (int b = rank * 16; b < rank * 16 + 16; b++) latch_valid[b] = 0;
          PV_OP_ACT: begin
            automatic int sum = latch_valid[bank] ? popcount8(latch_mask[bank]) : 8;
            automatic int cost = sum;
            automatic int faw = int'(reg_cfg[PV_CFG_TFAW+:8]);
            while (act_time[rank].size() > 0 && act_time[rank][0] <= t - act_faw[rank][0]) begin
              void'(act_time[rank].pop_front());
              void'(act_cost[rank].pop_front());
              void'(act_faw[rank].pop_front());
            end
            foreach (act_cost[rank][i])
              if (act_time[rank][i] > t - ((act_faw[rank][i] < faw) ? act_faw[rank][i] : faw)) sum += act_cost[rank][i];
            if (sum > PV_ACT_BUDGET) over[rank] = 1'b1;
            act_time[rank].push_back(t);
            act_cost[rank].push_back(cost);
            act_faw[rank].push_back(faw);
          end
          default: ;
        endcase
      end
      faw_over <= over;
    end
  end

  a_faw: assert property (@(posedge clk) disable iff (!rst_n) faw_over == 0)
    else tb_fail("checker", $sformatf("more than %0d sector activations in tFAW, ranks %04b", PV_ACT_BUDGET, faw_over));

  // ONE MERGEABLE WRITE-QUEUE ENTRY PER LINE
  logic [PV_WQ_DEPTH-1:0] wq_picked;
  logic                   wq_dup;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_picked <= 0;
      wq_dup <= 0;
    end else begin
      automatic logic [PV_WQ_DEPTH-1:0] picked = wq_picked & ~que_wq_alloc;
      automatic logic dup = 0;
      if (sch_col_valid && sch_col_kind == PV_KIND_WR) picked[sch_col_entry] = 1'b1;
      for (int i = 0; i < PV_WQ_DEPTH; i++)
        for (int j = i + 1; j < PV_WQ_DEPTH; j++)
          if (que_wq_valid[i] && que_wq_valid[j] && !picked[i] && !picked[j] &&
              que_wq_bank[PV_BANK_W*i+:PV_BANK_W] == que_wq_bank[PV_BANK_W*j+:PV_BANK_W] &&
              que_wq_row[PV_ROW_W*i+:PV_ROW_W] == que_wq_row[PV_ROW_W*j+:PV_ROW_W] &&
              que_wq_col[PV_COL_W*i+:PV_COL_W] == que_wq_col[PV_COL_W*j+:PV_COL_W])
            dup = 1;
      wq_picked <= picked;
      wq_dup <= dup;
    end
  end

  a_wq_one_entry: assert property (@(posedge clk) disable iff (!rst_n) !wq_dup)
    else tb_fail("checker", "two mergeable write-queue entries hold one line");

  // READ-BUFFER SLOT REFERENCES
  int  slot_refs[PV_SLOTS];
  logic slot_fault;
  string slot_why;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < PV_SLOTS; s++) slot_refs[s] = 0;
      slot_fault <= 0;
    end else begin
      automatic logic fault = 0;
      if (que_rins_valid) begin
        if (que_rins_new && slot_refs[que_rins_slot] != 0) begin
          fault = 1;
          slot_why = $sformatf("slot %0d allocated with %0d references", que_rins_slot, slot_refs[que_rins_slot]);
        end
        if (!que_rins_new && slot_refs[que_rins_slot] == 0) begin
          fault = 1;
          slot_why = $sformatf("read joined free slot %0d", que_rins_slot);
        end
        slot_refs[que_rins_slot]++;
      end
      for (int q = 0; q < PV_PORTS; q++)
        if (port_rel_valid[q]) begin
          automatic int s = port_rel_slot[PV_SLOT_W*q+:PV_SLOT_W];
          if (slot_refs[s] == 0) begin
            fault = 1;
            slot_why = $sformatf("port %0d released free slot %0d", q, s);
          end else slot_refs[s]--;
          if (!rdp_slot_done[s]) begin
            fault = 1;
            slot_why = $sformatf("port %0d released slot %0d before it was done", q, s);
          end
        end
      slot_fault <= fault;
    end
  end

  a_slot_refs: assert property (@(posedge clk) disable iff (!rst_n) !slot_fault)
    else tb_fail("checker", slot_why);

  // INSERTION ORDER
  // Both kinds are logged from this one block, so their relative order holds whatever the harness did first.
  // que_aw_done is a flop that pulses the cycle after the merge, so a write is logged one cycle earlier.
  always @(posedge clk)
    if (rst_n) begin
      if (que_rins_valid) read_inserts[que_rins_port].push_back(now_cycle);
      for (int q = 0; q < PV_PORTS; q++)
        if (que_aw_done[q]) write_inserts[q].push_back(now_cycle - 1);
    end

  // UPDATE STOP
  // pv_sch drops its bundle in every cycle of the stop. pv_pwr decides a command two cycles before
  // it issues, so a command decided in the cycle before the stop rose still issues in its second
  // cycle, and pv_pwr is held only from the third.
  logic [2:0] upd_stop_q;

  always @(posedge clk)
    if (!rst_n) upd_stop_q <= 0;
    else begin
      upd_stop_q <= {upd_stop_q[1:0], reg_upd_stop};
      if (upd_stop_watch) begin
        if (reg_upd_stop && !upd_stop_q[0]) upd_stop_rise_at.push_back(now_cycle);
        if (!reg_upd_stop && upd_stop_q[0]) upd_stop_fall_at.push_back(now_cycle);
        if (reg_upd_stop) upd_stop_cycles++;
        if (upd_stop_q[0])
          for (int ph = 0; ph < 4; ph++)
            if (dfi_cs_n[4*ph+:4] != 4'hF) begin
              logic [3:0] op;
              op = dfi_address[24*ph+:4];
              if (upd_stop_q[2] || op == PV_OP_ACT || op == PV_OP_PRE || op == PV_OP_RD || op == PV_OP_WR) begin
                upd_stop_leaks++;
                tb_fail("checker", $sformatf("opcode %0d on phase %0d issued in the update stop", op, ph));
              end else upd_stop_pwr_first++;
            end
      end
    end

endmodule

bind pv_top pv_top_checker u_top_checker (.*);
