module tb_que;
  `include "pv_cfg.vh"
  `include "pv_cmd.vh"
  `include "pv_regs.vh"

  // The layout depths are tested through -GRQ_DEPTH and -GWQ_DEPTH
  parameter int RQ_DEPTH = PV_RQ_DEPTH;
  parameter int WQ_DEPTH = PV_WQ_DEPTH;
  localparam int RQ_W = $clog2(RQ_DEPTH);
  localparam int WQ_W = $clog2(WQ_DEPTH);
  localparam int MAX_RMW = PV_FILL_DEPTH;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // CONFIGURATION
  logic [PV_CFG_W-1:0] reg_cfg;

  // PORT SIDE
  logic [PV_PORTS-1:0]                 port_ar_valid;
  logic [PV_PORTS*PV_LINE_W-1:0]       port_ar_line;
  logic [PV_PORTS*PV_MASK_W-1:0]       port_ar_mask;
  logic [PV_PORTS*PV_SIG_W-1:0]        port_ar_sig;
  logic [PV_PORTS*PV_AXI_QOS_W-1:0]    port_ar_qos;
  logic [PV_PORTS*PV_TAG_W-1:0]        port_ar_tag;
  wire  [PV_PORTS-1:0]                 msk_ar_ready;
  logic [PV_PORTS-1:0]                 port_aw_valid;
  logic [PV_PORTS*PV_LINE_W-1:0]       port_aw_line;
  logic [PV_PORTS*PV_LINE_STRB_W-1:0]  port_aw_strb;
  logic [PV_PORTS*PV_LINE_DATA_W-1:0]  port_aw_data;
  logic [PV_PORTS-1:0]                 port_aw_poison;
  logic [PV_PORTS*PV_AXI_QOS_W-1:0]    port_aw_qos;
  wire  [PV_PORTS-1:0]                 que_aw_ready;
  wire  [PV_PORTS-1:0]                 que_aw_done;

  // READ INSERTION, MSK TO QUE
  wire                    msk_ins_valid;
  wire [PV_PORT_W-1:0]    msk_ins_port;
  wire [PV_LINE_W-1:0]    msk_ins_line;
  wire [PV_MASK_W-1:0]    msk_ins_mask;
  wire [PV_MASK_W-1:0]    msk_ins_pred;
  wire [PV_AXI_QOS_W-1:0] msk_ins_qos;
  wire [PV_TAG_W-1:0]     msk_ins_tag;
  wire                    msk_ins_kill;
  wire                    que_ins_fail;
  wire                    que_ins_wait;
  wire [WQ_W-1:0]         que_ins_wait_entry;

  // READ PATH STAND-IN
  wire                    que_rins_valid;
  wire [PV_PORT_W-1:0]    que_rins_port;
  wire [PV_TAG_W-1:0]     que_rins_tag;
  wire [PV_SLOT_W-1:0]    que_rins_slot;
  wire                    que_rins_new;
  wire [PV_MASK_W-1:0]    que_rins_mask;
  wire [PV_MASK_W-1:0]    que_rins_dram;
  logic                   rdp_free_valid;
  logic [PV_SLOT_W-1:0]   rdp_free_slot;
  logic [PV_PORTS-1:0]    rdp_port_room;
  logic                   rdp_cfifo_ready;
  logic                   rdp_fill_valid;
  logic [WQ_W-1:0]        rdp_fill_entry;
  logic [PV_MASK_W-1:0]   rdp_fill_mask;
  logic [PV_MASK_W-1:0]   rdp_fill_ue;
  logic                   rdp_fill_phyerr;
  logic                   rdp_scrub_valid;
  logic [PV_LINE_W-1:0]   rdp_scrub_line;
  logic [PV_MASK_W-1:0]   rdp_scrub_mask;
  wire                    que_scrub_drop;

  // WRITE BUFFER STAND-IN
  wire                         que_wm_valid;
  wire [WQ_W-1:0]              que_wm_entry;
  wire                         que_wm_alloc;
  wire [PV_LINE_STRB_W-1:0]    que_wm_strb;
  wire [PV_LINE_DATA_W-1:0]    que_wm_data;
  wire                         que_wm_poison;
  wire                         que_cpy_valid;
  wire [WQ_W-1:0]              que_cpy_entry;
  wire [PV_SLOT_W-1:0]         que_cpy_slot;
  wire [PV_MASK_W-1:0]         que_cpy_mask;
  logic [WQ_DEPTH*PV_WORDS-1:0] wdp_word_full;
  logic [WQ_DEPTH*PV_WORDS-1:0] wdp_word_part;
  logic [WQ_DEPTH*PV_WORDS-1:0] wdp_word_any;
  logic                        wdp_fill_done;
  logic [WQ_W-1:0]             wdp_fill_done_entry;
  logic                        wdp_wr_stall;

  // SCHEDULER STAND-IN
  logic                   sch_col_valid;
  logic [PV_KIND_W-1:0]   sch_col_kind;
  logic [RQ_W-1:0]        sch_col_entry;
  logic                   sch_pick_col_valid;
  logic                   sch_pick_col_wq;
  logic [RQ_W-1:0]        sch_pick_col_entry;
  wire [RQ_DEPTH-1:0]                  que_rq_valid;
  wire [RQ_DEPTH-1:0]                  que_rq_out;
  wire [RQ_DEPTH-1:0]                  que_rq_capped;
  wire [RQ_DEPTH-1:0]                  que_rq_both;
  wire [RQ_DEPTH*PV_BANK_W-1:0]        que_rq_bank;
  wire [RQ_DEPTH*PV_ROW_W-1:0]         que_rq_row;
  wire [RQ_DEPTH*PV_COL_W-1:0]         que_rq_col;
  wire [RQ_DEPTH*PV_MASK_W-1:0]        que_rq_mask;
  wire [RQ_DEPTH*PV_MASK_W-1:0]        que_rq_pred;
  wire [RQ_DEPTH*PV_SLOT_W-1:0]        que_rq_slot;
  wire [RQ_DEPTH*PV_AXI_QOS_W-1:0]     que_rq_qos;
  wire                                 que_rq_new;
  wire [RQ_W-1:0]                      que_rq_new_entry;
  wire [PV_BANK_W-1:0]                 que_rq_new_bank;
  wire [PV_ROW_W-1:0]                  que_rq_new_row;
  wire [PV_MASK_W-1:0]                 que_rq_new_mask;
  wire [PV_MASK_W-1:0]                 que_rq_new_pred;
  wire [PV_AXI_QOS_W-1:0]              que_rq_new_qos;
  wire [WQ_DEPTH-1:0]                  que_wq_valid;
  wire [WQ_DEPTH-1:0]                  que_wq_out;
  wire [WQ_DEPTH-1:0]                  que_wq_ready;
  wire [WQ_DEPTH-1:0]                  que_wq_rmw;
  wire                                 que_wq_rmw_room;
  wire [WQ_DEPTH-1:0]                  que_wq_capped;
  wire [WQ_DEPTH-1:0]                  que_wq_alloc;
  wire [WQ_DEPTH*PV_BANK_W-1:0]        que_wq_bank;
  wire [WQ_DEPTH*PV_ROW_W-1:0]         que_wq_row;
  wire [WQ_DEPTH*PV_COL_W-1:0]         que_wq_col;
  wire [WQ_DEPTH*PV_MASK_W-1:0]        que_wq_mask;
  wire [WQ_DEPTH*PV_MASK_W-1:0]        que_wq_rmw_mask;
  wire [WQ_DEPTH*PV_AXI_QOS_W-1:0]     que_wq_qos;
  wire [WQ_W:0]                        que_wq_count;
  wire [PV_RANKS-1:0]                  que_rank_pend;

  // The two units are connected by port name, as at the top level.
  pv_msk u_msk (.*);
  pv_que #(
      .RQ_DEPTH(RQ_DEPTH),
      .WQ_DEPTH(WQ_DEPTH)
  ) u_que (.*);

  // CHECK BOOKKEEPING
  int errors = 0;
  int cycle = 0;
  string test_name;
  int seed;

  function automatic void fail(string message);
    errors++;
    if (errors <= 40) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // TEST KNOBS
  int line_count = 8;        // distinct lines in use
  int read_percent = 50;     // share of reads in the offered traffic
  int partial_percent = 20;  // writes with partial words
  int poison_percent = 5;
  int pick_read_percent = 60;
  int pick_write_percent = 40;
  int cfifo_low_percent = 0;
  int fill_latency_min = 4;
  int fill_latency_max = 12;
  int fill_stall_percent = 50;
  int phyerr_percent = 0;
  int fill_ue_percent = 0;  // words of a fill that come back uncorrectable, beside poisoned ones
  int scrub_percent = 0;
  int read_latency = 6;
  int pred_drop_percent = 30;  // predicted words a column command leaves out
  int pick_target_percent = 0;  // join targets picked in the joining read's entry-write cycle
  int pick_drop_percent = 0;  // picks held in the pick register that do not issue
  int sig_count = 16;  // distinct signatures
  bit one_word_reads = 1'b0;  // every read demands a single word
  bit one_word_writes = 1'b0;  // every write touches a single word
  bit same_cycle_pairs = 1'b0;
  bit trace = 1'b0;

  bit [28:0] lines[$];

  // REFERENCE MEMORY, IN INSERTION ORDER
  bit [511:0] ref_data  [bit [28:0]];
  bit [7:0]   ref_poison[bit [28:0]];
  bit [63:0]  ref_byte_poison[bit [28:0]];  // poison by source byte, the lenient bound
  bit [63:0]  ref_unknown[bit [28:0]];  // bytes lost with an RMW read
  bit [511:0] dram_data  [bit [28:0]];
  bit [7:0]   dram_poison[bit [28:0]];

  function automatic bit [511:0] mem_data(ref bit [511:0] mem[bit [28:0]], bit [28:0] line);
    return mem.exists(line) ? mem[line] : '0;
  endfunction

  function automatic bit [7:0] mem_poison(ref bit [7:0] mem[bit [28:0]], bit [28:0] line);
    return mem.exists(line) ? mem[line] : 8'd0;
  endfunction

  // A word whose bytes were all replaced by clean writes may or may not keep its poison,
  // depending on whether the writes met in one entry or went to DRAM one by one.
  function automatic bit [7:0] byte_poison_words(bit [28:0] line);
    bit [63:0] bytes = ref_byte_poison.exists(line) ? ref_byte_poison[line] : '0;
    bit [7:0] words;
    for (int w = 0; w < PV_WORDS; w++) words[w] = |bytes[8*w+:8];
    return words;
  endfunction

  function automatic bit [511:0] byte_mask_bits(bit [63:0] bytes);
    bit [511:0] bits;
    for (int b = 0; b < 64; b++) bits[8*b+:8] = {8{bytes[b]}};
    return bits;
  endfunction

  function automatic bit poison_ok(bit got, bit word_rule, bit byte_rule);
    return got == word_rule || got == byte_rule;
  endfunction

  // Byte write with the poison rule of a merge
  function automatic void merge_bytes(inout bit [511:0] data, inout bit [7:0] poison,
                                      input bit [63:0] strb, input bit [511:0] new_data,
                                      input bit new_poison);
    for (int w = 0; w < PV_WORDS; w++) begin
      bit [7:0] bytes = strb[8*w+:8];
      if (bytes == 8'd0) continue;
      if (bytes == 8'hFF && !new_poison) poison[w] = 1'b0;
      else poison[w] |= new_poison;
      for (int b = 0; b < 8; b++)
        if (bytes[b]) data[64*w+8*b+:8] = new_data[64*w+8*b+:8];
    end
  endfunction

  // WRITE BUFFER MODEL
  bit [511:0] wb_data  [WQ_DEPTH];
  bit [63:0]  wb_valid [WQ_DEPTH];
  bit [7:0]   wb_poison[WQ_DEPTH];
  bit         wb_picked[WQ_DEPTH];  // WR issued, takes no merge
  bit         wb_rmw_out[WQ_DEPTH];  // RMW read in flight
  bit [28:0]  wb_line  [WQ_DEPTH];
  int         wm_at    [WQ_DEPTH];
  int         rmw_outstanding;
  int         alloc_view_late;  // allocations whose view lags que_wm
  int         fills_lost;
  int         scrub_words_bad;  // scrub words left empty by a bad re-read
  int         part_words_bad;  // partial words completed poisoned by an uncorrectable re-read
  int         same_cycle_hits;  // read and write of one line inserted in one cycle
  bit         wb_scrub [WQ_DEPTH];  // allocated by a scrub, line taken from the view
  int         scrubs_asked, scrubs_dropped, scrub_entries, fresh_entries;
  bit         fresh_scrub[bit [28:0]];
  bit         scrub_now;  // a directed scrub in the next cycle
  bit [28:0]  scrub_now_line;
  bit [7:0]   scrub_now_mask;
  bit         scrub_hold;  // no random scrubs while the queues settle
  bit         phyerr_next;  // the next fill is lost
  bit [7:0]   wr_words[bit [28:0]];  // words a WR has written, per line

  function automatic bit [7:0] word_full(int entry);
    bit [7:0] full;
    for (int w = 0; w < PV_WORDS; w++) full[w] = (wb_valid[entry][8*w+:8] == 8'hFF);
    return full;
  endfunction

  function automatic bit [7:0] word_any(int entry);
    bit [7:0] any;
    for (int w = 0; w < PV_WORDS; w++) any[w] = (wb_valid[entry][8*w+:8] != 8'd0);
    return any;
  endfunction

  // WRITE VIEW MODEL
  // The view of a write entry expected in a cycle, from the buffer model as the cycles before
  // left it. A fill clears its entry's RMW read in flight two cycles on, one after wdp_fill_done.
  bit view_model = 1'b0;
  bit wb_live[WQ_DEPTH];
  int fill_at[WQ_DEPTH];
  int last_fill_at = -10;
  int changed_at[WQ_DEPTH];  // last merge or fill
  int view_checks, ready_after_change, rmw_after_change, merges_at_done;

  function automatic void check_write_view();
    int count = rmw_outstanding + ((last_fill_at == cycle - 1) ? 1 : 0);
    for (int e = 0; e < WQ_DEPTH; e++) begin
      bit [7:0] any = word_any(e);
      bit [7:0] want = any & ~word_full(e);
      bit pend = wb_rmw_out[e] || fill_at[e] == cycle - 1;
      bit ready = wb_live[e] && !pend && want == 8'd0 && any != 8'd0;
      bit rmw = wb_live[e] && !pend && want != 8'd0 && count < MAX_RMW;
      if (que_wq_valid[e] != wb_live[e])
        fail($sformatf("write entry %0d valid %0b, expected %0b", e, que_wq_valid[e], wb_live[e]));
      if (que_wq_ready[e] != ready || que_wq_rmw[e] != rmw)
        fail($sformatf("write entry %0d ready %0b rmw %0b, expected %0b %0b (words %02h full %02h)",
                       e, que_wq_ready[e], que_wq_rmw[e], ready, rmw, any, word_full(e)));
      if (wb_live[e] && (que_wq_mask[8*e+:8] != any || que_wq_rmw_mask[8*e+:8] != want))
        fail($sformatf("write entry %0d mask %02h rmw mask %02h, expected %02h %02h", e,
                       que_wq_mask[8*e+:8], que_wq_rmw_mask[8*e+:8], any, want));
      if (changed_at[e] == cycle - 1 && ready) ready_after_change++;
      if (changed_at[e] == cycle - 1 && rmw) rmw_after_change++;
      view_checks++;
    end
  endfunction

  // View helpers
  function automatic bit [28:0] wq_line(int e);
    bit [5:0] bank = que_wq_bank[6*e+:6];
    return {bank[5:4], que_wq_row[16*e+:16], bank[1:0], que_wq_col[7*e+:7], bank[3:2]};
  endfunction

  function automatic bit [28:0] rq_line(int e);
    bit [5:0] bank = que_rq_bank[6*e+:6];
    return {bank[5:4], que_rq_row[16*e+:16], bank[1:0], que_rq_col[7*e+:7], bank[3:2]};
  endfunction

  // PORT TRAFFIC
  typedef struct packed {
    bit [28:0]  line;
    bit [7:0]   mask;
    bit [15:0]  sig;
    bit [3:0]   qos;
  } read_req_t;

  typedef struct packed {
    bit [28:0]  line;
    bit [63:0]  strb;
    bit [511:0] data;
    bit         poison;
    bit [3:0]   qos;
  } write_req_t;

  read_req_t  read_offer [PV_PORTS][$];
  write_req_t write_offer[PV_PORTS][$];
  write_req_t write_accepted[PV_PORTS][$];
  bit         write_inserted[PV_PORTS][$];
  int         writes_done;

  // READS IN FLIGHT
  localparam int MAX_READS = 1 << 16;
  bit [28:0]  read_line  [MAX_READS];
  bit [7:0]   read_demand[MAX_READS];
  bit [511:0] read_expect[MAX_READS];
  bit [7:0]   read_expect_poison[MAX_READS];
  bit [7:0]   read_expect_byte_poison[MAX_READS];
  bit [63:0]  read_expect_unknown[MAX_READS];
  int         read_inserted_at[MAX_READS];
  int         read_count;
  int         reads_checked;
  int         tag_read[PV_PORTS][PV_TAGS];  // read id of an open tag, -1 when free
  int         tag_free[PV_PORTS][$];
  int         port_slots[PV_PORTS];

  // SLOTS
  bit         slot_used  [PV_SLOTS];
  bit [7:0]   slot_mask  [PV_SLOTS];
  bit [7:0]   slot_got   [PV_SLOTS];
  bit [7:0]   slot_dram  [PV_SLOTS];  // words DRAM is to bring, as last reported
  bit         slot_issued[PV_SLOTS];
  bit [511:0] slot_data  [PV_SLOTS];
  bit [7:0]   slot_poison[PV_SLOTS];
  int         slot_readers[PV_SLOTS][$];
  int         slot_ports [PV_SLOTS][$];
  int         slot_free_list[$];
  int         slot_release_at[PV_SLOTS];

  // DRAM RETURNS
  typedef struct packed {
    int         due;
    bit [6:0]   dest;  // slot or entry
    bit [7:0]   mask;
    bit [511:0] data;
    bit [7:0]   poison;
  } return_t;
  return_t read_returns[$];
  return_t fill_returns[$];
  return_t fill_now;
  bit      fill_now_valid;
  int      fill_done_entry = -1;

  // SCHEDULER STAND-IN STATE
  int rq_picked_at[RQ_DEPTH];
  int rq_alloc_at[RQ_DEPTH];
  int wq_picked_at[WQ_DEPTH];
  bit prev_col_wr;
  bit rq_joined[RQ_DEPTH];  // widened in this cycle
  bit target_picked;  // this cycle's RD is on a join target held for the first cycle
  int target_slot;
  int targets_picked, own_entries, targets_turned_back, pred_words_dropped;
  int picks_dropped;
  int writes_held;
  int own_after_out;  // reads that took an entry of their own beside a join target out of the last pick
  int own_after_new;  // reads of the line of the read entry written in the cycle before
  bit [28:0] new_line_before;  // line of the read entry written in the previous cycle
  bit new_before;
  int merges, writes_rested, rest_run, rest_run_max;  // writes that waited on such an entry
  bit [28:0] hot_line;  // the line one port writes every cycle
  int hot_issues;  // column commands on its entries
  int reads_turned_back;
  int joins, joins_on_predicted;  // joins, and those whose demand the entry only predicted
  bit [7:0] pred_s3;  // predicted words of the read in the entry-write stage
  int pred_offered, pred_kept, pred_forwarded, pred_partial_dropped;
  int reads_issued, writes_issued, rmws_issued, copies;

  // PICK SNAPSHOT
  // pv_sch picks in one cycle, from that cycle's view, an entry that is not out and still has
  // the kind and mask its readiness of the cycle before saw, and issues it in the next. The
  // stand-in issues from the entries that met this in the previous cycle, and checks that the
  // entry is unchanged when it issues.
  bit [RQ_DEPTH-1:0] rq_live_before, rq_snap_valid;
  bit [WQ_DEPTH-1:0] wq_live_before, wq_rmw_before, wq_snap_valid, wq_snap_rmw;
  bit [7:0] rq_snap[RQ_DEPTH], rq_mask_before[RQ_DEPTH];
  bit [7:0] wq_snap[WQ_DEPTH], wq_mask_before[WQ_DEPTH];
  bit room_before;

  function automatic bit [7:0] wq_pick_mask(int e);
    return que_wq_rmw[e] ? que_wq_rmw_mask[8*e+:8] : que_wq_mask[8*e+:8];
  endfunction

  function automatic void snapshot();
    for (int e = 0; e < RQ_DEPTH; e++) begin
      bit written = que_rq_new && que_rq_new_entry == e;
      rq_live_before[e] = que_rq_valid[e] && !que_rq_out[e] && rq_snap_valid[e] &&
                          que_rq_mask[8*e+:8] == rq_snap[e];
      rq_mask_before[e] = que_rq_mask[8*e+:8];
      rq_snap_valid[e] = que_rq_valid[e] || written;
      rq_snap[e] = written ? que_rq_new_mask : que_rq_mask[8*e+:8];
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      bit present = que_wq_valid[e] && (que_wq_rmw[e] || que_wq_ready[e]);
      wq_live_before[e] = present && !que_wq_out[e] && wq_snap_valid[e] &&
                          que_wq_rmw[e] == wq_snap_rmw[e] && wq_pick_mask(e) == wq_snap[e];
      wq_rmw_before[e] = que_wq_rmw[e];
      wq_mask_before[e] = wq_pick_mask(e);
      wq_snap_valid[e] = present;
      wq_snap_rmw[e] = que_wq_rmw[e];
      wq_snap[e] = wq_pick_mask(e);
    end
    room_before = que_wq_rmw_room;
  endfunction

  // DRIVE ONE CYCLE
  function automatic void drive_inputs();
    // Ports
    for (int p = 0; p < PV_PORTS; p++) begin
      port_ar_valid[p] = 1'b0;
      if (read_offer[p].size() > 0 && tag_free[p].size() > 0) begin
        port_ar_valid[p] = 1'b1;
        port_ar_line[29*p+:29] = read_offer[p][0].line;
        port_ar_mask[8*p+:8] = read_offer[p][0].mask;
        port_ar_sig[16*p+:16] = read_offer[p][0].sig;
        port_ar_qos[4*p+:4] = read_offer[p][0].qos;
        port_ar_tag[6*p+:6] = tag_free[p][0];
      end
      port_aw_valid[p] = 1'b0;
      if (write_offer[p].size() > 0) begin
        port_aw_valid[p] = 1'b1;
        port_aw_line[29*p+:29] = write_offer[p][0].line;
        port_aw_strb[64*p+:64] = write_offer[p][0].strb;
        port_aw_data[512*p+:512] = write_offer[p][0].data;
        port_aw_poison[p] = write_offer[p][0].poison;
        port_aw_qos[4*p+:4] = write_offer[p][0].qos;
      end
    end

    // Read buffer
    rdp_free_valid = slot_free_list.size() > 0;
    rdp_free_slot = rdp_free_valid ? 7'(slot_free_list[0]) : 7'd0;
    for (int p = 0; p < PV_PORTS; p++) rdp_port_room[p] = port_slots[p] < PV_PORT_SLOT_CAP;
    rdp_cfifo_ready = $urandom_range(99, 0) >= cfifo_low_percent;
    rdp_scrub_valid = 1'b0;
    if (scrub_now) begin
      rdp_scrub_valid = 1'b1;
      rdp_scrub_line = scrub_now_line;
      rdp_scrub_mask = scrub_now_mask;
      scrub_now = 1'b0;
      scrubs_asked++;
    end else if (!scrub_hold && $urandom_range(99, 0) < scrub_percent) begin
      rdp_scrub_valid = 1'b1;
      // Half the scrubs go to lines no write touches, which must allocate or drop
      if ($urandom_range(1, 0)) begin
        rdp_scrub_line = {$urandom(), $urandom()};
        fresh_scrub[rdp_scrub_line] = 1'b1;
      end else rdp_scrub_line = random_line();
      rdp_scrub_mask = $urandom_range(255, 1);
      scrubs_asked++;
    end

    // RMW fill reaching the write buffer stand-in
    rdp_fill_valid = 1'b0;
    rdp_fill_mask = 8'd0;
    rdp_fill_ue = 8'd0;
    rdp_fill_phyerr = 1'b0;
    wdp_wr_stall = 1'b0;
    fill_now_valid = 1'b0;
    if (fill_returns.size() > 0 && fill_returns[0].due <= cycle) begin
      fill_now = fill_returns.pop_front();
      fill_now_valid = 1'b1;
      rdp_fill_valid = 1'b1;
      rdp_fill_entry = fill_now.dest;
      rdp_fill_mask = fill_now.mask;
      rdp_fill_phyerr = ($urandom_range(99, 0) < phyerr_percent) || phyerr_next;
      phyerr_next = 1'b0;
      for (int w = 0; w < PV_WORDS; w++)
        rdp_fill_ue[w] = fill_now.mask[w] &&
                         (fill_now.poison[w] || $urandom_range(99, 0) < fill_ue_percent);
      wdp_wr_stall = $urandom_range(99, 0) < fill_stall_percent;
    end
    wdp_fill_done = fill_done_entry >= 0;
    wdp_fill_done_entry = (fill_done_entry >= 0) ? WQ_W'(fill_done_entry) : '0;
    for (int e = 0; e < WQ_DEPTH; e++) begin
      bit [7:0] full = word_full(e);
      bit [7:0] any = word_any(e);
      wdp_word_full[8*e+:8] = full;
      wdp_word_part[8*e+:8] = any & ~full;
      wdp_word_any[8*e+:8] = any;
    end

  endfunction

  // One column command a cycle, picked from the settled view. The pick register never holds
  // one entry in two cycles in a row, and a dropped pick stays in it without a column command.
  function automatic void drive_pick();
    bit last_valid = sch_pick_col_valid;
    bit last_wq = sch_pick_col_wq;
    bit [RQ_W-1:0] last_entry = sch_pick_col_entry;
    sch_col_valid = 1'b0;
    sch_col_kind = PV_KIND_RD;
    sch_col_entry = '0;
    pick_column();
    if (sch_col_valid && last_valid && (last_wq == (sch_col_kind != PV_KIND_RD)) &&
        (last_entry == sch_col_entry)) begin
      sch_col_valid = 1'b0;
      target_picked = 1'b0;
    end
    if (sch_col_valid && sch_col_kind == PV_KIND_RD &&
        (!que_rq_valid[sch_col_entry] || que_rq_mask[8*sch_col_entry+:8] != rq_mask_before[sch_col_entry]))
      fail($sformatf("read entry %0d changed between its pick and its RD", sch_col_entry));
    if (sch_col_valid && sch_col_kind != PV_KIND_RD &&
        (!que_wq_valid[sch_col_entry] || que_wq_rmw[sch_col_entry] != (sch_col_kind == PV_KIND_RMW) ||
         wq_pick_mask(sch_col_entry) != wq_mask_before[sch_col_entry]))
      fail($sformatf("write entry %0d changed between its pick and its command", sch_col_entry));
    sch_pick_col_valid = sch_col_valid;
    sch_pick_col_wq = sch_col_kind != PV_KIND_RD;
    sch_pick_col_entry = sch_col_entry;
    if (sch_col_valid && $urandom_range(99, 0) < pick_drop_percent) begin
      sch_col_valid = 1'b0;
      picks_dropped++;
    end
  endfunction

  function automatic void pick_column();
    int choice = $urandom_range(99, 0);
    int start;
    target_picked = 1'b0;
    // The join candidate of the read in the entry-write stage, picked in the cycle before
    if ($urandom_range(99, 0) < pick_target_percent && u_que.u_rins.que_ri_join_try) begin
      for (int e = 0; e < RQ_DEPTH; e++) begin
        if (e == u_que.que_ri_join_entry && rq_live_before[e] && rq_picked_at[e] < rq_alloc_at[e]) begin
          sch_col_valid = 1'b1;
          sch_col_kind = PV_KIND_RD;
          sch_col_entry = e;
          target_picked = 1'b1;
          target_slot = que_rq_slot[7*e+:7];
          targets_picked++;
          return;
        end
      end
    end
    if (choice < pick_read_percent) begin
      start = $urandom_range(RQ_DEPTH - 1, 0);
      for (int i = 0; i < RQ_DEPTH; i++) begin
        int e = (start + i) % RQ_DEPTH;
        if (rq_live_before[e] && rq_picked_at[e] < rq_alloc_at[e]) begin
          sch_col_valid = 1'b1;
          sch_col_kind = PV_KIND_RD;
          sch_col_entry = e;
          return;
        end
      end
    end
    if (choice < pick_read_percent + pick_write_percent) begin
      start = $urandom_range(WQ_DEPTH - 1, 0);
      for (int i = 0; i < WQ_DEPTH; i++) begin
        int e = (start + i) % WQ_DEPTH;
        if (!wq_live_before[e] || cycle - wq_picked_at[e] <= 2) continue;
        if (wq_rmw_before[e] && room_before && !wb_rmw_out[e]) begin
          sch_col_valid = 1'b1;
          sch_col_kind = PV_KIND_RMW;
          sch_col_entry = e;
          return;
        end
        if (!wq_rmw_before[e] && !wb_picked[e]) begin
          sch_col_valid = 1'b1;
          sch_col_kind = PV_KIND_WR;
          sch_col_entry = e;
          return;
        end
      end
    end
  endfunction

  // OBSERVE ONE CYCLE
  // A copy sees the buffer before this cycle's merge, and a read's snapshot is memory before
  // this cycle's write. The merge wins over a fill, and a drain sees both.
  function automatic void observe();
    if (view_model) check_write_view();

    // Scrub allocations carry no bytes, so their line comes from the view
    if (que_scrub_drop) scrubs_dropped++;
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (!que_wq_alloc[e]) continue;
      if (wm_at[e] < cycle - 1 || wb_scrub[e]) begin
        if (wm_at[e] < cycle - 1) begin
          wb_valid[e] = '0;
          wb_poison[e] = '0;
          wb_picked[e] = 1'b0;
        end
        // An entry freed from one scrub can be taken by the next, so count every allocation with no merge.
        if (wm_at[e] < cycle - 1) scrub_entries++;
        if (wm_at[e] < cycle - 1 && fresh_scrub.exists(wq_line(e))) fresh_entries++;
        wb_scrub[e] = 1'b1;
        wb_line[e] = wq_line(e);
      end
    end

    // Read insertion
    if (que_rins_valid) begin
      int p = que_rins_port;
      int id = tag_read[p][que_rins_tag];
      int s = que_rins_slot;
      if (id < 0) fail($sformatf("que_rins of port %0d tag %0d that is not open", p, que_rins_tag));
      else if (read_inserted_at[id] >= 0) fail($sformatf("read of port %0d tag %0d inserted twice", p,
                                                         que_rins_tag));
      else begin
        read_inserted_at[id] = cycle;
        read_expect[id] = mem_data(ref_data, read_line[id]);
        read_expect_poison[id] = mem_poison(ref_poison, read_line[id]);
        read_expect_byte_poison[id] = byte_poison_words(read_line[id]);
        read_expect_unknown[id] = ref_unknown.exists(read_line[id]) ? ref_unknown[read_line[id]] : '0;
        if ((que_rins_mask & read_demand[id]) != read_demand[id])
          fail($sformatf("delivered mask %02h lacks demand %02h", que_rins_mask, read_demand[id]));
        if ((que_rins_dram & ~que_rins_mask) != 8'd0)
          fail($sformatf("DRAM words %02h outside the delivered mask %02h", que_rins_dram,
                         que_rins_mask));
        if (que_rins_new && que_rins_dram != (que_rins_mask & ~(que_cpy_valid ? que_cpy_mask : 8'd0)))
          fail($sformatf("new slot: DRAM words %02h, delivered %02h, copied %02h", que_rins_dram,
                         que_rins_mask, que_cpy_valid ? que_cpy_mask : 8'd0));
        if (que_rins_new) begin
          // Predicted words beside a queued write: full ones are forwarded, partial ones dropped
          bit [7:0] kept = que_rins_mask & ~read_demand[id];
          bit [7:0] partial = 8'd0;
          bit [7:0] full = 8'd0;
          for (int e = 0; e < WQ_DEPTH; e++)
            if (que_wq_valid[e] && !wb_picked[e] && wb_line[e] == read_line[id]) begin
              full = word_full(e);
              partial = word_any(e) & ~full;
            end
          if ((kept & ~pred_s3) != 8'd0)
            fail($sformatf("new slot mask %02h has words %02h neither demanded nor predicted",
                           que_rins_mask, kept & ~pred_s3));
          if ((kept & partial) != 8'd0)
            fail($sformatf("predicted words %02h kept, a queued write covers them in part",
                           kept & partial));
          if (((read_demand[id] & ~full) != 8'd0) && ((pred_s3 & ~partial & ~kept) != 8'd0))
            fail($sformatf("predicted words %02h dropped, no write covers them in part",
                           pred_s3 & ~partial & ~kept));
          pred_offered += $countones(pred_s3);
          pred_kept += $countones(kept);
          pred_forwarded += $countones(kept & full);
          pred_partial_dropped += $countones(pred_s3 & partial);
        end
        if (target_picked) begin
          if (!que_rins_new || s == target_slot)
            fail($sformatf("read joined slot %0d whose entry is picked in this cycle", s));
          else own_entries++;
        end
        if (que_rins_new) begin
          if (!rdp_free_valid || s != rdp_free_slot)
            fail($sformatf("new slot %0d is not the offered free slot", s));
          if (slot_used[s]) fail($sformatf("new insertion into used slot %0d", s));
          foreach (slot_free_list[i]) if (slot_free_list[i] == s) begin
            slot_free_list.delete(i);
            break;
          end
          slot_used[s] = 1'b1;
          slot_got[s] = 8'd0;
          slot_issued[s] = 1'b0;
          slot_readers[s].delete();
          slot_ports[s].delete();
          slot_release_at[s] = -1;
        end else begin
          if (!slot_used[s]) fail($sformatf("join into free slot %0d", s));
          if (slot_issued[s]) fail($sformatf("join into slot %0d after its read issued", s));
          if ((que_rins_mask & slot_mask[s]) != slot_mask[s])
            fail($sformatf("join narrows slot %0d from %02h to %02h", s, slot_mask[s], que_rins_mask));
        end
        if (!rdp_port_room[p]) fail($sformatf("insertion for port %0d without room", p));
        slot_mask[s] = que_rins_mask;
        slot_dram[s] = que_rins_dram;
        slot_readers[s].push_back(id);
        slot_ports[s].push_back(p);
        port_slots[p]++;
      end
    end

    // A kill or a full port turns the read back whether it joins or not, and so do no free
    // slot and a full read queue when it takes an entry of its own. Reads that cannot join a
    // target out of the last pick fill the read queue.
    else if (target_picked && que_ins_fail && !msk_ins_kill &&
             rdp_port_room[u_que.u_rins.que_ri_port_s3] && rdp_free_valid &&
             u_que.u_rins.que_ri_free_s3) begin
      targets_turned_back++;
    end
    if (que_ins_fail) reads_turned_back++;
    for (int e = 0; e < RQ_DEPTH; e++) rq_joined[e] = 1'b0;
    if (que_rins_valid && !que_rins_new) begin
      int id = tag_read[que_rins_port][que_rins_tag];
      joins++;
      for (int e = 0; e < RQ_DEPTH; e++)
        if (que_rq_valid[e] && que_rq_slot[7*e+:7] == que_rins_slot) begin
          rq_joined[e] = 1'b1;
          if (id >= 0 && (read_demand[id] & que_rq_pred[8*e+:8]) != 8'd0) joins_on_predicted++;
        end
    end

    // Copy
    if (que_cpy_valid) begin
      int e = que_cpy_entry;
      int s = que_cpy_slot;
      bit [7:0] mask = que_cpy_mask;
      copies++;
      if (!rdp_cfifo_ready) fail("que_cpy_valid while rdp_cfifo_ready is low");
      if (prev_col_wr) fail("que_cpy_valid in the cycle after a WR, when the drain owns the port");
      if (!slot_used[s]) fail($sformatf("copy into free slot %0d", s));
      else if (slot_readers[s].size() > 0 && wb_line[e] != read_line[slot_readers[s][0]])
        fail($sformatf("copy into slot %0d of line %h from entry %0d, which holds line %h", s,
                       read_line[slot_readers[s][0]], e, wb_line[e]));
      if ((mask & ~word_full(e)) != 8'd0)
        fail($sformatf("copy of words %02h from entry %0d, full words are %02h", mask, e,
                       word_full(e)));
      if ((slot_got[s] & mask) != 8'd0) fail($sformatf("slot %0d words %02h delivered twice", s,
                                                       slot_got[s] & mask));
      if ((mask & ~slot_mask[s]) != 8'd0) fail($sformatf("copy of words %02h outside slot mask %02h",
                                                         mask, slot_mask[s]));
      for (int w = 0; w < PV_WORDS; w++) begin
        if (!mask[w]) continue;
        slot_data[s][64*w+:64] = wb_data[e][64*w+:64];
        slot_poison[s][w] = wb_poison[e][w];
      end
      slot_got[s] |= mask;
    end

    // Write insertion
    if (que_wm_valid) begin
      int e = que_wm_entry;
      bit [28:0] line = '0;
      bit matched = 1'b0;
      if (wdp_wr_stall) fail("merge while wdp_wr_stall is high");
      if (wb_picked[e] && !que_wm_alloc) fail($sformatf("merge into entry %0d after its WR", e));
      if (que_wm_alloc && wb_rmw_out[e]) fail($sformatf("entry %0d reallocated with its RMW read in flight", e));
      for (int p = 0; p < PV_PORTS && !matched; p++) begin
        for (int i = 0; i < write_accepted[p].size(); i++) begin
          write_req_t write = write_accepted[p][i];
          if (write_inserted[p][i] || write.strb != que_wm_strb || write.poison != que_wm_poison)
            continue;
          matched = 1'b1;
          for (int b = 0; b < 64; b++)
            if (write.strb[b] && write.data[8*b+:8] != que_wm_data[8*b+:8]) matched = 1'b0;
          if (matched) begin
            write_inserted[p][i] = 1'b1;
            line = write.line;
            break;
          end
        end
      end
      if (que_wm_strb == '0 && que_wm_alloc) begin
        matched = 1'b1;
        wb_scrub[e] = 1'b1;
      end else wb_scrub[e] = 1'b0;
      if (!matched) fail($sformatf("que_wm into entry %0d matches no accepted write", e));
      if (!wb_scrub[e]) wb_line[e] = line;
      if (que_rins_valid && tag_read[que_rins_port][que_rins_tag] >= 0 &&
          read_line[tag_read[que_rins_port][que_rins_tag]] == line)
        same_cycle_hits++;
      wm_at[e] = cycle;
      changed_at[e] = cycle;
      if (!que_wm_alloc && fill_at[e] == cycle - 1) merges_at_done++;
      if (que_wm_alloc) wb_live[e] = 1'b1;
      if (que_wm_alloc) begin
        if (!que_wq_alloc[e] || wq_line(e) != line) alloc_view_late++;
        wb_valid[e] = '0;
        wb_poison[e] = '0;
        wb_picked[e] = 1'b0;
      end
      begin
        bit [511:0] data = wb_data[e];
        bit [7:0] poison = wb_poison[e];
        merge_bytes(data, poison, que_wm_strb, que_wm_data, que_wm_poison);
        wb_data[e] = data;
        wb_poison[e] = poison;
        wb_valid[e] |= que_wm_strb;
      end
      if (!wb_scrub[e]) begin
        bit [511:0] data = mem_data(ref_data, line);
        bit [7:0] poison = mem_poison(ref_poison, line);
        bit [63:0] bytes = ref_byte_poison.exists(line) ? ref_byte_poison[line] : '0;
        merge_bytes(data, poison, que_wm_strb, que_wm_data, que_wm_poison);
        ref_data[line] = data;
        ref_poison[line] = poison;
        for (int b = 0; b < 64; b++) if (que_wm_strb[b]) bytes[b] = que_wm_poison;
        ref_byte_poison[line] = bytes;
        if (ref_unknown.exists(line)) ref_unknown[line] &= ~que_wm_strb;
      end
    end

    // RMW fill, bytes still invalid after the merge
    fill_done_entry = -1;
    if (fill_now_valid) begin
      int e = fill_now.dest;
      if (!wb_rmw_out[e]) fail($sformatf("fill of entry %0d with no RMW read in flight", e));
      if (rdp_fill_phyerr) begin
        // A lost RMW read leaves its still-partial words poisoned with undefined old bytes
        bit [28:0] line = wb_line[e];
        bit [63:0] unknown = ref_unknown.exists(line) ? ref_unknown[line] : '0;
        bit [63:0] bytes = ref_byte_poison.exists(line) ? ref_byte_poison[line] : '0;
        bit [7:0] poison = mem_poison(ref_poison, line);
        for (int w = 0; w < PV_WORDS; w++) begin
          bit [7:0] old_valid = wb_valid[e][8*w+:8];
          if (old_valid == 8'hFF || old_valid == 8'd0) continue;
          wb_valid[e][8*w+:8] = 8'hFF;
          wb_poison[e][w] = 1'b1;
          unknown[8*w+:8] |= ~old_valid;
          bytes[8*w+:8] |= ~old_valid;
          poison[w] = 1'b1;
        end
        ref_unknown[line] = unknown;
        ref_byte_poison[line] = bytes;
        ref_poison[line] = poison;
        fill_now.mask = 8'd0;
        fills_lost++;
      end
      for (int w = 0; w < PV_WORDS; w++) begin
        bit [7:0] old_valid = wb_valid[e][8*w+:8];
        if (!fill_now.mask[w] || old_valid == 8'hFF) continue;
        // An uncorrectable re-read leaves a scrub word empty, and it is never written
        if (old_valid == 8'd0 && rdp_fill_ue[w]) begin
          scrub_words_bad++;
          continue;
        end
        for (int b = 0; b < 8; b++)
          if (!old_valid[b]) wb_data[e][64*w+8*b+:8] = fill_now.data[64*w+8*b+:8];
        wb_valid[e][8*w+:8] = 8'hFF;
        if (rdp_fill_ue[w]) wb_poison[e][w] = 1'b1;
        // A partial word whose DRAM word is clean but reads back uncorrectable takes undefined
        // old bytes and its poison
        if (rdp_fill_ue[w] && !fill_now.poison[w]) begin
          bit [28:0] line = wb_line[e];
          bit [63:0] unknown = ref_unknown.exists(line) ? ref_unknown[line] : '0;
          bit [63:0] bytes = ref_byte_poison.exists(line) ? ref_byte_poison[line] : '0;
          bit [7:0] poison = mem_poison(ref_poison, line);
          unknown[8*w+:8] |= ~old_valid;
          bytes[8*w+:8] |= ~old_valid;
          poison[w] = 1'b1;
          ref_unknown[line] = unknown;
          ref_byte_poison[line] = bytes;
          ref_poison[line] = poison;
          part_words_bad++;
        end
      end
      wb_rmw_out[e] = 1'b0;
      rmw_outstanding--;
      fill_at[e] = cycle;
      last_fill_at = cycle;
      changed_at[e] = cycle;
      if (trace) $display("cycle %0d: fill entry %0d mask %02h, stall %0b, now full %02h", cycle, e,
                          fill_now.mask, wdp_wr_stall, word_full(e));
      fill_done_entry = e;
    end

    if (u_que.u_wins.que_wi_valid_s3 && u_que.u_wins.que_wi_held) writes_held++;
    if (que_rins_valid && que_rins_new && u_que.u_rins.que_ri_join_try && u_que.que_rq_join_rest)
      own_after_out++;
    if (que_rins_valid && new_before && u_que.u_rins.que_ri_line_s3 == new_line_before) begin
      if (!que_rins_new) fail("a read joined the read entry written in the cycle before");
      else own_after_new++;
    end
    new_before = que_rq_new;
    new_line_before = u_que.u_rins.que_ri_line_s3;
    if (que_wm_valid && !que_wm_alloc) merges++;
    if (u_que.u_wins.que_wi_valid_s3 && u_que.u_wins.que_wi_merge && u_que.u_wins.que_wi_rest &&
        !u_que.u_wins.que_wi_held) begin
      writes_rested++;
      rest_run++;
      if (rest_run > rest_run_max) rest_run_max = rest_run;
    end else rest_run = 0;

    // Column command of this cycle
    prev_col_wr = 1'b0;
    if (sch_col_valid) begin
      int e = sch_col_entry;
      case (sch_col_kind)
        PV_KIND_RD: begin
          int s = que_rq_slot[7*e+:7];
          bit [7:0] demand = que_rq_mask[8*e+:8];
          bit [7:0] pred = que_rq_pred[8*e+:8];
          bit [7:0] mask = demand;
          bit [28:0] line = rq_line(e);
          return_t ret;
          rq_picked_at[e] = cycle;
          reads_issued++;
          if (line == hot_line) hot_issues++;
          // Predicted words in sectors that are not open stay out of the burst
          for (int w = 0; w < PV_WORDS; w++)
            if (pred[w] && $urandom_range(99, 0) >= pred_drop_percent) mask[w] = 1'b1;
          if (trace) $display("cycle %0d: RD entry %0d slot %0d mask %02h pred %02h line %h", cycle,
                              e, s, demand, pred, line);
          if (demand == 8'd0) fail($sformatf("RD of entry %0d with no demand word", e));
          if ((demand & pred) != 8'd0)
            fail($sformatf("entry %0d predicts demand words, %02h and %02h", e, demand, pred));
          if (!slot_used[s]) fail($sformatf("RD of entry %0d into free slot %0d", e, s));
          else if ((demand | pred) != slot_dram[s])
            fail($sformatf("entry %0d brings %02h, its slot %0d was told %02h", e, demand | pred, s,
                           slot_dram[s]));
          else begin
            // The read path drops what the slot was told DRAM brings and the burst leaves out
            slot_mask[s] &= ~(pred & ~mask);
            pred_words_dropped += $countones(pred & ~mask);
            foreach (slot_readers[s][i])
              if ((slot_mask[s] & read_demand[slot_readers[s][i]]) != read_demand[slot_readers[s][i]])
                fail($sformatf("slot %0d keeps %02h, a reader demands %02h", s, slot_mask[s],
                               read_demand[slot_readers[s][i]]));
          end
          if ((slot_got[s] & mask) != 8'd0) fail($sformatf("RD of words %02h already in slot %0d",
                                                           slot_got[s] & mask, s));
          ret.due = cycle + read_latency;
          ret.dest = s;
          ret.mask = mask;
          ret.data = mem_data(dram_data, line);
          ret.poison = mem_poison(dram_poison, line);
          read_returns.push_back(ret);
          slot_issued[s] = 1'b1;
          slot_got[s] |= mask;  // reserved now, data lands later
        end
        PV_KIND_RMW: begin
          bit [28:0] line = wb_line[e];
          return_t ret;
          wq_picked_at[e] = cycle;
          rmws_issued++;
          if (line == hot_line) hot_issues++;
          rmw_outstanding++;
          if (rmw_outstanding > MAX_RMW) fail($sformatf("%0d RMW reads in flight", rmw_outstanding));
          wb_rmw_out[e] = 1'b1;
          ret.due = cycle + $urandom_range(fill_latency_max, fill_latency_min);
          ret.dest = e;
          ret.mask = que_wq_rmw_mask[8*e+:8];
          ret.data = mem_data(dram_data, line);
          ret.poison = mem_poison(dram_poison, line);
          if (ret.mask == 8'd0) fail($sformatf("RMW of entry %0d with an empty mask", e));
          if (trace) $display("cycle %0d: RMW entry %0d mask %02h full %02h any %02h", cycle, e,
                              ret.mask, word_full(e), word_any(e));
          fill_returns.push_back(ret);
        end
        PV_KIND_WR: begin
          bit [28:0] line = wb_line[e];
          bit [7:0] any = word_any(e);
          bit [7:0] full = word_full(e);
          bit [511:0] data = mem_data(dram_data, line);
          bit [7:0] poison = mem_poison(dram_poison, line);
          wq_picked_at[e] = cycle;
          writes_issued++;
          if (line == hot_line) hot_issues++;
          if (trace) $display("cycle %0d: WR entry %0d full %02h any %02h", cycle, e, full, any);
          prev_col_wr = 1'b1;
          if (wb_rmw_out[e]) fail($sformatf("WR of entry %0d with its RMW read in flight", e));
          if (any != full) fail($sformatf("WR of entry %0d with partial words %02h", e, any & ~full));
          if (que_wq_mask[8*e+:8] != any)
            fail($sformatf("entry %0d mask %02h, valid words %02h", e, que_wq_mask[8*e+:8], any));
          for (int w = 0; w < PV_WORDS; w++) begin
            if (!any[w]) continue;
            data[64*w+:64] = wb_data[e][64*w+:64];
            poison[w] = wb_poison[e][w];
          end
          dram_data[line] = data;
          dram_poison[line] = poison;
          wr_words[line] = (wr_words.exists(line) ? wr_words[line] : 8'd0) | any;
          wb_picked[e] = 1'b1;
          wb_live[e] = 1'b0;
        end
        default: ;
      endcase
    end

    // Write acceptance and B
    for (int p = 0; p < PV_PORTS; p++) begin
      if (port_aw_valid[p] && que_aw_ready[p]) begin
        write_accepted[p].push_back(write_offer[p].pop_front());
        write_inserted[p].push_back(1'b0);
      end
      if (que_aw_done[p]) begin
        if (write_accepted[p].size() == 0) fail($sformatf("que_aw_done of port %0d with no write", p));
        else begin
          if (!write_inserted[p][0]) fail($sformatf("que_aw_done of port %0d before its line was inserted", p));
          void'(write_accepted[p].pop_front());
          void'(write_inserted[p].pop_front());
          writes_done++;
        end
      end
    end

    // Read acceptance
    for (int p = 0; p < PV_PORTS; p++) begin
      if (port_ar_valid[p] && msk_ar_ready[p]) begin
        read_req_t request = read_offer[p].pop_front();
        int id = read_count++;
        int tag = tag_free[p].pop_front();
        read_line[id] = request.line;
        read_demand[id] = request.mask;
        read_inserted_at[id] = -1;
        tag_read[p][tag] = id;
      end
    end

    // View checks
    if (trace)
      for (int e = 0; e < RQ_DEPTH; e++)
        if (que_rq_valid[e] && cycle - rq_picked_at[e] < 5)
          $display("cycle %0d: read entry %0d valid, out %0b, picked at %0d", cycle, e,
                   que_rq_out[e], rq_picked_at[e]);
    if (trace && que_rins_valid)
      $display("cycle %0d: rins port %0d tag %0d slot %0d new %0b mask %02h", cycle, que_rins_port,
               que_rins_tag, que_rins_slot, que_rins_new, que_rins_mask);
    if (trace && que_cpy_valid)
      $display("cycle %0d: copy entry %0d slot %0d mask %02h", cycle, que_cpy_entry, que_cpy_slot,
               que_cpy_mask);
    if (trace && que_wm_valid)
      $display("cycle %0d: wm entry %0d alloc %0b line %h strb %016h -> full %02h any %02h", cycle,
               que_wm_entry, que_wm_alloc, wb_line[que_wm_entry], que_wm_strb,
               word_full(que_wm_entry), word_any(que_wm_entry));
    if (trace)
      for (int e = 0; e < 4; e++)
        if (que_wq_valid[e])
          $display("cycle %0d:   entry %0d ready %0b rmw %0b rmw_mask %02h mask %02h", cycle, e,
                   que_wq_ready[e], que_wq_rmw[e], que_wq_rmw_mask[8*e+:8], que_wq_mask[8*e+:8]);
    check_view();
    snapshot();
    pred_s3 = msk_ins_valid ? msk_ins_pred : 8'd0;
  endfunction

  // One mergeable entry per line, RMW entries stay, picked entries leave
  function automatic void check_view();
    bit [28:0] seen[bit [28:0]];
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (wb_rmw_out[e] && !que_wq_valid[e]) fail($sformatf("entry %0d freed with its RMW read in flight", e));
      if (wb_rmw_out[e] && que_wq_ready[e]) fail($sformatf("entry %0d ready with its RMW read in flight", e));
      if (!que_wq_valid[e] || wb_picked[e]) continue;
      if (seen.exists(wb_line[e])) fail($sformatf("two mergeable entries for line %h", wb_line[e]));
      seen[wb_line[e]] = 1'b1;
      if (!wb_scrub[e] && cycle - wm_at[e] > 2 && wq_line(e) != wb_line[e])
        fail($sformatf("entry %0d shows line %h, its writes went to %h", e, wq_line(e), wb_line[e]));
    end
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (que_rq_new && que_rq_new_entry == e) begin
        if (que_rq_valid[e]) fail($sformatf("read entry %0d written while it holds a read", e));
        rq_alloc_at[e] = cycle;
      end
      if (que_rq_valid[e] && rq_picked_at[e] >= rq_alloc_at[e] && cycle - rq_picked_at[e] == 3)
        fail($sformatf("read entry %0d still valid three cycles after its RD", e));
    end
  endfunction

  // DRAM returns, slot completion and release
  function automatic void slot_progress();
    while (read_returns.size() > 0 && read_returns[0].due <= cycle) begin
      return_t ret = read_returns.pop_front();
      for (int w = 0; w < PV_WORDS; w++) begin
        if (!ret.mask[w]) continue;
        slot_data[ret.dest][64*w+:64] = ret.data[64*w+:64];
        slot_poison[ret.dest][w] = ret.poison[w];
      end
      slot_release_at[ret.dest] = -2;  // data in, check below
    end
    for (int s = 0; s < PV_SLOTS; s++) begin
      if (!slot_used[s] || slot_got[s] != slot_mask[s] || slot_release_at[s] >= 0) continue;
      if (read_returns_pending(s)) continue;
      foreach (slot_readers[s][i]) begin
        int id = slot_readers[s][i];
        reads_checked++;
        for (int w = 0; w < PV_WORDS; w++) begin
          bit [63:0] care = '1;
          if (!slot_mask[s][w]) continue;
          for (int b = 0; b < 8; b++) if (read_expect_unknown[id][8*w+b]) care[8*b+:8] = 8'd0;
          if (((slot_data[s][64*w+:64] ^ read_expect[id][64*w+:64]) & care) != 64'd0 ||
              !poison_ok(slot_poison[s][w], read_expect_poison[id][w], read_expect_byte_poison[id][w]))
            fail($sformatf("read of line %h inserted at %0d word %0d: %016h poison %0b, expected %016h poison %0b",
                           read_line[id], read_inserted_at[id], w, slot_data[s][64*w+:64],
                           slot_poison[s][w], read_expect[id][64*w+:64],
                           read_expect_poison[id][w]));
        end
      end
      slot_release_at[s] = cycle + $urandom_range(8, 1);
    end
    for (int s = 0; s < PV_SLOTS; s++) begin
      if (!slot_used[s] || slot_release_at[s] < 0 || slot_release_at[s] > cycle) continue;
      foreach (slot_ports[s][i]) begin
        int p = slot_ports[s][i];
        port_slots[p]--;
        for (int t = 0; t < PV_TAGS; t++)
          if (tag_read[p][t] == slot_readers[s][i]) begin
            tag_read[p][t] = -1;
            tag_free[p].push_back(t);
          end
      end
      slot_used[s] = 1'b0;
      slot_free_list.push_back(s);
    end
  endfunction

  function automatic bit read_returns_pending(int slot);
    foreach (read_returns[i]) if (read_returns[i].dest == slot) return 1'b1;
    return 1'b0;
  endfunction

  // ONE CYCLE
  // Inputs are driven in the low half of the clock and every output of the cycle is observed
  // after them. The tests only wait for the sample event.
  event sampled;
  bit running = 1'b0;

  task automatic step();
    @(sampled);
  endtask

  always begin
    @(negedge clk);
    if (running) begin
      cycle++;
      slot_progress();
      ->sampled;
      #1;
      drive_inputs();
      #1;
      drive_pick();
      #1;
      observe();
    end
  end

  // STIMULUS
  function automatic bit [28:0] random_line();
    return lines[$urandom_range(lines.size() - 1, 0)];
  endfunction

  function automatic bit [63:0] random_strb();
    bit [63:0] strb = '0;
    if ($urandom_range(99, 0) < partial_percent) begin
      strb = {$urandom(), $urandom()};
      if (strb == '0) strb[0] = 1'b1;
    end else begin
      bit [7:0] words = $urandom_range(255, 1);
      for (int w = 0; w < PV_WORDS; w++) if (words[w]) strb[8*w+:8] = 8'hFF;
    end
    if (one_word_writes) begin
      int w = $urandom_range(7, 0);
      bit [7:0] bytes = strb[8*w+:8];
      if (bytes == 8'd0) bytes = 8'hFF;
      strb = '0;
      strb[8*w+:8] = bytes;
    end
    return strb;
  endfunction

  function automatic bit [511:0] random_data();
    bit [511:0] data;
    for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom();
    return data;
  endfunction

  function automatic void offer_read(int port, bit [28:0] line);
    read_req_t request;
    request.line = line;
    request.mask = $urandom_range(3, 0) == 0 ? 8'hFF : 8'($urandom_range(255, 1));
    if (one_word_reads) request.mask = 8'd1 << $urandom_range(7, 0);
    request.sig = $urandom_range(sig_count - 1, 0);
    request.qos = $urandom_range(15, 0);
    read_offer[port].push_back(request);
  endfunction

  function automatic void offer_write(int port, bit [28:0] line);
    write_req_t request;
    request.line = line;
    request.strb = random_strb();
    request.data = random_data();
    request.poison = $urandom_range(99, 0) < poison_percent;
    request.qos = $urandom_range(15, 0);
    write_offer[port].push_back(request);
  endfunction

  task automatic reset_dut();
    reg_cfg = '0;
    reg_cfg[PV_CFG_WM_HIGH+:6] = 32;
    reg_cfg[PV_CFG_WM_LOW+:6] = 8;
    reg_cfg[PV_CFG_AGE_CAP+:10] = 64;
    reg_cfg[PV_CFG_PRED_EN] = 1'b1;
    reg_cfg[PV_CFG_COAL_EN] = 1'b1;
    reg_cfg[PV_CFG_SCRUB_EN] = 1'b1;
    port_ar_valid = '0;
    port_aw_valid = '0;
    port_ar_line = '0;
    port_ar_mask = '0;
    port_ar_sig = '0;
    port_ar_qos = '0;
    port_ar_tag = '0;
    port_aw_line = '0;
    port_aw_strb = '0;
    port_aw_data = '0;
    port_aw_poison = '0;
    port_aw_qos = '0;
    rdp_free_valid = 1'b0;
    rdp_free_slot = '0;
    rdp_port_room = '0;
    rdp_cfifo_ready = 1'b0;
    rdp_fill_valid = 1'b0;
    rdp_fill_entry = '0;
    rdp_fill_mask = '0;
    rdp_fill_ue = '0;
    rdp_fill_phyerr = 1'b0;
    rdp_scrub_valid = 1'b0;
    rdp_scrub_line = '0;
    rdp_scrub_mask = '0;
    wdp_word_full = '0;
    wdp_word_part = '0;
    wdp_word_any = '0;
    wdp_fill_done = 1'b0;
    wdp_fill_done_entry = '0;
    wdp_wr_stall = 1'b0;
    sch_col_valid = 1'b0;
    sch_col_kind = '0;
    sch_col_entry = '0;
    sch_pick_col_valid = 1'b0;
    sch_pick_col_wq = 1'b0;
    sch_pick_col_entry = '0;
    rq_snap_valid = '0;
    wq_snap_valid = '0;
    rq_live_before = '0;
    wq_live_before = '0;
    room_before = 1'b0;
    for (int s = 0; s < PV_SLOTS; s++) begin
      slot_used[s] = 1'b0;
      slot_free_list.push_back(s);
    end
    for (int p = 0; p < PV_PORTS; p++) begin
      port_slots[p] = 0;
      for (int t = 0; t < PV_TAGS; t++) begin
        tag_read[p][t] = -1;
        tag_free[p].push_back(t);
      end
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      wm_at[e] = 0;
      wb_scrub[e] = 1'b0;
      wb_valid[e] = '0;
      wb_poison[e] = '0;
      wb_picked[e] = 1'b0;
      wb_rmw_out[e] = 1'b0;
      wq_picked_at[e] = -10;
      wb_live[e] = 1'b0;
      fill_at[e] = -10;
      changed_at[e] = -10;
    end
    for (int e = 0; e < RQ_DEPTH; e++) begin
      rq_picked_at[e] = -10;
      rq_alloc_at[e] = -20;
    end
    for (int n = 0; n < line_count; n++) lines.push_back({$urandom(), $urandom()});
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    running = 1'b1;
    @(sampled);
  endtask

  // Offer traffic for a number of cycles, then let everything finish
  task automatic run_traffic(int cycles, int offer_percent);
    for (int n = 0; n < cycles; n++) begin
      for (int p = 0; p < PV_PORTS; p++) begin
        if ($urandom_range(99, 0) >= offer_percent) continue;
        if (read_offer[p].size() > 2 || write_offer[p].size() > 2) continue;
        if (same_cycle_pairs && p == 0) begin
          bit [28:0] line = random_line();
          offer_read(0, line);
          offer_write(1, line);
          continue;
        end
        if ($urandom_range(99, 0) < read_percent) offer_read(p, random_line());
        else offer_write(p, random_line());
      end
      step();
    end
    finish_traffic(20000);
  endtask

  // READ QUEUE TO ITS LAST ENTRY
  // Reads of distinct lines fill the read queue while no column command issues. The last one
  // comes after the insertion stages have gone idle, and must take the one free entry at its
  // first try. One RD then frees an entry for the next of four rounds.
  task automatic fill_read_queue();
    int start;
    int turned_back;
    pick_read_percent = 0;
    pick_write_percent = 0;
    for (int n = 0; n < RQ_DEPTH - 1; n++) offer_read(n / PV_PORT_SLOT_CAP, lines[n]);
    start = cycle;
    while ($countones(que_rq_valid) < RQ_DEPTH - 1 && cycle - start < 1000) step();
    if ($countones(que_rq_valid) != RQ_DEPTH - 1)
      fail($sformatf("%0d read entries valid after %0d reads", $countones(que_rq_valid),
                     RQ_DEPTH - 1));

    // Each round offers the last read after another number of idle cycles, so that it meets
    // the insertion stages in either phase of anything that alternates while they are idle
    for (int round = 0; round < 4; round++) begin
      repeat (4 + round) step();
      turned_back = reads_turned_back;
      offer_read(PV_PORTS - 1, lines[RQ_DEPTH - 1 + round]);
      start = cycle;
      while ($countones(que_rq_valid) < RQ_DEPTH && cycle - start < 100) step();
      if ($countones(que_rq_valid) != RQ_DEPTH)
        fail($sformatf("round %0d: the last free read entry was not taken", round));
      if (reads_turned_back != turned_back)
        fail($sformatf("round %0d: the last read was turned back %0d times with a read entry free",
                       round, reads_turned_back - turned_back));

      // One RD frees an entry for the next round
      pick_read_percent = 100;
      start = cycle;
      while ($countones(que_rq_valid) == RQ_DEPTH && cycle - start < 100) step();
      pick_read_percent = 0;
    end
    finish_traffic(20000);
  endtask

  // ONE WORD OF ONE LINE WRITTEN EVERY CYCLE
  // Port 0 offers a partial write of word 3 of one line in every cycle, so a write to the line
  // waits in the insertion stage almost always. The line's entry must still take its RMW read
  // and its WR, and a read of that word on port 1 must finish.
  task automatic merge_every_cycle();
    hot_line = lines[0];
    hot_issues = 0;
    for (int n = 0; n < 4000; n++) begin
      if (write_offer[0].size() < 2) begin
        write_req_t request;
        request.line = hot_line;
        request.strb = '0;
        request.strb[8*3+:8] = 8'($urandom_range(254, 1));
        request.data = random_data();
        request.poison = 1'b0;
        request.qos = 4'd0;
        write_offer[0].push_back(request);
      end
      if (n % 100 == 50) begin
        read_req_t request;
        request.line = hot_line;
        request.mask = 8'h08;
        request.sig = 16'd0;
        request.qos = 4'd0;
        read_offer[1].push_back(request);
      end
      if (n % 7 == 0 && read_offer[2].size() == 0) offer_read(2, lines[1]);
      step();
    end
    $display("%0d column commands on the entries of the line written every cycle", hot_issues);
    if (hot_issues < 20) fail($sformatf("the line written every cycle issued %0d times", hot_issues));
    finish_traffic(20000);
  endtask

  // SCRUBS OF A POISONED DRAM WORD
  // Word 2 of one line is written poisoned and drained, so every re-read of it is
  // uncorrectable. A scrub of that word alone must be dropped, and one beside a partial write
  // of word 5 must let the write drain. Neither may read the word again and again.
  task automatic scrub_reread_poisoned();
    write_req_t request;
    bit [28:0] line = lines[0];
    int start;
    scrub_percent = 0;
    fill_ue_percent = 0;
    phyerr_percent = 0;
    request.line = line;
    request.strb = '0;
    request.strb[8*2+:8] = 8'hFF;
    request.data = random_data();
    request.poison = 1'b1;
    request.qos = 4'd0;
    write_offer[0].push_back(request);
    finish_traffic(2000);
    if (!mem_poison(dram_poison, line)[2]) fail("word 2 of the scrubbed line is not poisoned in DRAM");

    for (int round = 0; round < 2; round++) begin
      int rmws = rmws_issued;
      scrub_now = 1'b1;
      scrub_now_line = line;
      scrub_now_mask = 8'h04;
      if (round == 1) begin
        request.strb = '0;
        request.strb[8*5+:8] = 8'h0F;
        request.data = random_data();
        request.poison = 1'b0;
        write_offer[1].push_back(request);
      end
      start = cycle;
      while (que_wq_valid == '0 && cycle - start < 100) step();
      if (que_wq_valid == '0) fail($sformatf("round %0d: the scrub took no write entry", round));
      finish_traffic(2000);
      $display("round %0d: %0d RMW reads for the scrub of a poisoned word", round, rmws_issued - rmws);
      if (rmws_issued - rmws > 2)
        fail($sformatf("round %0d: the poisoned word was read %0d times", round, rmws_issued - rmws));
    end
  endtask

  // SCRUB WORDS JOINING A READ IN FLIGHT
  // A scrub of another word joins the line's entry while the entry's RMW read is in flight, and
  // that read comes back bad. Round 0 re-reads the poisoned word 2 of a scrub entry, round 1
  // loses the re-read of a clean word, and round 2 loses the RMW read of a partial write. The
  // joined word was not part of the read, so it must be read and written afterwards.
  task automatic scrub_join_in_flight();
    write_req_t request;
    bit [28:0] line = lines[0];
    bit [7:0] first_words[3] = '{8'h04, 8'h02, 8'h00};
    bit [7:0] join_words[3] = '{8'h20, 8'h40, 8'h10};
    int start;
    scrub_percent = 0;
    fill_ue_percent = 0;
    phyerr_percent = 0;
    fill_latency_min = 30;
    fill_latency_max = 30;
    request.line = line;
    request.strb = '0;
    request.strb[8*2+:8] = 8'hFF;
    request.data = random_data();
    request.poison = 1'b1;
    request.qos = 4'd0;
    write_offer[0].push_back(request);
    finish_traffic(2000);

    for (int round = 0; round < 3; round++) begin
      int entry = -1;
      bit joined = 1'b0;
      wr_words[line] = 8'd0;
      if (round < 2) begin
        scrub_now = 1'b1;
        scrub_now_line = line;
        scrub_now_mask = first_words[round];
      end else begin
        request.strb = '0;
        request.strb[8*0+:8] = 8'h0F;
        request.data = random_data();
        request.poison = 1'b0;
        write_offer[1].push_back(request);
      end

      // The entry's read goes out, then the second scrub follows it
      start = cycle;
      while (entry < 0 && cycle - start < 200) begin
        step();
        for (int e = 0; e < WQ_DEPTH; e++) if (wb_rmw_out[e] && wb_line[e] == line) entry = e;
      end
      if (entry < 0) begin
        fail($sformatf("round %0d: no RMW read of the line", round));
        continue;
      end
      phyerr_next = round > 0;
      scrub_now = 1'b1;
      scrub_now_line = line;
      scrub_now_mask = join_words[round];
      start = cycle;
      while (!joined && cycle - start < 20) begin
        step();
        joined = (u_que.u_wq.que_wq_scrub_q[8*entry+:8] & join_words[round]) != 8'd0;
      end
      if (!joined || !wb_rmw_out[entry])
        fail($sformatf("round %0d: the scrub did not join entry %0d while its read was in flight", round, entry));
      finish_traffic(2000);
      if ((wr_words[line] & join_words[round]) == 8'd0)
        fail($sformatf("round %0d: scrub word %02h was never written", round, join_words[round]));
    end
  endtask

  task automatic finish_traffic(int bound);
    int start = cycle;
    pick_read_percent = 50;
    pick_write_percent = 50;
    cfifo_low_percent = 0;
    while (cycle - start < bound) begin
      bit busy = read_returns.size() > 0 || fill_returns.size() > 0 || que_wq_valid != '0 ||
                 que_rq_valid != '0;
      for (int p = 0; p < PV_PORTS; p++)
        busy |= read_offer[p].size() > 0 || write_offer[p].size() > 0 ||
                write_accepted[p].size() > 0 || port_slots[p] > 0;
      if (!busy) break;
      step();
    end
    if (cycle - start >= bound) begin
      fail("traffic did not finish");
      for (int p = 0; p < PV_PORTS; p++)
        $display("  port %0d: %0d reads and %0d writes offered, %0d writes without B, %0d slots",
                 p, read_offer[p].size(), write_offer[p].size(), write_accepted[p].size(),
                 port_slots[p]);
      $display("  %0d read entries, %0d write entries valid", $countones(que_rq_valid),
               $countones(que_wq_valid));
    end
    // Random scrubs stop for the settling cycles. A scrub shows its allocation three cycles after
    // the ask at the earliest, so one asked just before the count is not yet allocated or dropped.
    scrub_hold = 1'b1;
    repeat (10) step();
    scrub_hold = 1'b0;

    // Every write reached DRAM, every read was inserted once
    foreach (ref_data[line])
      if (((mem_data(dram_data, line) ^ ref_data[line]) &
           ~byte_mask_bits(ref_unknown.exists(line) ? ref_unknown[line] : '0)) != '0)
        fail($sformatf("line %h in DRAM differs from the newest writes", line));
      else
        for (int w = 0; w < PV_WORDS; w++)
          if (!poison_ok(mem_poison(dram_poison, line)[w], ref_poison[line][w], byte_poison_words(line)[w]))
            fail($sformatf("line %h word %0d poison in DRAM differs from the newest writes", line, w));
    for (int id = 0; id < read_count; id++)
      if (read_inserted_at[id] < 0) fail($sformatf("read %0d of line %h never inserted", id, read_line[id]));
    $display("%0d reads (%0d checked), %0d writes done, %0d RD, %0d WR, %0d RMW, %0d copies",
             read_count, reads_checked, writes_done, reads_issued, writes_issued, rmws_issued,
             copies);
    $display("%0d write allocations showed in the view after their que_wm cycle, %0d fills lost",
             alloc_view_late, fills_lost);
    $display("%0d cycles inserted a read and a write of one line", same_cycle_hits);
    $display("%0d predicted words on new slots, %0d kept, %0d of them forwarded, %0d dropped beside a partial write",
             pred_offered, pred_kept, pred_forwarded, pred_partial_dropped);
    $display("%0d predicted words left out of bursts", pred_words_dropped);
    if (test_name == "pred_beside_write" && (pred_forwarded == 0 || pred_partial_dropped == 0))
      fail("no predicted word was forwarded or dropped beside a partial write");
    $display("%0d joins, %0d of them on a word the entry only predicted", joins, joins_on_predicted);
    if (test_name == "join_on_predicted" && joins_on_predicted == 0)
      fail("no read joined an entry that only predicted its demand word");
    if (pick_drop_percent > 0) begin
      $display("%0d picks dropped, %0d cycles of a write held by the pick register", picks_dropped,
               writes_held);
      if (picks_dropped == 0) fail("no pick was dropped");
      if (writes_held == 0) fail("no write waited on the pick register");
    end
    if (pick_target_percent > 0) begin
      $display("%0d join targets picked in the entry-write cycle, %0d own entries, %0d turned back",
               targets_picked, own_entries, targets_turned_back);
      if (own_entries == 0) fail("no read took its own entry beside a picked join target");
      if (targets_turned_back != 0) fail("reads turned back beside a picked join target");
    end
    $display("%0d reads took their own entry beside a join target out of the last pick, %0d beside one written in the cycle before",
             own_after_out, own_after_new);
    $display("%0d merges, %0d cycles of a write waiting on an entry out of the last pick, at most %0d in a row",
             merges, writes_rested, rest_run_max);
    if (rest_run_max > 2) fail($sformatf("a write waited %0d cycles in a row on a rested entry", rest_run_max));
    if (test_name == "join_after_out" && (joins == 0 || own_after_out == 0 || own_after_new == 0))
      fail("no join, or no read took its own entry beside a target out of the last pick or new");
    if (test_name == "merge_after_out" && (merges == 0 || writes_rested == 0))
      fail("no merge, or no write waited on an entry out of the last pick");
    if (scrub_percent > 0 && fresh_entries + scrubs_dropped < fresh_scrub.num())
      fail($sformatf("%0d scrubs of unwritten lines, %0d allocated and %0d scrubs dropped",
                     fresh_scrub.num(), fresh_entries, scrubs_dropped));
    if (scrub_percent > 0)
      $display("%0d scrubs asked, %0d dropped, %0d scrub entries", scrubs_asked, scrubs_dropped,
               scrub_entries);
    if (fill_ue_percent > 0) begin
      $display("%0d scrub words left empty by a bad re-read, %0d partial words completed poisoned",
               scrub_words_bad, part_words_bad);
      if (scrub_words_bad == 0 || part_words_bad == 0)
        fail("no scrub word met a bad re-read, or no partial word an uncorrectable one");
    end
    if (view_model) begin
      $display("%0d write entry views checked, %0d ready and %0d RMW in the cycle after a word change, %0d merges in a fill-done cycle",
               view_checks, ready_after_change, rmw_after_change, merges_at_done);
      if (ready_after_change == 0 || rmw_after_change == 0 || merges_at_done == 0)
        fail("no entry turned ready or RMW right after a word change, or no merge met a fill-done cycle");
    end
  endtask

  // MAIN
  initial begin
    automatic int max_cycles = 200000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random_traffic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    $display("tb_que test %s seed %0d", test_name, seed);
    case (test_name)
      "read_write_order": begin
        line_count = 6;
        partial_percent = 0;
      end
      "raw_full_and_partial": begin
        line_count = 4;
        partial_percent = 50;
        pick_write_percent = 10;
      end
      "war_same_cycle": begin
        line_count = 4;
        same_cycle_pairs = 1'b1;
        pick_read_percent = 20;
        pick_write_percent = 80;
      end
      "merge_into_picked": begin
        line_count = 2;
        read_percent = 10;
        partial_percent = 0;
        pick_read_percent = 10;
        pick_write_percent = 90;
      end
      "rmw_fill_vs_merge": begin
        line_count = 3;
        phyerr_percent = 10;
        read_percent = 20;
        partial_percent = 60;
        fill_latency_min = 10;
        fill_latency_max = 40;
        fill_stall_percent = 0;
      end
      "rmw_fill_vs_reuse": begin
        line_count = 64;
        phyerr_percent = 10;
        read_percent = 10;
        partial_percent = 70;
        fill_latency_min = 20;
        fill_latency_max = 60;
        pick_write_percent = 90;
        pick_read_percent = 10;
      end
      "copy_vs_merge_and_reuse": begin
        line_count = 3;
        read_percent = 60;
        partial_percent = 0;
        cfifo_low_percent = 60;
        pick_read_percent = 10;
        pick_write_percent = 90;
      end
      "one_entry_per_line": begin
        line_count = 5;
        read_percent = 5;
        pick_read_percent = 0;
        pick_write_percent = 20;
      end
      "scrub_vs_newer_write": begin
        line_count = 6;
        partial_percent = 30;
        scrub_percent = 3;
        phyerr_percent = 5;
      end
      // Scrubs of few lines with poisoned DRAM words and uncorrectable re-reads. A scrub word
      // that reads back bad is never written, and its entry must still drain or be freed.
      "scrub_reread_bad": begin
        line_count = 4;
        partial_percent = 30;
        poison_percent = 20;
        scrub_percent = 4;
        fill_ue_percent = 15;
        phyerr_percent = 3;
        fill_latency_min = 6;
        fill_latency_max = 20;
      end
      "scrub_join_in_flight": begin
        line_count = 2;
      end
      "pred_beside_write": begin
        line_count = 3;
        sig_count = 1;
        one_word_reads = 1'b1;
        one_word_writes = 1'b1;
        partial_percent = 50;
        pick_write_percent = 10;
        fill_latency_min = 10;
        fill_latency_max = 30;
      end
      "join_target_picked": begin
        line_count = 3;
        read_percent = 100;
        pick_read_percent = 20;
        pick_target_percent = 90;
      end
      // Every predicted word is left out of the burst, so a joining read's demand word that
      // stays in the predicted mask is lost and fails the slot check at the RD.
      "join_on_predicted": begin
        line_count = 2;
        sig_count = 1;
        read_percent = 100;
        one_word_reads = 1'b1;
        pick_read_percent = 15;
        pred_drop_percent = 100;
      end
      // Picks held without issue make merges wait on a live entry and joins take their own
      "pick_dropped": begin
        line_count = 3;
        read_percent = 50;
        partial_percent = 0;
        pick_read_percent = 40;
        pick_write_percent = 60;
        pick_target_percent = 50;
        pick_drop_percent = 30;
      end
      // Reads of one word of few lines, so joins meet targets that were out of the last pick
      "join_after_out": begin
        line_count = 2;
        read_percent = 100;
        one_word_reads = 1'b1;
        pick_read_percent = 25;
        pick_write_percent = 0;
      end
      // Writes of one word of few lines, so merges meet entries out of the last pick
      "merge_after_out": begin
        line_count = 2;
        read_percent = 0;
        partial_percent = 0;
        one_word_writes = 1'b1;
        pick_read_percent = 0;
        pick_write_percent = 30;
      end
      "merge_every_cycle": begin
        line_count = 2;
        partial_percent = 100;
        pick_read_percent = 30;
        pick_write_percent = 70;
        fill_latency_min = 4;
        fill_latency_max = 8;
      end
      // Partial writes of few lines with short fills, so merges and fills change the words of
      // an entry in the cycle it turns ready. The view is checked against the buffer model.
      "view_word_races": begin
        line_count = 2;
        read_percent = 0;
        partial_percent = 70;
        pick_read_percent = 0;
        pick_write_percent = 60;
        fill_latency_min = 2;
        fill_latency_max = 6;
        fill_stall_percent = 20;
        view_model = 1'b1;
      end
      "rq_last_entry": begin
        line_count = RQ_DEPTH + 3;
        read_percent = 100;
      end
      "random_traffic": begin
        line_count = 24;
        phyerr_percent = 5;
        partial_percent = 30;
        cfifo_low_percent = 20;
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    reset_dut();
    fork
      if (test_name == "rq_last_entry") fill_read_queue();
      else if (test_name == "merge_every_cycle") merge_every_cycle();
      else if (test_name == "scrub_join_in_flight") scrub_join_in_flight();
      else if (test_name == "scrub_reread_bad") begin
        run_traffic(6000, 40);
        scrub_reread_poisoned();
      end
      else run_traffic(6000, 40);
      begin
        while (cycle < max_cycles) @(negedge clk);
        fail("watchdog expired");
      end
    join_any
    $display("%0d cycles, %0d errors", cycle, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
