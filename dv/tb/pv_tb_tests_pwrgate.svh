  // POWER GATES UNDER DENSE TRAFFIC

  bit        gate_on;
  pv_axi_txn gate_sent[$];

  // Rank rules over the whole command log
  int     gate_refs;
  int     gate_pdx;
  int     gate_srx;
  int     gate_prea_refs;           // REFs whose rank got a PREA first
  int     gate_pd_given_up;         // power-down entries given up after their PREA
  longint gate_down_min;            // shortest PDE to PDX or SRE to SRX, nCK
  longint gate_exit_min;            // shortest PDX to the rank's next command, nCK
  longint gate_ref_gap[$];          // REF's tRFC end to the rank's next command, nCK
  bit     gate_ref_gap_sched[$];    // that command came from the scheduler

  function void gate_fail(string msg);
    tb_fail("pwrgate", msg);
  endfunction

  function bit gate_sched_op(bit [3:0] op);
    return op == PV_OP_ACT || op == PV_OP_PRE || op == PV_OP_RD || op == PV_OP_WR;
  endfunction

  // After a PREA only REF, PDE, SRE or PREA may reach its rank, nothing reaches a rank inside tRFC,
  // tXP or tXS, and a rank that is down takes only its PDX or SRX. Gaps are kept for REFs in lo..hi.
  // With power-down on, a PREA may also be followed by requests, because a power-down entry is
  // given up after its PREA when a request arrives, and a PREA from ports alone looks the same.
  function void gate_check_log(longint lo = 0, longint hi = 64'h7FFF_FFFF_FFFF, bit pd_give_up = 0);
    longint   ready[4];
    string    ready_rule[4];
    bit       closing[4];
    bit [3:0] down_op[4];
    longint   down_at[4];
    longint   ref_end[4];
    bit       ref_open[4];
    bit       exit_open[4];
    longint   exit_at[4];
    gate_refs = 0;
    gate_pdx = 0;
    gate_srx = 0;
    gate_prea_refs = 0;
    gate_pd_given_up = 0;
    gate_down_min = 64'h7FFF_FFFF_FFFF;
    gate_exit_min = 64'h7FFF_FFFF_FFFF;
    gate_ref_gap.delete();
    gate_ref_gap_sched.delete();
    for (int r = 0; r < 4; r++) begin
      ready[r] = 0;
      ready_rule[r] = "";
      closing[r] = 0;
      down_op[r] = PV_OP_NOP;
      ref_open[r] = 0;
      exit_open[r] = 0;
    end

    foreach (cmd_log[i]) begin
      pv_cmd_rec c = cmd_log[i];
      int r = c.rank;

      // Measurements
      if (ref_open[r]) begin
        gate_ref_gap.push_back(c.t - ref_end[r]);
        gate_ref_gap_sched.push_back(gate_sched_op(c.op));
        ref_open[r] = 0;
      end
      if (exit_open[r]) begin
        if (c.t - exit_at[r] < gate_exit_min) gate_exit_min = c.t - exit_at[r];
        exit_open[r] = 0;
      end

      // Rank down
      if (down_op[r] != PV_OP_NOP) begin
        bit [3:0] exit_op = down_op[r] == PV_OP_PDE ? PV_OP_PDX : PV_OP_SRX;
        if (c.op != exit_op) begin
          gate_fail($sformatf("opcode %0d to rank %0d at %0d, down since %0d", c.op, r, c.t, down_at[r]));
          continue;
        end
        if (c.t - down_at[r] < tm.tcke)
          gate_fail($sformatf("exit of rank %0d at %0d, %0d nCK after its entry, tCKE %0d", r, c.t, c.t - down_at[r], tm.tcke));
        if (c.t - down_at[r] < gate_down_min) gate_down_min = c.t - down_at[r];
        if (c.op == PV_OP_PDX) begin
          gate_pdx++;
          ready[r] = c.t + tm.txp;
          ready_rule[r] = "tXP";
          exit_open[r] = 1;
          exit_at[r] = c.t;
        end else begin
          gate_srx++;
          ready[r] = c.t + tm.txs;
          ready_rule[r] = "tXS";
        end
        down_op[r] = PV_OP_NOP;
        continue;
      end

      // Rank up
      if (c.t < ready[r])
        gate_fail($sformatf("opcode %0d to rank %0d at %0d inside %s, legal from %0d", c.op, r, c.t, ready_rule[r], ready[r]));
      if (closing[r] && gate_sched_op(c.op) && pd_give_up) begin
        gate_pd_given_up++;
        closing[r] = 0;
      end
      if (closing[r] && gate_sched_op(c.op))
        gate_fail($sformatf("opcode %0d to rank %0d at %0d, after its PREA and before its REF, PDE or SRE", c.op, r, c.t));
      case (c.op)
        PV_OP_PREA: closing[r] = 1;
        PV_OP_REF: begin
          gate_prea_refs += closing[r];
          closing[r] = 0;
          ready[r] = c.t + tm.trfc;
          ready_rule[r] = "tRFC";
          if (c.t / 4 >= lo && c.t / 4 <= hi) begin
            ref_open[r] = 1;
            ref_end[r] = c.t + tm.trfc;
          end
          gate_refs++;
        end
        PV_OP_PDE, PV_OP_SRE: begin
          closing[r] = 0;
          down_op[r] = c.op;
          down_at[r] = c.t;
        end
        default: ;
      endcase
    end
  endfunction

  // First log index at or after nCK t
  function int gate_index_at(longint t);
    int lo = 0;
    int hi = cmd_log.size();
    while (lo < hi) begin
      int mid = (lo + hi) / 2;
      if (cmd_log[mid].t < t) lo = mid + 1;
      else hi = mid;
    end
    return lo;
  endfunction

  function int gate_count_between(longint first_cycle, longint last_cycle);
    return gate_index_at(4 * (last_cycle + 1)) - gate_index_at(4 * first_cycle);
  endfunction

  // Every port busy with reads and writes over every rank, each burst kept
  task gate_traffic(input int write_pct, input int backlog);
    while (gate_on) begin
      for (int p = 0; p < 4; p++)
        if (mst[p].ar_queue.size() + mst[p].aw_queue.size() < backlog) begin
          pv_axi_txn txn = rand_txn(p, chance(write_pct));
          gate_sent.push_back(txn);
          send(txn);
        end
      @(posedge vif.clk);
    end
  endtask

  function void gate_stats(longint values[$], output longint low, output real mean, output longint high);
    real sum = 0;
    low = 0;
    high = 0;
    mean = 0;
    if (values.size() == 0) return;
    low = values[0];
    high = values[0];
    foreach (values[i]) begin
      if (values[i] < low) low = values[i];
      if (values[i] > high) high = values[i];
      sum += real'(values[i]);
    end
    mean = sum / real'(values.size());
  endfunction

  function int gate_ref_total();
    return dev.ref_count[0] + dev.ref_count[1] + dev.ref_count[2] + dev.ref_count[3];
  endfunction

  // Waits for the next command of one of the opcodes on a rank (any rank when rank is negative)
  task gate_wait_op(input int rank, input bit [3:0] op_a, input bit [3:0] op_b, input int limit, output bit found);
    int seen = cmd_log.size();
    int waited = 0;
    found = 0;
    while (!found && waited < limit) begin
      @(posedge vif.clk);
      waited++;
      while (seen < cmd_log.size()) begin
        pv_cmd_rec c = cmd_log[seen];
        seen++;
        if ((rank < 0 || c.rank == rank) && (c.op == op_a || c.op == op_b)) found = 1;
      end
    end
  endtask

  // REFRESH UNDER DENSE TRAFFIC

  // Seed 1 keeps the device refresh interval, seeds 2 and 3 shorten tREFI for more refresh load
  task test_pwrgate_ref_dense();
    int want = 44;
    int refs_at_start;
    longint start_cycle;
    longint stop_cycle;
    longint gaps_all[$];
    longint gaps_sched[$];
    longint low;
    longint high;
    real mean;
    int commands;
    int rank_refs[4] = '{0, 0, 0, 0};
    case (seed % 3)
      2: begin
        tm.trefi = 400;
        tm.trfc = 120;
        tm.txs = 136;
      end
      0: tm.trefi = 1024;
      default: ;
    endcase
    watchdog_limit = 2000000;
    log_cmds = 1;
    tb_start();
    set_ports(90, 90, 1);
    row_span = 8;
    col_span = 32;
    mask_pct = 30;

    start_cycle = now_cycle;
    refs_at_start = gate_ref_total();
    gate_on = 1;
    fork
      gate_traffic(40, 8);
    join_none
    while (gate_ref_total() - refs_at_start < want || now_cycle - start_cycle < 20000) @(posedge vif.clk);
    gate_on = 0;
    wait fork;
    stop_cycle = now_cycle;
    wait_idle(400000);
    settle();
    gate_check_log(start_cycle, stop_cycle);
    foreach (gate_ref_gap[i]) begin
      gaps_all.push_back(gate_ref_gap[i]);
      if (gate_ref_gap_sched[i]) gaps_sched.push_back(gate_ref_gap[i]);
    end
    commands = gate_count_between(start_cycle, stop_cycle);
    for (int i = gate_index_at(4 * start_cycle); i < gate_index_at(4 * (stop_cycle + 1)); i++)
      if (cmd_log[i].op == PV_OP_REF) rank_refs[cmd_log[i].rank]++;
    $display("MEASURE pwrgate_ref_dense tREFI %0d tRFC %0d nCK: %0d REFs (%0d %0d %0d %0d by rank) in %0d cycles of traffic, %0.1f commands per 1,000 cycles, %0d bursts",
             tm.trefi, tm.trfc, rank_refs[0] + rank_refs[1] + rank_refs[2] + rank_refs[3], rank_refs[0], rank_refs[1],
             rank_refs[2], rank_refs[3], stop_cycle - start_cycle, 1000.0 * real'(commands) / real'(stop_cycle - start_cycle),
             gate_sent.size());
    gate_stats(gaps_all, low, mean, high);
    $display("MEASURE pwrgate_ref_dense %0d of %0d REFs in the log came after a PREA of their rank", gate_prea_refs, gate_refs);
    $display("MEASURE pwrgate_ref_dense tRFC end to next command of the rank, %0d REFs: min %0.2f mean %0.2f max %0.2f cycles",
             gaps_all.size(), real'(low) / 4.0, mean / 4.0, real'(high) / 4.0);
    gate_stats(gaps_sched, low, mean, high);
    $display("MEASURE pwrgate_ref_dense same, next command from the scheduler, %0d REFs: min %0.2f mean %0.2f max %0.2f cycles",
             gaps_sched.size(), real'(low) / 4.0, mean / 4.0, real'(high) / 4.0);
    if (rank_refs[0] + rank_refs[1] + rank_refs[2] + rank_refs[3] < 40) tb_fail("test", "fewer than 40 REFs under traffic");
    if (gaps_sched.size() < 20) tb_fail("test", $sformatf("only %0d REFs were followed by traffic", gaps_sched.size()));
  endtask

  // POWER-DOWN IN BURSTS

  pv_axi_txn gate_probes[$];

  function pv_axi_txn gate_rank_txn(int rank, bit is_write);
    bit [34:0] a = addr_of(rank, rand_range(0, 3), rand_range(0, 3), rand_range(0, 7), rand_range(0, 31));
    bit [7:0] mask = 0;
    if (is_write) return make_write(rank, a, rand_range(0, 1), 5, PV_BURST_INCR, 0, 8'(rand_range(0, 3)), chance(15));
    if (chance(40)) mask = 8'(rand32()) | 8'h01;
    return make_read(rank, a, rand_range(0, 1), 5, PV_BURST_INCR, {16'(rand32()), mask}, 8'(rand_range(0, 3)));
  endfunction

  task gate_wait_done(input pv_axi_txn txns[$], input int limit);
    int waited = 0;
    bit open = 1;
    while (open && waited < limit) begin
      open = 0;
      foreach (txns[i]) if (txns[i].t_done < 0) open = 1;
      if (open) begin
        @(posedge vif.clk);
        waited++;
      end
    end
    if (open) tb_fail("test", $sformatf("a burst did not complete in %0d cycles", limit));
  endtask

  // Traffic to one rank stops, and a read follows the PREA or PDE of the entry at a random distance
  task gate_pd_rank(input int rank, input int rounds);
    for (int round = 0; round < rounds; round++) begin
      pv_axi_txn burst[$];
      pv_axi_txn probe;
      int mode = rand_range(0, 2);
      bit found;

      // Burst
      for (int i = rand_range(1, 8); i > 0; i--) begin
        pv_axi_txn txn = gate_rank_txn(rank, chance(25));
        burst.push_back(txn);
        send(txn);
        if (chance(50)) @(posedge vif.clk);
      end
      gate_wait_done(burst, 20000);

      // Entry, then the probe read
      if (mode == 0) gate_wait_op(rank, PV_OP_PREA, PV_OP_PDE, 4000, found);
      else gate_wait_op(rank, PV_OP_PDE, PV_OP_PDE, 4000, found);
      if (!found) tb_fail("test", $sformatf("rank %0d did not start a power-down entry", rank));
      case (mode)
        0: repeat (rand_range(0, 9)) @(posedge vif.clk);
        1: repeat (rand_range(0, 2)) @(posedge vif.clk);
        default: repeat (rand_range(20, 300)) @(posedge vif.clk);
      endcase
      probe = gate_rank_txn(rank, 0);
      gate_probes.push_back(probe);
      burst.delete();
      burst.push_back(probe);
      send(probe);
      gate_wait_done(burst, 20000);
    end
  endtask

  // For a read to a rank that is otherwise idle: PDE cycle of the entry it met, its first command
  // to the rank and its first ACT, RD or WR to its bank, as cycles, -1 when absent
  task gate_probe_times(input pv_axi_txn txn, output longint pde, output longint first, output longint serve,
                        output bit down);
    int rank = txn.addr[34:33];
    int bank = bank_of_line(txn.addr[34:6]);
    int start = gate_index_at(4 * txn.t_addr);
    pde = -1;
    first = -1;
    serve = -1;
    down = 0;
    for (int i = start; i < cmd_log.size() && serve < 0; i++) begin
      pv_cmd_rec c = cmd_log[i];
      if (c.rank != rank) continue;
      if (first < 0 && c.op != PV_OP_PREA && c.op != PV_OP_PDE) first = c.t / 4;
      if (c.op == PV_OP_PDE && first < 0) pde = c.t / 4;
      if (gate_sched_op(c.op) && c.bank == bank) serve = c.t / 4;
    end
    if (first < 0) first = serve;
    for (int i = start - 1; i >= 0 && pde < 0; i--) begin
      pv_cmd_rec c = cmd_log[i];
      if (c.rank != rank) continue;
      if (c.op == PV_OP_PDX || gate_sched_op(c.op)) break;
      if (c.op == PV_OP_PDE) begin
        pde = c.t / 4;
        down = 1;
      end
    end
  endtask

  task test_pwrgate_pd_bursts();
    int rounds = 70;
    longint down_first[$];
    longint down_serve[$];
    longint near_serve[9][$];
    longint low;
    longint high;
    real mean;
    tm.pd_en = 1;
    tm.pd_idle = 2 + seed % 4;
    tm.txp = 6 + 2 * (seed % 3);
    tm.tcke = 4 + 2 * (seed % 3);
    tm.age_cap = 64;
    watchdog_limit = 2000000;
    log_cmds = 1;
    tb_start();
    set_ports(100, 100, 0);
    for (int r = 0; r < 4; r++) begin
      automatic int rank = r;
      fork
        gate_pd_rank(rank, rounds);
      join_none
    end
    wait fork;
    wait_idle(100000);
    settle();
    gate_check_log(0, 64'h7FFF_FFFF_FFFF, 1);

    foreach (gate_probes[i]) begin
      longint pde, first, serve;
      bit down;
      gate_probe_times(gate_probes[i], pde, first, serve, down);
      if (serve < 0) begin
        tb_fail("test", $sformatf("%s has no command on the DFI", gate_probes[i].describe()));
        continue;
      end
      if (down) begin
        down_first.push_back(first - gate_probes[i].t_addr);
        down_serve.push_back(serve - gate_probes[i].t_addr);
      end
      if (pde >= 0 && gate_probes[i].t_addr - pde >= -4 && gate_probes[i].t_addr - pde <= 4)
        near_serve[gate_probes[i].t_addr - pde + 4].push_back(serve - gate_probes[i].t_addr);
    end

    $display("MEASURE pwrgate_pd_bursts PD_IDLE %0d tXP %0d tCKE %0d: %0d PDE (%0d %0d %0d %0d by rank), %0d PDX, shortest PDE to PDX %0d nCK, shortest PDX to next command %0d nCK, %0d entries given up after their PREA",
             tm.pd_idle, tm.txp, tm.tcke, dev.pde_count[0] + dev.pde_count[1] + dev.pde_count[2] + dev.pde_count[3], dev.pde_count[0], dev.pde_count[1], dev.pde_count[2],
             dev.pde_count[3], gate_pdx, gate_down_min, gate_exit_min, gate_pd_given_up);
    gate_stats(down_first, low, mean, high);
    $display("MEASURE pwrgate_pd_bursts %0d reads to a powered-down rank, AR to first command (PDX): min %0d mean %0.1f max %0d cycles",
             down_first.size(), low, mean, high);
    gate_stats(down_serve, low, mean, high);
    $display("MEASURE pwrgate_pd_bursts same %0d reads, AR to their first ACT, RD or WR: min %0d mean %0.1f max %0d cycles",
             down_serve.size(), low, mean, high);
    for (int k = 0; k < 9; k++) begin
      gate_stats(near_serve[k], low, mean, high);
      $display("MEASURE pwrgate_pd_bursts AR %0d cycles from the PDE: %0d reads, AR to first ACT, RD or WR min %0d mean %0.1f max %0d cycles",
               k - 4, near_serve[k].size(), low, mean, high);
    end
    if (dev.pde_count[0] + dev.pde_count[1] + dev.pde_count[2] + dev.pde_count[3] < 200)
      tb_fail("test", "fewer than 200 power-down entries");
    if (near_serve[4].size() == 0) tb_fail("test", "no read arrived in the cycle of a PDE");
    if (down_first.size() < 50) tb_fail("test", $sformatf("only %0d reads met a powered-down rank", down_first.size()));
  endtask

  // SELF-REFRESH UNDER TRAFFIC

  // The seed sets the load, from every port saturated, which fills the queues before the acknowledge,
  // to light traffic that leaves room for requests accepted in self-refresh
  task test_pwrgate_sr_traffic();
    int rounds = 8;
    longint ack_rise[$];
    longint req_fall[$];
    longint ack_fall[$];
    longint entry_time[$];
    longint exit_time[$];
    longint probe_wait[$];
    longint req_rise[$];
    pv_axi_txn probes[$];
    int in_sr = 0;
    int through_sr = 0;
    int gap = seed % 3 == 1 ? 1 : seed % 3 == 2 ? 16 : 64;
    longint low;
    longint high;
    real mean;
    if (seed % 2 == 0) begin
      tm.trefi = 800;
      tm.trfc = 160;
      tm.txs = 176;
    end
    tm.pd_en = seed % 2;
    tm.pd_idle = 6;
    watchdog_limit = 2000000;
    log_cmds = 1;
    tb_start();
    set_ports(90, 90, gap);
    gate_on = 1;
    fork
      gate_traffic(40, gap > 1 ? 3 : 8);
    join_none

    for (int round = 0; round < rounds; round++) begin
      longint req_at;
      repeat (rand_range(200, 1200)) @(posedge vif.clk);
      req_at = now_cycle;
      req_rise.push_back(req_at);
      sr_enter();
      ack_rise.push_back(now_cycle - 2);
      entry_time.push_back(now_cycle - 2 - req_at);

      // Reads to rows that no write reaches, ahead of the port's backlog
      for (int p = 0; p < 4; p++) begin
        pv_axi_txn txn = make_read(p, addr_of((p + round) % 4, rand_range(0, 3), rand_range(0, 3), 600 + round, rand_range(0, 127)),
                                   1, 5, PV_BURST_INCR, 0, 8'(8 + p));
        probes.push_back(txn);
        mst[p].ar_queue.push_front(txn);
      end
      repeat (rand_range(50, 600)) @(posedge vif.clk);
      req_fall.push_back(now_cycle);
      sr_exit();
      ack_fall.push_back(now_cycle);
      exit_time.push_back(now_cycle - req_fall[$]);
    end
    gate_on = 0;
    wait fork;
    wait_idle(400000);
    settle();
    gate_check_log();

    // Nothing on the DFI while every rank is in self-refresh
    foreach (ack_rise[k]) begin
      int commands = gate_count_between(ack_rise[k] + 2, req_fall[k]);
      if (commands != 0)
        gate_fail($sformatf("%0d commands between the acknowledge at %0d and the release at %0d", commands, ack_rise[k], req_fall[k]));
    end

    // Every request completes, and probe reads accepted in self-refresh only after the exit
    foreach (gate_sent[i]) begin
      pv_axi_txn txn = gate_sent[i];
      foreach (ack_rise[k]) begin
        if (txn.t_addr > ack_rise[k] + 2 && txn.t_addr <= req_fall[k]) in_sr++;
        if (txn.t_addr >= 0 && txn.t_addr < req_rise[k] && txn.t_done > req_fall[k]) through_sr++;
      end
      if (txn.t_done < 0) gate_fail($sformatf("%s never completed", txn.describe()));
    end
    foreach (probes[i]) begin
      if (probes[i].t_done < 0) begin
        gate_fail($sformatf("%s never completed", probes[i].describe()));
        continue;
      end
      foreach (ack_rise[k])
        if (probes[i].t_addr > ack_rise[k] + 2 && probes[i].t_addr <= req_fall[k]) begin
          if (probes[i].t_done <= req_fall[k])
            gate_fail($sformatf("%s completed at %0d in self-refresh", probes[i].describe(), probes[i].t_done));
          else probe_wait.push_back(probes[i].t_done - ack_fall[k]);
        end
    end

    $display("MEASURE pwrgate_sr_traffic AR gap up to %0d: %0d rounds, %0d SRE %0d SRX, %0d bursts, %0d waited through self-refresh, %0d accepted in it, %0d probe reads accepted in it",
             gap, rounds, dev.sre_count[0] + dev.sre_count[1] + dev.sre_count[2] + dev.sre_count[3], gate_srx, gate_sent.size(),
             through_sr, in_sr, probe_wait.size());
    gate_stats(entry_time, low, mean, high);
    $display("MEASURE pwrgate_sr_traffic request to acknowledge under traffic: min %0d mean %0.1f max %0d cycles", low, mean, high);
    gate_stats(exit_time, low, mean, high);
    $display("MEASURE pwrgate_sr_traffic release to acknowledge low: min %0d mean %0.1f max %0d cycles", low, mean, high);
    gate_stats(probe_wait, low, mean, high);
    $display("MEASURE pwrgate_sr_traffic acknowledge low to RLAST of the probe reads: min %0d mean %0.1f max %0d cycles", low, mean, high);
    if (through_sr < rounds) tb_fail("test", $sformatf("only %0d requests waited through self-refresh", through_sr));
    if (gap > 16 && probe_wait.size() < rounds)
      tb_fail("test", $sformatf("only %0d probe reads were accepted in self-refresh", probe_wait.size()));
  endtask

  // TIMING UPDATE STOP

  // The latencies alternate between two PHY delays, so every update makes a copy the bench can see.
  // An update is sent on a PREA, after a REF or at a random time, and tRP is long, so the stop meets
  // refresh sequences between the PREA and the REF as well as inside tRFC.
  task test_pwrgate_upd_stop();
    int updates = 30;
    int copies = 0;
    int in_prea = 0;
    int held_ref = 0;
    int in_trfc = 0;
    longint stop_length[$];
    longint low;
    longint high;
    real mean;
    tm.set_latency(1, 1);
    tm.trp = 60;
    tm.trc = 112;
    tm.trefi = 800;
    tm.trfc = 160;
    tm.txs = 176;
    tm.pd_en = seed % 2 == 0;
    tm.pd_idle = 8;
    watchdog_limit = 2000000;
    log_cmds = 1;
    tb_start();
    set_ports(90, 90, 1);
    upd_stop_watch = 1;
    gate_on = 1;
    fork
      gate_traffic(40, 8);
    join_none

    for (int u = 0; u < updates; u++) begin
      pv_timing next = new();
      bit found = 1;
      int waited = 0;
      next.copy(tm);
      next.set_latency(1 - tm.phy_rd_delay, 1 - tm.phy_wr_delay);
      reg_write(PV_REG_TIM4, next.reg_value(PV_REG_TIM4));
      repeat (rand_range(50, 300)) @(posedge vif.clk);
      case (u % 3)
        0: gate_wait_op(-1, PV_OP_PREA, PV_OP_PREA, 4000, found);
        1: begin
          gate_wait_op(-1, PV_OP_REF, PV_OP_REF, 4000, found);
          repeat (rand_range(0, tm.trfc / 4)) @(posedge vif.clk);
        end
        default: ;
      endcase
      if (!found) tb_fail("test", "no refresh sequence to align the update with");

      timing_next = next;
      reg_write(PV_REG_CTRL, tm.ctrl_value() | (32'd1 << PV_CTRL_UPDATE));
      while (timing_next != null && waited < 20000) begin
        @(posedge vif.clk);
        waited++;
      end
      if (timing_next != null) begin
        tb_fail("test", $sformatf("update %0d never reached the active set", u));
        timing_next = null;
      end else copies++;
      reg_poll(PV_REG_STATUS, PV_STAT_UPD_BUSY, 0, 400);
    end
    gate_on = 0;
    wait fork;
    wait_idle(400000);
    settle();
    upd_stop_watch = 0;
    gate_check_log();

    // Where each stop met a refresh
    if (upd_stop_rise_at.size() != upd_stop_fall_at.size() || upd_stop_rise_at.size() < copies)
      tb_fail("test", $sformatf("%0d updates copied, %0d stops rose and %0d fell", copies, upd_stop_rise_at.size(),
                                upd_stop_fall_at.size()));
    foreach (upd_stop_rise_at[k]) begin
      longint rise = 4 * upd_stop_rise_at[k];
      longint fall = k < upd_stop_fall_at.size() ? 4 * upd_stop_fall_at[k] : rise;
      bit met_prea = 0;
      bit met_trfc = 0;
      bit held = 0;
      stop_length.push_back((fall - rise) / 4);
      for (int i = gate_index_at(rise) - 1; i >= 0 && cmd_log[i].t > rise - 4 * 400; i--) begin
        pv_cmd_rec c = cmd_log[i];
        if (c.op == PV_OP_REF && c.t + tm.trfc > rise) met_trfc = 1;
        if (c.op == PV_OP_PREA)
          for (int j = i + 1; j < cmd_log.size(); j++)
            if (cmd_log[j].rank == c.rank) begin
              if (cmd_log[j].op == PV_OP_REF && cmd_log[j].t >= rise) begin
                met_prea = 1;
                if (cmd_log[j].t >= fall) held = 1;
              end
              break;
            end
      end
      in_prea += met_prea;
      held_ref += held;
      in_trfc += met_trfc;
    end

    gate_stats(stop_length, low, mean, high);
    $display("MEASURE pwrgate_upd_stop %0d updates under traffic, %0d stops: %0d between a PREA and its REF (%0d with the REF after the stop), %0d inside tRFC, %0d REFs in all",
             copies, upd_stop_rise_at.size(), in_prea, held_ref, in_trfc, gate_refs);
    $display("MEASURE pwrgate_upd_stop stop length min %0d mean %0.1f max %0d cycles, %0d stop cycles, %0d pv_pwr commands in a stop's first two cycles, %0d commands issued later in a stop",
             low, mean, high, upd_stop_cycles, upd_stop_pwr_first, upd_stop_leaks);
    if (in_prea == 0) tb_fail("test", "no stop met a refresh between its PREA and its REF");
    if (in_trfc == 0) tb_fail("test", "no stop landed inside tRFC");
  endtask
