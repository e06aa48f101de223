module tb_pred;
  `include "pv_cfg.vh"

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DESIGN
  logic                  pred_en;
  logic [PV_PRED_W-1:0]  pred_look_idx;
  logic [PV_MASK_W-1:0]  pred_look_demand;
  wire  [PV_MASK_W-1:0]  pred_look_words;
  logic                  pred_ins_valid;
  logic [PV_LINE_W-1:0]  pred_ins_line;
  logic [PV_PRED_W-1:0]  pred_ins_idx;
  logic [PV_MASK_W-1:0]  pred_ins_demand;
  logic [PV_MASK_W-1:0]  pred_ins_dlv;

  pv_msk_pred u_dut (.*);

  // CHECK BOOKKEEPING
  int errors = 0;
  int cycle = 0;
  string test_name;
  int seed;

  function automatic void fail(string message);
    errors++;
    if (errors <= 40) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // REFERENCE MODEL
  // The table and history as the specification states them, one insertion at a time. An
  // insertion trains in the cycle two after its report, when prediction was on in all three.
  localparam int TRAIN_DELAY = 2;

  typedef struct {
    bit [28:0] line;
    bit [8:0]  idx;
    bit [7:0]  fetched;
    bit [7:0]  used;
  } hist_t;

  typedef struct {
    int        at;
    bit [28:0] line;
    bit [8:0]  idx;
    bit [7:0]  demand;
    bit [7:0]  dlv;
  } ins_t;

  bit [7:0] m_table[PV_PRED_DEPTH];
  hist_t    m_hist[$];  // oldest first
  ins_t     m_pending[$];
  bit       m_en[int];
  int       trains, decays, decayed_words, follow_ups, lookup_collisions, same_line_pairs;
  int       leaving_hits;

  function automatic int hist_find(bit [28:0] line);
    foreach (m_hist[i]) if (m_hist[i].line == line) return i;
    return -1;
  endfunction

  function automatic void model_apply(ins_t ins);
    int h = hist_find(ins.line);
    if (h >= 0) begin
      bit [7:0] add = ins.demand & ~m_hist[h].fetched;
      m_table[m_hist[h].idx] |= add;
      m_hist[h].fetched |= ins.dlv;
      m_hist[h].used |= ins.demand;
      follow_ups++;
      if (add != 8'd0) trains++;
    end else begin
      hist_t entered;
      if (m_hist.size() == PV_PRED_HIST) begin
        hist_t left = m_hist.pop_front();
        bit [7:0] unused = left.fetched & ~left.used;
        if ((m_table[left.idx] & unused) != 8'd0) begin
          decays++;
          decayed_words += $countones(m_table[left.idx] & unused);
        end
        m_table[left.idx] &= ~unused;
      end
      entered.line = ins.line;
      entered.idx = ins.idx;
      entered.fetched = ins.dlv;
      entered.used = ins.demand;
      m_hist.push_back(entered);
    end
  endfunction

  // The insertion that trains in this cycle, if any
  function automatic int model_due();
    foreach (m_pending[i]) if (m_pending[i].at + TRAIN_DELAY == cycle) return i;
    return -1;
  endfunction

  // End of the cycle, the inputs of this cycle applied
  function automatic void model_clock();
    int due = model_due();
    if (!pred_en) begin
      foreach (m_table[e]) m_table[e] = 8'd0;
      m_hist.delete();
    end else if (due >= 0 && m_en[m_pending[due].at] && m_en[m_pending[due].at + 1]) begin
      model_apply(m_pending[due]);
    end
    if (due >= 0) m_pending.delete(due);
    if (pred_ins_valid) begin
      ins_t ins;
      ins.at = cycle;
      ins.line = pred_ins_line;
      ins.idx = pred_ins_idx;
      ins.demand = pred_ins_demand;
      ins.dlv = pred_ins_dlv;
      m_pending.push_back(ins);
    end
  endfunction

  // Entry that the insertion due in this cycle would train, or -1
  function automatic int model_train_idx();
    int due = model_due();
    int h;
    if (due < 0) return -1;
    h = hist_find(m_pending[due].line);
    return h >= 0 ? int'(m_hist[h].idx) : -1;
  endfunction

  // CHECKS
  function automatic void check_lookup();
    bit [7:0] expect_words = pred_en ? (m_table[pred_look_idx] & ~pred_look_demand) : 8'd0;
    if (pred_look_words !== expect_words)
      fail($sformatf("lookup of entry %0d with demand %02h gave %02h, expected %02h", pred_look_idx,
                     pred_look_demand, pred_look_words, expect_words));
  endfunction

  function automatic void check_table();
    for (int e = 0; e < PV_PRED_DEPTH; e++)
      if (u_dut.pred_table_q[8*e+:8] !== m_table[e])
        fail($sformatf("entry %0d holds %02h, expected %02h", e, u_dut.pred_table_q[8*e+:8], m_table[e]));
  endfunction

  // STIMULUS STATE
  int line_pool = 24;
  int idx_pool = 8;
  int ins_percent = 60;
  int look_train_percent = 0;  // lookups aimed at the entry trained in the same cycle
  int off_percent = 0;  // cycles that start a stretch with prediction off
  bit random_on = 1'b0;
  bit [28:0] lines[$];
  bit [28:0] last_line;
  bit        last_valid;
  int        off_left;
  bit        en_level = 1'b1;  // PRED_EN outside the random stretches

  // Directed insertion for the next cycle
  bit        next_valid;
  ins_t      next_ins;
  bit        next_look;
  bit [8:0]  next_look_idx;
  bit [7:0]  next_look_demand;

  function automatic bit [7:0] random_mask();
    return $urandom_range(3, 0) == 0 ? 8'hFF : 8'($urandom_range(255, 1));
  endfunction

  function automatic void drive_inputs();
    int train_idx = model_train_idx();
    pred_ins_valid = 1'b0;
    if (next_valid) begin
      pred_ins_valid = 1'b1;
      pred_ins_line = next_ins.line;
      pred_ins_idx = next_ins.idx;
      pred_ins_demand = next_ins.demand;
      pred_ins_dlv = next_ins.dlv;
      next_valid = 1'b0;
    end else if (random_on && $urandom_range(99, 0) < ins_percent) begin
      pred_ins_valid = 1'b1;
      pred_ins_line = lines[$urandom_range(lines.size() - 1, 0)];
      pred_ins_idx = $urandom_range(idx_pool - 1, 0);
      pred_ins_demand = random_mask();
      pred_ins_dlv = pred_ins_demand | ($urandom_range(1, 0) ? 8'($urandom()) : 8'd0);
    end
    if (pred_ins_valid && last_valid && pred_ins_line == last_line) same_line_pairs++;
    last_valid = pred_ins_valid;
    last_line = pred_ins_line;

    if (next_look) begin
      pred_look_idx = next_look_idx;
      pred_look_demand = next_look_demand;
      next_look = 1'b0;
    end else if (train_idx >= 0 && $urandom_range(99, 0) < look_train_percent) begin
      pred_look_idx = train_idx;
      pred_look_demand = $urandom_range(1, 0) ? 8'd0 : 8'($urandom());
    end else begin
      pred_look_idx = $urandom_range(3, 0) == 0 ? 9'($urandom()) : 9'($urandom_range(idx_pool - 1, 0));
      pred_look_demand = $urandom_range(1, 0) ? 8'd0 : 8'($urandom());
    end
    if (train_idx >= 0 && pred_look_idx == train_idx) lookup_collisions++;

    if (random_on && off_percent > 0) begin
      if (off_left > 0) off_left--;
      else if ($urandom_range(99, 0) < off_percent) off_left = $urandom_range(4, 1);
      pred_en = (off_left == 0);
    end else pred_en = en_level;
    m_en[cycle] = pred_en;
  endfunction

  // ONE CYCLE
  // Inputs are driven after the falling edge and checked against the model before the next
  // rising edge. The model takes the cycle's inputs once the design has clocked them.
  event sampled;
  bit running = 1'b0;

  always begin
    @(negedge clk);
    if (running) begin
      cycle++;
      check_table();
      drive_inputs();
      #1;
      check_lookup();
      ->sampled;
      @(posedge clk);
      #1;
      // The leaving line of a decay still matched in the lookup stage
      if (u_dut.u_hist.hist_valid_s4 && u_dut.u_hist.hist_enter_s5 &&
          u_dut.u_hist.hist_valid_q[u_dut.u_hist.hist_tail_q] &&
          u_dut.u_hist.hist_line_q[29*u_dut.u_hist.hist_tail_q+:29] == u_dut.u_hist.hist_line_s4)
        leaving_hits++;
    end
  end

  always @(posedge clk) if (running) model_clock_at_edge();

  function automatic void model_clock_at_edge();
    model_clock();
  endfunction

  task automatic step(int count = 1);
    repeat (count) @(sampled);
  endtask

  // DIRECTED HELPERS
  task automatic insert(bit [28:0] line, bit [8:0] idx, bit [7:0] demand, bit [7:0] dlv);
    next_valid = 1'b1;
    next_ins.line = line;
    next_ins.idx = idx;
    next_ins.demand = demand;
    next_ins.dlv = dlv;
    step();
  endtask

  // The lookup of the coming cycle, its expected words given outright
  task automatic look(bit [8:0] idx, bit [7:0] demand, bit [7:0] expect_words, string what);
    next_look = 1'b1;
    next_look_idx = idx;
    next_look_demand = demand;
    step();
    if (pred_look_words !== expect_words)
      fail($sformatf("%s: entry %0d with demand %02h predicts %02h, expected %02h", what, idx,
                     demand, pred_look_words, expect_words));
  endtask

  task automatic settle();
    step(TRAIN_DELAY + 2);
  endtask

  // DIRECTED TESTS
  task automatic test_lookup();
    insert(29'h100, 9'd5, 8'h01, 8'h01);
    insert(29'h100, 9'd9, 8'h0D, 8'h0D);
    settle();
    look(9'd5, 8'h00, 8'h0C, "trained entry");
    look(9'd5, 8'h04, 8'h08, "demand words left out");
    look(9'd5, 8'h0C, 8'h00, "every predicted word demanded");
    look(9'd9, 8'h00, 8'h00, "follow-up's own entry untouched");
    look(9'd6, 8'h00, 8'h00, "untrained entry");
  endtask

  task automatic test_training();
    // A follow-up inside the fetched words teaches nothing
    insert(29'h200, 9'd20, 8'h03, 8'h0F);
    insert(29'h200, 9'd21, 8'h04, 8'h04);
    settle();
    look(9'd20, 8'h00, 8'h00, "follow-up inside the fetched words");
    // Each later follow-up adds only what the line had not fetched
    insert(29'h200, 9'd21, 8'h30, 8'h30);
    settle();
    look(9'd20, 8'h00, 8'h30, "first missing words");
    insert(29'h200, 9'd22, 8'h70, 8'hF0);
    settle();
    look(9'd20, 8'h00, 8'h70, "second missing words");
    insert(29'h200, 9'd22, 8'hC0, 8'hC0);
    settle();
    look(9'd20, 8'h00, 8'h70, "words fetched by a follow-up");
  endtask

  task automatic test_decay();
    // Entry 4 learns 0x0E from one line, then another line of entry 4 fetches those words
    // and leaves the history without using them.
    insert(29'h300, 9'd4, 8'h01, 8'h01);
    insert(29'h300, 9'd40, 8'h0E, 8'h0E);
    insert(29'h301, 9'd4, 8'h01, 8'h0F);
    insert(29'h302, 9'd7, 8'h01, 8'h01);
    insert(29'h302, 9'd41, 8'h02, 8'h02);
    settle();
    look(9'd4, 8'h00, 8'h0E, "before the turnover");
    look(9'd7, 8'h00, 8'h02, "before the turnover");
    for (int n = 0; n < PV_PRED_HIST - 2; n++) insert(29'h400 + n, 9'd100 + n, 8'h01, 8'h01);
    settle();
    // 0x300 has left, and it used every word it fetched
    look(9'd4, 8'h00, 8'h0E, "line that used its words left");
    insert(29'h500, 9'd200, 8'h01, 8'h01);
    settle();
    look(9'd4, 8'h00, 8'h00, "fetched words never used");
    insert(29'h501, 9'd201, 8'h01, 8'h01);
    settle();
    look(9'd7, 8'h00, 8'h02, "line whose fetched words were all used");
  endtask

  task automatic test_lookup_vs_training();
    insert(29'h600, 9'd7, 8'h01, 8'h01);
    step(3);
    // The follow-up trains two cycles after its report
    insert(29'h600, 9'd8, 8'h02, 8'h02);
    step(TRAIN_DELAY - 1);
    look(9'd7, 8'h00, 8'h00, "lookup in the training cycle");
    look(9'd7, 8'h00, 8'h02, "lookup after the training cycle");
  endtask

  task automatic test_back_to_back();
    // A line and its follow-up in consecutive cycles, then a third read of it
    insert(29'h700, 9'd30, 8'h01, 8'h01);
    insert(29'h700, 9'd31, 8'h02, 8'h02);
    insert(29'h700, 9'd32, 8'h04, 8'h04);
    settle();
    look(9'd30, 8'h00, 8'h06, "back-to-back follow-ups");
    look(9'd31, 8'h00, 8'h00, "no second history line");
    // The oldest line leaves while a read of it looks it up
    for (int n = 0; n < PV_PRED_HIST - 1; n++) insert(29'h800 + n, 9'd60, 8'h01, 8'h01);
    insert(29'h900, 9'd61, 8'h01, 8'h01);
    insert(29'h700, 9'd33, 8'h08, 8'h08);
    settle();
    look(9'd30, 8'h00, 8'h06, "line read again after it left");
    insert(29'h700, 9'd34, 8'h10, 8'h10);
    settle();
    look(9'd33, 8'h00, 8'h10, "line entered again");
  endtask

  task automatic test_pred_en_off();
    insert(29'hA00, 9'd50, 8'h01, 8'h01);
    insert(29'hA00, 9'd51, 8'h06, 8'h06);
    settle();
    look(9'd50, 8'h00, 8'h06, "trained with prediction on");
    en_level = 1'b0;
    look(9'd50, 8'h00, 8'h00, "prediction off");
    step();
    en_level = 1'b1;
    look(9'd50, 8'h00, 8'h00, "table cleared by prediction off");
    // The history was cleared too, so this read enters rather than trains
    insert(29'hA00, 9'd52, 8'h08, 8'h08);
    settle();
    look(9'd50, 8'h00, 8'h00, "history cleared by prediction off");
    // A follow-up reported with prediction off neither trains nor enters
    en_level = 1'b0;
    insert(29'hA01, 9'd53, 8'h01, 8'h01);
    en_level = 1'b1;
    insert(29'hA01, 9'd54, 8'h02, 8'h02);
    settle();
    look(9'd53, 8'h00, 8'h00, "read reported with prediction off");
  endtask

  // MAIN
  initial begin
    automatic int cycles = 20000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random_traffic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_pred test %s seed %0d", test_name, seed);
    pred_en = 1'b1;
    pred_look_idx = '0;
    pred_look_demand = '0;
    pred_ins_valid = 1'b0;
    pred_ins_line = '0;
    pred_ins_idx = '0;
    pred_ins_demand = '0;
    pred_ins_dlv = '0;
    case (test_name)
      "lookup": ;
      "training": begin
        line_pool = 20;
        idx_pool = 4;
      end
      "decay": begin
        line_pool = 20;
        idx_pool = 6;
      end
      "lookup_vs_training": begin
        look_train_percent = 70;
        line_pool = 20;
        idx_pool = 4;
      end
      "back_to_back": begin
        line_pool = 18;
        ins_percent = 100;
      end
      "pred_en_off": begin
        off_percent = 3;
        line_pool = 10;
      end
      "random_traffic": begin
        line_pool = 30;
        idx_pool = 16;
        look_train_percent = 20;
        off_percent = 1;
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    for (int n = 0; n < line_pool; n++) lines.push_back(29'($urandom()));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    running = 1'b1;
    step();

    // Directed part with an explicit expected value, then random traffic against the model
    case (test_name)
      "lookup": test_lookup();
      "training": test_training();
      "decay": test_decay();
      "lookup_vs_training": test_lookup_vs_training();
      "back_to_back": test_back_to_back();
      "pred_en_off": test_pred_en_off();
      default: ;
    endcase
    settle();
    random_on = 1'b1;
    step(cycles);
    random_on = 1'b0;
    step(TRAIN_DELAY + 2);

    // Every entry once more through the lookup
    for (int e = 0; e < PV_PRED_DEPTH; e++) begin
      next_look = 1'b1;
      next_look_idx = e;
      next_look_demand = 8'd0;
      step();
    end

    $display("%0d follow-ups, %0d training writes, %0d decays clearing %0d words", follow_ups,
             trains, decays, decayed_words);
    $display("%0d lookups of the entry trained in the same cycle, %0d reads of one line back to back",
             lookup_collisions, same_line_pairs);
    $display("%0d lookups of a line leaving the history in the same cycle", leaving_hits);
    if (trains == 0) fail("no training write");
    if (test_name == "decay" && decays == 0) fail("no decay");
    if (test_name == "lookup_vs_training" && lookup_collisions == 0) fail("no lookup met a training write");
    if (test_name == "back_to_back" && (same_line_pairs == 0 || leaving_hits == 0))
      fail("no back-to-back reads of one line or of a leaving line");
    $display("%0d cycles, %0d errors", cycle, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
