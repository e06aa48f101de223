module tb_rdp;
  `include "pv_cfg.vh"
  `include "pv_cmd.vh"

  // A smaller read buffer for the layout build is tested through -GSLOTS, and the port cap
  // shrinks with it.
  parameter int SLOTS = PV_SLOTS;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int PORT_SLOT_CAP = PV_PORT_SLOT_CAP * SLOTS / PV_SLOTS;
  localparam int READ_LATENCY = 6;  // RD issue to phy_rd_valid in the copy test
  localparam int COPY_STREAM = (PORT_SLOT_CAP < 12) ? 2 * PORT_SLOT_CAP : 24;  // copy test returns
  localparam int DONE_BOUND = 40;  // model complete to rdp_slot_done
  localparam int EVENT_BOUND = 12;  // burst to its ECC, fill or scrub event
  localparam int RET_BURSTS = 2;  // bursts handed over in one cycle
  localparam int BURST_CREDIT = RET_BURSTS + 1;  // w cycles hand over at most w + 2 bursts

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT INPUTS
  logic                         que_rins_valid;
  logic [        PV_PORT_W-1:0] que_rins_port;
  logic [           SLOT_W-1:0] que_rins_slot;
  logic                         que_rins_new;
  logic [        PV_MASK_W-1:0] que_rins_mask;
  logic [        PV_MASK_W-1:0] que_rins_dram;
  logic                         wdp_cpy_valid;
  logic [           SLOT_W-1:0] wdp_cpy_slot;
  logic [        PV_MASK_W-1:0] wdp_cpy_mask;
  logic [   PV_LINE_DATA_W-1:0] wdp_cpy_data;
  logic [        PV_MASK_W-1:0] wdp_cpy_poison;
  logic [RET_BURSTS-1:0]                 phy_rd_valid;
  logic [RET_BURSTS-1:0][PV_KIND_W-1:0]  phy_rd_kind;
  logic [RET_BURSTS-1:0][PV_DEST_W-1:0]  phy_rd_dest;
  logic [RET_BURSTS-1:0][PV_MASK_W-1:0]  phy_rd_mask;
  logic [RET_BURSTS-1:0][PV_LINE_W-1:0]  phy_rd_line;
  logic [RET_BURSTS-1:0][3:0]            phy_rd_start;
  logic [RET_BURSTS-1:0]                 phy_rd_err;
  logic [PV_DFI_BEATS*PV_BEAT_W-1:0]     phy_rd_lanes;
  logic [         PV_PORTS-1:0] port_lrd_valid;
  logic [  PV_PORTS*SLOT_W-1:0] port_lrd_slot;
  logic [         PV_PORTS-1:0] port_rel_valid;
  logic [  PV_PORTS*SLOT_W-1:0] port_rel_slot;

  // DUT OUTPUTS
  wire                          rdp_free_valid;
  wire  [           SLOT_W-1:0] rdp_free_slot;
  wire  [         PV_PORTS-1:0] rdp_port_room;
  wire                          rdp_cfifo_ready;
  wire                          rdp_skip_rd;
  wire                          rdp_skip_next;
  wire  [            SLOTS-1:0] rdp_slot_done;
  wire  [RET_BURSTS-1:0]                      rdp_cpl_valid;
  wire  [RET_BURSTS-1:0][SLOT_W-1:0]          rdp_cpl_slot;
  wire  [RET_BURSTS-1:0][PV_LINE_DATA_W-1:0]  rdp_cpl_data;
  wire  [RET_BURSTS-1:0][PV_MASK_W-1:0]       rdp_cpl_err;
  wire  [RET_BURSTS-1:0][PV_MASK_W-1:0]       rdp_cpl_mask;
  wire  [         PV_PORTS-1:0] rdp_lrd_ready;
  wire  [         PV_PORTS-1:0] rdp_lrd_valid;
  wire  [   PV_LINE_DATA_W-1:0] rdp_lrd_data;
  wire  [        PV_MASK_W-1:0] rdp_lrd_err;
  wire  [        PV_MASK_W-1:0] rdp_lrd_mask;
  wire                          rdp_fill_valid;
  wire  [          PV_WQ_W-1:0] rdp_fill_entry;
  wire  [        PV_MASK_W-1:0] rdp_fill_mask;
  wire  [   PV_LINE_DATA_W-1:0] rdp_fill_data;
  wire  [        PV_MASK_W-1:0] rdp_fill_ue;
  wire                          rdp_fill_phyerr;
  wire                          rdp_scrub_valid;
  wire  [        PV_LINE_W-1:0] rdp_scrub_line;
  wire  [        PV_MASK_W-1:0] rdp_scrub_mask;
  wire                          rdp_ce_valid;
  wire  [        PV_LINE_W-1:0] rdp_ce_line;
  wire  [                 11:0] rdp_ce_info;
  wire                          rdp_ue_valid;
  wire  [        PV_LINE_W-1:0] rdp_ue_line;
  wire  [                 11:0] rdp_ue_info;

  pv_rdp #(
      .SLOTS(SLOTS)
  ) u_rdp (
      .clk            (clk),
      .rst_n          (rst_n),
      .que_rins_valid (que_rins_valid),
      .que_rins_port  (que_rins_port),
      .que_rins_slot  (que_rins_slot),
      .que_rins_new   (que_rins_new),
      .que_rins_mask  (que_rins_mask),
      .que_rins_dram  (que_rins_dram),
      .rdp_free_valid (rdp_free_valid),
      .rdp_free_slot  (rdp_free_slot),
      .rdp_port_room  (rdp_port_room),
      .rdp_cfifo_ready(rdp_cfifo_ready),
      .wdp_cpy_valid  (wdp_cpy_valid),
      .wdp_cpy_slot   (wdp_cpy_slot),
      .wdp_cpy_mask   (wdp_cpy_mask),
      .wdp_cpy_data   (wdp_cpy_data),
      .wdp_cpy_poison (wdp_cpy_poison),
      .rdp_skip_rd    (rdp_skip_rd),
      .rdp_skip_next  (rdp_skip_next),
      .phy_rd_valid   (phy_rd_valid),
      .phy_rd_kind    (phy_rd_kind),
      .phy_rd_dest    (phy_rd_dest),
      .phy_rd_mask    (phy_rd_mask),
      .phy_rd_line    (phy_rd_line),
      .phy_rd_start   (phy_rd_start),
      .phy_rd_err     (phy_rd_err),
      .phy_rd_lanes   (phy_rd_lanes),
      .rdp_slot_done  (rdp_slot_done),
      .rdp_cpl_valid  (rdp_cpl_valid),
      .rdp_cpl_slot   (rdp_cpl_slot),
      .rdp_cpl_data   (rdp_cpl_data),
      .rdp_cpl_err    (rdp_cpl_err),
      .rdp_cpl_mask   (rdp_cpl_mask),
      .port_lrd_valid (port_lrd_valid),
      .port_lrd_slot  (port_lrd_slot),
      .rdp_lrd_ready  (rdp_lrd_ready),
      .rdp_lrd_valid  (rdp_lrd_valid),
      .rdp_lrd_data   (rdp_lrd_data),
      .rdp_lrd_err    (rdp_lrd_err),
      .rdp_lrd_mask   (rdp_lrd_mask),
      .port_rel_valid (port_rel_valid),
      .port_rel_slot  (port_rel_slot),
      .rdp_fill_valid (rdp_fill_valid),
      .rdp_fill_entry (rdp_fill_entry),
      .rdp_fill_mask  (rdp_fill_mask),
      .rdp_fill_data  (rdp_fill_data),
      .rdp_fill_ue    (rdp_fill_ue),
      .rdp_fill_phyerr(rdp_fill_phyerr),
      .rdp_scrub_valid(rdp_scrub_valid),
      .rdp_scrub_line (rdp_scrub_line),
      .rdp_scrub_mask (rdp_scrub_mask),
      .rdp_ce_valid   (rdp_ce_valid),
      .rdp_ce_line    (rdp_ce_line),
      .rdp_ce_info    (rdp_ce_info),
      .rdp_ue_valid   (rdp_ue_valid),
      .rdp_ue_line    (rdp_ue_line),
      .rdp_ue_info    (rdp_ue_info)
  );

  // HANDSHAKE ASSERTIONS
  property lrd_one_cycle(int p);
    @(posedge clk) disable iff (!rst_n) port_lrd_valid[p] && rdp_lrd_ready[p] |=> rdp_lrd_valid[p];
  endproperty
  for (genvar p = 0; p < PV_PORTS; p++) begin : g_lrd
    assert property (lrd_one_cycle(p))
    else fail($sformatf("port %0d lrd grant without data a cycle later", p));
    assert property (@(posedge clk) disable iff (!rst_n) rdp_lrd_ready[p] |-> port_lrd_valid[p])
    else fail($sformatf("port %0d granted without a request", p));
  end
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rdp_lrd_ready))
  else fail("lrd granted to two ports");

  // CHECK BOOKKEEPING
  int errors = 0;
  int cycle = 0;
  string test_name;
  int seed;

  function automatic void fail(string message);
    errors++;
    if (errors <= 400) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // SECDED MODEL
  bit [7:0] ecc_col[64];

  function automatic void ecc_init();
    int j = 0;
    for (int a = 0; a < 8; a++)
    for (int b = a + 1; b < 8; b++)
    for (int c = b + 1; c < 8; c++) begin
      ecc_col[j] = (8'd1 << a) | (8'd1 << b) | (8'd1 << c);
      j++;
    end
    for (int i = 0; i < 8; i++) begin
      bit [7:0] run = 8'd0;
      for (int k = 0; k < 5; k++) run[(i+k)%8] = 1'b1;
      ecc_col[56+i] = run;
    end
    if (ecc_col[0] != 8'h07 || ecc_col[1] != 8'h0B || ecc_col[55] != 8'hE0 || ecc_col[56] != 8'h1F ||
        ecc_col[63] != 8'h8F)
      fail("SECDED columns differ from the examples of the code");
  endfunction

  function automatic bit [7:0] ecc_check(bit [63:0] data);
    bit [7:0] check = 8'd0;
    for (int j = 0; j < 64; j++) if (data[j]) check ^= ecc_col[j];
    return check;
  endfunction

  // Decode result kinds
  localparam int CLEAN = 0, CORRECTED = 1, UNCORRECTABLE = 2, POISONED = 3;

  function automatic int ecc_decode(input bit [71:0] beat, output bit [63:0] data,
                                    output bit [7:0] syndrome);
    data = beat[63:0];
    syndrome = beat[71:64] ^ ecc_check(beat[63:0]);
    if (syndrome == 8'd0) return CLEAN;
    if (syndrome == 8'hFF) return POISONED;
    if ($countones(syndrome) == 1) return CORRECTED;
    for (int j = 0; j < 64; j++) begin
      if (syndrome == ecc_col[j]) begin
        data[j] = ~data[j];
        return CORRECTED;
      end
    end
    return UNCORRECTABLE;
  endfunction

  // Error injection kinds
  localparam int INJ_NONE = 0, INJ_DATA = 1, INJ_CHECK = 2, INJ_DOUBLE = 3, INJ_POISON = 4;

  function automatic bit [71:0] make_beat(bit [63:0] data, int inject);
    bit [71:0] beat = {ecc_check(data), data};
    int first, second;
    case (inject)
      INJ_DATA: beat[$urandom_range(63, 0)] ^= 1'b1;
      INJ_CHECK: beat[64+$urandom_range(7, 0)] ^= 1'b1;
      INJ_DOUBLE: begin
        first = $urandom_range(71, 0);
        do second = $urandom_range(71, 0); while (second == first);
        beat[first] ^= 1'b1;
        beat[second] ^= 1'b1;
      end
      INJ_POISON: beat[71:64] ^= PV_ECC_POISON;
      default: ;
    endcase
    return beat;
  endfunction

  function automatic int random_inject(int error_percent);
    if ($urandom_range(99, 0) >= error_percent) return INJ_NONE;
    return $urandom_range(INJ_POISON, INJ_DATA);
  endfunction

  // SLOT MODEL
  bit        slot_used    [SLOTS];
  int        slot_refs    [SLOTS][PV_PORTS];
  bit [7:0]  slot_mask    [SLOTS];
  bit [7:0]  slot_dram    [SLOTS];  // words the slot expects from DRAM
  bit [7:0]  slot_got     [SLOTS];
  bit [7:0]  slot_err     [SLOTS];
  bit [7:0]  slot_known   [SLOTS];  // words whose data is defined
  bit [63:0] slot_data    [SLOTS][PV_WORDS];
  bit        slot_issued  [SLOTS];  // no more joins
  bit        slot_lost    [SLOTS];  // a burst of the slot was lost, copied words may read bad
  int        slot_cpl_due [SLOTS];  // a whole-line copy may complete the slot until then
  int        slot_complete_at[SLOTS];

  function automatic int port_count(int port);
    int count = 0;
    for (int s = 0; s < SLOTS; s++) if (slot_refs[s][port] > 0) count++;
    return count;
  endfunction

  function automatic int free_count();
    int count = 0;
    for (int s = 0; s < SLOTS; s++) if (!slot_used[s]) count++;
    return count;
  endfunction

  // EXPECTED EVENTS
  typedef struct packed {
    int        due;
    bit [28:0] line;
    bit [11:0] info;
    bit [7:0]  mask;
  } event_t;

  typedef struct packed {
    int        due;
    bit [5:0]  entry;
    bit [7:0]  mask;
    bit [7:0]  ue;
    bit        phyerr;
    bit [511:0] data;
  } fill_t;

  typedef struct packed {
    int        at;
    bit [6:0]  slot;
    bit [7:0]  mask;
    bit [7:0]  err;
    bit [7:0]  known;
    bit [511:0] data;
  } cpl_t;

  event_t ce_expect[$];
  event_t ue_expect[$];
  event_t scrub_expect[$];
  fill_t  fill_expect[$];
  cpl_t   cpl_expect[$];
  int     cpl_delivered = 0;

  // STIMULUS QUEUES
  typedef struct packed {
    int        at;  // earliest cycle
    bit [1:0]  kind;
    bit [6:0]  dest;
    bit [7:0]  mask;
    bit [28:0] line;
    bit        err;
    bit [7:0][2:0] inject;
    bit [511:0] data;
  } burst_t;

  typedef struct packed {
    int        at;
    bit [6:0]  slot;
    bit [7:0]  mask;
    bit [7:0]  poison;
    bit [511:0] data;
  } copy_t;

  burst_t burst_queue[$];  // DRAM returns in command order
  copy_t  copy_queue[$];
  copy_t  copy_next;
  bit     copy_next_valid = 1'b0;
  bit     copy_enable = 1'b1;

  // PORT AGENTS
  localparam int PORT_IDLE = 0, PORT_REQ = 1, PORT_WAIT = 2, PORT_REL = 3;
  int port_fifo [PV_PORTS][$];
  bit [7:0] port_demand[PV_PORTS][$];  // demand mask of each response
  bit [15:0] port_expect[PV_PORTS][$];  // directed RUSER and SLVERR words, zero when from the model
  bit check_responses = 1'b0;
  int responses_checked = 0;
  int responses_trimmed = 0;  // a bad word left the delivered mask
  int port_state[PV_PORTS];
  bit port_stall[PV_PORTS];
  int port_delivered[PV_PORTS];
  bit port_use_cpl = 1'b1;

  // INSERTION DRIVE OF THIS CYCLE
  bit       ins_valid;
  bit [1:0] ins_port;
  bit [6:0] ins_slot;
  bit       ins_new;
  bit [7:0] ins_mask;
  bit [7:0] ins_dram;
  bit [7:0] ins_demand;
  bit [15:0] ins_expect;
  bit [7:0] que_rins_demand;
  bit [15:0] que_rins_expect;
  int       room_low_since[PV_PORTS];
  int       free_short_since;

  function automatic bit can_insert(int port);
    return rst_n && !ins_valid && rdp_port_room[port];
  endfunction

  // New slot for port, returns the slot or -1
  // A zero demand stands for the whole mask
  function automatic int insert_new(int port, bit [7:0] mask, bit [7:0] demand = 8'd0);
    if (!can_insert(port) || !rdp_free_valid) return -1;
    ins_valid  = 1'b1;
    ins_port   = port;
    ins_slot   = rdp_free_slot;
    ins_new    = 1'b1;
    ins_mask   = mask;
    ins_dram   = 8'd0;
    ins_demand = (demand == 8'd0) ? mask : demand;
    ins_expect = 16'd0;
    return rdp_free_slot;
  endfunction

  task automatic insert_wait(int port, bit [7:0] mask, output int slot, input bit [7:0] demand = 8'd0);
    slot = insert_new(port, mask, demand);
    while (slot < 0) begin
      step();
      slot = insert_new(port, mask, demand);
    end
  endtask

  function automatic bit insert_join(int port, int slot, bit [7:0] mask, bit [7:0] demand = 8'd0);
    if (!can_insert(port) || !slot_used[slot] || slot_issued[slot]) return 1'b0;
    ins_valid  = 1'b1;
    ins_port   = port;
    ins_slot   = slot;
    ins_new    = 1'b0;
    ins_mask   = slot_mask[slot] | mask;
    ins_dram   = 8'd0;
    ins_demand = (demand == 8'd0) ? mask : demand;
    ins_expect = 16'd0;
    return 1'b1;
  endfunction

  function automatic bit [511:0] random_line();
    bit [511:0] data;
    for (int w = 0; w < PV_WORDS; w++) data[64*w+:64] = {$urandom(), $urandom()};
    return data;
  endfunction

  function automatic bit [7:0] random_mask();
    bit [7:0] mask;
    case ($urandom_range(3, 0))
      0: mask = 8'hFF;
      1: mask = 8'd1 << $urandom_range(7, 0);
      default: mask = $urandom_range(255, 1);
    endcase
    return mask;
  endfunction

  // Plan the DRAM read of a slot, at cycle at or later
  function automatic void queue_read(int slot, bit [7:0] mask, int at, int error_percent, bit lost);
    burst_t burst;
    burst.at = at;
    burst.kind = PV_KIND_RD;
    burst.dest = slot;
    burst.mask = mask;
    burst.line = {$urandom(), $urandom()};
    burst.err = lost;
    burst.data = random_line();
    for (int w = 0; w < PV_WORDS; w++) burst.inject[w] = random_inject(error_percent);
    burst_queue.push_back(burst);
    slot_issued[slot] = 1'b1;
  endfunction

  function automatic void queue_rmw(int entry, bit [7:0] mask, int at, int error_percent, bit lost);
    burst_t burst;
    burst.at = at;
    burst.kind = PV_KIND_RMW;
    burst.dest = entry;
    burst.mask = mask;
    burst.line = {$urandom(), $urandom()};
    burst.err = lost;
    burst.data = random_line();
    for (int w = 0; w < PV_WORDS; w++) burst.inject[w] = random_inject(error_percent);
    burst_queue.push_back(burst);
  endfunction

  function automatic void queue_copy(int slot, bit [7:0] mask, int at, int poison_percent);
    copy_t copy;
    copy.at = at;
    copy.slot = slot;
    copy.mask = mask;
    copy.data = random_line();
    copy.poison = 8'd0;
    for (int w = 0; w < PV_WORDS; w++)
      copy.poison[w] = mask[w] && ($urandom_range(99, 0) < poison_percent);
    copy_queue.push_back(copy);
    slot_issued[slot] = 1'b1;
  endfunction

  // Split a slot between a copy and DRAM at random
  function automatic void serve_slot(int slot, int at, int copy_percent, int error_percent);
    bit [7:0] copy_mask = 8'd0;
    if ($urandom_range(99, 0) < copy_percent) begin
      copy_mask = slot_mask[slot] & 8'($urandom_range(255, 1));
      if ($urandom_range(3, 0) == 0) copy_mask = slot_mask[slot];
    end
    if (copy_mask != 8'd0) queue_copy(slot, copy_mask, at + $urandom_range(8, 0), 10);
    if ((slot_mask[slot] & ~copy_mask) != 8'd0)
      queue_read(slot, slot_mask[slot] & ~copy_mask, at, error_percent, 1'b0);
  endfunction

  // MODEL OF A DRIVEN BURST
  // Beat k of a burst in slice k, with its errors injected
  function automatic bit [575:0] burst_beats(burst_t burst);
    bit [575:0] beats = '0;
    int k = 0;
    for (int w = 0; w < PV_WORDS; w++) begin
      if (!burst.mask[w]) continue;
      beats[72*k+:72] = burst.err ? 72'd0 : make_beat(burst.data[64*w+:64], burst.inject[w]);
      k++;
    end
    return beats;
  endfunction

  function automatic void apply_burst(burst_t burst, bit [575:0] beats);
    int k = 0;
    bit [7:0] corrected = 8'd0, bad = 8'd0, poisoned = 8'd0;
    bit [7:0] corrected_syndrome[PV_WORDS];
    bit [7:0] bad_syndrome[PV_WORDS];
    bit [511:0] decoded = '0;
    fill_t fill;
    event_t event_item;

    for (int w = 0; w < PV_WORDS; w++) begin
      bit [63:0] word;
      bit [7:0] syndrome;
      int result;
      if (!burst.mask[w]) continue;
      result = ecc_decode(beats[72*k+:72], word, syndrome);
      decoded[64*w+:64] = word;
      if (result == CORRECTED) begin
        corrected[w] = 1'b1;
        corrected_syndrome[w] = syndrome;
      end
      if (result == UNCORRECTABLE || result == POISONED) begin
        bad[w] = 1'b1;
        bad_syndrome[w] = syndrome;
        poisoned[w] = (result == POISONED);
      end
      k++;
    end

    // ECC events, none for a lost burst
    if (!burst.err && corrected != 8'd0) begin
      int low = 0;
      while (!corrected[low]) low++;
      event_item = '{due: cycle + EVENT_BOUND, line: burst.line,
                     info: {1'b0, 3'(low), corrected_syndrome[low]}, mask: corrected};
      ce_expect.push_back(event_item);
      if (burst.kind == PV_KIND_RD) scrub_expect.push_back(event_item);
    end
    if (!burst.err && bad != 8'd0) begin
      int low = 0;
      while (!bad[low]) low++;
      event_item = '{due: cycle + EVENT_BOUND, line: burst.line,
                     info: {poisoned[low], 3'(low), bad_syndrome[low]}, mask: bad};
      ue_expect.push_back(event_item);
    end

    // Fill or slot
    if (burst.kind == PV_KIND_RMW) begin
      fill = '{due: cycle + EVENT_BOUND, entry: burst.dest, mask: burst.mask, ue: bad,
               phyerr: burst.err, data: decoded};
      fill_expect.push_back(fill);
    end else begin
      int slot = burst.dest;
      bit whole;
      // Expected DRAM words that the burst does not carry leave the delivered mask.
      slot_mask[slot] &= ~(slot_dram[slot] & ~burst.mask);
      whole = (slot_got[slot] == 8'd0) && ((burst.mask & slot_mask[slot]) == slot_mask[slot]);
      if (!slot_used[slot]) fail($sformatf("test bug: burst to unused slot %0d", slot));
      if ((slot_got[slot] & burst.mask) != 8'd0) fail("test bug: word delivered twice");
      for (int w = 0; w < PV_WORDS; w++) begin
        if (!burst.mask[w]) continue;
        slot_data[slot][w] = decoded[64*w+:64];
        slot_err[slot][w] = burst.err | bad[w];
        slot_known[slot][w] = !burst.err;
      end
      slot_got[slot] |= burst.mask;
      slot_lost[slot] |= burst.err;
      if (slot_got[slot] == slot_mask[slot]) slot_complete_at[slot] = cycle;
      if (whole) begin
        cpl_t cpl;
        cpl.at = cycle + 2;
        cpl.slot = slot;
        cpl.mask = slot_mask[slot];
        cpl.err = slot_err[slot];
        cpl.known = slot_known[slot];
        for (int w = 0; w < PV_WORDS; w++) cpl.data[64*w+:64] = slot_data[slot][w];
        cpl_expect.push_back(cpl);
      end
    end
  endfunction

  function automatic void apply_copy(copy_t copy);
    int slot = copy.slot;
    if (!slot_used[slot]) fail($sformatf("test bug: copy to unused slot %0d", slot));
    if (slot_got[slot] == 8'd0 && copy.mask == slot_mask[slot]) slot_cpl_due[slot] = cycle + DONE_BOUND;
    for (int w = 0; w < PV_WORDS; w++) begin
      if (!copy.mask[w]) continue;
      slot_data[slot][w] = copy.data[64*w+:64];
      slot_err[slot][w] = copy.poison[w];
      slot_known[slot][w] = 1'b1;
    end
    slot_got[slot] |= copy.mask;
    if (slot_got[slot] == slot_mask[slot]) slot_complete_at[slot] = cycle;
  endfunction

  // LINE COMPARISON
  function automatic void compare_line(string what, int slot, bit [511:0] data, bit [7:0] err,
                                       bit [7:0] mask);
    if (mask != slot_mask[slot])
      fail($sformatf("%s slot %0d mask %02h, expected %02h", what, slot, mask, slot_mask[slot]));
    for (int w = 0; w < PV_WORDS; w++) begin
      if (!slot_mask[slot][w]) continue;
      if (err[w] != slot_err[slot][w] && !(slot_lost[slot] && slot_known[slot][w]))
        fail($sformatf("%s slot %0d word %0d err %0b, expected %0b", what, slot, w, err[w],
                       slot_err[slot][w]));
      if (slot_known[slot][w] && data[64*w+:64] !== slot_data[slot][w])
        fail($sformatf("%s slot %0d word %0d data %016h, expected %016h", what, slot, w,
                       data[64*w+:64], slot_data[slot][w]));
    end
  endfunction

  // OUTPUT CHECKS, ONCE A CYCLE
  function automatic void check_outputs();
    // Free slot and room
    if (rdp_free_valid && slot_used[rdp_free_slot])
      fail($sformatf("rdp_free_slot %0d is in use", rdp_free_slot));
    if (free_count() >= 4) begin
      if (free_short_since < 0) free_short_since = cycle;
    end else free_short_since = -1;
    if (free_short_since >= 0 && cycle - free_short_since > 4 && !rdp_free_valid)
      fail($sformatf("no free slot offered with %0d free", free_count()));
    for (int p = 0; p < PV_PORTS; p++) begin
      int count = port_count(p);
      if (rdp_port_room[p] && count >= PORT_SLOT_CAP)
        fail($sformatf("port %0d has room while it holds %0d slots", p, count));
      if (count <= PORT_SLOT_CAP - 2) begin
        if (room_low_since[p] < 0) room_low_since[p] = cycle;
      end else room_low_since[p] = -1;
      if (room_low_since[p] >= 0 && cycle - room_low_since[p] > 4 && !rdp_port_room[p])
        fail($sformatf("port %0d without room while it holds %0d slots", p, count));
    end

    // Slot done against the model
    for (int s = 0; s < SLOTS; s++) begin
      if (!slot_used[s]) continue;
      if (slot_cpl_due[s] >= 0 && slot_cpl_due[s] < cycle) begin
        fail($sformatf("no rdp_cpl for slot %0d, which one copy filled", s));
        slot_cpl_due[s] = -1;
      end
      if (rdp_slot_done[s] && slot_got[s] != slot_mask[s])
        fail($sformatf("slot %0d done with words %02h of %02h", s, slot_got[s], slot_mask[s]));
      if (!rdp_slot_done[s] && slot_got[s] == slot_mask[s] &&
          cycle - slot_complete_at[s] > DONE_BOUND)
        fail($sformatf("slot %0d complete since cycle %0d but not done", s, slot_complete_at[s]));
    end

    // Completion bypass
    if (cpl_expect.size() > 0 && cpl_expect[0].at < cycle) begin
      fail($sformatf("rdp_cpl of slot %0d missing at cycle %0d", cpl_expect[0].slot,
                     cpl_expect[0].at));
      void'(cpl_expect.pop_front());
    end
    for (int c = 0; c < RET_BURSTS; c++) begin
      int found = -1;
      if (!rdp_cpl_valid[c]) continue;
      if (c == 0 && slot_used[rdp_cpl_slot[c]] && slot_cpl_due[rdp_cpl_slot[c]] >= cycle) begin
        slot_cpl_due[rdp_cpl_slot[c]] = -1;
        compare_line("rdp_cpl", rdp_cpl_slot[c], rdp_cpl_data[c], rdp_cpl_err[c], rdp_cpl_mask[c]);
        continue;
      end
      foreach (cpl_expect[i])
        if (found < 0 && cpl_expect[i].at == cycle && cpl_expect[i].slot == rdp_cpl_slot[c]) found = i;
      if (found < 0) fail($sformatf("unexpected rdp_cpl of slot %0d on channel %0d", rdp_cpl_slot[c], c));
      else begin
        cpl_t cpl = cpl_expect[found];
        cpl_expect.delete(found);
        cpl_delivered++;
        compare_line("rdp_cpl", cpl.slot, rdp_cpl_data[c], rdp_cpl_err[c], rdp_cpl_mask[c]);
      end
    end

    // Fills
    if (rdp_fill_valid) begin
      if (fill_expect.size() == 0) fail("unexpected rdp_fill");
      else begin
        fill_t fill = fill_expect.pop_front();
        if (rdp_fill_entry != fill.entry || rdp_fill_phyerr != fill.phyerr)
          fail($sformatf("rdp_fill entry %0d phyerr %0b, expected entry %0d phyerr %0b",
                         rdp_fill_entry, rdp_fill_phyerr, fill.entry, fill.phyerr));
        else if (!fill.phyerr) begin
          if (rdp_fill_mask != fill.mask || rdp_fill_ue != fill.ue)
            fail($sformatf("rdp_fill mask %02h ue %02h, expected %02h %02h", rdp_fill_mask,
                           rdp_fill_ue, fill.mask, fill.ue));
          for (int w = 0; w < PV_WORDS; w++)
            if (fill.mask[w] && rdp_fill_data[64*w+:64] !== fill.data[64*w+:64])
              fail($sformatf("rdp_fill entry %0d word %0d data %016h, expected %016h", fill.entry,
                             w, rdp_fill_data[64*w+:64], fill.data[64*w+:64]));
        end
      end
    end
    if (fill_expect.size() > 0 && fill_expect[0].due < cycle) begin
      fail($sformatf("rdp_fill of entry %0d missing", fill_expect[0].entry));
      void'(fill_expect.pop_front());
    end

    // ECC events and scrubs
    check_event("rdp_ce", rdp_ce_valid, rdp_ce_line, {1'b0, rdp_ce_info[10:0]}, 8'd0, ce_expect, 0);
    check_event("rdp_ue", rdp_ue_valid, rdp_ue_line, rdp_ue_info[11:0], 8'd0, ue_expect, 0);
    check_event("rdp_scrub", rdp_scrub_valid, rdp_scrub_line, 12'd0, rdp_scrub_mask, scrub_expect,
                1);
  endfunction

  function automatic void check_event(string what, bit valid, bit [28:0] line, bit [11:0] info,
                                      bit [7:0] mask, ref event_t expect_queue[$], input bit use_mask);
    if (valid) begin
      if (expect_queue.size() == 0) fail($sformatf("unexpected %s of line %h", what, line));
      else begin
        event_t item = expect_queue.pop_front();
        if (item.line != line) fail($sformatf("%s line %h, expected %h", what, line, item.line));
        if (!use_mask && item.info != info)
          fail($sformatf("%s info %03h, expected %03h", what, info, item.info));
        if (use_mask && item.mask != mask)
          fail($sformatf("%s mask %02h, expected %02h", what, mask, item.mask));
      end
    end
    if (expect_queue.size() > 0 && expect_queue[0].due < cycle) begin
      fail($sformatf("%s of line %h missing", what, expect_queue[0].line));
      void'(expect_queue.pop_front());
    end
  endfunction

  // RESPONSE AS THE PORT FORMS IT
  // A bad word outside the response's own demand leaves its delivered mask and raises
  // no SLVERR, and a bad demand word raises SLVERR. The expected words come from the
  // slot model, or from the directed values given at insertion.
  function automatic void check_response(int port, int slot, bit [7:0] err, bit [7:0] mask);
    bit [7:0] demand = port_demand[port][0];
    bit [7:0] user = mask & ~(err & ~demand);
    bit [7:0] bad = err & demand;
    bit [7:0] want_user = slot_mask[slot] & ~(slot_err[slot] & ~demand);
    bit [7:0] want_bad = slot_err[slot] & demand;
    if (!check_responses) return;
    if (port_expect[port][0] != 16'd0) {want_user, want_bad} = port_expect[port][0];
    responses_checked++;
    if (want_user != slot_mask[slot]) responses_trimmed++;
    if (user != want_user || bad != want_bad)
      fail($sformatf("port %0d slot %0d demand %02h: RUSER %02h SLVERR words %02h, expected %02h %02h",
                     port, slot, demand, user, bad, want_user, want_bad));
  endfunction

  // PORT AGENTS, OUTPUT SIDE
  function automatic void ports_observe();
    for (int p = 0; p < PV_PORTS; p++) begin
      if (rdp_lrd_valid[p] && port_state[p] != PORT_WAIT) fail($sformatf("port %0d lrd data not asked for", p));
      case (port_state[p])
        PORT_IDLE:
        if (!port_stall[p] && port_fifo[p].size() > 0 && port_use_cpl)
          for (int c = 0; c < RET_BURSTS; c++)
            if (rdp_cpl_valid[c] && rdp_cpl_slot[c] == port_fifo[p][0]) begin
              check_response(p, port_fifo[p][0], rdp_cpl_err[c], rdp_cpl_mask[c]);
              port_state[p] = PORT_REL;
            end
        PORT_WAIT: begin
          if (!rdp_lrd_valid[p]) fail($sformatf("port %0d lrd data missing", p));
          else begin
            compare_line($sformatf("port %0d lrd", p), port_fifo[p][0], rdp_lrd_data,
                         rdp_lrd_err, rdp_lrd_mask);
            check_response(p, port_fifo[p][0], rdp_lrd_err, rdp_lrd_mask);
          end
          port_state[p] = PORT_REL;
        end
        default: ;
      endcase
    end
  endfunction

  // PORT AGENTS, DRIVE SIDE
  function automatic void ports_drive();
    for (int p = 0; p < PV_PORTS; p++) begin
      port_lrd_valid[p] = 1'b0;
      port_rel_valid[p] = 1'b0;
      case (port_state[p])
        PORT_IDLE:
        if (!port_stall[p] && port_fifo[p].size() > 0 && rdp_slot_done[port_fifo[p][0]]) begin
          port_state[p] = PORT_REQ;
        end
        PORT_REL: begin
          port_rel_valid[p] = 1'b1;
          port_rel_slot[SLOT_W*p+:SLOT_W] = port_fifo[p][0];
        end
        default: ;
      endcase
      if (port_state[p] == PORT_REQ) begin
        port_lrd_valid[p] = 1'b1;
        port_lrd_slot[SLOT_W*p+:SLOT_W] = port_fifo[p][0];
      end
    end
  endfunction

  // Model updates with the inputs of this cycle as driven
  function automatic void edge_update();
    for (int p = 0; p < PV_PORTS; p++) begin
      if (port_state[p] == PORT_REQ && rdp_lrd_ready[p]) port_state[p] = PORT_WAIT;
      if (port_rel_valid[p]) begin
        int slot = port_fifo[p].pop_front();
        void'(port_demand[p].pop_front());
        void'(port_expect[p].pop_front());
        port_state[p] = PORT_IDLE;
        port_delivered[p]++;
        slot_refs[slot][p]--;
        if (slot_refs[slot][p] < 0) fail("test bug: release below zero");
        if (slot_refs[slot][0] + slot_refs[slot][1] + slot_refs[slot][2] + slot_refs[slot][3] == 0)
          slot_used[slot] = 1'b0;
      end
    end
    if (que_rins_valid) begin
      if (que_rins_new) begin
        if (slot_used[que_rins_slot])
          fail($sformatf("new insertion into used slot %0d", que_rins_slot));
        slot_used[que_rins_slot] = 1'b1;
        slot_got[que_rins_slot] = 8'd0;
        slot_err[que_rins_slot] = 8'd0;
        slot_known[que_rins_slot] = 8'd0;
        slot_issued[que_rins_slot] = 1'b0;
        slot_lost[que_rins_slot] = 1'b0;
        slot_cpl_due[que_rins_slot] = -1;
        for (int q = 0; q < PV_PORTS; q++) slot_refs[que_rins_slot][q] = 0;
      end
      slot_mask[que_rins_slot] = que_rins_mask;
      slot_dram[que_rins_slot] = que_rins_dram;
      slot_refs[que_rins_slot][que_rins_port]++;
      port_fifo[que_rins_port].push_back(que_rins_slot);
      port_demand[que_rins_port].push_back(que_rins_demand);
      port_expect[que_rins_port].push_back(que_rins_expect);
    end
  endfunction

  // DFI LANES
  // A group of bursts is laid out a cycle before it is handed over. Its first burst
  // may start in the free lanes of the cycle driven now, and every burst of the
  // group ends in the next cycle. A credit of one burst a cycle, up to three, stands
  // in for the scheduler's one column command a cycle, which lets w cycles hand over
  // at most w + 2 bursts.
  typedef struct {
    burst_t     burst;
    bit [575:0] beats;
    int         start;
  } planned_t;

  planned_t   group_next[$];
  bit [575:0] lanes_now;
  int         used_now;  // lanes of the current cycle taken by the group handed over now
  int         group_max = RET_BURSTS;
  int         group_credit;
  bit         pack_tight = 1'b0;
  int         group_seen[RET_BURSTS+1];

  function automatic bit [575:0] random_lanes();
    bit [575:0] lanes;
    for (int b = 0; b < 18; b++) lanes[32*b+:32] = $urandom();
    return lanes;
  endfunction

  function automatic void drive_returns();
    planned_t   group_now[$];
    bit [575:0] lanes_next = random_lanes();
    int         last_end = -1;
    int         used_next = 0;

    group_now = group_next;
    group_next.delete();
    if (group_credit < BURST_CREDIT) group_credit++;
    while (group_next.size() < group_max && group_next.size() < group_credit &&
           burst_queue.size() > 0 && burst_queue[0].at <= cycle + 1) begin
      int count = $countones(burst_queue[0].mask);
      int low = group_next.size() == 0 ? ((used_now > 9 - count) ? used_now : 9 - count) : last_end + 1;
      int high = 16 - count;
      planned_t item;
      if (low > high) break;
      // A burst starts on an even lane, at beat position 2(T + RDLAT).
      low = low + (low % 2);
      if (low > high) break;
      item.start = (pack_tight || $urandom_range(1, 0)) ? low : 2 * $urandom_range(high / 2, low / 2);
      item.burst = burst_queue.pop_front();
      item.beats = burst_beats(item.burst);
      for (int i = 0; i < count; i++) begin
        int pos = item.start + i;
        if (pos < 8) lanes_now[72*pos+:72] = item.beats[72*i+:72];
        else lanes_next[72*(pos-8)+:72] = item.beats[72*i+:72];
      end
      last_end = item.start + count - 1;
      used_next = last_end - 7;
      group_next.push_back(item);
    end
    group_credit -= group_next.size();

    phy_rd_lanes = lanes_now;
    phy_rd_valid = '0;
    phy_rd_err = '0;
    group_seen[group_now.size()]++;
    foreach (group_now[k]) begin
      phy_rd_valid[k] = 1'b1;
      phy_rd_kind[k] = group_now[k].burst.kind;
      phy_rd_dest[k] = group_now[k].burst.dest;
      phy_rd_mask[k] = group_now[k].burst.mask;
      phy_rd_line[k] = group_now[k].burst.line;
      phy_rd_err[k] = group_now[k].burst.err;
      phy_rd_start[k] = 4'(group_now[k].start);
      apply_burst(group_now[k].burst, group_now[k].beats);
    end
    lanes_now = lanes_next;
    used_now = used_next;
  endfunction

  // ONE CYCLE
  // Outputs are sampled and inputs driven in the low half of the clock, so the tests only wait
  // for the sample event and every check lives in this one process.
  event sampled;
  bit running = 1'b0;

  task automatic step();
    @(sampled);
  endtask

  function automatic void drive_inputs();
    // DRAM returns
    drive_returns();

    // Copy, requested last cycle
    wdp_cpy_valid = 1'b0;
    if (copy_next_valid) begin
      wdp_cpy_valid = 1'b1;
      wdp_cpy_slot = copy_next.slot;
      wdp_cpy_mask = copy_next.mask;
      wdp_cpy_data = copy_next.data;
      wdp_cpy_poison = copy_next.poison;
      apply_copy(copy_next);
      copy_next_valid = 1'b0;
    end
    if (copy_enable && copy_queue.size() > 0 && copy_queue[0].at <= cycle && rdp_cfifo_ready) begin
      copy_next = copy_queue.pop_front();
      copy_next_valid = 1'b1;
    end

    // Insertion chosen by the test
    que_rins_valid = ins_valid;
    que_rins_port = ins_port;
    que_rins_slot = ins_slot;
    que_rins_new = ins_new;
    que_rins_mask = ins_mask;
    que_rins_dram = ins_dram;
    que_rins_demand = ins_demand;
    que_rins_expect = ins_expect;
    ins_valid = 1'b0;

    ports_drive();
  endfunction

  always begin
    @(negedge clk);
    if (running) begin
      cycle++;
      ports_observe();
      check_outputs();
      ->sampled;
      #1;
      drive_inputs();
      #1;
      edge_update();
    end
  end

  // RESET
  task automatic reset_dut();
    rst_n = 1'b0;
    que_rins_valid = 1'b0;
    wdp_cpy_valid = 1'b0;
    phy_rd_valid = '0;
    phy_rd_err = '0;
    phy_rd_lanes = '0;
    lanes_now = random_lanes();
    used_now = 0;
    group_credit = BURST_CREDIT;
    group_next.delete();
    port_lrd_valid = '0;
    port_rel_valid = '0;
    port_lrd_slot = '0;
    port_rel_slot = '0;
    ins_valid = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_used[s] = 1'b0;
      for (int p = 0; p < PV_PORTS; p++) slot_refs[s][p] = 0;
    end
    for (int p = 0; p < PV_PORTS; p++) begin
      port_state[p] = PORT_IDLE;
      port_stall[p] = 1'b0;
      port_delivered[p] = 0;
      room_low_since[p] = -1;
    end
    free_short_since = -1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    running = 1'b1;
    @(sampled);
  endtask

  // Wait until every inserted read was delivered and every event seen
  task automatic drain(int bound);
    int start = cycle;
    while (cycle - start < bound) begin
      bit busy = burst_queue.size() > 0 || group_next.size() > 0 || copy_queue.size() > 0 ||
                 copy_next_valid ||
                 fill_expect.size() > 0 || ce_expect.size() > 0 || ue_expect.size() > 0 ||
                 scrub_expect.size() > 0 || cpl_expect.size() > 0;
      for (int p = 0; p < PV_PORTS; p++) busy |= port_fifo[p].size() > 0;
      if (!busy) break;
      step();
    end
    if (cycle - start >= bound) begin
      fail("drain did not finish");
      for (int p = 0; p < PV_PORTS; p++)
        if (port_fifo[p].size() > 0)
          $display("  port %0d waits on slot %0d (mask %02h, got %02h)", p, port_fifo[p][0],
                   slot_mask[port_fifo[p][0]], slot_got[port_fifo[p][0]]);
    end
    repeat (6) step();
    if (!rdp_free_valid) fail("no free slot after drain");
    if (rdp_port_room != 4'hF) fail("a port without room after drain");
  endtask

  // TESTS

  // Words with single errors come back corrected, with CE events and scrubs
  task automatic test_decode_corrected();
    for (int n = 0; n < 300; n++) begin
      int port = $urandom_range(3, 0);
      int slot;
      bit [7:0] mask = random_mask();
      insert_wait(port, mask, slot);
      step();
      queue_read(slot, mask, cycle + 2, 0, 1'b0);
      for (int w = 0; w < PV_WORDS; w++)
        burst_queue[burst_queue.size()-1].inject[w] =
            ($urandom_range(1, 0) == 0) ? INJ_NONE : (($urandom_range(3, 0) == 0) ? INJ_CHECK : INJ_DATA);
      if ($urandom_range(3, 0) == 0) queue_rmw($urandom_range(47, 0), random_mask(), cycle + 3, 50, 1'b0);
      repeat ($urandom_range(2, 0)) step();
    end
    drain(2000);
  endtask

  // Double errors and poison are bad, raw, logged as UE, and never scrubbed
  task automatic test_decode_double_and_poison();
    for (int n = 0; n < 300; n++) begin
      int port = $urandom_range(3, 0);
      int slot;
      bit [7:0] mask = (n % 4 == 0) ? (8'd1 << $urandom_range(7, 0)) : random_mask();
      insert_wait(port, mask, slot);
      step();
      queue_read(slot, mask, cycle + 1, 0, 1'b0);
      for (int w = 0; w < PV_WORDS; w++)
        burst_queue[burst_queue.size()-1].inject[w] =
            ($urandom_range(1, 0) == 0) ? INJ_NONE : (($urandom_range(1, 0) == 0) ? INJ_DOUBLE : INJ_POISON);
      if ($urandom_range(3, 0) == 0) begin
        queue_rmw($urandom_range(47, 0), random_mask(), cycle + 2, 0, 1'b0);
        for (int w = 0; w < PV_WORDS; w++)
          burst_queue[burst_queue.size()-1].inject[w] = $urandom_range(1, 0) ? INJ_NONE : INJ_DOUBLE;
      end
      repeat ($urandom_range(2, 0)) step();
    end
    drain(2000);
  endtask

  // Beat k lands in the k-th set word, and coalesced joins widen the slot
  task automatic test_line_assembly_by_mask();
    int pending[$];
    int issue_at[SLOTS];
    port_use_cpl = 1'b0;
    for (int n = 0; n < 3000; n++) begin
      int port = $urandom_range(3, 0);
      if ($urandom_range(2, 0) == 0 && pending.size() > 0) begin
        int slot = pending[$urandom_range(pending.size() - 1, 0)];
        void'(insert_join(port, slot, random_mask()));
      end else if ($urandom_range(1, 0) == 0) begin
        int slot = insert_new(port, random_mask());
        if (slot >= 0) begin
          pending.push_back(slot);
          issue_at[slot] = cycle + $urandom_range(12, 2);
        end
      end
      for (int i = 0; i < pending.size(); i++) begin
        if (issue_at[pending[i]] <= cycle && !(ins_valid && ins_slot == pending[i])) begin
          queue_read(pending[i], slot_mask[pending[i]], cycle + 1, 0, 1'b0);
          pending.delete(i);
          break;
        end
      end
      step();
    end
    foreach (pending[i]) queue_read(pending[i], slot_mask[pending[i]], cycle + 1, 0, 1'b0);
    drain(3000);
  endtask

  // phy_rd_valid in cycle T+1 gives rdp_cpl_valid in cycle T+3
  task automatic test_cpl_latency();
    for (int n = 0; n < 100; n++) begin
      int slot;
      bit [7:0] mask = random_mask();
      insert_wait(n % 4, mask, slot);
      step();
      repeat ($urandom_range(3, 0)) step();
      queue_read(slot, mask, cycle, 5, 1'b0);
      repeat (8) step();
    end
    drain(1000);
  endtask

  // Two ports that never read back hold their cap of slots each, and the others keep going
  task automatic test_slot_cap_stalled_ports();
    int shared[$];
    int start;
    port_stall[0] = 1'b1;
    port_stall[1] = 1'b1;
    for (int n = 0; n < 4000; n++) begin
      int port = $urandom_range(3, 0);
      int slot;
      if (port < 2 && shared.size() > 0 && $urandom_range(1, 0) == 0) begin
        slot = shared.pop_front();
        if (!insert_join(port, slot, 8'h0)) shared.push_front(slot);
        else queue_read(slot, slot_mask[slot], cycle + 2, 0, 1'b0);
      end else begin
        slot = insert_new(port, random_mask());
        if (slot >= 0) begin
          if (port >= 2 && $urandom_range(1, 0) == 0) shared.push_back(slot);
          else queue_read(slot, ins_mask, cycle + 3, 0, 1'b0);
        end
      end
      while (shared.size() > 2) begin
        slot = shared.pop_front();
        if (!(ins_valid && ins_slot == slot)) queue_read(slot, slot_mask[slot], cycle + 2, 0, 1'b0);
        else shared.push_front(slot);
        break;
      end
      step();
    end
    foreach (shared[i]) queue_read(shared[i], slot_mask[shared[i]], cycle + 2, 0, 1'b0);
    if (port_count(0) != PORT_SLOT_CAP || port_count(1) != PORT_SLOT_CAP)
      fail($sformatf("stalled ports hold %0d and %0d slots, expected the cap of %0d",
                     port_count(0), port_count(1), PORT_SLOT_CAP));
    if (port_delivered[2] < 500 || port_delivered[3] < 500)
      fail($sformatf("ports 2 and 3 delivered only %0d and %0d lines", port_delivered[2],
                     port_delivered[3]));
    $display("stalled ports hold %0d and %0d slots, ports 2 and 3 delivered %0d and %0d",
             port_count(0), port_count(1), port_delivered[2], port_delivered[3]);
    start = cycle;
    port_stall[0] = 1'b0;
    port_stall[1] = 1'b0;
    drain(3000);
  endtask

  // A lost burst fails its reads with every word bad and flags the RMW fill
  task automatic test_missing_beat_fails_reads();
    for (int n = 0; n < 300; n++) begin
      int slot;
      bit [7:0] mask = random_mask();
      bit lost = $urandom_range(2, 0) == 0;
      insert_wait($urandom_range(3, 0), mask, slot);
      step();
      if ($urandom_range(3, 0) == 0) begin
        bit [7:0] copy_mask = mask & 8'($urandom_range(255, 1));
        if (copy_mask != 8'd0) queue_copy(slot, copy_mask, cycle, 0);
        if ((mask & ~copy_mask) != 8'd0) queue_read(slot, mask & ~copy_mask, cycle + 1, 5, lost);
      end else queue_read(slot, mask, cycle + 1, 5, lost);
      if ($urandom_range(1, 0) == 0)
        queue_rmw($urandom_range(47, 0), random_mask(), cycle + 1, 5, $urandom_range(1, 0));
      repeat ($urandom_range(3, 0)) step();
    end
    drain(3000);
  endtask

  // A copy starved by back-to-back DRAM returns raises rdp_skip_rd and lands once they stop
  task automatic test_copy_vs_dram_returns();
    int stream[$];
    int copy_slot;
    int copy_at;
    int skip_at;
    int done_at;
    int issued_at[$];
    for (int round = 0; round < 20; round++) begin
      // Slots for a stream of returns
      stream.delete();
      while (stream.size() < COPY_STREAM) begin
        int slot = insert_new(2 + stream.size() % 2, 8'hFF);
        if (slot >= 0) stream.push_back(slot);
        step();
      end
      insert_wait(0, 8'hFF, copy_slot);
      step();

      // Stream of RDs issued every cycle while rdp_skip_rd is low
      copy_at = -1;
      skip_at = -1;
      done_at = -1;
      for (int n = 0; n < 200 && (stream.size() > 0 || issued_at.size() > 0 || done_at < 0); n++) begin
        if (n == 8) begin
          queue_copy(copy_slot, 8'hFF, cycle, 0);
        end
        if (wdp_cpy_valid && copy_at < 0) copy_at = cycle - 1;
        if (rdp_skip_rd && skip_at < 0) skip_at = cycle;
        if (rdp_slot_done[copy_slot] && done_at < 0) done_at = cycle;
        if (!rdp_skip_rd && stream.size() > 0) begin
          int slot = stream.pop_front();
          queue_read(slot, 8'hFF, cycle + READ_LATENCY, 0, 1'b0);
        end
        step();
      end
      if (copy_at < 0 || done_at < 0) fail("copy never landed");
      else begin
        if (skip_at < 0) fail($sformatf("round %0d: rdp_skip_rd never rose", round));
        else if (skip_at - copy_at > 7 || skip_at - copy_at < 4)
          fail($sformatf("round %0d: rdp_skip_rd rose %0d cycles after the copy, expected about 5",
                         round, skip_at - copy_at));
        if (done_at - copy_at > READ_LATENCY + 16)
          fail($sformatf("round %0d: copy landed %0d cycles after it arrived", round,
                         done_at - copy_at));
      end
      drain(500);
      if (rdp_skip_rd) fail("rdp_skip_rd still high with the copy FIFO empty");
    end
  endtask

  // Everything at once
  task automatic test_random_traffic();
    int pending[$];
    int issue_at[SLOTS];
    for (int n = 0; n < 8000; n++) begin
      int port = $urandom_range(3, 0);
      if (n % 500 == 0)
        for (int p = 0; p < PV_PORTS; p++) port_stall[p] = ($urandom_range(3, 0) == 0);
      if ($urandom_range(3, 0) == 0 && pending.size() > 0) begin
        int slot = pending[$urandom_range(pending.size() - 1, 0)];
        void'(insert_join(port, slot, random_mask()));
      end else if ($urandom_range(1, 0) == 0) begin
        int slot = insert_new(port, random_mask());
        if (slot >= 0) begin
          pending.push_back(slot);
          issue_at[slot] = cycle + $urandom_range(10, 1);
        end
      end
      for (int i = 0; i < pending.size(); i++) begin
        if (issue_at[pending[i]] <= cycle && !(ins_valid && ins_slot == pending[i])) begin
          serve_slot(pending[i], cycle + $urandom_range(6, 1), 30, 5);
          pending.delete(i);
          break;
        end
      end
      if ($urandom_range(15, 0) == 0) queue_rmw($urandom_range(47, 0), random_mask(), cycle + 2, 5, 1'b0);
      step();
    end
    foreach (pending[i]) serve_slot(pending[i], cycle + 1, 30, 5);
    for (int p = 0; p < PV_PORTS; p++) port_stall[p] = 1'b0;
    drain(4000);
  endtask

  // Short bursts to two ports end together, on words that share buffer lanes.
  // Each one that fills its slot reaches its port on its own channel in T+3.
  task automatic test_bursts_in_one_cycle();
    int slots[$];
    pack_tight = 1'b1;
    for (int round = 0; round < 400; round++) begin
      int group = $urandom_range(RET_BURSTS, 2);
      bit same_word = $urandom_range(1, 0);
      bit [7:0] word = 8'd1 << $urandom_range(7, 0);
      int at;
      if (round % 100 == 50)
        for (int p = 0; p < PV_PORTS; p++) port_stall[p] = ($urandom_range(3, 0) == 0);
      slots.delete();
      while (slots.size() < group) begin
        int slot;
        bit [7:0] mask = same_word ? word : (($urandom_range(3, 0) == 0) ? 8'h03 << (2 * $urandom_range(3, 0)) :
                                              8'd1 << $urandom_range(7, 0));
        int port = (round + slots.size()) % PV_PORTS;
        if (port_count(port) >= PORT_SLOT_CAP - 1) port_stall[port] = 1'b0;
        insert_wait(port, mask, slot);
        slots.push_back(slot);
        step();
      end
      repeat (RET_BURSTS) step();
      at = cycle + 1;
      foreach (slots[i]) queue_read(slots[i], slot_mask[slots[i]], at, 5, 1'b0);
      if ($urandom_range(3, 0) == 0) queue_rmw($urandom_range(47, 0), 8'd1 << $urandom_range(7, 0), at, 5, 1'b0);
      repeat ($urandom_range(RET_BURSTS + 2, 1)) step();
    end
    for (int p = 0; p < PV_PORTS; p++) port_stall[p] = 1'b0;
    drain(3000);
    $display("groups handed over: %0d of one, %0d of two, %0d completions", group_seen[1],
             group_seen[2], cpl_delivered);
    if (group_seen[2] < 200) fail("too few groups of two bursts");
  endtask

  // A slot that expects more words from DRAM than its burst carries drops the missing
  // ones from its delivered mask and completes. A slot that expects none behaves as before.
  task automatic test_dram_words_dropped();
    port_use_cpl = 1'b1;
    for (int n = 0; n < 1500; n++) begin
      int slot;
      bit [7:0] mask = random_mask();
      bit [7:0] copy_mask = 8'd0;
      bit [7:0] dram;
      bit [7:0] carried;
      if (n % 200 == 100) port_use_cpl = !port_use_cpl;
      if ($urandom_range(3, 0) == 0 && $countones(mask) > 1) copy_mask = mask & 8'($urandom_range(255, 0));
      dram = mask & ~copy_mask;
      if (dram == 8'd0) begin
        copy_mask = 8'd0;
        dram = mask;
      end
      insert_wait($urandom_range(3, 0), mask, slot);
      if ($urandom_range(4, 0) != 0) ins_dram = dram;
      step();
      carried = dram & 8'($urandom_range(255, 0));
      if ($urandom_range(2, 0) == 0) carried = dram;
      if (carried == 8'd0) carried = dram & (~dram + 8'd1);
      if (slot_dram[slot] == 8'd0) carried = dram;
      if (copy_mask != 8'd0) queue_copy(slot, copy_mask, cycle + $urandom_range(6, 0), 10);
      queue_read(slot, carried, cycle + $urandom_range(4, 1), 5, $urandom_range(30, 0) == 0);
      repeat ($urandom_range(2, 0)) step();
    end
    drain(3000);
  endtask

  // A bad word that a response did not demand, predicted or demanded only by a coalesced
  // partner, leaves that response's delivered mask without SLVERR. A bad demand word
  // keeps its SLVERR. The first rounds are directed, with the expected RUSER and SLVERR
  // words given, on both the completion channels and the line read.
  task automatic test_undemanded_bad_words();
    int slot;
    check_responses = 1'b1;
    for (int round = 0; round < 8; round++) begin
      port_use_cpl = round[0];

      // Demand word 0, predicted word 3 uncorrectable
      insert_wait(0, 8'h09, slot, 8'h01);
      ins_expect = {8'h01, 8'h00};
      step();
      queue_read(slot, 8'h09, cycle + 1, 0, 1'b0);
      burst_queue[burst_queue.size()-1].inject[3] = round[1] ? INJ_POISON : INJ_DOUBLE;
      repeat (4) step();

      // Port 1 joins demanding word 3, which is bad, and port 0 demanded only word 0
      insert_wait(0, 8'h01, slot);
      ins_expect = {8'h01, 8'h00};
      step();
      while (!insert_join(1, slot, 8'h08)) step();
      ins_expect = {8'h09, 8'h08};
      step();
      queue_read(slot, 8'h09, cycle + 1, 0, 1'b0);
      burst_queue[burst_queue.size()-1].inject[3] = round[1] ? INJ_DOUBLE : INJ_POISON;
      repeat (4) step();

      // Demand word 0 from DRAM, a poisoned forwarded word 3 was predicted
      insert_wait(2, 8'h09, slot, 8'h01);
      ins_expect = {8'h01, 8'h00};
      step();
      queue_copy(slot, 8'h08, cycle, 0);
      copy_queue[copy_queue.size()-1].poison = 8'h08;
      queue_read(slot, 8'h01, cycle + 2, 0, 1'b0);
      repeat (6) step();

      // The demand word bad as well
      insert_wait(3, 8'h09, slot, 8'h01);
      ins_expect = {8'h01, 8'h01};
      step();
      queue_read(slot, 8'h09, cycle + 1, 0, 1'b0);
      burst_queue[burst_queue.size()-1].inject[0] = INJ_DOUBLE;
      burst_queue[burst_queue.size()-1].inject[3] = INJ_POISON;
      repeat (4) step();
    end
    drain(500);

    // Random demands, predictions, joins and errors, checked against the slot model
    for (int n = 0; n < 1500; n++) begin
      int port = $urandom_range(3, 0);
      bit [7:0] mask = random_mask();
      bit [7:0] demand = mask & 8'($urandom_range(255, 1));
      if (n % 300 == 0) port_use_cpl = !port_use_cpl;
      if (demand == 8'd0) demand = mask & (~mask + 8'd1);
      insert_wait(port, mask, slot, demand);
      step();
      if ($urandom_range(1, 0) == 0) begin
        bit [7:0] extra = 8'($urandom_range(255, 1));
        if (insert_join((port + 1) % PV_PORTS, slot, extra, extra)) step();
      end
      serve_slot(slot, cycle + 1, 30, 30);
      repeat ($urandom_range(2, 0)) step();
    end
    drain(3000);
    $display("%0d responses checked, %0d with a bad word left out of RUSER", responses_checked,
             responses_trimmed);
    if (responses_trimmed < 100) fail("too few responses with an undemanded bad word");
  endtask

  // Groups of two short bursts in consecutive cycles, then single bursts, as one column
  // command a cycle allows. The hold stage reaches two bursts, and the two bursts that
  // enter it in one cycle each reach their port in T+3.
  int hold_two_cycles = 0;
  int hold_two_enter = 0;

  always @(posedge clk) begin
    if (running && u_rdp.u_ret.hold_valid_q[1]) hold_two_cycles++;
    if (running && u_rdp.u_ret.ent_valid_s2 == 2'b11) hold_two_enter++;
  end

  task automatic test_burst_backlog_of_two();
    int slots[$];
    pack_tight = 1'b1;
    for (int round = 0; round < 300; round++) begin
      int count = $urandom_range(8, 4);
      int at;
      if (round % 100 == 50)
        for (int p = 0; p < PV_PORTS; p++) port_stall[p] = ($urandom_range(3, 0) == 0);
      slots.delete();
      while (slots.size() < count) begin
        int slot;
        bit [7:0] mask = ($urandom_range(3, 0) == 0) ? 8'h03 << (2 * $urandom_range(3, 0)) :
                         8'd1 << $urandom_range(7, 0);
        int port = (round + slots.size()) % PV_PORTS;
        if (port_count(port) >= PORT_SLOT_CAP - 1) port_stall[port] = 1'b0;
        insert_wait(port, mask, slot);
        slots.push_back(slot);
        step();
      end
      while (group_credit < BURST_CREDIT) step();
      at = cycle + 1;
      foreach (slots[i]) begin
        if ($urandom_range(5, 0) == 0)
          queue_rmw($urandom_range(47, 0), 8'd1 << $urandom_range(7, 0), at, 5, 1'b0);
        queue_read(slots[i], slot_mask[slots[i]], at, 5, 1'b0);
      end
      repeat (count + 2) step();
    end
    for (int p = 0; p < PV_PORTS; p++) port_stall[p] = 1'b0;
    drain(3000);
    $display("cycles with two bursts held: %0d, cycles two bursts entered: %0d, %0d completions",
             hold_two_cycles, hold_two_enter, cpl_delivered);
    if (hold_two_cycles < 300) fail("too few cycles with two bursts held");
    if (hold_two_enter < 100) fail("too few cycles in which two bursts entered the hold stage");
  endtask

  // MAIN
  initial begin
    automatic int max_cycles = 200000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random_traffic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    ecc_init();
    $display("tb_rdp test %s seed %0d", test_name, seed);
    reset_dut();
    fork
      begin
        case (test_name)
          "decode_corrected": test_decode_corrected();
          "decode_double_and_poison": test_decode_double_and_poison();
          "line_assembly_by_mask": test_line_assembly_by_mask();
          "cpl_latency": test_cpl_latency();
          "slot_cap_stalled_ports": test_slot_cap_stalled_ports();
          "missing_beat_fails_reads": test_missing_beat_fails_reads();
          "copy_vs_dram_returns": test_copy_vs_dram_returns();
          "random_traffic": test_random_traffic();
          "bursts_in_one_cycle": test_bursts_in_one_cycle();
          "dram_words_dropped": test_dram_words_dropped();
          "undemanded_bad_words": test_undemanded_bad_words();
          "burst_backlog_of_two": test_burst_backlog_of_two();
          default: fail($sformatf("unknown test %s", test_name));
        endcase
      end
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
