// Phase assignment, gating and DFI encoding of the picked commands
module pv_sch_out (
    pick_col_valid,
    pick_col_index,
    pick_col_phase,
    pick_col_bank,
    pick_col_mask,
    pick_col_write,
    pick_act_valid,
    pick_act_index,
    pick_act_phase,
    pick_act_bank,
    pick_act_cost,
    pick_act_capped,
    pick_pre_valid,
    pick_pre_index,
    pick_pre_bank,
    pick_pre_closed,
    cand_valid_q,
    bank_q,
    cand_row_q,
    cand_col_q,
    cand_wide_q,
    rq_pred_q,
    rq_slot_q,
    st_open_mask_q,
    st_lat_valid_q,
    st_lat_mask_q,
    st_lat_own_q,
    bnk_col_now,
    bnk_act_now,
    bnk_pre_now,
    bst_col_now,
    act_rrd_now,
    act_fit_now,
    cfg_fullrow,
    issue_open,
    rank_open,
    rdp_skip_rd,
    phy_rd_pause,
    pwr_cmd_valid,
    pwr_cmd_rank,
    pwr_cmd_addr,
    sch_cmd_valid,
    sch_cmd_rank,
    sch_cmd_addr,
    sch_col_valid,
    sch_col_phase,
    sch_col_kind,
    sch_col_entry,
    sch_col_dest,
    sch_col_mask,
    sch_col_line,
    sch_act_valid,
    sch_act_mask,
    sch_pre_row,
    out_col_valid,
    out_col_index,
    out_col_bank,
    out_col_phase,
    out_col_write,
    out_col_mask,
    out_act_valid,
    out_act_bank,
    out_act_phase,
    out_act_row,
    out_pre_valid,
    out_pre_bank,
    out_pre_phase,
    out_pre_mask,
    out_pre_row
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_timer.vh"
  `include "pv_sch_cand.vh"

  parameter RQ_DEPTH = PV_RQ_DEPTH;
  parameter WQ_DEPTH = PV_WQ_DEPTH;
  localparam RQ_W = $clog2(RQ_DEPTH);
  localparam WQ_W = $clog2(WQ_DEPTH);

  localparam CANDS = RQ_DEPTH + WQ_DEPTH;
  localparam CAND_W = RQ_W + 1;
  localparam [CAND_W-1:0] WQ_FIRST_INDEX = {1'b1, {RQ_W{1'b0}}};

  // PICK REGISTER
  input wire pick_col_valid;
  input wire [CAND_W-1:0] pick_col_index;
  input wire [PV_PHASE_W-1:0] pick_col_phase;
  input wire [PV_BANK_W-1:0] pick_col_bank;
  input wire [PV_MASK_W-1:0] pick_col_mask;
  input wire pick_col_write;
  input wire pick_act_valid;
  input wire [CAND_W-1:0] pick_act_index;
  input wire [PV_PHASE_W-1:0] pick_act_phase;
  input wire [PV_BANK_W-1:0] pick_act_bank;
  input wire [PV_COST_W-1:0] pick_act_cost;  // sectors of the winner's latch, minus one
  input wire pick_act_capped;
  input wire pick_pre_valid;
  input wire [CAND_W-1:0] pick_pre_index;
  input wire [PV_BANK_W-1:0] pick_pre_bank;
  input wire pick_pre_closed;

  // CANDIDATE PAYLOAD, AS THE PREVIOUS CYCLE SHOWED IT
  input wire [CANDS-1:0] cand_valid_q;
  input wire [CANDS*PV_BANK_W-1:0] bank_q;
  input wire [CANDS*PV_ROW_W-1:0] cand_row_q;
  input wire [CANDS*PV_COL_W-1:0] cand_col_q;
  input wire [CANDS*PV_MASK_W-1:0] cand_wide_q;  // every word the request will move
  input wire [RQ_DEPTH*PV_MASK_W-1:0] rq_pred_q;  // predicted words of each read
  input wire [RQ_DEPTH*PV_SLOT_W-1:0] rq_slot_q;

  // BANK STATUS OF EACH REQUEST, AFTER THE PREVIOUS BUNDLE
  input wire [CANDS*PV_MASK_W-1:0] st_open_mask_q;
  input wire [CANDS-1:0] st_lat_valid_q;
  input wire [CANDS*PV_MASK_W-1:0] st_lat_mask_q;
  input wire [CANDS-1:0] st_lat_own_q;  // latched for the request's row

  // CONFIGURATION
  input wire cfg_fullrow;

  // RULES OF THIS CYCLE
  input wire [PV_BANKS*PV_CODE_W-1:0] bnk_col_now;
  input wire [PV_BANKS*PV_CODE_W-1:0] bnk_act_now;
  input wire [PV_BANKS*PV_CODE_W-1:0] bnk_pre_now;
  input wire [PV_COL_CLASSES*PV_CODE_W-1:0] bst_col_now;
  input wire [PV_RRD_GROUPS*PV_CODE_W-1:0] act_rrd_now;
  input wire [PV_RANKS*PV_MASK_W*PV_CODE_W-1:0] act_fit_now;

  // GATES
  input wire issue_open;
  input wire [PV_RANKS-1:0] rank_open;
  input wire rdp_skip_rd;
  input wire phy_rd_pause;

  // PV_PWR COMMAND
  input wire pwr_cmd_valid;
  input wire [PV_RANK_W-1:0] pwr_cmd_rank;
  input wire [PV_DFI_ADDR_W-1:0] pwr_cmd_addr;

  // BUNDLE
  output reg [PV_PHASES-1:0] sch_cmd_valid;
  output reg [PV_PHASES*PV_RANK_W-1:0] sch_cmd_rank;
  output reg [PV_PHASES*PV_DFI_ADDR_W-1:0] sch_cmd_addr;
  output wire sch_col_valid;
  output wire [PV_PHASE_W-1:0] sch_col_phase;
  output wire [PV_KIND_W-1:0] sch_col_kind;
  output wire [RQ_W-1:0] sch_col_entry;
  output wire [PV_DEST_W-1:0] sch_col_dest;
  output wire [PV_MASK_W-1:0] sch_col_mask;
  output wire [PV_LINE_W-1:0] sch_col_line;
  output wire sch_act_valid;
  output wire [PV_MASK_W-1:0] sch_act_mask;
  output wire [PV_ROW_W-1:0] sch_pre_row;

  // ISSUED COMMANDS FOR THE READINESS STAGE
  output wire out_col_valid;
  output wire [CAND_W-1:0] out_col_index;
  output wire [PV_BANK_W-1:0] out_col_bank;
  output wire [PV_PHASE_W-1:0] out_col_phase;
  output wire out_col_write;
  output wire [PV_MASK_W-1:0] out_col_mask;
  output wire out_act_valid;
  output wire [PV_BANK_W-1:0] out_act_bank;
  output wire [PV_PHASE_W-1:0] out_act_phase;
  output wire [PV_ROW_W-1:0] out_act_row;
  output wire out_pre_valid;
  output wire [PV_BANK_W-1:0] out_pre_bank;
  output wire [PV_PHASE_W-1:0] out_pre_phase;
  output wire [PV_MASK_W-1:0] out_pre_mask;
  output wire [PV_ROW_W-1:0] out_pre_row;

  // PHASE SELECTS
  function automatic [PV_PHASES-1:0] first_hot;
    input [PV_PHASES-1:0] free;
    integer bit_idx;
    begin
      for (bit_idx = 0; bit_idx < PV_PHASES; bit_idx = bit_idx + 1) begin
        first_hot[bit_idx] = free[bit_idx] && ((free & ((1 << bit_idx) - 1)) == {PV_PHASES{1'b0}});
      end
    end
  endfunction

  // Phases at or after the code's phase, none when the code is not legal
  function automatic [PV_PHASES-1:0] code_from;
    input [PV_CODE_W-1:0] code;
    integer bit_idx;
    begin
      for (bit_idx = 0; bit_idx < PV_PHASES; bit_idx = bit_idx + 1) begin
        code_from[bit_idx] = code[PV_CODE_OK] && (bit_idx[PV_PHASE_W-1:0] >= code[PV_PHASE_W-1:0]);
      end
    end
  endfunction

  function automatic [PV_PHASE_W-1:0] hot_phase;
    input [PV_PHASES-1:0] hot;
    integer bit_idx;
    begin
      hot_phase = {PV_PHASE_W{1'b0}};
      for (bit_idx = 0; bit_idx < PV_PHASES; bit_idx = bit_idx + 1) begin
        hot_phase = hot_phase | ({PV_PHASE_W{hot[bit_idx]}} & bit_idx[PV_PHASE_W-1:0]);
      end
    end
  endfunction

  // The codes of the other units arrive late, so each is selected by a one-hot decode of flops,
  // with one AND and one wide OR per bit, and turned into phases before it is joined.
  function automatic [PV_CODE_W-1:0] code_select;
    input [PV_BANKS*PV_CODE_W-1:0] codes;
    input [PV_BANKS-1:0] hot;
    reg [PV_BANKS-1:0] terms;
    integer bit_idx;
    integer entry;
    begin
      for (bit_idx = 0; bit_idx < PV_CODE_W; bit_idx = bit_idx + 1) begin
        for (entry = 0; entry < PV_BANKS; entry = entry + 1) begin
          terms[entry] = hot[entry] && codes[entry*PV_CODE_W+bit_idx];
        end
        code_select[bit_idx] = |terms;
      end
    end
  endfunction

  localparam [PV_BANKS-1:0] FIRST_HOT = {{(PV_BANKS - 1) {1'b0}}, 1'b1};
  localparam CLASS_PAD = (PV_BANKS - PV_COL_CLASSES) * PV_CODE_W;
  localparam GROUP_PAD = (PV_BANKS - PV_RRD_GROUPS) * PV_CODE_W;
  localparam FIT_PAD = (PV_BANKS - PV_RANKS * PV_MASK_W) * PV_CODE_W;

  // COLUMN COMMAND
  wire col_from_wq = (pick_col_index >= WQ_FIRST_INDEX);
  // The read queue has a power-of-two depth, so the low bits name the write-queue entry.
  wire [WQ_W-1:0] col_wq_index = pick_col_index[WQ_W-1:0];
  wire col_read = !pick_col_write;
  // The pick saw the rank and bus rules without the previous bundle, so every command is
  // checked against this cycle's timers and dropped if it does not fit.
  wire [PV_BANKS-1:0] col_bank_hot = FIRST_HOT << pick_col_bank;
  wire [PV_BANKS-1:0] col_class_hot =
      FIRST_HOT << {pick_col_write, pick_col_bank[PV_BANK_W-1-:PV_RANK_W+PV_BG_W]};
  wire [PV_CODE_W-1:0] col_bank_code = code_select(bnk_col_now, col_bank_hot);
  wire [PV_CODE_W-1:0] col_class_code = code_select(
      {{CLASS_PAD{1'b0}}, bst_col_now}, col_class_hot
  );
  wire [PV_PHASES-1:0] col_from = code_from({1'b1, pick_col_phase}) & code_from(col_bank_code) &
      code_from(col_class_code);
  wire [PV_PHASES-1:0] col_first = col_from & ~{col_from[PV_PHASES-2:0], 1'b0};
  wire [PV_PHASE_W-1:0] col_phase = hot_phase(col_first);
  wire col_open = pick_col_valid && issue_open &&
      rank_open[pick_col_bank[PV_BANK_W-1-:PV_RANK_W]] && !(col_read && phy_rd_pause) &&
      !(col_read && !col_from_wq && rdp_skip_rd);
  wire col_go = col_open && col_from[PV_PHASES-1];
  wire [PV_PHASES-1:0] col_hot = {PV_PHASES{col_open}} & col_first;
  wire [PV_KIND_W-1:0] col_kind = pick_col_write ? PV_KIND_WR :
      (col_from_wq ? PV_KIND_RMW : PV_KIND_RD);
  wire [PV_ROW_W-1:0] col_row = cand_row_q[pick_col_index*PV_ROW_W+:PV_ROW_W];
  wire [PV_COL_W-1:0] col_column = cand_col_q[pick_col_index*PV_COL_W+:PV_COL_W];
  wire [PV_SLOT_W-1:0] col_slot = rq_slot_q[pick_col_index[RQ_W-1:0]*PV_SLOT_W+:PV_SLOT_W];

  // Words moved: the demand words and the predicted words that are open
  wire [PV_MASK_W-1:0] col_pred = (col_from_wq || pick_col_write) ? {PV_MASK_W{1'b0}} :
      rq_pred_q[pick_col_index[RQ_W-1:0]*PV_MASK_W+:PV_MASK_W];
  wire [PV_MASK_W-1:0] col_open_mask = st_open_mask_q[pick_col_index*PV_MASK_W+:PV_MASK_W];
  wire [PV_MASK_W-1:0] col_mask = pick_col_mask | (col_pred & col_open_mask);

  // LATCHES OF THE WINNERS
  // Each winner reads the latch from its own entry's bank status, which already holds the
  // previous bundle, so pv_bnk's state is not selected by bank here. Only a PRE of this bundle
  // can change the ACT's latch, which is the pair.
  wire act_lat_valid = st_lat_valid_q[pick_act_index];
  wire [PV_MASK_W-1:0] act_lat_mask = st_lat_mask_q[pick_act_index*PV_MASK_W+:PV_MASK_W];
  wire [PV_MASK_W-1:0] act_mask = act_lat_valid ? act_lat_mask : {PV_MASK_W{1'b1}};
  wire pre_lat_own = st_lat_valid_q[pick_pre_index] && st_lat_own_q[pick_pre_index];
  wire [PV_MASK_W-1:0] pre_lat_mask = st_lat_mask_q[pick_pre_index*PV_MASK_W+:PV_MASK_W];

  // ACT CODE
  // The sector count comes with the pick, so the window code is selected by flops alone.
  wire [PV_ROW_W-1:0] act_row = cand_row_q[pick_act_index*PV_ROW_W+:PV_ROW_W];
  wire [PV_RANK_W-1:0] act_rank = pick_act_bank[PV_BANK_W-1-:PV_RANK_W];
  wire [PV_BANKS-1:0] act_bank_hot = FIRST_HOT << pick_act_bank;
  wire [PV_BANKS-1:0] act_group_hot = FIRST_HOT << pick_act_bank[PV_BANK_W-1-:PV_RANK_W+PV_BG_W];
  wire [PV_BANKS-1:0] act_fit_hot = FIRST_HOT << {act_rank, pick_act_cost};
  wire [PV_BANKS-1:0] pair_fit_hot = FIRST_HOT << {act_rank, {PV_COST_W{1'b1}}};
  wire [PV_PHASES-1:0] act_bank_from = code_from({1'b1, pick_act_phase}) &
      code_from(code_select(bnk_act_now, act_bank_hot)) &
      code_from(code_select({{GROUP_PAD{1'b0}}, act_rrd_now}, act_group_hot));
  wire [PV_PHASES-1:0] act_from = act_bank_from &
      code_from(code_select({{FIT_PAD{1'b0}}, act_fit_now}, act_fit_hot));

  // PRE ROW
  // The row of the PRE feeds a compare in every candidate, so it is selected by a decoded
  // index with one AND-OR per bit rather than by a tree on the index bits.
  reg [CANDS-1:0] pre_index_hot;
  reg [PV_ROW_W*CANDS-1:0] pre_row_bits;  // bit r*CANDS+c: row bit r of candidate c
  reg [PV_ROW_W-1:0] pre_row;
  integer index;
  integer row_bit;

  always @(*) begin
    for (index = 0; index < CANDS; index = index + 1) begin
      pre_index_hot[index] = (pick_pre_index == index[CAND_W-1:0]);
      for (row_bit = 0; row_bit < PV_ROW_W; row_bit = row_bit + 1) begin
        pre_row_bits[row_bit*CANDS+index] = pre_index_hot[index] &&
            cand_row_q[index*PV_ROW_W+row_bit];
      end
    end
    for (row_bit = 0; row_bit < PV_ROW_W; row_bit = row_bit + 1) begin
      pre_row[row_bit] = |pre_row_bits[row_bit*CANDS+:CANDS];
    end
  end

  // PRE AND ACT PAIR
  // A widening PRE picked with an ACT to the same closed bank and row goes first and the ACT
  // opens the widened mask. The widened cost is not known early enough, so the pair needs room
  // for eight sectors in the window.
  wire act_pre_bank = (pick_pre_bank == pick_act_bank);
  wire pair_try = pick_act_valid && pick_pre_valid && pick_pre_closed && act_pre_bank &&
      (pre_row == act_row);
  wire [PV_PHASES-1:0] pair_from = act_bank_from &
      code_from(code_select({{FIT_PAD{1'b0}}, act_fit_now}, pair_fit_hot));

  // A PRE to a closed bank has no timing of its own
  wire [PV_BANKS-1:0] pre_bank_hot = FIRST_HOT << pick_pre_bank;
  wire [PV_PHASES-1:0] pre_from = pick_pre_closed ? {PV_PHASES{1'b1}} :
      code_from(code_select(bnk_pre_now, pre_bank_hot));

  // PLACEMENT
  // Every command is placed as a one-hot phase vector. The column command's code arrives last,
  // so the ACT and PRE are placed for each phase the column command can take, and for none,
  // and its one-hot outcome selects the placement in the last gates.
  localparam OUTCOMES = PV_PHASES + 1;  // column command at phase 0 to 3, or none
  wire col_act_bank = (pick_act_bank == pick_col_bank);
  wire col_pre_bank = (pick_pre_bank == pick_col_bank);
  wire act_open = pick_act_valid && issue_open && rank_open[act_rank];
  wire pre_open = pick_pre_valid && issue_open && rank_open[pick_pre_bank[PV_BANK_W-1-:PV_RANK_W]];
  // A pair that does not fit sends the PRE alone, and the ACT waits for the widened latch. An
  // age-capped ACT goes alone instead and its PRE is dropped, but only when the window or its
  // timers leave the pair no phase at all. The charged mask then depends on neither the column
  // command nor the placement, which arrive last.
  wire pair_room = |pair_from[PV_PHASES-1:1];
  wire act_waits = pair_try && (!pick_act_capped || pair_room);
  wire [OUTCOMES-1:0] col_outcome = {!col_go, col_hot};
  wire [OUTCOMES*PV_PHASES-1:0] act_sel_by;  // by column outcome
  wire [OUTCOMES*PV_PHASES-1:0] pre_sel_by;
  wire [OUTCOMES-1:0] pair_go_by;
  wire [OUTCOMES-1:0] act_go_by;
  wire [OUTCOMES-1:0] pre_go_by;

  genvar go;
  generate
    for (go = 0; go < OUTCOMES; go = go + 1) begin : g_outcome
      localparam [PV_PHASES-1:0] TAKEN = (go < PV_PHASES) ? (1 << go) : 0;
      localparam SHARED = (go < PV_PHASES);  // a column command goes
      wire act_free = act_open && !(SHARED && col_act_bank);
      wire pre_free = pre_open && !(SHARED && col_pre_bank);

      // ACT alone
      wire [PV_PHASES-1:0] single_act_hot = first_hot(act_from & ~TAKEN);
      wire single_act_go = act_free && (|single_act_hot) && !act_waits;

      // PRE alone and beside the ACT
      wire [PV_PHASES-1:0] pre_alone_hot = first_hot(pre_from & ~TAKEN);
      wire [PV_PHASES-1:0] pre_beside_hot = first_hot(pre_from & ~TAKEN & ~single_act_hot);
      wire pre_alone_go = pre_free && (|pre_alone_hot);
      wire pre_beside_go = pre_free && (|pre_beside_hot) && !act_pre_bank;
      wire single_pre_go = single_act_go ? pre_beside_go : pre_alone_go;

      // Pair, the PRE at the first free phase and the ACT after it
      reg [PV_PHASES-1:0] after_pre;
      integer phase;

      always @(*) begin
        for (phase = 0; phase < PV_PHASES; phase = phase + 1) begin
          after_pre[phase] = |(pre_alone_hot & ((1 << phase) - 1));
        end
      end

      wire [PV_PHASES-1:0] pair_act_hot = first_hot(pair_from & after_pre & ~TAKEN);
      wire pair_go = pair_try && pre_alone_go && act_free && (|pair_act_hot);

      assign pair_go_by[go] = pair_go;
      assign act_go_by[go] = pair_go || single_act_go;
      assign pre_go_by[go] = pair_go || single_pre_go;
      assign act_sel_by[go*PV_PHASES+:PV_PHASES] = pair_go ? pair_act_hot :
          ({PV_PHASES{single_act_go}} & single_act_hot);
      assign pre_sel_by[go*PV_PHASES+:PV_PHASES] = pair_go ? pre_alone_hot :
          ({PV_PHASES{single_pre_go}} & (single_act_go ? pre_beside_hot : pre_alone_hot));
    end
  endgenerate

  // Placed commands
  reg [PV_PHASES-1:0] act_sel;
  reg [PV_PHASES-1:0] pre_sel;
  reg pair_go;
  integer outcome;

  always @(*) begin
    act_sel = {PV_PHASES{1'b0}};
    pre_sel = {PV_PHASES{1'b0}};
    pair_go = 1'b0;
    for (outcome = 0; outcome < OUTCOMES; outcome = outcome + 1) begin
      act_sel = act_sel |
          ({PV_PHASES{col_outcome[outcome]}} & act_sel_by[outcome*PV_PHASES+:PV_PHASES]);
      pre_sel = pre_sel |
          ({PV_PHASES{col_outcome[outcome]}} & pre_sel_by[outcome*PV_PHASES+:PV_PHASES]);
      pair_go = pair_go || (col_outcome[outcome] && pair_go_by[outcome]);
    end
  end

  wire act_go = |(col_outcome & act_go_by);
  wire pre_go = |(col_outcome & pre_go_by);
  wire [PV_PHASE_W-1:0] act_phase = hot_phase(act_sel);
  wire [PV_PHASE_W-1:0] pre_phase = hot_phase(pre_sel);

  // PRE MASK
  // The mask covers every request to the bank and row that the previous cycle's view held,
  // predicted words included, so the ACT opens all of them. A PRE to a closed bank keeps the
  // latched words only when they were latched for its own row.
  reg [CANDS-1:0] pre_same_row;
  reg [PV_MASK_W*CANDS-1:0] pre_words;  // bit w*CANDS+c: word w of request c
  reg [PV_MASK_W*RQ_DEPTH-1:0] pre_pred_words;
  reg [PV_MASK_W-1:0] pre_union;
  reg [PV_MASK_W-1:0] pre_mask;
  integer cand;
  integer word;
  integer ph;

  always @(*) begin
    for (cand = 0; cand < CANDS; cand = cand + 1) begin
      pre_same_row[cand] = cand_valid_q[cand] &&
          (bank_q[cand*PV_BANK_W+:PV_BANK_W] == pick_pre_bank) &&
          (cand_row_q[cand*PV_ROW_W+:PV_ROW_W] == pre_row);
      for (word = 0; word < PV_MASK_W; word = word + 1) begin
        pre_words[word*CANDS+cand] = pre_same_row[cand] && cand_wide_q[cand*PV_MASK_W+word];
      end
    end
    for (cand = 0; cand < RQ_DEPTH; cand = cand + 1) begin
      for (word = 0; word < PV_MASK_W; word = word + 1) begin
        pre_pred_words[word*RQ_DEPTH+cand] = pre_same_row[cand] && rq_pred_q[cand*PV_MASK_W+word];
      end
    end
    for (word = 0; word < PV_MASK_W; word = word + 1) begin
      pre_union[word] = (|pre_words[word*CANDS+:CANDS]) ||
          (|pre_pred_words[word*RQ_DEPTH+:RQ_DEPTH]) ||
          (pick_pre_closed && pre_lat_own && pre_lat_mask[word]);
    end
    pre_mask = cfg_fullrow ? {PV_MASK_W{1'b1}} : pre_union;
  end

  // DFI ADDRESS WORDS
  reg [PV_DFI_ADDR_W-1:0] col_addr;
  reg [PV_DFI_ADDR_W-1:0] act_addr;
  reg [PV_DFI_ADDR_W-1:0] pre_addr;

  always @(*) begin
    col_addr = {PV_DFI_ADDR_W{1'b0}};
    col_addr[PV_DA_OP_LSB+:PV_OP_W] = pick_col_write ? PV_OP_WR : PV_OP_RD;
    col_addr[PV_DA_BG_LSB+:PV_BG_W] = pick_col_bank[PV_BA_W+:PV_BG_W];
    col_addr[PV_DA_BA_LSB+:PV_BA_W] = pick_col_bank[0+:PV_BA_W];
    col_addr[PV_DA_COL_LSB+:PV_COL_W] = col_column;
    col_addr[PV_DA_CMASK_LSB+:PV_MASK_W] = col_mask;

    act_addr = {PV_DFI_ADDR_W{1'b0}};
    act_addr[PV_DA_OP_LSB+:PV_OP_W] = PV_OP_ACT;
    act_addr[PV_DA_BG_LSB+:PV_BG_W] = pick_act_bank[PV_BA_W+:PV_BG_W];
    act_addr[PV_DA_BA_LSB+:PV_BA_W] = pick_act_bank[0+:PV_BA_W];
    act_addr[PV_DA_ROW_LSB+:PV_ROW_W] = act_row;

    pre_addr = {PV_DFI_ADDR_W{1'b0}};
    pre_addr[PV_DA_OP_LSB+:PV_OP_W] = PV_OP_PRE;
    pre_addr[PV_DA_BG_LSB+:PV_BG_W] = pick_pre_bank[PV_BA_W+:PV_BG_W];
    pre_addr[PV_DA_BA_LSB+:PV_BA_W] = pick_pre_bank[0+:PV_BA_W];
    pre_addr[PV_DA_PMASK_LSB+:PV_MASK_W] = pre_mask;
  end

  // BUNDLE
  // A cycle with a pv_pwr command carries that command alone, on phase 0. issue_open is low in
  // such a cycle, so no other command is placed and the selects are one-hot.
  always @(*) begin
    sch_cmd_valid = col_hot | act_sel | pre_sel;
    sch_cmd_valid[0] = sch_cmd_valid[0] || pwr_cmd_valid;
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      sch_cmd_rank[ph*PV_RANK_W+:PV_RANK_W] =
          ({PV_RANK_W{col_hot[ph]}} & pick_col_bank[PV_BANK_W-1-:PV_RANK_W]) |
          ({PV_RANK_W{act_sel[ph]}} & act_rank) |
          ({PV_RANK_W{pre_sel[ph]}} & pick_pre_bank[PV_BANK_W-1-:PV_RANK_W]);
      sch_cmd_addr[ph*PV_DFI_ADDR_W+:PV_DFI_ADDR_W] = ({PV_DFI_ADDR_W{col_hot[ph]}} & col_addr) |
          ({PV_DFI_ADDR_W{act_sel[ph]}} & act_addr) | ({PV_DFI_ADDR_W{pre_sel[ph]}} & pre_addr);
    end
    sch_cmd_rank[0+:PV_RANK_W] = sch_cmd_rank[0+:PV_RANK_W] |
        ({PV_RANK_W{pwr_cmd_valid}} & pwr_cmd_rank);
    sch_cmd_addr[0+:PV_DFI_ADDR_W] = sch_cmd_addr[0+:PV_DFI_ADDR_W] |
        ({PV_DFI_ADDR_W{pwr_cmd_valid}} & pwr_cmd_addr);
  end

  // COLUMN SIDE BAND
  // issue_open is low in a cycle with a pv_pwr command, so col_go already excludes it.
  assign sch_col_valid = col_go;
  assign sch_col_phase = col_phase;
  assign sch_col_kind = col_kind;
  assign sch_col_entry = col_from_wq ? {{(RQ_W - WQ_W) {1'b0}}, col_wq_index} :
      pick_col_index[RQ_W-1:0];
  assign sch_col_dest = col_from_wq ? {{(PV_DEST_W - WQ_W) {1'b0}}, col_wq_index} : col_slot;
  assign sch_col_mask = col_mask;
  assign sch_col_line = {
    pick_col_bank[PV_BANK_W-1-:PV_RANK_W],
    col_row,
    pick_col_bank[0+:PV_BA_W],
    col_column,
    pick_col_bank[PV_BA_W+:PV_BG_W]
  };
  assign sch_act_valid = act_go;
  assign sch_act_mask = act_waits ? pre_mask : act_mask;
  assign sch_pre_row = pre_row;

  assign out_col_valid = col_go;
  assign out_col_index = pick_col_index;
  assign out_col_bank = pick_col_bank;
  assign out_col_phase = col_phase;
  assign out_col_write = pick_col_write;
  assign out_col_mask = col_mask;
  assign out_act_valid = act_go;
  assign out_act_bank = pick_act_bank;
  assign out_act_phase = act_phase;
  assign out_act_row = act_row;
  assign out_pre_valid = pre_go;
  assign out_pre_bank = pick_pre_bank;
  assign out_pre_phase = pre_phase;
  assign out_pre_mask = pre_mask;
  assign out_pre_row = pre_row;

endmodule
