// Functional coverage of pv_top, compiled only in the coverage build
module pv_top_cov (
    clk,
    rst_n,
    pclk,
    presetn,
    axi_arvalid,
    axi_arready,
    axi_arburst,
    axi_arsize,
    axi_arlen,
    axi_awvalid,
    axi_awready,
    axi_awburst,
    axi_awsize,
    axi_awlen,
    axi_rvalid,
    axi_rready,
    axi_rresp,
    axi_ruser,
    axi_bvalid,
    axi_bready,
    axi_bresp,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pready,
    apb_pslverr,
    dfi_cs_n,
    dfi_address,
    dfi_rddata,
    dfi_rddata_valid,
    dfi_rddata_en,
    pwr_sr_req,
    pwr_sr_ack,
    reg_cfg,
    msk_ins_valid,
    msk_ins_port,
    msk_ins_pred,
    msk_ins_qos,
    port_aw_valid,
    port_aw_qos,
    que_aw_ready,
    que_rins_valid,
    que_rins_port,
    que_rins_slot,
    que_rins_new,
    que_rins_mask,
    que_rins_dram,
    que_rq_valid,
    que_wq_valid,
    que_wq_ready,
    que_wq_rmw,
    que_wq_capped,
    que_wq_count,
    que_scrub_drop,
    sch_col_valid,
    sch_col_kind,
    sch_col_entry,
    sch_act_valid,
    sch_act_mask,
    rdp_ce_valid,
    rdp_ue_valid,
    rdp_ue_info,
    phy_rd_pause,
    sch_write_mode,
    pred_train_valid,
    pred_train_idx,
    pred_train_mask,
    pred_decay_valid,
    pred_decay_idx,
    pred_decay_mask,
    ref_issue,
    ref_issue_op,
    ref_rank,
    ref_debt,
    ref_forced,
    ref_overdue,
    scrub_drop_busy,
    scrub_drop_full,
    wq_scrub_new
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"

  input logic clk;
  input logic rst_n;
  input logic pclk;
  input logic presetn;

  // AXI, PORT p IN SLICE p
  input logic [3:0] axi_arvalid;
  input logic [3:0] axi_arready;
  input logic [4*2-1:0] axi_arburst;
  input logic [4*3-1:0] axi_arsize;
  input logic [4*8-1:0] axi_arlen;
  input logic [3:0] axi_awvalid;
  input logic [3:0] axi_awready;
  input logic [4*2-1:0] axi_awburst;
  input logic [4*3-1:0] axi_awsize;
  input logic [4*8-1:0] axi_awlen;
  input logic [3:0] axi_rvalid;
  input logic [3:0] axi_rready;
  input logic [4*2-1:0] axi_rresp;
  input logic [4*8-1:0] axi_ruser;
  input logic [3:0] axi_bvalid;
  input logic [3:0] axi_bready;
  input logic [4*2-1:0] axi_bresp;

  // APB
  input logic apb_psel;
  input logic apb_penable;
  input logic apb_pwrite;
  input logic [11:0] apb_paddr;
  input logic apb_pready;
  input logic apb_pslverr;

  // DFI AND POWER
  input logic [15:0] dfi_cs_n;
  input logic [95:0] dfi_address;
  input logic [575:0] dfi_rddata;
  input logic [7:0] dfi_rddata_valid;
  input logic [7:0] dfi_rddata_en;
  input logic pwr_sr_req;
  input logic pwr_sr_ack;

  // UNIT OUTPUTS BETWEEN UNITS
  input logic [PV_CFG_W-1:0] reg_cfg;
  input logic msk_ins_valid;
  input logic [PV_PORT_W-1:0] msk_ins_port;
  input logic [PV_MASK_W-1:0] msk_ins_pred;
  input logic [PV_AXI_QOS_W-1:0] msk_ins_qos;
  input logic [PV_PORTS-1:0] port_aw_valid;
  input logic [PV_PORTS*PV_AXI_QOS_W-1:0] port_aw_qos;
  input logic [PV_PORTS-1:0] que_aw_ready;
  input logic que_rins_valid;
  input logic [PV_PORT_W-1:0] que_rins_port;
  input logic [PV_SLOT_W-1:0] que_rins_slot;
  input logic que_rins_new;
  input logic [PV_MASK_W-1:0] que_rins_mask;
  input logic [PV_MASK_W-1:0] que_rins_dram;
  input logic [PV_RQ_DEPTH-1:0] que_rq_valid;
  input logic [PV_WQ_DEPTH-1:0] que_wq_valid;
  input logic [PV_WQ_DEPTH-1:0] que_wq_ready;
  input logic [PV_WQ_DEPTH-1:0] que_wq_rmw;
  input logic [PV_WQ_DEPTH-1:0] que_wq_capped;
  input logic [PV_WQ_W:0] que_wq_count;
  input logic que_scrub_drop;
  input logic sch_col_valid;
  input logic [PV_KIND_W-1:0] sch_col_kind;
  input logic [PV_RQ_W-1:0] sch_col_entry;
  input logic sch_act_valid;
  input logic [PV_MASK_W-1:0] sch_act_mask;
  input logic rdp_ce_valid;
  input logic rdp_ue_valid;
  input logic [15:0] rdp_ue_info;
  input logic phy_rd_pause;

  // UNIT INTERNALS, BY HIERARCHICAL REFERENCE IN THE BIND
  input logic sch_write_mode;
  input logic pred_train_valid;
  input logic [PV_PRED_W-1:0] pred_train_idx;
  input logic [PV_MASK_W-1:0] pred_train_mask;
  input logic pred_decay_valid;
  input logic [PV_PRED_W-1:0] pred_decay_idx;
  input logic [PV_MASK_W-1:0] pred_decay_mask;
  input logic ref_issue;
  input logic [PV_OP_W-1:0] ref_issue_op;
  input logic [PV_RANK_W-1:0] ref_rank;
  input logic [PV_RANKS*5-1:0] ref_debt;
  input logic [PV_RANKS-1:0] ref_forced;
  input logic [PV_RANKS-1:0] ref_overdue;
  input logic scrub_drop_busy;
  input logic scrub_drop_full;
  input logic [PV_WQ_DEPTH-1:0] wq_scrub_new;


  // BIN CODES
  localparam int CLS_HIT = 0, CLS_SECTOR = 1, CLS_ROW = 2, CLS_CLOSED = 3;
  localparam int RD_AXI = 0, RD_RMW = 1, RD_SCRUB = 2;
  localparam int ECC_CE = 0, ECC_UE = 1, ECC_POISON = 2;
  localparam int PRED_ADD = 0, PRED_TRAIN = 1, PRED_DECAY = 2, PRED_BOTH = 3;
  localparam int FWD_NONE = 0, FWD_PARTIAL = 1, FWD_FULL = 2;
  localparam int ENTER_WM = 0, ENTER_AGE = 1, ENTER_EMPTY = 2, LEAVE_WM = 3, LEAVE_EMPTY = 4;
  localparam int REF_CREDIT = 0, REF_FORCED = 1, REF_GAP = 2;
  localparam int LEN_1 = 0, LEN_4 = 1, LEN_8 = 2, LEN_16 = 3, LEN_128 = 4, LEN_256 = 5;
  localparam int ERR_CE = 0, ERR_UE = 1, ERR_POISON = 2, ERR_R_DATA = 3, ERR_R_FIXED = 4,
                 ERR_B_FIXED = 5, ERR_DROP_FULL = 6, ERR_DROP_BUSY = 7, ERR_PHY_MISSING = 8,
                 ERR_PHY_EXTRA = 9, ERR_APB_UNMAPPED = 10, ERR_APB_RO = 11, ERR_APB_RESET = 12;

  // COVERGROUPS
  covergroup cg_cmd with function sample (bit [3:0] op, int count);
    cp_op: coverpoint op {bins act = {PV_OP_ACT}; bins pre = {PV_OP_PRE}; bins rd = {PV_OP_RD};
                          bins wr = {PV_OP_WR};}
    cp_count: coverpoint count {bins count[] = {[1 : 8]};}
    x_op_count: cross cp_op, cp_count;
  endgroup

  covergroup cg_bank with function sample (int kind, bit is_write);
    cp_kind: coverpoint kind {bins hit = {CLS_HIT}; bins sector_miss = {CLS_SECTOR};
                              bins row_miss = {CLS_ROW}; bins closed = {CLS_CLOSED};}
    cp_dir: coverpoint is_write {bins read = {0}; bins write = {1};}
    x_kind_dir: cross cp_kind, cp_dir;
  endgroup

  covergroup cg_read_kind with function sample (int kind);
    cp_kind: coverpoint kind {bins axi = {RD_AXI}; bins rmw = {RD_RMW}; bins scrub = {RD_SCRUB};}
  endgroup

  covergroup cg_ecc with function sample (int kind, int beat);
    cp_kind: coverpoint kind {bins ce = {ECC_CE}; bins ue = {ECC_UE}; bins poison = {ECC_POISON};}
    cp_beat: coverpoint beat {bins beat[] = {[0 : 7]};}
    x_kind_beat: cross cp_kind, cp_beat;
  endgroup

  covergroup cg_pred with function sample (int kind);
    cp_kind: coverpoint kind {bins lookup_adds = {PRED_ADD}; bins train = {PRED_TRAIN};
                              bins decay = {PRED_DECAY}; bins train_and_decay = {PRED_BOTH};}
  endgroup

  covergroup cg_pred_words with function sample (int count);
    cp_count: coverpoint count {bins added[] = {[1 : 7]};}
  endgroup

  covergroup cg_rins with function sample (int forward, bit joined, bit other_port);
    cp_forward: coverpoint forward {bins none = {FWD_NONE}; bins partial = {FWD_PARTIAL};
                                    bins full = {FWD_FULL};}
    cp_join: coverpoint joined {bins new_slot = {0}; bins joined = {1};}
    cp_join_port: coverpoint other_port iff (joined) {bins same_port = {0}; bins other_port = {1};}
  endgroup

  // Owed refreshes at the REF, so one owed is a REF on time and zero owed a first pull-in
  covergroup cg_ref with function sample (int debt, int cause);
    cp_credit: coverpoint debt {
      bins postponed_0 = {1}; bins postponed_1 = {2}; bins postponed_2 = {3};
      bins postponed_3 = {4}; bins postponed_4 = {5}; bins postponed_5 = {6};
      bins postponed_6 = {7}; bins postponed_7 = {8}; bins postponed_8 = {9};
      bins pulled_in_1 = {0}; bins pulled_in_2 = {-1}; bins pulled_in_3 = {-2};
      bins pulled_in_4 = {-3}; bins pulled_in_5 = {-4}; bins pulled_in_6 = {-5};
      bins pulled_in_7 = {-6}; bins pulled_in_8 = {-7};
    }
    cp_cause: coverpoint cause {bins credit = {REF_CREDIT}; bins forced = {REF_FORCED};
                                bins gap = {REF_GAP};}
  endgroup

  covergroup cg_power with function sample (bit [3:0] op, bit queued);
    cp_op: coverpoint op {bins pde = {PV_OP_PDE}; bins sre = {PV_OP_SRE};}
    cp_queued: coverpoint queued {bins idle = {0}; bins queued = {1};}
    x_op_queued: cross cp_op, cp_queued;
  endgroup

  covergroup cg_mode with function sample (int cause);
    cp_cause: coverpoint cause {bins enter_watermark = {ENTER_WM}; bins enter_age_cap = {ENTER_AGE};
                                bins enter_no_reads = {ENTER_EMPTY}; bins leave_watermark = {LEAVE_WM};
                                bins leave_no_writes = {LEAVE_EMPTY};}
  endgroup

  covergroup cg_qos with function sample (int port, bit high, bit is_write);
    cp_port: coverpoint port {bins port[] = {[0 : 3]};}
    cp_class: coverpoint high {bins low = {0}; bins high = {1};}
    cp_dir: coverpoint is_write {bins read = {0}; bins write = {1};}
    x_port_class_dir: cross cp_port, cp_class, cp_dir;
  endgroup

  // INCR lengths above 128 beats of 32 bytes cross 4 KiB, and FIXED and WRAP stop at 16
  covergroup cg_incr with function sample (int size, int len_class, bit is_write);
    cp_size: coverpoint size {bins size[] = {[0 : 5]};}
    cp_len: coverpoint len_class {bins len_1 = {LEN_1}; bins len_2_4 = {LEN_4}; bins len_5_8 = {LEN_8};
                                  bins len_9_16 = {LEN_16}; bins len_17_128 = {LEN_128};
                                  bins len_129_256 = {LEN_256};}
    cp_dir: coverpoint is_write {bins read = {0}; bins write = {1};}
    x_size_len_dir: cross cp_size, cp_len, cp_dir;
  endgroup

  covergroup cg_wrap with function sample (int size, int len, bit is_write);
    cp_size: coverpoint size {bins size[] = {[0 : 5]};}
    cp_len: coverpoint len {bins len_2 = {1}; bins len_4 = {3}; bins len_8 = {7}; bins len_16 = {15};}
    cp_dir: coverpoint is_write {bins read = {0}; bins write = {1};}
    x_size_len_dir: cross cp_size, cp_len, cp_dir;
  endgroup

  covergroup cg_fixed with function sample (int size, int len_class, bit is_write);
    cp_size: coverpoint size {bins size[] = {[0 : 5]};}
    cp_len: coverpoint len_class {bins len_1 = {LEN_1}; bins len_2_16 = {[LEN_4 : LEN_16]};}
    cp_dir: coverpoint is_write {bins read = {0}; bins write = {1};}
    x_size_len_dir: cross cp_size, cp_len, cp_dir;
  endgroup

  covergroup cg_error with function sample (int kind);
    cp_kind: coverpoint kind {
      bins corrected = {ERR_CE};
      bins uncorrectable = {ERR_UE};
      bins poison = {ERR_POISON};
      bins r_slverr_data = {ERR_R_DATA};
      bins r_slverr_fixed = {ERR_R_FIXED};
      bins b_slverr_fixed = {ERR_B_FIXED};
      bins scrub_drop_queue_full = {ERR_DROP_FULL};
      bins scrub_drop_scrub_waiting = {ERR_DROP_BUSY};
      bins phy_beat_missing = {ERR_PHY_MISSING};
      bins phy_beat_unexpected = {ERR_PHY_EXTRA};
      bins apb_unmapped = {ERR_APB_UNMAPPED};
      bins apb_read_only = {ERR_APB_RO};
      bins apb_core_reset = {ERR_APB_RESET};
    }
  endgroup

  cg_cmd        cmd_cov = new();
  cg_bank       bank_cov = new();
  cg_read_kind  read_kind_cov = new();
  cg_ecc        ecc_cov = new();
  cg_pred       pred_cov = new();
  cg_pred_words pred_words_cov = new();
  cg_rins       rins_cov = new();
  cg_ref        ref_cov = new();
  cg_power      power_cov = new();
  cg_mode       mode_cov = new();
  cg_qos        qos_cov = new();
  cg_incr       incr_cov = new();
  cg_wrap       wrap_cov = new();
  cg_fixed      fixed_cov = new();
  cg_error      error_cov = new();

  // HELPERS
  function automatic int len_class(bit [7:0] len);
    if (len == 0) return LEN_1;
    if (len < 4) return LEN_4;
    if (len < 8) return LEN_8;
    if (len < 16) return LEN_16;
    if (len < 128) return LEN_128;
    return LEN_256;
  endfunction

  function automatic void sample_burst(bit [1:0] burst, bit [2:0] size, bit [7:0] len, bit is_write);
    case (burst)
      PV_BURST_INCR:  incr_cov.sample(size, len_class(len), is_write);
      PV_BURST_WRAP:  wrap_cov.sample(size, len, is_write);
      PV_BURST_FIXED: fixed_cov.sample(size, len_class(len), is_write);
      default: ;
    endcase
  endfunction

  // Hsiao column of data bit j, as doc/interface.rst gives it
  bit [7:0] ecc_column[64];
  initial begin
    automatic int n = 0;
    for (int a = 0; a < 8; a++)
      for (int b = a + 1; b < 8; b++)
        for (int c = b + 1; c < 8; c++) begin
          ecc_column[n] = (8'd1 << a) | (8'd1 << b) | (8'd1 << c);
          n++;
        end
    for (int i = 0; i < 8; i++) begin
      ecc_column[56+i] = 0;
      for (int k = 0; k < 5; k++) ecc_column[56+i][(i+k)%8] = 1'b1;
    end
  end

  // -1 clean, else ECC_CE, ECC_UE or ECC_POISON
  function automatic int ecc_kind(bit [71:0] beat);
    bit [7:0] syndrome = beat[71:64];
    for (int j = 0; j < 64; j++) if (beat[j]) syndrome ^= ecc_column[j];
    if (syndrome == 0) return -1;
    if (syndrome == 8'hFF) return ECC_POISON;
    if ($countones(syndrome) == 1) return ECC_CE;
    for (int j = 0; j < 64; j++) if (ecc_column[j] == syndrome) return ECC_CE;
    return ECC_UE;
  endfunction

  function automatic bit apb_mapped(bit [11:0] addr);
    if (addr[1:0] != 0) return 0;
    return addr <= PV_REG_IRQ_EN || (addr >= PV_REG_TIM0 && addr <= PV_REG_SCHED) ||
           (addr >= PV_REG_CE_ADDR && addr <= PV_REG_WR_BEATS);
  endfunction

  function automatic bit apb_read_only(bit [11:0] addr);
    return addr == PV_REG_ID || addr == PV_REG_STATUS || addr == PV_REG_CE_ADDR ||
           addr == PV_REG_CE_INFO || addr == PV_REG_UE_ADDR || addr == PV_REG_UE_INFO;
  endfunction

  // BANK STATE FROM THE DFI
  // A bank remembers the row its last PRE closed, so the ACT after it tells a
  // sector miss from a row miss. PREA, REF and self-refresh leave it closed.
  bit        bank_open[64];
  bit [15:0] bank_row[64];
  bit        bank_was_open[64];
  bit [15:0] bank_closed_row[64];
  int        bank_class[64];
  int        beat_index[$];
  bit [PV_WQ_DEPTH-1:0] scrub_entry;
  bit [PV_PORT_W-1:0]   slot_port[PV_SLOTS];

  // Mode switch causes, as seen in the cycle before the switch
  bit prev_mode, enter_wm, enter_age, enter_empty, leave_wm, leave_empty;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < 64; b++) begin
        bank_open[b] = 0;
        bank_was_open[b] = 0;
        bank_class[b] = CLS_HIT;
      end
      beat_index.delete();
      scrub_entry = 0;
      prev_mode = 0;
    end else begin
      // DFI commands
      for (int ph = 0; ph < 4; ph++) begin
        automatic bit [3:0]  cs = dfi_cs_n[4*ph+:4];
        automatic bit [23:0] address = dfi_address[24*ph+:24];
        automatic bit [3:0]  op = address[3:0];
        automatic int rank = cs[0] == 0 ? 0 : cs[1] == 0 ? 1 : cs[2] == 0 ? 2 : 3;
        automatic int bank = 16 * rank + 4 * address[PV_DA_BG_LSB+:2] + address[PV_DA_BA_LSB+:2];
        automatic int count = $countones(address[PV_DA_CMASK_LSB+:8]);
        if (cs != 4'hF) begin
          case (op)
            PV_OP_ACT: begin
              bank_class[bank] = !bank_was_open[bank] ? CLS_CLOSED :
                  bank_closed_row[bank] == address[PV_DA_ROW_LSB+:16] ? CLS_SECTOR : CLS_ROW;
              bank_open[bank] = 1;
              bank_was_open[bank] = 0;
              bank_row[bank] = address[PV_DA_ROW_LSB+:16];
            end
            PV_OP_PRE: begin
              cmd_cov.sample(op, $countones(address[PV_DA_PMASK_LSB+:8]));
              if (bank_open[bank]) begin
                bank_was_open[bank] = 1;
                bank_closed_row[bank] = bank_row[bank];
              end
              bank_open[bank] = 0;
            end
            PV_OP_RD, PV_OP_WR: begin
              cmd_cov.sample(op, count);
              bank_cov.sample(bank_class[bank], op == PV_OP_WR);
              bank_class[bank] = CLS_HIT;
              if (op == PV_OP_RD) for (int k = 0; k < count; k++) beat_index.push_back(k);
            end
            PV_OP_PREA, PV_OP_REF, PV_OP_SRE, PV_OP_PDE:
              for (int b = 16 * rank; b < 16 * rank + 16; b++) begin
                bank_open[b] = 0;
                bank_was_open[b] = 0;
              end
            default: ;
          endcase
          if (op == PV_OP_PDE || op == PV_OP_SRE)
            power_cov.sample(op, que_rq_valid != 0 || que_wq_valid != 0);
        end
      end
      if (sch_act_valid) cmd_cov.sample(PV_OP_ACT, $countones(sch_act_mask));

      // Read beats in command order, checked where the PHY expected them
      for (int lane = 0; lane < 8; lane++)
        if (dfi_rddata_en[lane] && beat_index.size() > 0) begin
          automatic int beat = beat_index.pop_front();
          automatic int kind = ecc_kind(dfi_rddata[72*lane+:72]);
          if (dfi_rddata_valid[lane] && kind >= 0) ecc_cov.sample(kind, beat);
        end
      if (!phy_rd_pause && (dfi_rddata_en & ~dfi_rddata_valid) != 0) error_cov.sample(ERR_PHY_MISSING);
      if (!phy_rd_pause && (dfi_rddata_valid & ~dfi_rddata_en) != 0) error_cov.sample(ERR_PHY_EXTRA);

      // Column commands by destination
      for (int entry = 0; entry < PV_WQ_DEPTH; entry++) begin
        if (wq_scrub_new[entry]) scrub_entry[entry] = 1;
        else if (!que_wq_valid[entry]) scrub_entry[entry] = 0;
      end
      if (sch_col_valid && sch_col_kind == PV_KIND_RD) read_kind_cov.sample(RD_AXI);
      if (sch_col_valid && sch_col_kind == PV_KIND_RMW)
        read_kind_cov.sample(scrub_entry[sch_col_entry] ? RD_SCRUB : RD_RMW);

      // Predictor
      if (msk_ins_valid && msk_ins_pred != 0) begin
        pred_cov.sample(PRED_ADD);
        pred_words_cov.sample($countones(msk_ins_pred));
      end
      if (pred_train_valid && pred_train_mask != 0) pred_cov.sample(PRED_TRAIN);
      if (pred_decay_valid && pred_decay_mask != 0) pred_cov.sample(PRED_DECAY);
      if (pred_train_valid && pred_decay_valid && pred_train_idx == pred_decay_idx &&
          pred_train_mask != 0 && pred_decay_mask != 0)
        pred_cov.sample(PRED_BOTH);

      // Read insertion, forwarding and coalescing
      if (que_rins_valid) begin
        rins_cov.sample(que_rins_dram == 0 ? FWD_FULL : que_rins_dram == que_rins_mask ? FWD_NONE :
                        FWD_PARTIAL, !que_rins_new, slot_port[que_rins_slot] != que_rins_port);
        if (que_rins_new) slot_port[que_rins_slot] = que_rins_port;
      end

      // Refresh credit at each REF, and forced refresh
      if (ref_issue && ref_issue_op == PV_OP_REF)
        ref_cov.sample($signed(ref_debt[5*ref_rank+:5]), ref_overdue[ref_rank] ? REF_GAP :
                       ref_forced[ref_rank] ? REF_FORCED : REF_CREDIT);

      // Read and write mode
      if (sch_write_mode && !prev_mode) begin
        if (enter_wm) mode_cov.sample(ENTER_WM);
        if (enter_age) mode_cov.sample(ENTER_AGE);
        if (enter_empty) mode_cov.sample(ENTER_EMPTY);
      end
      if (!sch_write_mode && prev_mode) begin
        if (leave_wm) mode_cov.sample(LEAVE_WM);
        if (leave_empty) mode_cov.sample(LEAVE_EMPTY);
      end
      prev_mode = sch_write_mode;
      enter_wm = que_wq_count >= reg_cfg[PV_CFG_WM_HIGH+:PV_WQ_W];
      enter_age = (que_wq_valid & que_wq_capped) != 0;
      enter_empty = que_rq_valid == 0;
      leave_wm = que_wq_count <= reg_cfg[PV_CFG_WM_LOW+:PV_WQ_W] && !enter_age;
      leave_empty = (que_wq_valid & que_wq_ready & ~que_wq_rmw) == 0;

      // QoS class
      if (msk_ins_valid)
        qos_cov.sample(msk_ins_port, msk_ins_qos >= reg_cfg[PV_CFG_QOS_THR+:4], 0);
      for (int p = 0; p < 4; p++) begin
        automatic bit [3:0] qos = port_aw_qos[4*p+:4];
        automatic bit [3:0] prio = reg_cfg[PV_CFG_PRIO+4*p+:4];
        if (port_aw_valid[p] && que_aw_ready[p])
          qos_cov.sample(p, (qos > prio ? qos : prio) >= reg_cfg[PV_CFG_QOS_THR+:4], 1);
      end

      // AXI bursts and responses
      for (int p = 0; p < 4; p++) begin
        if (axi_arvalid[p] && axi_arready[p])
          sample_burst(axi_arburst[2*p+:2], axi_arsize[3*p+:3], axi_arlen[8*p+:8], 0);
        if (axi_awvalid[p] && axi_awready[p])
          sample_burst(axi_awburst[2*p+:2], axi_awsize[3*p+:3], axi_awlen[8*p+:8], 1);
        if (axi_rvalid[p] && axi_rready[p] && axi_rresp[2*p+:2] == PV_RESP_SLVERR)
          error_cov.sample(axi_ruser[8*p+:8] == 0 ? ERR_R_FIXED : ERR_R_DATA);
        if (axi_bvalid[p] && axi_bready[p] && axi_bresp[2*p+:2] == PV_RESP_SLVERR)
          error_cov.sample(ERR_B_FIXED);
      end

      // Error events of the data path
      if (rdp_ce_valid) error_cov.sample(ERR_CE);
      if (rdp_ue_valid) error_cov.sample(rdp_ue_info[11] ? ERR_POISON : ERR_UE);
      if (scrub_drop_full) error_cov.sample(ERR_DROP_FULL);
      if (scrub_drop_busy) error_cov.sample(ERR_DROP_BUSY);
    end
  end

  // APB ERRORS
  always @(posedge pclk)
    if (presetn && apb_psel && apb_penable && apb_pready && apb_pslverr)
      error_cov.sample(!apb_mapped(apb_paddr) ? ERR_APB_UNMAPPED :
                       apb_pwrite && apb_read_only(apb_paddr) ? ERR_APB_RO : ERR_APB_RESET);

endmodule

// The scheduler and read return are being reworked, so every reference into a
// unit is made here and nowhere else.
bind pv_top pv_top_cov u_top_cov (
    .sch_write_mode  (u_sch.write_mode_q),
    .pred_train_valid(u_msk.u_pred.u_hist.hist_train_valid),
    .pred_train_idx  (u_msk.u_pred.u_hist.hist_train_idx),
    .pred_train_mask (u_msk.u_pred.u_hist.hist_train_mask),
    .pred_decay_valid(u_msk.u_pred.u_hist.hist_decay_valid),
    .pred_decay_idx  (u_msk.u_pred.u_hist.hist_decay_idx),
    .pred_decay_mask (u_msk.u_pred.u_hist.hist_decay_mask),
    .ref_issue       (u_pwr.u_ref.issue),
    .ref_issue_op    (u_pwr.u_ref.issue_op),
    .ref_rank        (u_pwr.u_ref.rank_q),
    .ref_debt        ({u_pwr.u_ref.debt_q[3], u_pwr.u_ref.debt_q[2], u_pwr.u_ref.debt_q[1],
                       u_pwr.u_ref.debt_q[0]}),
    .ref_forced      (u_pwr.u_ref.rank_forced),
    .ref_overdue     ({u_pwr.u_ref.since_q[3] >= u_pwr.u_ref.t_force,
                       u_pwr.u_ref.since_q[2] >= u_pwr.u_ref.t_force,
                       u_pwr.u_ref.since_q[1] >= u_pwr.u_ref.t_force,
                       u_pwr.u_ref.since_q[0] >= u_pwr.u_ref.t_force}),
    .scrub_drop_busy (u_que.u_wins.que_wi_scrub_busy),
    .scrub_drop_full (u_que.u_wins.que_wi_scrub_full_s3),
    .wq_scrub_new    (u_que.que_wq_scrub_new),
    .rst_n           (core_rst_n),
    .*
);
