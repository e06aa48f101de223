class pv_axi_master;
  int           port;
  pv_scoreboard sb;

  // Traffic shape
  int ar_gap_max = 2;     // idle cycles before an AR, drawn from 0 to this
  int aw_gap_max = 2;
  int w_gap_pct = 10;     // chance of a W bubble
  int rready_pct = 90;
  int bready_pct = 90;
  int stall_left;         // RREADY held low for this many more cycles

  pv_axi_txn ar_queue[$];
  pv_axi_txn aw_queue[$];
  pv_axi_txn w_queue[$];

  // Driven state
  bit        ar_valid;
  pv_axi_txn ar_txn;
  int        ar_wait;
  bit        aw_valid;
  pv_axi_txn aw_txn;
  int        aw_wait;
  bit        w_valid;
  pv_axi_txn w_txn;
  int        w_beat;
  int        w_idle;      // cycles waited for the current W beat
  bit        r_ready;
  bit        b_ready;

  function new(int index, pv_scoreboard scoreboard);
    port = index;
    sb = scoreboard;
  endfunction

  function void reset();
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    ar_valid = 0; aw_valid = 0; w_valid = 0;
    ar_txn = null; aw_txn = null; w_txn = null;
    r_ready = 0; b_ready = 0;
    stall_left = 0;
  endfunction

  function void push(pv_axi_txn txn);
    txn.port = port;
    if (txn.is_write) aw_queue.push_back(txn);
    else ar_queue.push_back(txn);
  endfunction

  function bit idle();
    return ar_queue.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
           !ar_valid && !aw_valid && !w_valid && w_txn == null;
  endfunction

  function void stall_r(int cycles);
    stall_left = cycles;
  endfunction

  // Handshakes of this edge, then the drive for the next cycle
  function void step(longint t, bit ar_ready, bit aw_ready, bit w_ready, bit enable);
    if (ar_valid && ar_ready) begin
      sb.ar_accepted(ar_txn, t);
      ar_valid = 0;
      ar_txn = null;
      ar_wait = rand_range(0, ar_gap_max);
    end
    if (aw_valid && aw_ready) begin
      sb.aw_accepted(aw_txn, t);
      aw_valid = 0;
      aw_txn = null;
      aw_wait = rand_range(0, aw_gap_max);
    end
    if (w_valid && w_ready) begin
      w_valid = 0;
      w_idle = 0;
      if (w_beat == int'(w_txn.len)) w_txn = null;
      else w_beat++;
    end

    if (!enable) begin
      ar_valid = 0; aw_valid = 0; w_valid = 0;
      r_ready = 0; b_ready = 0;
      return;
    end

    // Address channels
    if (!ar_valid) begin
      if (ar_wait > 0) ar_wait--;
      else if (ar_queue.size() > 0) begin
        ar_txn = ar_queue.pop_front();
        ar_valid = 1;
      end
    end
    if (!aw_valid) begin
      if (aw_wait > 0) aw_wait--;
      else if (aw_queue.size() > 0) begin
        aw_txn = aw_queue.pop_front();
        aw_valid = 1;
        w_queue.push_back(aw_txn);
      end
    end

    // Write data follows AW order and may start with its AW
    if (w_txn == null && w_queue.size() > 0) begin
      w_txn = w_queue.pop_front();
      w_beat = 0;
      w_idle = 0;
    end
    if (w_txn != null && !w_valid) begin
      if (w_beat < w_txn.w_gaps.size()) begin
        if (w_idle >= w_txn.w_gaps[w_beat]) w_valid = 1;
        else w_idle++;
      end else w_valid = !chance(w_gap_pct);
    end

    // Ready policy
    if (stall_left > 0) begin
      stall_left--;
      r_ready = 0;
    end else r_ready = chance(rready_pct);
    b_ready = chance(bready_pct);
  endfunction
endclass
