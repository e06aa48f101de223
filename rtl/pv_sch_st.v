// Bank status kept per queued request and updated by the issued commands
module pv_sch_st (
    clk,
    rst_n,
    cand_alloc,
    cand_bank,
    cand_row,
    rq_new_bank,
    rq_new_row,
    bnk_open,
    bnk_row,
    bnk_open_mask,
    bnk_lat_valid,
    bnk_lat_mask,
    bnk_lat_row,
    out_col_valid,
    out_col_bank,
    out_act_valid,
    out_act_bank,
    out_act_row,
    out_act_capped,
    out_pre_valid,
    out_pre_bank,
    out_pre_mask,
    out_pre_row,
    out_pre_capped,
    pwr_cmd_valid,
    pwr_cmd_rank,
    pwr_cmd_op,
    bank_capped_fit,
    st_open,
    st_row_open,
    st_open_mask,
    st_lat_valid,
    st_lat_mask,
    st_lat_own,
    st_lat_capped,
    st_lat_new,
    st_open_q,
    st_row_open_q,
    st_open_mask_q,
    st_lat_valid_q,
    st_lat_mask_q,
    st_lat_own_q,
    st_kept_open_mask,
    st_kept_lat_valid,
    st_kept_lat_mask,
    st_new_open_mask,
    st_port_lat_valid,
    st_port_lat_mask
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_sch_cand.vh"

  parameter RQ_DEPTH = PV_RQ_DEPTH;
  parameter WQ_DEPTH = PV_WQ_DEPTH;

  localparam CANDS = RQ_DEPTH + WQ_DEPTH;
  localparam WQ_FIRST = RQ_DEPTH;

  localparam STATUS_W = 5 + 2 * PV_MASK_W;  // {lat_capped, lat_own, lat_mask, lat_valid, open_mask, ...}
  localparam ST_OPEN = 0;
  localparam ST_ROW_OPEN = 1;
  localparam ST_OPEN_MASK = 2;
  localparam ST_LAT_VALID = ST_OPEN_MASK + PV_MASK_W;
  localparam ST_LAT_MASK = ST_LAT_VALID + 1;
  localparam ST_LAT_OWN = ST_LAT_MASK + PV_MASK_W;
  localparam ST_LAT_CAPPED = ST_LAT_OWN + 1;
  localparam PORTS = 2;  // one lookup for each queue

  input wire clk;
  input wire rst_n;

  // CANDIDATES
  input wire [CANDS-1:0] cand_alloc;  // at most one of each queue, bank and row new
  input wire [CANDS*PV_BANK_W-1:0] cand_bank;
  input wire [CANDS*PV_ROW_W-1:0] cand_row;
  input wire [PV_BANK_W-1:0] rq_new_bank;  // the read entry written in this cycle
  input wire [PV_ROW_W-1:0] rq_new_row;

  // BANK STATE BEFORE THIS CYCLE'S BUNDLE
  input wire [PV_BANKS-1:0] bnk_open;
  input wire [PV_BANKS*PV_ROW_W-1:0] bnk_row;
  input wire [PV_BANKS*PV_MASK_W-1:0] bnk_open_mask;
  input wire [PV_BANKS-1:0] bnk_lat_valid;
  input wire [PV_BANKS*PV_MASK_W-1:0] bnk_lat_mask;
  input wire [PV_BANKS*PV_ROW_W-1:0] bnk_lat_row;

  // ISSUED COMMANDS OF THIS CYCLE
  input wire out_col_valid;
  input wire [PV_BANK_W-1:0] out_col_bank;
  input wire out_act_valid;
  input wire [PV_BANK_W-1:0] out_act_bank;
  input wire [PV_ROW_W-1:0] out_act_row;
  input wire out_act_capped;  // issued for an age-capped request
  input wire out_pre_valid;
  input wire [PV_BANK_W-1:0] out_pre_bank;
  input wire [PV_MASK_W-1:0] out_pre_mask;
  input wire [PV_ROW_W-1:0] out_pre_row;
  input wire out_pre_capped;  // issued for an age-capped request
  input wire pwr_cmd_valid;
  input wire [PV_RANK_W-1:0] pwr_cmd_rank;
  input wire [PV_OP_W-1:0] pwr_cmd_op;

  // BANKS WHOSE OPEN OR LATCHED ROW A CAPPED REQUEST FITS, BEFORE THIS CYCLE'S BUNDLE
  input wire [PV_BANKS-1:0] bank_capped_fit;

  // STATUS AFTER THIS CYCLE'S BUNDLE
  output wire [CANDS-1:0] st_open;  // bank open in any row
  output wire [CANDS-1:0] st_row_open;  // bank open in the request's row
  output wire [CANDS*PV_MASK_W-1:0] st_open_mask;
  output wire [CANDS-1:0] st_lat_valid;
  output wire [CANDS*PV_MASK_W-1:0] st_lat_mask;
  output wire [CANDS-1:0] st_lat_own;  // the latch was set for the request's row
  output wire [CANDS-1:0] st_lat_capped;  // latched or opened for a capped request, no column since
  output wire [CANDS-1:0] st_lat_new;  // latched, or opened with no latch, by this cycle's bundle

  // STATUS BEFORE THIS CYCLE'S BUNDLE
  output wire [CANDS-1:0] st_open_q;
  output wire [CANDS-1:0] st_row_open_q;
  output wire [CANDS*PV_MASK_W-1:0] st_open_mask_q;
  output wire [CANDS-1:0] st_lat_valid_q;
  output wire [CANDS*PV_MASK_W-1:0] st_lat_mask_q;
  output wire [CANDS-1:0] st_lat_own_q;

  // STATUS AFTER THIS CYCLE'S BUNDLE FROM EACH ENTRY'S FLOPS AND FROM EACH LOOKUP PORT
  output wire [CANDS*PV_MASK_W-1:0] st_kept_open_mask;
  output wire [CANDS-1:0] st_kept_lat_valid;
  output wire [CANDS*PV_MASK_W-1:0] st_kept_lat_mask;
  output wire [PV_MASK_W-1:0] st_new_open_mask;  // read queue's port only
  output wire [PORTS-1:0] st_port_lat_valid;
  output wire [PORTS*PV_MASK_W-1:0] st_port_lat_mask;

  // RANK COMMANDS
  wire pwr_prea = pwr_cmd_valid && (pwr_cmd_op == PV_OP_PREA);
  wire pwr_clear = pwr_cmd_valid &&
      ((pwr_cmd_op == PV_OP_PREA) || (pwr_cmd_op == PV_OP_REF) || (pwr_cmd_op == PV_OP_SRE));

  // Status after the bundle, PRE before ACT as pv_bnk applies a widening pair. A PRE or an
  // unlatched ACT leaves the capped bit as it was, because the readiness stage never reads the
  // bit of a bank that the bundle latches or opens (st_lat_new).
  function automatic [STATUS_W-1:0] status_apply;
    input [STATUS_W-1:0] status;
    input [PV_BANK_W-1:0] bank;
    input [PV_ROW_W-1:0] row;
    reg [STATUS_W-1:0] next;
    reg rank_here;
    begin
      next = status;
      rank_here = (pwr_cmd_rank == bank[PV_BANK_W-1-:PV_RANK_W]);
      if (pwr_prea && rank_here) begin
        next[ST_OPEN] = 1'b0;
        next[ST_ROW_OPEN] = 1'b0;
      end
      if (pwr_clear && rank_here) begin
        next[ST_LAT_VALID] = 1'b0;
        next[ST_LAT_OWN] = 1'b0;
        next[ST_LAT_CAPPED] = 1'b0;
      end
      if (out_col_valid && (out_col_bank == bank)) begin
        next[ST_LAT_CAPPED] = 1'b0;
      end
      if (out_pre_valid && (out_pre_bank == bank)) begin
        next[ST_OPEN] = 1'b0;
        next[ST_ROW_OPEN] = 1'b0;
        next[ST_LAT_VALID] = 1'b1;
        next[ST_LAT_MASK+:PV_MASK_W] = out_pre_mask;
        next[ST_LAT_OWN] = (out_pre_row == row);
      end
      if (out_act_valid && (out_act_bank == bank)) begin
        next[ST_OPEN] = 1'b1;
        next[ST_ROW_OPEN] = (out_act_row == row);
        next[ST_OPEN_MASK+:PV_MASK_W] = next[ST_LAT_VALID] ?
            next[ST_LAT_MASK+:PV_MASK_W] : {PV_MASK_W{1'b1}};
      end
      status_apply = next;
    end
  endfunction

  // CAPPED MARK PER BANK
  // pv_bnk does not keep whether a latch was set, or a bank opened with no latch, for a capped
  // request, so the lookup and every entry read it here. A REF, PREA or SRE leaves the bit as it
  // was, so it is read only while pv_bnk has the bank open or latched. The PRE of a widening pair
  // is written after its ACT and wins. The column command and the PRE of one bundle never share
  // a bank.
  reg [PV_BANKS-1:0] bank_lat_capped_q;
  reg [PV_BANKS-1:0] bank_unused_q;  // no column command since the latch or the unlatched ACT

  // A request that fits the row and reaches the cap after the row's PRE or ACT marks the bank as
  // well, until the first column command. The fit is taken from the entries held before this
  // cycle's writes and their status before the bundle, so the mark is in the status that this
  // cycle's readiness reads.
  wire [PV_BANKS-1:0] bank_mark = bank_lat_capped_q | (bank_unused_q & bank_capped_fit);

  // A PRE to the row the bank already holds, open or latched, carries that row's words with its
  // own, so the mark stays on for a capped request of the row. Otherwise a plain request's
  // widening PRE would hand the bank to a capped request of another row before the row is used.
  wire pre_bank_open = bnk_open[out_pre_bank];
  wire [PV_ROW_W-1:0] pre_bank_row = pre_bank_open ? bnk_row[out_pre_bank*PV_ROW_W+:PV_ROW_W] :
      bnk_lat_row[out_pre_bank*PV_ROW_W+:PV_ROW_W];
  wire pre_same_row = (pre_bank_open || bnk_lat_valid[out_pre_bank]) &&
      (pre_bank_row == out_pre_row);
  wire act_unlatched = out_act_valid && !bnk_lat_valid[out_act_bank];

  // The fit arrives late, so each bank takes its own mark rather than one selected by the PRE's
  // bank.
  reg [PV_BANKS-1:0] bank_lat_capped_d;
  reg [PV_BANKS-1:0] bank_unused_d;
  integer mark_bank;

  always @(*) begin
    for (mark_bank = 0; mark_bank < PV_BANKS; mark_bank = mark_bank + 1) begin
      bank_lat_capped_d[mark_bank] = bank_mark[mark_bank];
      bank_unused_d[mark_bank] = bank_unused_q[mark_bank];
      if (out_col_valid && (out_col_bank == mark_bank[PV_BANK_W-1:0])) begin
        bank_lat_capped_d[mark_bank] = 1'b0;
        bank_unused_d[mark_bank] = 1'b0;
      end
      if (act_unlatched && (out_act_bank == mark_bank[PV_BANK_W-1:0])) begin
        bank_lat_capped_d[mark_bank] = out_act_capped;
        bank_unused_d[mark_bank] = 1'b1;
      end
      if (out_pre_valid && (out_pre_bank == mark_bank[PV_BANK_W-1:0])) begin
        bank_lat_capped_d[mark_bank] = out_pre_capped || (pre_same_row && bank_mark[mark_bank]);
        bank_unused_d[mark_bank] = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_lat_capped_q <= {PV_BANKS{1'b0}};
      bank_unused_q <= {PV_BANKS{1'b0}};
    end else begin
      bank_lat_capped_q <= bank_lat_capped_d;
      bank_unused_q <= bank_unused_d;
    end
  end

  // LOOKUP PORTS
  // The read queue and the write queue each write at most one entry a cycle, so one lookup of
  // the wide bank state per queue serves them. The read queue's port takes the new entry's bank
  // and row from pv_que, the write queue's selects them by the allocation pulse.
  wire [PORTS*STATUS_W-1:0] port_status;

  genvar gp;
  genvar gg;
  genvar gb;
  generate
    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_port
      wire [PV_BANK_W-1:0] bank;
      wire [ PV_ROW_W-1:0] row;

      if (gp == 0) begin : g_new
        assign bank = rq_new_bank;
        assign row  = rq_new_row;
      end else begin : g_select
        wire [WQ_DEPTH-1:0] pick = cand_alloc[WQ_FIRST+:WQ_DEPTH];

        // Bank and row of that entry, one AND-OR per bit
        for (gb = 0; gb < PV_BANK_W; gb = gb + 1) begin : g_bank_bit
          wire [WQ_DEPTH-1:0] plane;
          for (gg = 0; gg < WQ_DEPTH; gg = gg + 1) begin : g_entry
            assign plane[gg] = cand_bank[(WQ_FIRST+gg)*PV_BANK_W+gb];
          end
          assign bank[gb] = |(pick & plane);
        end
        for (gb = 0; gb < PV_ROW_W; gb = gb + 1) begin : g_row_bit
          wire [WQ_DEPTH-1:0] plane;
          for (gg = 0; gg < WQ_DEPTH; gg = gg + 1) begin : g_entry
            assign plane[gg] = cand_row[(WQ_FIRST+gg)*PV_ROW_W+gb];
          end
          assign row[gb] = |(pick & plane);
        end
      end

      // The lookup
      wire open = bnk_open[bank];
      wire lat_valid = bnk_lat_valid[bank];
      wire [STATUS_W-1:0] found = {
        (lat_valid || open) && bank_mark[bank],
        lat_valid && (bnk_lat_row[bank*PV_ROW_W+:PV_ROW_W] == row),
        bnk_lat_mask[bank*PV_MASK_W+:PV_MASK_W],
        lat_valid,
        bnk_open_mask[bank*PV_MASK_W+:PV_MASK_W],
        open && (bnk_row[bank*PV_ROW_W+:PV_ROW_W] == row),
        open
      };
      assign port_status[gp*STATUS_W+:STATUS_W] = status_apply(found, bank, row);
    end
  endgenerate

  assign st_new_open_mask = port_status[ST_OPEN_MASK+:PV_MASK_W];

  // PER ENTRY
  // Each entry keeps its own copy of the bank status but reads the capped mark from the bank.
  reg [STATUS_W-2:0] status_q[CANDS];
  reg [STATUS_W-1:0] status_now[CANDS];
  reg [STATUS_W-1:0] status_kept[CANDS];
  reg [STATUS_W-1:0] status_d[CANDS];
  reg [PV_BANK_W-1:0] entry_bank;
  integer entry;

  always @(*) begin
    for (entry = 0; entry < CANDS; entry = entry + 1) begin
      entry_bank = cand_bank[entry*PV_BANK_W+:PV_BANK_W];
      status_now[entry] = {
        (status_q[entry][ST_OPEN] || status_q[entry][ST_LAT_VALID]) && bank_mark[entry_bank],
        status_q[entry]
      };
      status_kept[entry] = status_apply(
          status_now[entry], entry_bank, cand_row[entry*PV_ROW_W+:PV_ROW_W]
      );
      if (cand_alloc[entry]) begin
        status_d[entry] = port_status[((entry<WQ_FIRST)?0 : 1)*STATUS_W+:STATUS_W];
      end else begin
        status_d[entry] = status_kept[entry];
      end
    end
  end

  integer flop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (flop = 0; flop < CANDS; flop = flop + 1) begin
        status_q[flop] <= {(STATUS_W - 1) {1'b0}};
      end
    end else begin
      for (flop = 0; flop < CANDS; flop = flop + 1) begin
        status_q[flop] <= status_d[flop][STATUS_W-2:0];
      end
    end
  end

  genvar ge;
  generate
    for (ge = 0; ge < CANDS; ge = ge + 1) begin : g_out
      wire [PV_BANK_W-1:0] bank = cand_bank[ge*PV_BANK_W+:PV_BANK_W];

      assign st_open[ge] = status_d[ge][ST_OPEN];
      assign st_row_open[ge] = status_d[ge][ST_ROW_OPEN];
      assign st_open_mask[ge*PV_MASK_W+:PV_MASK_W] = status_d[ge][ST_OPEN_MASK+:PV_MASK_W];
      assign st_lat_valid[ge] = status_d[ge][ST_LAT_VALID];
      assign st_lat_mask[ge*PV_MASK_W+:PV_MASK_W] = status_d[ge][ST_LAT_MASK+:PV_MASK_W];
      assign st_lat_own[ge] = status_d[ge][ST_LAT_OWN];
      assign st_lat_capped[ge] = status_d[ge][ST_LAT_CAPPED];
      assign st_lat_new[ge] = (out_pre_valid && (out_pre_bank == bank)) ||
          (act_unlatched && (out_act_bank == bank));
      assign st_open_q[ge] = status_q[ge][ST_OPEN];
      assign st_row_open_q[ge] = status_q[ge][ST_ROW_OPEN];
      assign st_open_mask_q[ge*PV_MASK_W+:PV_MASK_W] = status_q[ge][ST_OPEN_MASK+:PV_MASK_W];
      assign st_lat_valid_q[ge] = status_q[ge][ST_LAT_VALID];
      assign st_lat_mask_q[ge*PV_MASK_W+:PV_MASK_W] = status_q[ge][ST_LAT_MASK+:PV_MASK_W];
      assign st_lat_own_q[ge] = status_q[ge][ST_LAT_OWN];
      assign st_kept_open_mask[ge*PV_MASK_W+:PV_MASK_W] = status_kept[ge][ST_OPEN_MASK+:PV_MASK_W];
      assign st_kept_lat_valid[ge] = status_kept[ge][ST_LAT_VALID];
      assign st_kept_lat_mask[ge*PV_MASK_W+:PV_MASK_W] = status_kept[ge][ST_LAT_MASK+:PV_MASK_W];
    end
    for (ge = 0; ge < PORTS; ge = ge + 1) begin : g_port_out
      assign st_port_lat_valid[ge] = port_status[ge*STATUS_W+ST_LAT_VALID];
      assign st_port_lat_mask[ge*PV_MASK_W+:PV_MASK_W] =
          port_status[ge*STATUS_W+ST_LAT_MASK+:PV_MASK_W];
    end
  endgenerate

endmodule
