  // SCHEDULING RULE TESTS
  // These tests check the pick rules from the bundle alone, so the pick model is off in them.

  // COMMAND TRACE
  typedef struct packed {
    int       cycle;
    int       phase;
    bit [3:0] opcode;
    int       bank;
    bit [1:0] kind;   // column commands
    int       entry;  // column commands
    bit       held;   // act_hold of its rank in the pick cycle
  } traced_t;

  traced_t trace[$];
  bit trace_on = 1'b0;
  int quiet_low_at = -1;  // last cycle with sch_quiet low
  bit [PV_RANKS-1:0] hold_before = '0;  // act_hold of the previous cycle

  always begin
    @(negedge clk);
    #4;
    if (running && rst_n && pwr_init_done) begin
      if (!sch_quiet) quiet_low_at = cycle;
      if (trace_on && !pwr_cmd_valid) begin
        for (int p = 0; p < PV_PHASES; p++) begin
          automatic bit [23:0] addr = sch_cmd_addr[24*p+:24];
          automatic bit column = addr[3:0] == PV_OP_RD || addr[3:0] == PV_OP_WR;
          if (!sch_cmd_valid[p]) continue;
          trace.push_back('{cycle: cycle, phase: p, opcode: addr[3:0],
                            bank: sch_cmd_rank[2*p+:2] * 16 + addr[5:4] * 4 + addr[7:6],
                            kind: column ? sch_col_kind : 2'd0,
                            entry: column ? int'(sch_col_entry) : -1,
                            held: hold_before[sch_cmd_rank[2*p+:2]]});
        end
      end
    end
    hold_before = act_hold;
  end

  function automatic int traced_time(int index);
    return 4 * trace[index].cycle + trace[index].phase;
  endfunction

  // First traced column command of a queue entry
  function automatic int traced_column(bit [1:0] kind, int entry);
    foreach (trace[i])
      if ((trace[i].opcode == PV_OP_RD || trace[i].opcode == PV_OP_WR) && trace[i].kind == kind &&
          trace[i].entry == entry)
        return i;
    return -1;
  endfunction

  task automatic rules_start();
    model_on = 1'b0;
    qos_random = 1'b0;
    trace.delete();
    trace_on = 1'b1;
  endtask

  function automatic longint column_drops();
    return u_sch.u_sch_chk.col_drops;
  endfunction

  function automatic longint act_drops();
    return u_sch.u_sch_chk.act_drops;
  endfunction

  // RANK SWITCH
  // A read to rank 0 issues at phase p, set by tRCD after its ACT, and a row-hit read to rank 1 is
  // queued one cycle before it. Only the bus rules apply across ranks: the second burst starts
  // CL after its command and at least tRTRS clocks after the first burst ends, so the second read
  // is due at T1 + ceil(n/2) + tRTRS, and never in the first read's own cycle.
  task automatic test_rank_switch_phases();
    bit [3:0] phases = '0;
    rules_start();
    for (int round = 0; round < 8; round++) begin
      int near = 5;  // rank 0, bank group 1, bank 1
      int far = 16 + 6;  // rank 1, bank group 1, bank 2
      bit [7:0] first_mask = (round < 4) ? 8'hFF : 8'h07;
      int opener, first, second, start, due_cycle;
      int act_at, first_at, second_at, expected;
      longint drops;
      timing_defaults();
      t_rcd = 20 + round % 4;
      reset_dut();
      repeat (4) step();
      opener = add_read(far, 16'h21, 7'd1, 8'hFF);
      wait_issued(opener, "rank 1 opening read");
      repeat (40) step();

      drops = column_drops();
      first = add_read(near, 16'h30, 7'd2, first_mask);
      start = cycle;
      while (!bank_open[near] && cycle - start < 200) step();
      if (!bank_open[near]) begin
        fail($sformatf("round %0d: no ACT for the rank 0 read", round));
        continue;
      end
      act_at = bank_act_at[near];
      due_cycle = (act_at + t_rcd) / 4;
      while (cycle < due_cycle - 1) step();
      second = add_read(far, 16'h21, 7'd3, 8'hFF);
      wait_issued(first, "rank 0 read");
      wait_issued(second, "rank 1 read");
      first_at = bank_rd_at[near];
      second_at = bank_rd_at[far];
      expected = first_at + half_up(first_mask) + t_rtrs;
      if (expected < 4 * (first_at / 4 + 1)) expected = 4 * (first_at / 4 + 1);
      $display("round %0d: tRCD %0d, rank 0 read at %0d (phase %0d, %0d beats), rank 1 read at %0d, due %0d",
               round, t_rcd, first_at, first_at % 4, $countones(first_mask), second_at, expected);
      if (first_at != act_at + t_rcd)
        fail($sformatf("round %0d: rank 0 read at %0d, legal from %0d", round, first_at,
                       act_at + t_rcd));
      else phases[first_at%4] = 1'b1;
      if (second_at != expected)
        fail($sformatf("round %0d: rank 1 read at %0d after the rank 0 read at phase %0d, due at %0d",
                       round, second_at, first_at % 4, expected));
      if (column_drops() != drops)
        fail($sformatf("round %0d: %0d column picks dropped", round, column_drops() - drops));
    end
    if (phases != 4'hF) fail($sformatf("rank 0 read phases covered %b, expected all four", phases));
    drain(ISSUE_BOUND);
  endtask

  // ACT BEHIND THE COLUMN COMMAND
  // Reads to two closed banks of rank 0 in different bank groups, with tRRD_S equal to tRCD. The
  // first read's RD and the second bank's ACT become legal at the same time, T = ACT + tRCD. The
  // RD takes its phase, and the ACT takes the next phase, which is in the next cycle when the RD
  // is at phase 3. Either way the ACT is due at T + 1.
  task automatic test_act_behind_col_phase3();
    int last_phase_rounds = 0;
    rules_start();
    for (int round = 0; round < 8; round++) begin
      int x_bank = 0;  // bank group 0
      int y_bank = 4;  // bank group 1
      int x, y;
      int x_act, x_rd, y_act;
      longint col_before, act_before;
      timing_defaults();
      t_rcd = 10 + round % 4;
      t_rrd_s = t_rcd;
      t_rrd_l = t_rcd;
      reset_dut();
      repeat (4) step();
      col_before = column_drops();
      act_before = act_drops();
      x = add_read(x_bank, 16'h11 + 16'(round), 7'd1, (round < 4) ? 8'hFF : 8'h3C);
      step();
      y = add_read(y_bank, 16'h12 + 16'(round), 7'd2, 8'hFF);
      wait_issued(x, "first read");
      wait_issued(y, "second read");
      x_act = bank_act_at[x_bank];
      x_rd = bank_rd_at[x_bank];
      y_act = bank_act_at[y_bank];
      $display("round %0d: tRCD %0d, ACT at %0d, RD at %0d (phase %0d), second ACT at %0d", round,
               t_rcd, x_act, x_rd, x_rd % 4, y_act);
      if (y_act <= x_act) begin
        fail($sformatf("round %0d: the second bank was activated first", round));
        continue;
      end
      if (x_rd != x_act + t_rcd)
        fail($sformatf("round %0d: RD at %0d, legal from %0d", round, x_rd, x_act + t_rcd));
      else if (x_rd % 4 == 3) last_phase_rounds++;
      if (y_act != x_act + t_rcd + 1)
        fail($sformatf("round %0d: second ACT at %0d with the RD at phase %0d, due at %0d", round,
                       y_act, x_rd % 4, x_act + t_rcd + 1));
      if (act_drops() != act_before)
        fail($sformatf("round %0d: %0d ACT picks dropped", round, act_drops() - act_before));
      if (column_drops() != col_before)
        fail($sformatf("round %0d: %0d column picks dropped", round, column_drops() - col_before));
    end
    if (last_phase_rounds == 0) fail("no round put the RD and the ACT at phase 3");
    drain(ISSUE_BOUND);
  endtask

  // RMW READ AND CAPPED WRITE UNDER A READ STREAM
  // Row-hit reads to rank 0 never run out. A capped write and an RMW entry wait on rank 1.
  // Bounds: the capped write is picked ahead of every younger read as soon as its ACT, tRCD and
  // the read-to-write turnaround allow, which takes a few tens of cycles, so it must issue
  // within AGE_CAP. The RMW read is eligible in read mode but reaches the top tier only at the
  // age cap, so it must issue within 2 x AGE_CAP. Its write follows the fill return, about ten
  // cycles later, already capped, so it must issue within 3 x AGE_CAP.
  task automatic test_rmw_and_capped_write_under_reads();
    int reads = 0, empty_cycles = 0, column = 0;
    rules_start();
    age_cap = 128;
    reset_dut();
    repeat (4) step();
    for (int round = 0; round < 4; round++) begin
      int rmw, capped, start;
      int rmw_read_at = -1, capped_at = -1, rmw_write_at = -1;
      for (int n = 0; n < 4 * age_cap; n++) begin
        while (rq_count() < 16) begin
          int bank = (column % 4) * 4;
          if (add_read(bank, 16'h40, 7'(column / 4), 8'hFF) < 0) break;
          reads++;
          column++;
        end
        if (n == 100) begin
          rmw = add_rmw(16 + 5, 16'h7 + 16'(round), 7'd3, 8'h0F, 8'h03);
          capped = add_write(16 + 9, 16'h2 + 16'(round), 7'd4, 8'hFF);
          wq[capped].capped = 1'b1;
          start = cycle;
        end
        step();
        if (n < 100) continue;
        if (rq_count() == 0) empty_cycles++;
        if (rmw_read_at < 0 && !wq[rmw].rmw) rmw_read_at = cycle - start;
        if (capped_at < 0 && !wq[capped].valid) capped_at = cycle - start;
        if (rmw_write_at < 0 && !wq[rmw].valid) rmw_write_at = cycle - start;
      end
      $display("round %0d: capped write after %0d cycles, RMW read after %0d, its write after %0d",
               round, capped_at, rmw_read_at, rmw_write_at);
      if (capped_at < 0 || capped_at > age_cap)
        fail($sformatf("round %0d: capped write waited %0d cycles, bound %0d", round, capped_at,
                       age_cap));
      if (rmw_read_at < 0 || rmw_read_at > 2 * age_cap)
        fail($sformatf("round %0d: RMW read waited %0d cycles, bound %0d", round, rmw_read_at,
                       2 * age_cap));
      if (rmw_write_at < 0 || rmw_write_at > 3 * age_cap)
        fail($sformatf("round %0d: RMW entry's write waited %0d cycles, bound %0d", round,
                       rmw_write_at, 3 * age_cap));
    end
    if (empty_cycles != 0) fail($sformatf("the read stream ran dry in %0d cycles", empty_cycles));
    drain(ISSUE_BOUND);
    $display("%0d reads queued, %0d issued, longest read wait %0d cycles", reads, rd_issued,
             rd_latency_max);
    if (rd_issued != reads) fail($sformatf("%0d reads issued of %0d", rd_issued, reads));
  endtask

  // UPDATE STOP
  // reg_upd_stop is raised with both queues holding requests. From the next cycle nothing may
  // issue and sch_quiet must be high within three cycles. Once the stop falls, every request
  // issues exactly once.
  task automatic test_update_stop_both_queues();
    int reads = 0, writes = 0, rmws = 0;
    rules_start();
    reset_dut();
    repeat (4) step();
    for (int round = 0; round < 6; round++) begin
      int stop_at, release_at, late = 0;
      for (int n = 0; n < 24; n++) begin
        int bank = $urandom_range(1, 0) * 16 + $urandom_range(15, 0);
        bit [15:0] row = 16'($urandom_range(3, 0));
        if (add_read(bank, row, $urandom_range(127, 0), random_mask()) >= 0) reads++;
        if (n % 2 == 0 && add_write(bank, row, $urandom_range(127, 0), random_mask()) >= 0)
          writes++;
        if (n % 8 == 0 && add_rmw(bank, row, $urandom_range(127, 0), 8'hF0, 8'h30) >= 0) rmws++;
      end
      repeat (2 + 7 * round) step();
      reg_upd_stop = 1'b1;
      stop_at = cycle;
      repeat (60) step();
      if (rq_count() == 0 || wq_count() == 0)
        fail($sformatf("round %0d: %0d reads and %0d writes queued under the stop", round,
                       rq_count(), wq_count()));
      reg_upd_stop = 1'b0;
      release_at = cycle;
      foreach (trace[i]) if (trace[i].cycle > stop_at && trace[i].cycle < release_at) late++;
      if (late != 0)
        fail($sformatf("round %0d: %0d commands issued under reg_upd_stop", round, late));
      if (quiet_low_at >= stop_at + 3)
        fail($sformatf("round %0d: sch_quiet low in cycle %0d, stop raised in cycle %0d", round,
                       quiet_low_at, stop_at));
      drain(ISSUE_BOUND);
      trace.delete();
    end
    $display("%0d RD of %0d reads, %0d WR of %0d writes, %0d RMW reads of %0d", rd_issued, reads,
             wr_issued, writes + rmws, rmw_issued, rmws);
    if (rd_issued != reads || wr_issued != writes + rmws || rmw_issued != rmws)
      fail("requests issued differ from requests queued");
  endtask

  // CAPPED READ IN WRITE MODE
  // Capped row-hit writes to rank 1 keep the write queue above the high watermark. A capped
  // row-hit read to rank 0 then waits only for its turn. Bound: 30 cycles covers one write, the
  // pick pipeline and the rank switch, about 6 cycles here. The 44 capped writes that are older
  // than the read need at least 44 cycles of data bus, so a pick by age alone misses the bound.
  task automatic test_capped_turns();
    int worst = 0;
    rules_start();
    age_cap = 1000;
    reset_dut();
    repeat (4) step();
    begin
      int opener = add_read(0, 16'h5, 7'd0, 8'hFF);
      wait_issued(opener, "opening read");
    end
    for (int round = 0; round < 6; round++) begin
      int read = -1, start = 0, waited = -1;
      for (int n = 0; n < 460; n++) begin
        while (wq_count() < 44) begin
          int bank = 16 + $urandom_range(15, 0);
          int e = add_write(bank, 16'h3, $urandom_range(127, 0), 8'hFF);
          if (e < 0) break;
          wq[e].capped = 1'b1;
        end
        if (n == 60) begin
          read = add_read(0, 16'h5, 7'(1 + round), 8'hFF);
          rq[read].capped = 1'b1;
          start = cycle;
        end
        step();
        if (read >= 0 && waited < 0 && !rq[read].valid) waited = rd_seen_at[0] - start;
      end
      $display("round %0d: capped read issued after %0d cycles, %0d writes so far", round, waited,
               wr_issued);
      if (waited < 0 || waited > 30)
        fail($sformatf("round %0d: capped read waited %0d cycles in write mode, bound 30", round,
                       waited));
      if (waited > worst) worst = waited;
    end
    drain(ISSUE_BOUND);
    $display("worst capped read wait %0d cycles", worst);
  endtask

  // STARVATION GUARD IN EITHER MODE
  // Narrow ACTs to new rows keep rank 0's window full, and a capped 8-sector read to a closed
  // bank becomes the guard. Plain writes wait below the high watermark meanwhile, and once the
  // guard is up, capped writes to rank 0 arrive one a cycle and start write mode. Ranks 1 to 3
  // take single-sector ACTs, which their windows never refuse. A long tFAW keeps the guard up
  // long enough for write mode to start under it.
  // Bound: one tFAW after the guard starts, every ACT older than the guard has left the window,
  // and 8 more cycles cover the pick pipeline, tRRD and a phase behind a column command.
  // Every ACT to ranks 1 to 3 needs a PRE and tRP first, and the mode switch holds back those of
  // the other mode, so a short hold can pass without one. A round is judged from 16 held cycles,
  // and the rounds together must show some.
  // The capped read arrives when rank 0's window will not have room for eight sectors for at
  // least GUARD_ROOM_WAIT device clocks, so that the guard lasts long enough for write mode.
  localparam int GUARD_ROOM_WAIT = 80;

  // Device clocks until rank 0's window has room for eight more sectors, if no ACT is added
  function automatic int rank0_room_wait();
    int now = 4 * cycle;
    int held = 0;
    foreach (act_history[0][i])
      if (act_history[0][i].time_at > now - t_faw) held += act_history[0][i].cost;
    foreach (act_history[0][i]) begin
      if (held + 8 <= PV_ACT_BUDGET) break;
      if (act_history[0][i].time_at <= now - t_faw) continue;
      held -= act_history[0][i].cost;
      if (held + 8 <= PV_ACT_BUDGET) return act_history[0][i].time_at + t_faw - now;
    end
    return 0;
  endfunction

  function automatic int add_rank0_write(bit capped);
    int bank = $urandom_range(11, 0);
    int e;
    if (bank_open[bank])
      e = add_write(bank, bank_row[bank], $urandom_range(127, 0), bank_sectors[bank]);
    else e = add_write(bank, next_row[bank] + 16'h800, $urandom_range(127, 0), 8'h0F);
    if (e >= 0) wq[e].capped = capped;
    return e;
  endfunction

  task automatic test_guard_either_mode();
    int guarded = 0, writes_seen = 0, write_rounds = 0, others_seen = 0;
    int bound;
    rules_start();
    t_faw = 160;
    age_cap = 1000;
    bound = t_faw / 4 + 8;
    for (int b = 0; b < PV_BANKS; b++) next_row[b] = 16'h100;
    reset_dut();
    repeat (4) step();
    for (int round = 0; round < 8; round++) begin
      int wide_bank = 12 + round % 4;
      int wide = -1, wide_at = 0, hold_at = -1, act_at = -1, acts;
      int rank0_acts = 0, other_acts = 0, wrs = 0, unheld = 0;
      trace.delete();
      for (int n = 0; n < 900 && act_at < 0; n++) begin
        while (rq_count() < 48) begin
          int rank = $urandom_range(1, 0) ? 0 : $urandom_range(3, 1);
          int bank = rank * 16 + (rank == 0 ? $urandom_range(11, 0) : $urandom_range(15, 0));
          bit [7:0] mask = (rank == 0) ? ($urandom_range(1, 0) ? 8'h0F : 8'hF0) :
                                         8'd1 << $urandom_range(7, 0);
          if (add_read(bank, next_row[bank], $urandom_range(127, 0), mask) < 0) break;
          next_row[bank]++;
        end
        if (n >= 200 && wq_count() < 28) begin
          if (n % 2 == 0) void'(add_rank0_write(1'b0));
          else begin
            int bank = $urandom_range(3, 1) * 16 + $urandom_range(15, 0);
            void'(add_write(bank, next_row[bank] + 16'h800, $urandom_range(127, 0),
                            8'd1 << $urandom_range(7, 0)));
          end
        end
        if (wide < 0 && n >= 300 && (rank0_room_wait() >= GUARD_ROOM_WAIT || n == 600)) begin
          wide = add_read(wide_bank, next_row[wide_bank], 7'd9, 8'hFF);
          next_row[wide_bank]++;
          rq[wide].capped = 1'b1;
          wide_at = cycle;
          acts = act_seen[wide_bank];
        end
        if (hold_at >= 0 && wq_count() < 44) void'(add_rank0_write(1'b1));
        step();
        if (wide < 0) continue;
        if (hold_at < 0 && act_hold[0] && act_seen[wide_bank] == acts) begin
          hold_at = cycle;
          trace.delete();
        end
        if (act_seen[wide_bank] != acts) act_at = act_seen_at[wide_bank];
      end
      if (act_at < 0) begin
        fail($sformatf("round %0d: the capped 8-sector read got no ACT", round));
        break;
      end

      // Writes drain with reads to ranks 1 to 3 still coming
      begin
        int start = cycle;
        while (wq_count() > 0 && cycle - start < 3000) begin
          while (rq_count() < 32) begin
            int bank = $urandom_range(3, 1) * 16 + $urandom_range(15, 0);
            if (add_read(bank, next_row[bank], $urandom_range(127, 0), 8'h0F) < 0) break;
            next_row[bank]++;
          end
          step();
        end
        if (wq_count() > 0) fail($sformatf("round %0d: %0d writes left", round, wq_count()));
      end

      if (hold_at < 0) begin
        $display("round %0d: ACT after %0d cycles without the guard", round, act_at - wide_at);
        continue;
      end
      guarded++;
      foreach (trace[i]) begin
        if (trace[i].cycle >= act_at) continue;
        if (trace[i].opcode == PV_OP_WR) wrs++;
        if (trace[i].opcode != PV_OP_ACT) continue;
        if (trace[i].bank / 16 != 0) other_acts++;
        else if (trace[i].bank != wide_bank && trace[i].cycle > hold_at) begin
          if (trace[i].held) begin
            rank0_acts++;
            $display("round %0d: ACT to rank 0 bank %0d in cycle %0d under the guard", round,
                     trace[i].bank % 16, trace[i].cycle);
          end else begin
            unheld++;
            $display("round %0d: ACT to rank 0 bank %0d in cycle %0d, picked with the guard down",
                     round, trace[i].bank % 16, trace[i].cycle);
          end
        end
      end
      writes_seen += wrs;
      others_seen += other_acts;
      if (wrs > 0) write_rounds++;
      $display("round %0d: guard from cycle %0d, 8-sector ACT %0d cycles later, %0d ACTs to ranks 1 to 3, %0d WR, %0d rank 0 ACTs picked with the guard down",
               round, hold_at - 1, act_at - (hold_at - 1), other_acts, wrs, unheld);
      if (act_at - (hold_at - 1) > bound)
        fail($sformatf("round %0d: guarded ACT %0d cycles after the guard started, bound %0d",
                       round, act_at - (hold_at - 1), bound));
      if (rank0_acts != 0)
        fail($sformatf("round %0d: %0d other ACTs to rank 0 while the guard held", round,
                       rank0_acts));
      if (act_at - hold_at >= 16 && other_acts == 0)
        fail($sformatf("round %0d: no ACT to ranks 1 to 3 in the %0d cycles of the guard", round,
                       act_at - hold_at));
    end
    drain(ISSUE_BOUND);
    $display("%0d of 8 rounds reached the guard, %0d of them with %0d WR under it", guarded,
             write_rounds, writes_seen);
    if (guarded < 4) fail($sformatf("only %0d rounds reached the guard", guarded));
    if (others_seen == 0) fail("no ACT to ranks 1 to 3 while the guard held");
    if (write_rounds < 2)
      fail($sformatf("WR issued under the guard in %0d rounds, so write mode was not shown",
                     write_rounds));
  endtask

  // TIERS WITHIN ONE QUEUE
  // Three ready row hits in bank groups 0, 1 and 2 of rank 0 are released together: the oldest
  // of the low class, then one of the high class, then a capped one of the low class. Their
  // column commands must follow age cap, then class, then age.
  task automatic tier_round(bit write);
    int banks[3];
    int entries[3];
    int at[3];
    bit [1:0] kind = write ? PV_KIND_WR : PV_KIND_RD;
    for (int n = 0; n < 3; n++) begin
      int opener;
      banks[n] = n * 4 + write;
      opener = add_read(banks[n], 16'h10, 7'd0, 8'hFF);
      wait_issued(opener, "opening read");
    end
    pwr_block_next[0] = 1'b1;
    repeat (4) step();
    for (int n = 0; n < 3; n++) begin
      entries[n] = write ? add_write(banks[n], 16'h10, 7'(8 + n), 8'h0F) :
                           add_read(banks[n], 16'h10, 7'(8 + n), 8'h0F);
      if (write) begin
        wq[entries[n]].qos = (n == 1) ? 4'd12 : 4'd1;
        wq[entries[n]].capped = (n == 2);
      end else begin
        rq[entries[n]].qos = (n == 1) ? 4'd12 : 4'd1;
        rq[entries[n]].capped = (n == 2);
      end
      repeat (3) step();
    end
    trace.delete();
    pwr_block_next[0] = 1'b0;
    drain(2000);
    for (int n = 0; n < 3; n++) begin
      int index = traced_column(kind, entries[n]);
      at[n] = (index < 0) ? -1 : traced_time(index);
    end
    $display("%s: oldest at %0d, high class at %0d, capped at %0d", write ? "WR" : "RD", at[0],
             at[1], at[2]);
    if (at[0] < 0 || at[1] < 0 || at[2] < 0)
      fail($sformatf("%s: a request did not issue", write ? "WR" : "RD"));
    else if (!(at[2] < at[1] && at[1] < at[0]))
      fail($sformatf("%s: order is not age cap, class, age", write ? "WR" : "RD"));
  endtask

  task automatic test_tier_masks();
    rules_start();
    class_thr = 8;
    wm_high = 2;
    wm_low = 1;
    reset_dut();
    repeat (4) step();
    tier_round(1'b0);
    tier_round(1'b1);
  endtask
