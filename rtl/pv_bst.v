// Data bus occupancy and column command spacing at device clock resolution
module pv_bst (
    clk,
    rst_n,
    reg_cfg,
    sch_cmd_valid,
    sch_cmd_rank,
    sch_cmd_addr,
    bst_col_ahead,
    bst_col_now,
    bst_rank_quiet
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"
  `include "pv_timer.vh"
  `include "pv_sch_cand.vh"

  // Column classes are {kind, rank, bg}, kind 0 for RD and 1 for WR.
  localparam CLOCKS = 5;  // a burst holds the bus for 0 to 4 device clocks
  localparam OFFSETS = PV_PHASES + CLOCKS - 1;  // phase plus burst clocks
  localparam OFFSET_W = 3;
  localparam KEYS = 2 * PV_PHASES * CLOCKS;  // {write, phase, clocks}
  localparam BASE_W = PV_TIMER_W + 1;  // signed load base
  localparam KIND_BASES = 2 * 2 * CLOCKS;  // {write, same bg, clocks}

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  // Each unit reads only its own fields of the configuration bus.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_CFG_W-1:0] reg_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // ISSUED BUNDLE
  input wire [PV_PHASES-1:0] sch_cmd_valid;
  input wire [PV_PHASES*PV_RANK_W-1:0] sch_cmd_rank;
  // Only the opcode, bank group and column mask are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PV_PHASES*PV_DFI_ADDR_W-1:0] sch_cmd_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // EARLIEST COLUMN PHASE PER CLASS
  output wire [PV_COL_CLASSES*PV_CODE_W-1:0] bst_col_ahead;  // two cycles on, without new bundles
  output wire [PV_COL_CLASSES*PV_CODE_W-1:0] bst_col_now;  // this cycle

  // RANK SUMMARY FOR PV_PWR
  output reg [PV_RANKS-1:0] bst_rank_quiet;

  // TIMING FIELDS
  wire [PV_TIMER_W-1:0] cfg_tccd_s = {2'b00, reg_cfg[PV_CFG_TCCD_S+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_tccd_l = {2'b00, reg_cfg[PV_CFG_TCCD_L+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_twtr_s = {2'b00, reg_cfg[PV_CFG_TWTR_S+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_twtr_l = {2'b00, reg_cfg[PV_CFG_TWTR_L+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trtw = {2'b00, reg_cfg[PV_CFG_TRTW+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_trtrs = {2'b00, reg_cfg[PV_CFG_TRTRS+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_cl = {2'b00, reg_cfg[PV_CFG_CL+:PV_T_W]};
  wire [PV_TIMER_W-1:0] cfg_cwl = {2'b00, reg_cfg[PV_CFG_CWL+:PV_T_W]};

  localparam [BASE_W-1:0] STEP = PV_PHASES;

  function automatic [BASE_W-1:0] signed_max;
    input [BASE_W-1:0] left;
    input [BASE_W-1:0] right;
    begin
      signed_max = ($signed(left) > $signed(right)) ? left : right;
    end
  endfunction

  // Timer a cycle after a load of base + offset, saturated at zero
  function automatic [PV_TIMER_W-1:0] load_at;
    input [BASE_W-1:0] base;
    input [OFFSET_W-1:0] offset;
    reg [BASE_W-1:0] sum;
    begin
      sum = base + {{(BASE_W - OFFSET_W) {1'b0}}, offset};
      load_at = sum[BASE_W-1] ? {PV_TIMER_W{1'b0}} : sum[PV_TIMER_W-1:0];
    end
  endfunction

  // LOAD BASES
  // Each load is a base plus the command's phase, or its phase plus burst clocks, less the
  // step of the cycle, so the bases are signed. tCCD and the bus rule of the same rank are
  // joined per burst length, because one adds the phase and the other the burst end.
  reg [BASE_W-1:0] ccd_base[2];
  reg [BASE_W-1:0] wtr_base[2];
  reg [BASE_W-1:0] bus_base[8];  // {earlier write, next write, same rank}
  reg [BASE_W-1:0] kind_base[KIND_BASES];  // {write, same bg, clocks}
  reg [BASE_W-1:0] bus_clocks;
  reg [PV_TIMER_W-1:0] rank_gap;
  reg [PV_TIMER_W-1:0] bus_gap;
  reg [2:0] bus_bits;
  integer same_bg;
  integer bus_case;
  integer write;
  integer clocks;

  always @(*) begin
    for (same_bg = 0; same_bg < 2; same_bg = same_bg + 1) begin
      ccd_base[same_bg] = {1'b0, (same_bg != 0) ? cfg_tccd_l : cfg_tccd_s} - STEP;
      wtr_base[same_bg] = {1'b0, cfg_cwl + ((same_bg != 0) ? cfg_twtr_l : cfg_twtr_s)} - STEP;
    end

    for (bus_case = 0; bus_case < 8; bus_case = bus_case + 1) begin
      bus_bits = bus_case[2:0];
      rank_gap = bus_bits[0] ? {PV_TIMER_W{1'b0}} : cfg_trtrs;
      bus_gap  = rank_gap;
      if (!bus_bits[2] && bus_bits[1] && (cfg_trtw > rank_gap)) begin
        bus_gap = cfg_trtw;
      end
      bus_base[bus_case] = {1'b0, (bus_bits[2] ? cfg_cwl : cfg_cl) + bus_gap} -
          {1'b0, (bus_bits[1] ? cfg_cwl : cfg_cl)} - STEP;
    end

    for (write = 0; write < 2; write = write + 1) begin
      for (same_bg = 0; same_bg < 2; same_bg = same_bg + 1) begin
        for (clocks = 0; clocks < CLOCKS; clocks = clocks + 1) begin
          bus_clocks = clocks[BASE_W-1:0];
          kind_base[(write*2+same_bg)*CLOCKS+clocks] =
              signed_max(ccd_base[same_bg], bus_base[{write[0], write[0], 1'b1}] + bus_clocks);
        end
      end
    end
  end

  // BASE REGISTERS
  // The copies take the configuration every cycle, during reset too, so they keep no state
  // and need no reset. They lag the timing registers by one cycle, which issue never sees
  // because it waits for the scheduler's tables after every update.
  reg [BASE_W-1:0] kind_base_q[KIND_BASES];  // same rank and kind
  reg [BASE_W-1:0] wtr_base_q[2];  // write then read on one rank, by same bg
  reg [BASE_W-1:0] rtw_base_q;  // read then write on one rank
  reg [BASE_W-1:0] rank_base_q[4];  // other rank, {earlier write, next write}
  reg [BASE_W-1:0] end_base_q[2];  // burst end, by kind
  integer base_key;
  integer pair;

  always @(posedge clk) begin
    for (base_key = 0; base_key < KIND_BASES; base_key = base_key + 1) begin
      kind_base_q[base_key] <= kind_base[base_key];
    end
    for (same_bg = 0; same_bg < 2; same_bg = same_bg + 1) begin
      wtr_base_q[same_bg] <= signed_max(wtr_base[same_bg], bus_base[3'b101]);
    end
    rtw_base_q <= bus_base[3'b011];
    for (pair = 0; pair < 4; pair = pair + 1) begin
      rank_base_q[pair] <= bus_base[{pair[1:0], 1'b0}];
    end
    end_base_q[0] <= {1'b0, cfg_cl} - STEP;
    end_base_q[1] <= {1'b0, cfg_cwl} - STEP;
  end

  // LOAD TABLES
  // Every load an issued command can leave, formed from the base registers ahead of it
  reg [PV_TIMER_W-1:0] kind_load[KIND_BASES*PV_PHASES];  // {write, same bg, clocks, phase}
  reg [PV_TIMER_W-1:0] wtr_load[2*OFFSETS];  // {same bg, offset}
  reg [PV_TIMER_W-1:0] rtw_load[OFFSETS];
  reg [PV_TIMER_W-1:0] rank_load[4*OFFSETS];  // {earlier write, next write, offset}
  reg [PV_TIMER_W-1:0] end_load[2*OFFSETS];  // {write, offset}
  integer offset;
  integer phase_key;

  always @(*) begin
    for (base_key = 0; base_key < KIND_BASES; base_key = base_key + 1) begin
      for (phase_key = 0; phase_key < PV_PHASES; phase_key = phase_key + 1) begin
        kind_load[base_key*PV_PHASES+phase_key] =
            load_at(kind_base_q[base_key], phase_key[OFFSET_W-1:0]);
      end
    end
    for (offset = 0; offset < OFFSETS; offset = offset + 1) begin
      rtw_load[offset] = load_at(rtw_base_q, offset[OFFSET_W-1:0]);
      for (pair = 0; pair < 2; pair = pair + 1) begin
        wtr_load[pair*OFFSETS+offset] = load_at(wtr_base_q[pair], offset[OFFSET_W-1:0]);
        end_load[pair*OFFSETS+offset] = load_at(end_base_q[pair], offset[OFFSET_W-1:0]);
      end
      for (pair = 0; pair < 4; pair = pair + 1) begin
        rank_load[pair*OFFSETS+offset] = load_at(rank_base_q[pair], offset[OFFSET_W-1:0]);
      end
    end
  end

  // BURST LENGTH
  // Device clocks of a burst, (beats + 1) / 2, one-hot from one-hot counts of the column
  // mask, so the decode takes a few AND-OR levels instead of an adder tree.
  function automatic [2:0] pair_hot;
    input [1:0] bits;
    begin
      pair_hot = {bits[1] & bits[0], bits[1] ^ bits[0], !bits[1] & !bits[0]};
    end
  endfunction

  function automatic [4:0] quad_hot;
    input [2:0] low;
    input [2:0] high;
    begin
      quad_hot[0] = low[0] & high[0];
      quad_hot[1] = (low[0] & high[1]) | (low[1] & high[0]);
      quad_hot[2] = (low[0] & high[2]) | (low[1] & high[1]) | (low[2] & high[0]);
      quad_hot[3] = (low[1] & high[2]) | (low[2] & high[1]);
      quad_hot[4] = low[2] & high[2];
    end
  endfunction

  function automatic [CLOCKS-1:0] clocks_hot;
    input [PV_MASK_W-1:0] mask;
    reg [4:0] quad_lo;
    reg [4:0] quad_hi;
    reg [24:0] products;  // {low count, high count}
    reg [24:0] wanted;
    integer low;
    integer high;
    integer count;
    begin
      quad_lo = quad_hot(pair_hot(mask[1:0]), pair_hot(mask[3:2]));
      quad_hi = quad_hot(pair_hot(mask[5:4]), pair_hot(mask[7:6]));
      for (count = 0; count < CLOCKS; count = count + 1) begin
        for (low = 0; low < 5; low = low + 1) begin
          for (high = 0; high < 5; high = high + 1) begin
            products[low*5+high] = quad_lo[low] & quad_hi[high];
            wanted[low*5+high]   = ((low + high + 1) / 2 == count);
          end
        end
        clocks_hot[count] = |(products & wanted);
      end
    end
  endfunction

  // COMMAND DECODE
  // The issued bundle arrives late, so every phase is decoded on its own and the loads are
  // chosen by one-hot keys. The latest phase holding a column command wins.
  reg [PV_PHASES-1:0] phase_col;
  reg [PV_PHASES-1:0] phase_write;
  reg [PV_PHASES-1:0] phase_last;
  reg [PV_PHASES*CLOCKS-1:0] phase_clocks;
  reg [PV_PHASES*PV_RANKS-1:0] phase_rank;
  reg [PV_PHASES*PV_BGS-1:0] phase_bg;
  reg [KEYS-1:0] key;  // {write, phase, clocks} of the column command
  reg [PV_OP_W-1:0] op;
  integer ph;
  integer rank;
  integer group;

  always @(*) begin
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      op = sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_OP_LSB+:PV_OP_W];
      phase_col[ph] = sch_cmd_valid[ph] && ((op == PV_OP_RD) || (op == PV_OP_WR));
      phase_write[ph] = (op == PV_OP_WR);
      phase_clocks[ph*CLOCKS+:CLOCKS] =
          clocks_hot(sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_CMASK_LSB+:PV_MASK_W]);
      for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
        phase_rank[ph*PV_RANKS+rank] =
            (sch_cmd_rank[ph*PV_RANK_W+:PV_RANK_W] == rank[PV_RANK_W-1:0]);
      end
      for (group = 0; group < PV_BGS; group = group + 1) begin
        phase_bg[ph*PV_BGS+group] =
            (sch_cmd_addr[ph*PV_DFI_ADDR_W+PV_DA_BG_LSB+:PV_BG_W] == group[PV_BG_W-1:0]);
      end
    end
    for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
      phase_last[ph] = phase_col[ph] && ((phase_col >> ph) == {{(PV_PHASES - 1) {1'b0}}, 1'b1});
    end
    for (write = 0; write < 2; write = write + 1) begin
      for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
        for (clocks = 0; clocks < CLOCKS; clocks = clocks + 1) begin
          key[(write*PV_PHASES+ph)*CLOCKS+clocks] = phase_last[ph] &&
              (phase_write[ph] == (write != 0)) && phase_clocks[ph*CLOCKS+clocks];
        end
      end
    end
  end

  // LOAD BY RELATION
  // Each relation {next write, same rank, same bg} takes one AND-OR over the keys. A rank
  // other than the command's sees only the bus rule, whatever its bank group.
  function automatic [PV_TIMER_W-1:0] select_load;
    input [KEYS-1:0] keys;
    input [KEYS*PV_TIMER_W-1:0] entries;
    reg [KEYS-1:0] column;
    integer bit_index;
    integer key_index;
    begin
      for (bit_index = 0; bit_index < PV_TIMER_W; bit_index = bit_index + 1) begin
        for (key_index = 0; key_index < KEYS; key_index = key_index + 1) begin
          column[key_index] = entries[key_index*PV_TIMER_W+bit_index];
        end
        select_load[bit_index] = |(keys & column);
      end
    end
  endfunction

  // Entries in key order
  reg [KEYS*PV_TIMER_W-1:0] near_entries[4];  // same rank, {next write, same bg}
  reg [KEYS*PV_TIMER_W-1:0] far_entries[2];  // other rank, by next write
  reg [KEYS*PV_TIMER_W-1:0] end_entries;
  integer next_write;
  integer span;
  integer slot;

  always @(*) begin
    for (write = 0; write < 2; write = write + 1) begin
      for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
        for (clocks = 0; clocks < CLOCKS; clocks = clocks + 1) begin
          slot = (write * PV_PHASES + ph) * CLOCKS + clocks;
          span = ph + clocks;
          for (next_write = 0; next_write < 2; next_write = next_write + 1) begin
            for (same_bg = 0; same_bg < 2; same_bg = same_bg + 1) begin
              if (write == next_write) begin
                near_entries[next_write*2+same_bg][slot*PV_TIMER_W+:PV_TIMER_W] =
                    kind_load[((write*2+same_bg)*CLOCKS+clocks)*PV_PHASES+ph];
              end else if (write != 0) begin
                near_entries[next_write*2+same_bg][slot*PV_TIMER_W+:PV_TIMER_W] =
                    wtr_load[same_bg*OFFSETS+span];
              end else begin
                near_entries[next_write*2+same_bg][slot*PV_TIMER_W+:PV_TIMER_W] = rtw_load[span];
              end
            end
            far_entries[next_write][slot*PV_TIMER_W+:PV_TIMER_W] =
                rank_load[(write*2+next_write)*OFFSETS+span];
          end
          end_entries[slot*PV_TIMER_W+:PV_TIMER_W] = end_load[write*OFFSETS+span];
        end
      end
    end
  end

  wire [PV_TIMER_W-1:0] near_load[4];
  wire [PV_TIMER_W-1:0] far_load[2];
  wire [PV_TIMER_W-1:0] burst_end = select_load(key, end_entries);

  genvar gr;
  generate
    for (gr = 0; gr < 4; gr = gr + 1) begin : g_near
      assign near_load[gr] = select_load(key, near_entries[gr]);
    end
    for (gr = 0; gr < 2; gr = gr + 1) begin : g_far
      assign far_load[gr] = select_load(key, far_entries[gr]);
    end
  endgenerate

  // Later of a running timer and a late load, from a compare tree over the bits
  localparam TREE_W = 16;  // timer width padded to a power of two

  function automatic [PV_TIMER_W-1:0] later_of;
    input [PV_TIMER_W-1:0] early;
    input [PV_TIMER_W-1:0] late;
    reg [TREE_W-1:0] above;
    reg [TREE_W-1:0] same;
    integer width;
    integer node;
    begin
      above = {TREE_W{1'b0}};
      same = {TREE_W{1'b1}};
      above[PV_TIMER_W-1:0] = late & ~early;
      same[PV_TIMER_W-1:0] = ~(late ^ early);
      for (width = TREE_W / 2; width >= 1; width = width / 2) begin
        for (node = 0; node < width; node = node + 1) begin
          above[node] = above[2*node+1] | (same[2*node+1] & above[2*node]);
          same[node]  = same[2*node+1] & same[2*node];
        end
      end
      later_of = above[0] ? late : early;
    end
  endfunction

  // CLASS TIMERS
  // Loads already hold the timer a cycle on, so the subtract and saturation act on the flops
  // alone.
  reg [PV_TIMER_W-1:0] class_t_q[PV_COL_CLASSES];
  reg [PV_TIMER_W-1:0] class_t_n[PV_COL_CLASSES];
  reg [PV_TIMER_W-1:0] class_load;
  reg [PV_COL_CLASSES-1:0] now_legal_n;
  reg [PV_COL_CLASSES-1:0] ahead_legal_n;
  reg [PV_COL_CLASSES-1:0] ahead_late_n;
  reg hit_bg;
  reg hit_rank;
  reg hit_far;
  integer cls;
  integer class_rank;
  integer class_group;
  integer class_write;

  always @(*) begin
    for (cls = 0; cls < PV_COL_CLASSES; cls = cls + 1) begin
      class_write = cls / (PV_RANKS * PV_BGS);
      class_rank = (cls / PV_BGS) % PV_RANKS;
      class_group = cls % PV_BGS;
      hit_bg = 1'b0;
      hit_rank = 1'b0;
      hit_far = 1'b0;
      for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
        hit_bg = hit_bg | (phase_last[ph] && phase_rank[ph*PV_RANKS+class_rank] &&
            phase_bg[ph*PV_BGS+class_group]);
        hit_rank = hit_rank | (phase_last[ph] && phase_rank[ph*PV_RANKS+class_rank] &&
            !phase_bg[ph*PV_BGS+class_group]);
        hit_far = hit_far | (phase_last[ph] && !phase_rank[ph*PV_RANKS+class_rank]);
      end
      class_load = ({PV_TIMER_W{hit_bg}} & near_load[class_write*2+1]) |
          ({PV_TIMER_W{hit_rank}} & near_load[class_write*2]) |
          ({PV_TIMER_W{hit_far}} & far_load[class_write]);
      class_t_n[cls] = later_of(timer_step(class_t_q[cls]), class_load);

      // Codes of the next cycle
      // Each bound is split over the flops and the load so that it does not wait for the compare
      // tree. The step moves the flops by one cycle, so their bounds are four phases higher.
      now_legal_n[cls] = (class_t_q[cls] < 2 * PV_PHASES) && (class_load < PV_PHASES);
      ahead_legal_n[cls] = (class_t_q[cls] < 4 * PV_PHASES) && (class_load < 3 * PV_PHASES);
      ahead_late_n[cls] = (class_t_q[cls] > 3 * PV_PHASES) || (class_load > 2 * PV_PHASES);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (cls = 0; cls < PV_COL_CLASSES; cls = cls + 1) begin
        class_t_q[cls] <= {PV_TIMER_W{1'b0}};
      end
    end else begin
      for (cls = 0; cls < PV_COL_CLASSES; cls = cls + 1) begin
        class_t_q[cls] <= class_t_n[cls];
      end
    end
  end

  // CODE REGISTERS
  // The codes hold code_now and code_ahead of the timer flops, like the bank codes, so the ahead
  // code is exact for two cycles on and the readiness stage adds the bundle of its own cycle.
  // The now phase is kept inverted so that synthesis does not merge it into the loaded timer
  // bits, which would put their fanout on the output.
  reg [PV_COL_CLASSES-1:0] now_legal_q;
  reg [PV_COL_CLASSES*PV_PHASE_W-1:0] now_phase_inv_q;
  reg [PV_COL_CLASSES-1:0] ahead_legal_q;
  reg [PV_COL_CLASSES-1:0] ahead_late_q;  // timer beyond two cycles

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_legal_q <= {PV_COL_CLASSES{1'b1}};
      now_phase_inv_q <= {(PV_COL_CLASSES * PV_PHASE_W) {1'b1}};
      ahead_legal_q <= {PV_COL_CLASSES{1'b1}};
      ahead_late_q <= {PV_COL_CLASSES{1'b0}};
    end else begin
      now_legal_q <= now_legal_n;
      ahead_legal_q <= ahead_legal_n;
      ahead_late_q <= ahead_late_n;
      for (cls = 0; cls < PV_COL_CLASSES; cls = cls + 1) begin
        now_phase_inv_q[cls*PV_PHASE_W+:PV_PHASE_W] <= ~class_t_n[cls][PV_PHASE_W-1:0];
      end
    end
  end

  genvar gc;
  generate
    for (gc = 0; gc < PV_COL_CLASSES; gc = gc + 1) begin : g_code
      assign bst_col_now[gc*PV_CODE_W+:PV_CODE_W] =
          {now_legal_q[gc], ~now_phase_inv_q[gc*PV_PHASE_W+:PV_PHASE_W]};
      assign bst_col_ahead[gc*PV_CODE_W+:PV_CODE_W] =
          {ahead_legal_q[gc], {PV_PHASE_W{ahead_late_q[gc]}} & class_t_q[gc][PV_PHASE_W-1:0]};
    end
  endgenerate

  // RANK BURST END
  reg [PV_TIMER_W-1:0] end_t_q[PV_RANKS];
  reg [PV_TIMER_W-1:0] end_t_n[PV_RANKS];
  reg [PV_TIMER_W-1:0] end_step;
  reg [PV_RANKS-1:0] end_quiet;
  reg end_hit;

  always @(*) begin
    for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
      end_hit = 1'b0;
      for (ph = 0; ph < PV_PHASES; ph = ph + 1) begin
        end_hit = end_hit | (phase_last[ph] && phase_rank[ph*PV_RANKS+rank]);
      end
      end_step = timer_step(end_t_q[rank]);
      end_t_n[rank] = later_of(end_step, {PV_TIMER_W{end_hit}} & burst_end);
      end_quiet[rank] = (end_step == {PV_TIMER_W{1'b0}}) &&
          !(end_hit && (burst_end != {PV_TIMER_W{1'b0}}));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bst_rank_quiet <= {PV_RANKS{1'b1}};
      for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
        end_t_q[rank] <= {PV_TIMER_W{1'b0}};
      end
    end else begin
      bst_rank_quiet <= end_quiet;
      for (rank = 0; rank < PV_RANKS; rank = rank + 1) begin
        end_t_q[rank] <= end_t_n[rank];
      end
    end
  end

endmodule
