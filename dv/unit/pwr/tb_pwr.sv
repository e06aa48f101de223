// Unit testbench of the refresh and power-down sequencer
module tb_pwr;
  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // CONFIGURATION
  logic [PV_CFG_W-1:0] reg_cfg;
  int t_refi;  // nCK
  int t_rfc;
  int t_xs;  // tRFC + 8 when zero
  int t_cke;
  int pd_idle;
  bit pd_en;

  function automatic void pack_cfg();
    reg_cfg = '0;
    reg_cfg[PV_CFG_TXP+:8] = 10;
    reg_cfg[PV_CFG_TCKE+:8] = 8'(t_cke);
    reg_cfg[PV_CFG_TRFC+:12] = 12'(t_rfc);
    reg_cfg[PV_CFG_TXS+:12] = 12'((t_xs == 0) ? t_rfc + 8 : t_xs);
    reg_cfg[PV_CFG_TREFI+:16] = 16'(t_refi);
    reg_cfg[PV_CFG_PD_IDLE+:16] = 16'(pd_idle);
    reg_cfg[PV_CFG_PD_EN] = pd_en;
    reg_cfg[PV_CFG_REF_EN] = 1'b1;
  endfunction

  // DUT
  logic                     sr_want = 1'b0;
  logic                     upd_stop = 1'b0;
  logic                     init_done = 1'b1;
  logic [     PV_RANKS-1:0] rank_zqc = '0;
  logic [     PV_RANKS-1:0] rank_closed;
  logic [     PV_RANKS-1:0] rank_quiet;
  logic [     PV_RANKS-1:0] rank_pend;
  logic                     cmd_valid;
  logic [    PV_RANK_W-1:0] cmd_rank;
  logic [PV_DFI_ADDR_W-1:0] cmd_addr;
  logic                     cmd_next;
  logic [     PV_RANKS-1:0] rank_block;
  logic [     PV_RANKS-1:0] block_next;
  logic [     PV_RANKS-1:0] cke_off;
  logic [     PV_RANKS-1:0] pd_rank;
  logic                     sr_active;
  logic                     sr_ack;

  pv_pwr_ref u_ref (
      .clk              (clk),
      .rst_n            (rst_n),
      .reg_cfg          (reg_cfg),
      .reg_upd_stop     (upd_stop),
      .pwr_init_done     (init_done),
      .pwr_init_rank_last(rank_zqc),
      .pwr_sr_want      (sr_want),
      .bnk_rank_closed  (rank_closed),
      .bnk_rank_prea_ok (rank_prea_ok),
      .bst_rank_quiet   (rank_quiet),
      .que_rank_pend    (rank_pend),
      .pwr_ref_cmd_valid(cmd_valid),
      .pwr_ref_cmd_rank (cmd_rank),
      .pwr_ref_cmd_addr (cmd_addr),
      .pwr_ref_cmd_next (cmd_next),
      .pwr_rank_block   (rank_block),
      .pwr_block_next   (block_next),
      .pwr_cke_off      (cke_off),
      .pwr_pd_rank      (pd_rank),
      .pwr_sr_active    (sr_active),
      .pwr_sr_ack       (sr_ack)
  );

  wire [PV_OP_W-1:0] cmd_op = cmd_addr[PV_DA_OP_LSB+:PV_OP_W];

  // Checker of pv_pwr on the sequencer alone, with no init commands and the quiet flag low
  pv_pwr_chk u_pwr_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_cfg       (reg_cfg),
      .que_rank_pend (rank_pend),
      .bst_rank_quiet(rank_quiet),
      .pwr_cmd_valid (cmd_valid),
      .pwr_cmd_rank  (cmd_rank),
      .pwr_cmd_addr  (cmd_addr),
      .pwr_cmd_next  (cmd_next),
      .pwr_rank_block(rank_block),
      .pwr_block_next(block_next),
      .pwr_cke       (~cke_off),
      .pwr_init_done (init_done),
      .pwr_sr_ack    (sr_ack),
      .pwr_sr_active (sr_active),
      .pwr_pd_rank   (pd_rank),
      .reg_upd_stop  (upd_stop),
      .pwr_quiet     (1'b0),
      .init_cmd_valid(1'b0),
      .ref_cmd_valid (cmd_valid)
  );

  // RANK TRAFFIC
  // A busy rank has requests queued, issues a column command every cycle it is not claimed
  // and keeps its burst pending for BURST_CYCLES. Now and then its queue runs empty for
  // 1 to gap_max cycles, as between a column command and the next insertion. A row miss
  // opens a row, and the rank then reads closed only after tRC and takes PREA after tRAS.
  // A batch puts a number of requests in the queue of a rank that is otherwise idle.
  localparam BURST_CYCLES = 2;
  localparam PRE_CYCLES = 6;  // tRP of 22 nCK
  localparam RC_CYCLES = 19;  // tRC of 74 nCK
  localparam RAS_CYCLES = 13;  // tRAS of 52 nCK
  bit busy[PV_RANKS];
  int gap_max;
  int miss_pct;
  int gap_left[PV_RANKS];
  int burst_left[PV_RANKS];
  int batch_left[PV_RANKS];
  int pre_left[PV_RANKS];
  int act_left[PV_RANKS];
  bit row_open[PV_RANKS];
  logic [PV_RANKS-1:0] rank_prea_ok;

  always_comb begin
    for (int rank = 0; rank < PV_RANKS; rank++) begin
      rank_pend[rank] = (busy[rank] && (gap_left[rank] == 0)) || (batch_left[rank] > 0);
      rank_quiet[rank] = (burst_left[rank] == 0);
      rank_closed[rank] = !row_open[rank] && (pre_left[rank] == 0) && (act_left[rank] == 0);
      rank_prea_ok[rank] = (act_left[rank] <= RC_CYCLES - RAS_CYCLES);
    end
  end

  always @(posedge clk) begin
    for (int rank = 0; rank < PV_RANKS; rank++) begin
      if (burst_left[rank] > 0) burst_left[rank] <= burst_left[rank] - 1;
      if (pre_left[rank] > 0) pre_left[rank] <= pre_left[rank] - 1;
      if (act_left[rank] > 0) act_left[rank] <= act_left[rank] - 1;
      if (gap_left[rank] > 0) begin
        gap_left[rank] <= gap_left[rank] - 1;
      end else if (rank_pend[rank] && !rank_block[rank] && !upd_stop && rst_n) begin
        row_open[rank] <= 1'b1;
        if (!row_open[rank] || $urandom_range(99, 0) < miss_pct) act_left[rank] <= RC_CYCLES;
        burst_left[rank] <= BURST_CYCLES;
        if (batch_left[rank] > 0) batch_left[rank] <= batch_left[rank] - 1;
        else if ($urandom_range(4, 0) == 0) gap_left[rank] <= $urandom_range(gap_max, 1);
      end
    end
    if (cmd_valid && cmd_op == PV_OP_PREA) begin
      row_open[cmd_rank] <= 1'b0;
      pre_left[cmd_rank] <= PRE_CYCLES;
    end
  end

  // MONITOR
  int errors = 0;
  longint cycle = 0;
  longint ref_times[PV_RANKS][$];
  longint pde_times[PV_RANKS][$];
  longint last_ref[PV_RANKS];
  longint last_busy[PV_RANKS];  // last cycle with a request queued or a burst pending
  bit pd_due[PV_RANKS];  // idle longer than the PD_IDLE then in force, at some cycle of the run
  bit pd_due_before[PV_RANKS];  // pd_due of the cycle before
  int held[PV_RANKS];  // cycles before this one with the rank claimed throughout
  longint last_srx;
  longint sr_ack_fell;
  longint cke_fell[PV_RANKS];  // cycle of the rank's last PDE or SRE
  bit sr_seen[PV_RANKS];  // between the rank's SRE and SRX
  logic upd_stop_q = 1'b0;

  task automatic error(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // Next-cycle view of the command and the claim
  logic                cmd_next_q;
  logic                sr_ack_q = 1'b0;
  logic [PV_RANKS-1:0] block_next_q;
  bit                  next_armed = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (next_armed && cmd_valid !== cmd_next_q)
        error($sformatf("command valid %b, the cycle before said %b", cmd_valid, cmd_next_q));
      if (next_armed && rank_block !== block_next_q)
        error($sformatf("rank claim %b, the cycle before said %b", rank_block, block_next_q));
      cmd_next_q   <= cmd_next;
      block_next_q <= block_next;
      next_armed   <= 1'b1;
    end else begin
      next_armed <= 1'b0;
    end
  end

  // Gap limit in controller cycles, 9 x tREFI
  function automatic longint gap_limit();
    return (9 * t_refi) / PV_PHASES;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cmd_valid && !(rank_block[cmd_rank] && held[cmd_rank] >= PV_CLAIM_CYCLES))
        error($sformatf("command to rank %0d claimed for only %0d cycles before", cmd_rank,
                        rank_block[cmd_rank] ? held[cmd_rank] : -1));
      for (int rank = 0; rank < PV_RANKS; rank++) begin
        held[rank] <= rank_block[rank] ? held[rank] + 1 : 0;
        if (rank_pend[rank] || !rank_quiet[rank]) begin
          last_busy[rank] <= cycle;
          pd_due[rank] <= 1'b0;
        end else if (cycle - last_busy[rank] > reg_cfg[PV_CFG_PD_IDLE+:16]) begin
          pd_due[rank] <= 1'b1;
        end
        pd_due_before[rank] <= pd_due[rank];
      end
      if (cmd_valid && cmd_op == PV_OP_SRE) sr_seen[cmd_rank] <= 1'b1;
      if (cmd_valid && cmd_op == PV_OP_SRX) begin
        last_srx           <= cycle;
        last_ref[cmd_rank] <= cycle;
        sr_seen[cmd_rank]  <= 1'b0;
      end
      if (upd_stop_q && cmd_next) error("command decided while the update stop was up");
      upd_stop_q <= upd_stop;
      if (cmd_valid && (cmd_op == PV_OP_PDE || cmd_op == PV_OP_SRE)) cke_fell[cmd_rank] <= cycle;
      if (cmd_valid && (cmd_op == PV_OP_PDX || cmd_op == PV_OP_SRX) &&
          (cycle - cke_fell[cmd_rank]) * PV_PHASES < t_cke)
        error($sformatf("exit of rank %0d %0d nCK after its entry, tCKE is %0d", cmd_rank,
                        (cycle - cke_fell[cmd_rank]) * PV_PHASES, t_cke));
      if (sr_ack_q && !sr_ack) sr_ack_fell <= cycle;
      sr_ack_q <= sr_ack;
      if (cmd_valid && cmd_op == PV_OP_PREA && !rank_prea_ok[cmd_rank])
        error($sformatf("PREA to rank %0d before tRAS", cmd_rank));
      if (cmd_valid && cmd_op == PV_OP_REF) begin
        if (!rank_closed[cmd_rank]) error($sformatf("REF to rank %0d with a row open", cmd_rank));
        if (busy[cmd_rank] && !rank_block[cmd_rank])
          error($sformatf("REF to rank %0d without its claim", cmd_rank));
        ref_times[cmd_rank].push_back(cycle);
        last_ref[cmd_rank] <= cycle;
      end
      // The PDE was decided two cycles before it is here, and a request that arrives after that
      // cannot stop it, so the idle run is checked up to the decision. PD_IDLE can change while
      // the sequence runs, and the run must have passed the value in force at some cycle of it.
      if (cmd_valid && cmd_op == PV_OP_PDE) begin
        if (!pd_due_before[cmd_rank])
          error($sformatf("PDE to rank %0d, idle since cycle %0d, never longer than PD_IDLE",
                          cmd_rank, last_busy[cmd_rank]));
        pde_times[cmd_rank].push_back(cycle);
      end
      for (int rank = 0; rank < PV_RANKS; rank++)
      if (reg_cfg[PV_CFG_REF_EN] && !sr_seen[rank] && cycle - last_ref[rank] == gap_limit() + 1)
        error($sformatf(
              "rank %0d not refreshed since cycle %0d, past 9 x tREFI", rank, last_ref[rank]));
    end
  end

  // Refresh credit of every rank from its own ZQC, at most 9 owed and 8 pulled in
  bit     credit_check = 1'b0;
  bit     credit_reported[PV_RANKS];
  longint zqc_at[PV_RANKS];

  always @(posedge clk) begin
    if (rst_n && credit_check) begin
      for (int rank = 0; rank < PV_RANKS; rank++) begin
        if (cycle >= zqc_at[rank] && !credit_reported[rank]) begin
          automatic int refs = ref_count(rank, zqc_at[rank], cycle) +
              int'(cmd_valid && cmd_op == PV_OP_REF && cmd_rank == rank);
          automatic int owed = int'(((cycle - zqc_at[rank]) * PV_PHASES) / t_refi) - refs;
          if (owed > PV_REF_POSTPONE + 1 || owed < -PV_REF_PULLIN) begin
            credit_reported[rank] = 1'b1;
            error($sformatf("rank %0d owes %0d refreshes counted from its ZQC in cycle %0d", rank,
                            owed, zqc_at[rank]));
          end
        end
      end
      if (cmd_valid && !init_done) error($sformatf("command to rank %0d before init is done", cmd_rank));
    end
  end

  // REF count of a rank in [from, to)
  function automatic int ref_count(int rank, longint from, longint to);
    int count = 0;
    foreach (ref_times[rank][i]) if (ref_times[rank][i] >= from && ref_times[rank][i] < to) count++;
    return count;
  endfunction

  // Refresh intervals of a rank with both ends in [from, to), shortest and longest
  function automatic int intervals(int rank, longint from, longint to, output longint shortest,
                                   output longint longest);
    int count = 0;
    shortest = 64'h7fff_ffff;
    longest  = 0;
    for (int i = 1; i < ref_times[rank].size(); i++)
    if (ref_times[rank][i-1] >= from && ref_times[rank][i] < to) begin
      longint gap = ref_times[rank][i] - ref_times[rank][i-1];
      count++;
      if (gap < shortest) shortest = gap;
      if (gap > longest) longest = gap;
    end
    return count;
  endfunction

  // tREFI ticks from reset to the given cycle
  function automatic int ticks(longint at);
    return int'((at * PV_PHASES) / t_refi);
  endfunction

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // TESTS

  // Rank 0 carries row hits whose queue runs empty for up to 12 cycles at a time, so none of its
  // idle runs reaches PV_REF_IDLE_CYCLES. It must postpone eight refreshes once and then owe no
  // more than eight, and the idle ranks still take one REF per tREFI.
  task automatic test_busy_postpones();
    longint from;
    longint shortest;
    longint longest;
    int count;
    int want;
    t_refi  = 160;
    t_rfc   = 24;
    gap_max = PV_REF_IDLE_CYCLES - BURST_CYCLES - 2;
    start();
    busy[0] = 1'b1;
    from = cycle;
    run(14000);
    count = intervals(0, from, cycle, shortest, longest);

    // The postponed refreshes show as the wait from the start of traffic to the first REF
    foreach (ref_times[0][i])
    if (ref_times[0][i] >= from) begin
      if (ref_times[0][i] - from > longest) longest = ref_times[0][i] - from;
      break;
    end
    $display("MEASURE busy rank: %0d REF intervals, shortest %0.2f and longest %0.2f x tREFI",
             count, real'(shortest * PV_PHASES) / t_refi, real'(longest * PV_PHASES) / t_refi);
    if (longest * PV_PHASES < 8 * t_refi)
      error("no REF interval of the busy rank reached 8 x tREFI, so nothing was postponed");
    want  = ticks(cycle) - ticks(from);
    count = ref_count(0, from, cycle);
    if (count < want - PV_REF_POSTPONE - 2)
      error($sformatf("busy rank took %0d REFs in %0d tREFI, so it owes more than %0d", count,
                      want, PV_REF_POSTPONE));
    for (int rank = 1; rank < PV_RANKS; rank++) begin
      count = ref_count(rank, from, cycle);
      if (count < want - 1 || count > want + PV_REF_PULLIN + 1)
        error($sformatf("idle rank %0d took %0d REFs in %0d tREFI", rank, count, want));
    end
  endtask

  // Idle ranks take every REF that falls due and pull in 8 more
  task automatic test_idle_pulls_in();
    t_refi = 400;
    t_rfc  = 40;
    start();
    run(4000);
    for (int rank = 0; rank < PV_RANKS; rank++) begin
      int count = ref_count(rank, 0, cycle);
      int want = ticks(cycle) + PV_REF_PULLIN;
      if (count < want - 1 || count > want + 1)
        error($sformatf(
              "rank %0d took %0d REFs, expected %0d to %0d", rank, count, want - 1, want + 1));
    end
  endtask

  // A busy rank that goes idle pays what it owes after an idle run, then pulls in
  task automatic test_owed_after_busy();
    longint idle_from;
    t_refi  = 160;
    t_rfc   = 24;
    gap_max = 4;
    start();
    busy[0] = 1'b1;
    run(4000);
    busy[0]   = 1'b0;
    idle_from = cycle;
    run(3000);
    // A forced REF may fall in the first cycles, so the check takes the first one that is not
    for (int i = 1; i < ref_times[0].size(); i++)
      if (ref_times[0][i] >= idle_from &&
          (ref_times[0][i] - ref_times[0][i-1]) * PV_PHASES < 8 * t_refi) begin
        if (ref_times[0][i] - idle_from < PV_REF_IDLE_CYCLES)
          error($sformatf(
                "first REF %0d cycles after the rank went idle, before its idle run",
                ref_times[0][i] - idle_from
                ));
        break;
      end
    begin
      int count = ref_count(0, idle_from, cycle);
      int want = ticks(cycle) - ticks(idle_from) + PV_REF_POSTPONE + 1 + PV_REF_PULLIN;
      if (count < want - 2 || count > want)
        error($sformatf("rank 0 took %0d REFs once idle, expected %0d to %0d", count, want - 2, want
              ));
    end
  endtask

  // Every rank is busy with row misses from reset, so all four reach the gap limit together and
  // their forced refreshes must all land within one tREFI
  task automatic test_all_busy_gap();
    longint shortest;
    longint longest;
    t_refi = 128;
    t_rfc = 40;
    miss_pct = 20;
    start();
    foreach (busy[rank]) busy[rank] = 1'b1;
    run(20000);
    for (int rank = 0; rank < PV_RANKS; rank++) begin
      int count = intervals(rank, 0, cycle, shortest, longest);
      $display("MEASURE rank %0d: %0d REF intervals from %0.2f to %0.2f x tREFI", rank, count,
               real'(shortest * PV_PHASES) / t_refi, real'(longest * PV_PHASES) / t_refi);
    end
  endtask

  // With power-down on, idle ranks pull in every refresh before PDE, whichever of the two
  // idle waits is shorter
  task automatic test_pd_after_pull_in(int wait_cycles);
    t_refi  = 400;
    t_rfc   = 40;
    pd_en   = 1'b1;
    pd_idle = wait_cycles;
    start();
    run(6000);
    for (int rank = 0; rank < PV_RANKS; rank++) begin
      if (pde_times[rank].size() == 0) begin
        error($sformatf("rank %0d never entered power-down", rank));
      end else begin
        longint first = pde_times[rank][0];
        int count = ref_count(rank, 0, first);
        if (count < ticks(first) + PV_REF_PULLIN - 1)
          error($sformatf(
                "rank %0d entered power-down after %0d REFs, expected %0d",
                rank,
                count,
                ticks(
                    first
                ) + PV_REF_PULLIN
                ));
      end
    end
  endtask

  // Ranks finish init at different times and in another order than their numbers, and init is
  // done some cycles after the last ZQC. Each rank counts its credit and its gap from its own ZQC,
  // so rank 2 already owes four refreshes when init is done. It is busy from then on, so its
  // first REF is the forced one, between 8 and 9 x tREFI after its ZQC. The idle ranks pay what
  // they owe and pull in eight more.
  task automatic test_staggered_init();
    localparam longint DONE_AT = 300;
    longint first;
    t_refi  = 240;
    t_rfc   = 24;
    gap_max = 4;
    zqc_at  = '{60, 250, 10, 160};
    foreach (zqc_at[rank]) last_ref[rank] = zqc_at[rank];
    busy[2] = 1'b1;
    credit_check = 1'b1;
    start_init(DONE_AT);
    run(3000);

    for (int rank = 0; rank < PV_RANKS; rank++) begin
      int count = ref_count(rank, 0, cycle);
      int due = int'(((cycle - zqc_at[rank]) * PV_PHASES) / t_refi);
      if (count == 0) begin
        error($sformatf("rank %0d took no REF", rank));
        continue;
      end
      first = ref_times[rank][0];
      if (first < DONE_AT) error($sformatf("rank %0d took a REF in cycle %0d, before init", rank, first));
      if (busy[rank]) begin
        if (first * PV_PHASES < zqc_at[rank] * PV_PHASES + 8 * t_refi ||
            first * PV_PHASES > zqc_at[rank] * PV_PHASES + 9 * t_refi)
          error($sformatf("busy rank %0d took its first REF %0d cycles after its ZQC", rank,
                          first - zqc_at[rank]));
        $display("MEASURE busy rank %0d: first REF %0.2f x tREFI after its ZQC", rank,
                 real'((first - zqc_at[rank]) * PV_PHASES) / t_refi);
      end else if (count < due + PV_REF_PULLIN - 1 || count > due + PV_REF_PULLIN + 1) begin
        error($sformatf("idle rank %0d took %0d REFs, %0d fell due since its ZQC", rank, count, due));
      end
    end
  endtask

  // Every rank is busy, so all four reach the gap limit together, and while one takes its
  // forced refresh the others get early PREAs. Each round clears REF_EN a cycle later, across
  // that window.
  task automatic test_ref_off_claim();
    longint from;
    t_refi = 225;
    t_rfc  = 58;
    for (int offset = -30; offset <= 30; offset++) begin
      start();
      foreach (busy[rank]) busy[rank] = 1'b1;
      from = cycle;
      foreach (last_ref[rank]) last_ref[rank] = from;
      run(8 * t_refi / PV_PHASES + offset);
      @(negedge clk);
      reg_cfg[PV_CFG_REF_EN] = 1'b0;
      run(100);
      foreach (busy[rank]) busy[rank] = 1'b0;
      run(40);
      if (ref_count(0, from, cycle) + ref_count(1, from, cycle) + ref_count(2, from, cycle) +
          ref_count(3, from, cycle) == 0 && offset > 25)
        error($sformatf("no forced REF when REF_EN fell %0d cycles after the gap limit", offset));
    end
  endtask

  // Rank 0 wakes for a batch of reads and goes idle with its row open. Four more reads then
  // arrive around the end of its PD_IDLE wait, a cycle later in each round. The rank must
  // still enter power-down once it is left alone.
  task automatic test_pd_requests_at_entry();
    longint batch_at;
    t_refi  = 4000;
    t_rfc   = 40;
    pd_en   = 1'b1;
    pd_idle = 24;
    start();
    run(1500);
    if (pde_times[0].size() == 0) error("rank 0 never entered power-down");
    for (int offset = -8; offset <= 12; offset++) begin
      @(negedge clk);
      batch_left[0] = 2;
      @(negedge clk);
      while (rank_pend[0] || !rank_quiet[0]) @(negedge clk);
      run(pd_idle + offset);
      @(negedge clk);
      batch_left[0] = 4;
      batch_at = cycle;
      run(150);
      if (pde_times[0].size() == 0 || pde_times[0][$] < batch_at)
        error($sformatf("rank 0 left idle after the batch of cycle %0d took no PDE", batch_at));
    end
  endtask

  // Rank 0 wakes for two reads and goes idle with its row open, so its PDE sequence takes a PREA
  // and tRP. PD_IDLE is then raised from 40 to 545, a cycle later in each round, from before the
  // pick of the sequence to its PDE. A sequence picked before the write still ends in its PDE,
  // and a rank not yet picked waits for the new value.
  task automatic test_pd_idle_raised();
    localparam RAISED = 545;
    longint quiet_at;
    longint raised_at;
    longint entry;
    int under_way = 0;
    int waited = 0;
    t_refi  = 65535;
    t_rfc   = 40;
    pd_en   = 1'b1;
    pd_idle = 40;
    start();
    run(1500);
    if (pde_times[0].size() == 0) error("rank 0 never entered power-down");
    for (int offset = pd_idle - 4; offset <= pd_idle + 12; offset++) begin
      @(negedge clk);
      batch_left[0] = 2;
      @(negedge clk);
      while (rank_pend[0] || !rank_quiet[0]) @(negedge clk);
      quiet_at = cycle;
      run(offset);
      @(negedge clk);
      reg_cfg[PV_CFG_PD_IDLE+:16] = 16'(RAISED);
      raised_at = cycle;
      run(RAISED + 100);
      if (pde_times[0].size() == 0 || pde_times[0][$] < raised_at) begin
        error($sformatf("no PDE of rank 0 after PD_IDLE was raised in cycle %0d", raised_at));
      end else begin
        entry = pde_times[0][$];
        $display("MEASURE raise %0d cycles into the idle run: PDE %0d cycles after the write, idle %0d",
                 raised_at - quiet_at, entry - raised_at, entry - quiet_at);
        if (entry - quiet_at < RAISED) under_way++;
        else waited++;
      end
      @(negedge clk);
      reg_cfg[PV_CFG_PD_IDLE+:16] = 16'(pd_idle);
      run(50);
    end
    if (under_way == 0) error("no round raised PD_IDLE while a PDE sequence was under way");
    if (waited == 0) error("no round raised PD_IDLE before the pick");
  endtask

  // Self-refresh entry and exit at each tXS. The SRX reaches the DFI a cycle after the bundle,
  // and the acknowledge may fall only tXS after the last one.
  task automatic test_sr_ack_after_txs();
    int values[] = '{1, 2, 3, 4, 5, 7, 8, 9, 13, 35, 64, 70, 101, 250};
    longint lowered;
    longint wait_nck;
    t_refi = 400;
    t_rfc  = 40;
    foreach (values[i]) begin
      t_xs = values[i];
      start();
      run(100);
      @(negedge clk);
      sr_want = 1'b1;
      for (int guard = 0; guard < 2000 && !sr_ack; guard++) @(negedge clk);
      if (!sr_ack) error($sformatf("no acknowledge at tXS %0d", t_xs));
      run(20);
      @(negedge clk);
      sr_want = 1'b0;
      lowered = cycle;
      for (int guard = 0; guard < 2000 && sr_ack; guard++) @(negedge clk);
      run(2);
      if (sr_ack || last_srx < lowered || sr_ack_fell < lowered) begin
        error($sformatf("no self-refresh exit at tXS %0d", t_xs));
        continue;
      end
      wait_nck = (sr_ack_fell - (last_srx + 1)) * PV_PHASES;
      $display("MEASURE tXS %0d: acknowledge falls %0d nCK after the last SRX on the DFI", t_xs,
               wait_nck);
      if (wait_nck < t_xs)
        error($sformatf("acknowledge fell %0d nCK after the last SRX, tXS is %0d", wait_nck, t_xs));
    end
    t_xs = 0;
  endtask

  // An update raises tXS from 40 to 200 around the SRXs of the exit, a cycle later in each
  // round. The acknowledge waits for the tXS in force when the last SRX was decided, and the
  // device allows the smaller of the two values, so it must fall at least 40 nCK after that SRX.
  task automatic test_txs_raised_in_exit();
    longint first_srx;
    longint wait_nck;
    t_refi = 400;
    t_rfc  = 40;
    t_xs   = 40;
    for (int offset = 0; offset <= 10; offset++) begin
      start();
      run(100);
      @(negedge clk);
      sr_want = 1'b1;
      for (int guard = 0; guard < 2000 && !sr_ack; guard++) @(negedge clk);
      if (!sr_ack) error("no acknowledge");
      run(20);
      @(negedge clk);
      sr_want = 1'b0;
      for (int guard = 0; guard < 2000 && !(cmd_valid && cmd_op == PV_OP_SRX); guard++) @(negedge clk);
      first_srx = cycle;
      run(offset);
      @(negedge clk);
      upd_stop = 1'b1;
      reg_cfg[PV_CFG_TXS+:12] = 12'd200;
      run(3);
      @(negedge clk);
      upd_stop = 1'b0;
      for (int guard = 0; guard < 2000 && sr_ack; guard++) @(negedge clk);
      run(2);
      if (sr_ack || last_srx < first_srx || sr_ack_fell < first_srx) begin
        error($sformatf("no self-refresh exit with tXS raised %0d cycles after the first SRX", offset));
        continue;
      end
      wait_nck = (sr_ack_fell - (last_srx + 1)) * PV_PHASES;
      $display("MEASURE tXS raised %0d cycles after the first SRX: acknowledge falls %0d nCK after the last",
               offset, wait_nck);
      if (wait_nck < t_xs)
        error($sformatf("acknowledge fell %0d nCK after the last SRX, tXS was %0d", wait_nck, t_xs));
    end
    t_xs = 0;
  endtask

  // The request falls as soon as the acknowledge is seen, at each tCKE. The last rank's SRE is
  // then only a few cycles old, and its SRX must still wait for tCKE.
  task automatic test_sr_exit_tcke();
    int values[] = '{1, 8, 9, 24, 36, 37, 60, 100, 255};
    t_refi = 400;
    t_rfc  = 40;
    foreach (values[i]) begin
      t_cke = values[i];
      start();
      run(100);
      @(negedge clk);
      sr_want = 1'b1;
      for (int guard = 0; guard < 2000 && !sr_ack; guard++) @(negedge clk);
      if (!sr_ack) error($sformatf("no acknowledge at tCKE %0d", t_cke));
      sr_want = 1'b0;
      for (int guard = 0; guard < 2000 && sr_ack; guard++) @(negedge clk);
      if (sr_ack) error($sformatf("no self-refresh exit at tCKE %0d", t_cke));
      run(20);
    end
    t_cke = 8;
  endtask

  // Traffic, REF_EN, PD_EN, self-refresh, update stops and the timing fields under them all change
  // at random times, so they meet every step of every sequence. The monitor checks the claim of
  // each command, tCKE and the stop.
  bit random_on;
  int op_counts[1 << PV_OP_W];

  task automatic random_traffic();
    while (random_on) begin
      run($urandom_range(60, 5));
      if ($urandom_range(3, 0) == 0) busy[$urandom_range(PV_RANKS - 1, 0)] = $urandom_range(1, 0);
      else batch_left[$urandom_range(PV_RANKS - 1, 0)] = $urandom_range(3, 1);
    end
  endtask

  task automatic random_ref_en();
    while (random_on) begin
      run($urandom_range(1500, 100));
      @(negedge clk);
      reg_cfg[PV_CFG_REF_EN] = !reg_cfg[PV_CFG_REF_EN];
      if (reg_cfg[PV_CFG_REF_EN]) foreach (last_ref[rank]) last_ref[rank] = cycle;
    end
  endtask

  task automatic random_pd_en();
    while (random_on) begin
      run($urandom_range(800, 30));
      @(negedge clk);
      reg_cfg[PV_CFG_PD_EN] = !reg_cfg[PV_CFG_PD_EN];
    end
  endtask

  task automatic random_sr();
    while (random_on) begin
      run($urandom_range(2000, 200));
      @(negedge clk);
      sr_want = 1'b1;
      for (int guard = 0; guard < 4000 && !sr_ack; guard++) @(negedge clk);
      if (!sr_ack) error("no self-refresh acknowledge");
      run($urandom_range(60, 0));
      @(negedge clk);
      sr_want = 1'b0;
      for (int guard = 0; guard < 4000 && sr_ack; guard++) @(negedge clk);
      if (sr_ack) error("no self-refresh exit");
    end
  endtask

  // The timing fields change only under the stop, as through CTRL.UPDATE
  task automatic random_stop();
    while (random_on) begin
      run($urandom_range(400, 30));
      @(negedge clk);
      upd_stop = 1'b1;
      if ($urandom_range(1, 0)) begin
        reg_cfg[PV_CFG_TRFC+:12] = 12'($urandom_range(80, 8));
        reg_cfg[PV_CFG_TXS+:12] = 12'($urandom_range(90, 8));
        reg_cfg[PV_CFG_TXP+:8] = 8'($urandom_range(20, 1));
      end
      run($urandom_range(16, 1));
      @(negedge clk);
      upd_stop = 1'b0;
    end
  endtask

  task automatic test_claim_random();
    t_refi = 300;
    t_rfc = 58;
    t_cke = 48;
    pd_en = 1'b1;
    pd_idle = 12;
    gap_max = 8;
    miss_pct = 30;
    start();
    random_on = 1'b1;
    fork
      random_traffic();
      random_ref_en();
      random_pd_en();
      random_sr();
      random_stop();
    join_none
    run(60000);
    random_on = 1'b0;
    wait fork;
    $display("MEASURE claim_random: %0d REF, %0d PREA, %0d PDE, %0d PDX, %0d SRE, %0d SRX",
             op_counts[PV_OP_REF], op_counts[PV_OP_PREA], op_counts[PV_OP_PDE],
             op_counts[PV_OP_PDX], op_counts[PV_OP_SRE], op_counts[PV_OP_SRX]);
    foreach (op_counts[op])
      if (op inside {PV_OP_REF, PV_OP_PREA, PV_OP_PDE, PV_OP_PDX, PV_OP_SRE, PV_OP_SRX} &&
          op_counts[op] == 0)
        error($sformatf("no command of opcode %0d", op));
  endtask

  always @(posedge clk) if (rst_n && random_on && cmd_valid) op_counts[cmd_op]++;

  task automatic start();
    pack_cfg();
    rst_n = 1'b0;
    run(4);
    @(negedge clk);
    rst_n = 1'b1;
    rank_zqc = '1;
    @(negedge clk);
    rank_zqc = '0;
  endtask

  // Reset, then each rank's ZQC in its cycle of zqc_at and init done in cycle done_at
  task automatic start_init(longint done_at);
    pack_cfg();
    init_done = 1'b0;
    rst_n = 1'b0;
    run(4);
    @(negedge clk);
    rst_n = 1'b1;
    while (cycle <= done_at) begin
      for (int rank = 0; rank < PV_RANKS; rank++) rank_zqc[rank] = (cycle == zqc_at[rank]);
      init_done = (cycle >= done_at);
      @(negedge clk);
    end
    rank_zqc = '0;
    init_done = 1'b1;
  endtask

  string test_name;
  int seed;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "busy_postpones";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    pd_en = 1'b0;
    pd_idle = 64;
    t_xs = 0;
    t_cke = 8;
    gap_max = 4;
    miss_pct = 0;
    foreach (busy[rank]) begin
      busy[rank] = 1'b0;
      gap_left[rank] = 0;
      burst_left[rank] = 0;
      batch_left[rank] = 0;
      last_busy[rank] = -1;
      pd_due[rank] = 1'b0;
      pd_due_before[rank] = 1'b0;
      held[rank] = 0;
      pre_left[rank] = 0;
      act_left[rank] = 0;
      row_open[rank] = 1'b0;
      last_ref[rank] = 0;
      cke_fell[rank] = 0;
      sr_seen[rank] = 1'b0;
      credit_reported[rank] = 1'b0;
      zqc_at[rank] = 0;
    end
    case (test_name)
      "busy_postpones": test_busy_postpones();
      "idle_pulls_in": test_idle_pulls_in();
      "owed_after_busy": test_owed_after_busy();
      "all_busy_gap": test_all_busy_gap();
      "pd_short_wait": test_pd_after_pull_in(8);
      "pd_long_wait": test_pd_after_pull_in(40);
      "staggered_init": test_staggered_init();
      "ref_off_claim": test_ref_off_claim();
      "pd_requests_at_entry": test_pd_requests_at_entry();
      "pd_idle_raised": test_pd_idle_raised();
      "sr_ack_after_txs": test_sr_ack_after_txs();
      "sr_exit_tcke": test_sr_exit_tcke();
      "txs_raised_in_exit": test_txs_raised_in_exit();
      "claim_random": test_claim_random();
      default: error($sformatf("no test named %s", test_name));
    endcase
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
