// Write insertion, from the 4:1 arbitration to the merge into the write buffer
module pv_que_wins (
    clk,
    rst_n,
    que_wi_age_cap,
    port_aw_valid,
    port_aw_line,
    port_aw_strb,
    port_aw_data,
    port_aw_poison,
    port_aw_qos,
    que_aw_ready,
    que_aw_done,
    que_wi_scrub_valid,
    que_wi_scrub_line,
    que_wi_scrub_mask,
    que_wi_scrub_drop,
    wdp_wr_stall,
    sch_pick_col_valid,
    sch_pick_col_wq,
    sch_pick_col_entry,
    que_wq_wr_look_line,
    que_wq_wr_look_hit,
    que_wq_wr_look_entry,
    que_wq_wr_look_match,
    que_wq_valid,
    que_wq_rest,
    que_wq_free_any,
    que_wq_free_entry,
    que_rq_look_line,
    que_rq_look_match,
    que_ri_alloc,
    que_ri_entry,
    que_ri_line,
    que_wi_go,
    que_wi_go_alloc,
    que_wi_go_entry,
    que_wi_go_line,
    que_wi_go_qos,
    que_wi_go_scrub,
    que_wi_go_scrub_mask,
    que_wi_busy,
    que_wi_war_set,
    que_wi_last_valid,
    que_wi_last_entry,
    que_wm_valid,
    que_wm_entry,
    que_wm_alloc,
    que_wm_strb,
    que_wm_data,
    que_wm_poison
);

  `include "pv_cfg.vh"
  `include "pv_cmd.vh"

  parameter RQ_DEPTH = PV_RQ_DEPTH;
  parameter WQ_DEPTH = PV_WQ_DEPTH;
  localparam RQ_W = $clog2(RQ_DEPTH);
  localparam WQ_W = $clog2(WQ_DEPTH);

  input wire clk;
  input wire rst_n;
  input wire [PV_AGE_W-1:0] que_wi_age_cap;
  input wire [PV_PORTS-1:0] port_aw_valid;
  input wire [PV_PORTS*PV_LINE_W-1:0] port_aw_line;
  input wire [PV_PORTS*PV_LINE_STRB_W-1:0] port_aw_strb;
  input wire [PV_PORTS*PV_LINE_DATA_W-1:0] port_aw_data;
  input wire [PV_PORTS-1:0] port_aw_poison;
  input wire [PV_PORTS*PV_AXI_QOS_W-1:0] port_aw_qos;
  output wire [PV_PORTS-1:0] que_aw_ready;
  output reg [PV_PORTS-1:0] que_aw_done;
  input wire que_wi_scrub_valid;  // enabled scrub request
  input wire [PV_LINE_W-1:0] que_wi_scrub_line;
  input wire [PV_MASK_W-1:0] que_wi_scrub_mask;
  output wire que_wi_scrub_drop;
  input wire wdp_wr_stall;
  input wire sch_pick_col_valid;
  input wire sch_pick_col_wq;
  input wire [RQ_W-1:0] sch_pick_col_entry;
  output wire [PV_LINE_W-1:0] que_wq_wr_look_line;
  input wire que_wq_wr_look_hit;
  input wire [WQ_W-1:0] que_wq_wr_look_entry;
  input wire [WQ_DEPTH-1:0] que_wq_wr_look_match;
  input wire [WQ_DEPTH-1:0] que_wq_valid;
  input wire [WQ_DEPTH-1:0] que_wq_rest;
  input wire que_wq_free_any;
  input wire [WQ_W-1:0] que_wq_free_entry;
  output wire [PV_LINE_W-1:0] que_rq_look_line;
  input wire [RQ_DEPTH-1:0] que_rq_look_match;
  input wire que_ri_alloc;  // a read queue entry is written in this cycle
  input wire [RQ_W-1:0] que_ri_entry;
  input wire [PV_LINE_W-1:0] que_ri_line;
  output wire que_wi_go;
  output wire que_wi_go_alloc;
  output wire [WQ_W-1:0] que_wi_go_entry;
  output wire [PV_LINE_W-1:0] que_wi_go_line;
  output wire [PV_AXI_QOS_W-1:0] que_wi_go_qos;
  output wire que_wi_go_scrub;
  output wire [PV_MASK_W-1:0] que_wi_go_scrub_mask;
  output wire [WQ_DEPTH-1:0] que_wi_busy;
  output wire [RQ_DEPTH-1:0] que_wi_war_set;
  output reg que_wi_last_valid;
  output reg [WQ_W-1:0] que_wi_last_entry;
  output wire que_wm_valid;
  output wire [WQ_W-1:0] que_wm_entry;
  output wire que_wm_alloc;
  output wire [PV_LINE_STRB_W-1:0] que_wm_strb;
  output wire [PV_LINE_DATA_W-1:0] que_wm_data;
  output wire que_wm_poison;

  localparam DROP_W = 3;

  // SCRUB REGISTER
  reg que_wi_scrub_q;
  reg [PV_LINE_W-1:0] que_wi_scrub_line_q;
  reg [PV_MASK_W-1:0] que_wi_scrub_mask_q;
  reg [DROP_W-1:0] que_wi_drop_owed_q;  // drops not yet reported
  reg que_wi_drop_q;

  // STAGE REGISTERS
  reg que_wi_valid_s2;
  reg [PV_PORT_W-1:0] que_wi_port_s2;
  reg [PV_LINE_W-1:0] que_wi_line_s2;
  reg [PV_LINE_STRB_W-1:0] que_wi_strb_s2;
  reg [PV_LINE_DATA_W-1:0] que_wi_data_s2;
  reg que_wi_poison_s2;
  reg [PV_AXI_QOS_W-1:0] que_wi_qos_s2;
  reg que_wi_scrub_s2;
  reg [PV_MASK_W-1:0] que_wi_scrub_mask_s2;
  reg que_wi_valid_s3;
  reg [PV_PORT_W-1:0] que_wi_port_s3;
  reg [PV_LINE_W-1:0] que_wi_line_s3;
  reg [PV_LINE_STRB_W-1:0] que_wi_strb_s3;
  reg [PV_LINE_DATA_W-1:0] que_wi_data_s3;
  reg que_wi_poison_s3;
  reg [PV_AXI_QOS_W-1:0] que_wi_qos_s3;
  reg que_wi_scrub_s3;
  reg [PV_MASK_W-1:0] que_wi_scrub_mask_s3;
  reg que_wi_hit_s3;
  reg [WQ_W-1:0] que_wi_hit_entry_s3;
  reg [RQ_DEPTH-1:0] que_wi_reads_s3;  // older reads of the line
  reg que_wi_last_match_s3;  // same line as the write ahead of it
  reg [WQ_DEPTH-1:0] que_wi_busy_s3;  // entry the write in stage 3 may merge into

  wire [PV_PORTS-1:0] que_wi_grant;
  reg [PV_PORT_W-1:0] que_wi_grant_port;
  integer port;

  // INSERTION STAGE DECISION
  // The entry that the previous write allocated is not in this write's lookup.
  wire que_wi_last_hit = que_wi_last_valid && que_wi_last_match_s3;
  wire que_wi_hit = que_wi_last_hit || que_wi_hit_s3;
  wire [WQ_W-1:0] que_wi_hit_entry = que_wi_last_hit ? que_wi_last_entry : que_wi_hit_entry_s3;

  // An entry held in the column pick register takes no merge in its bundle cycle. The write
  // waits a cycle rather than open a second entry of the line, because the pick may be dropped.
  // It then merges, or allocates if the entry was issued. A write also waits while its entry
  // was out of the previous pick or is new, so that merges cannot keep it out of every pick.
  wire que_wi_held = que_wi_hit && sch_pick_col_valid && sch_pick_col_wq &&
      (sch_pick_col_entry[WQ_W-1:0] == que_wi_hit_entry);
  wire que_wi_rest = que_wi_hit && que_wq_rest[que_wi_hit_entry];
  wire que_wi_merge = que_wi_hit && que_wq_valid[que_wi_hit_entry];
  wire que_wi_go_s3 = que_wi_valid_s3 && !wdp_wr_stall && !que_wi_held &&
      (que_wi_merge ? !que_wi_rest : que_wq_free_any);

  // A scrub does not wait for a free entry.
  wire que_wi_scrub_full_s3 = que_wi_valid_s3 && que_wi_scrub_s3 && !que_wi_merge &&
      !que_wq_free_any;

  // The stage behind moves only on a decision made from flops, which keeps the entry selects
  // off the AW ready path.
  wire que_wi_sure_s3 = que_wi_valid_s3 && !wdp_wr_stall && !que_wi_held && !que_wi_rest &&
      que_wq_free_any;
  wire que_wi_move_s2 = que_wi_valid_s2 && (!que_wi_valid_s3 || que_wi_sure_s3);
  wire que_wi_take = !que_wi_valid_s2 || que_wi_move_s2;

  // BUSY ENTRY
  // The one-hot entry of stage 3 is registered from the next values of its stage registers.
  // A write that moves up hits the entry the write ahead of it takes in this cycle, or the
  // entry of its own lookup, and a waiting write keeps its entry.
  wire que_wi_last_match_s2 = (que_wi_line_s2 == que_wi_line_s3);
  wire que_wi_stay_s3 = que_wi_valid_s3 && !que_wi_go_s3 && !que_wi_scrub_full_s3;
  wire [WQ_DEPTH-1:0] que_wi_go_dec = {{(WQ_DEPTH - 1) {1'b0}}, que_wi_go_s3} << que_wi_go_entry;
  wire [WQ_DEPTH-1:0] que_wi_busy_next = que_wi_move_s2 ?
      ((que_wi_go_s3 && que_wi_last_match_s2) ? que_wi_go_dec : que_wq_wr_look_match) :
      (que_wi_busy_s3 & {WQ_DEPTH{que_wi_stay_s3}});

  // A scrub goes ahead of the ports, straight into the stage when it is free and
  // through the register otherwise. A scrub that finds the register still full
  // is dropped.
  wire que_wi_scrub_any = que_wi_scrub_q || que_wi_scrub_valid;
  wire que_wi_take_port = que_wi_take && !que_wi_scrub_any;
  wire que_wi_scrub_busy = que_wi_scrub_valid && que_wi_scrub_q && !que_wi_take;
  wire que_wi_scrub_load = que_wi_scrub_valid && (que_wi_scrub_q ? que_wi_take : !que_wi_take);
  wire [PV_LINE_W-1:0] que_wi_scrub_line_s1 = que_wi_scrub_q ? que_wi_scrub_line_q :
      que_wi_scrub_line;
  wire [PV_MASK_W-1:0] que_wi_scrub_mask_s1 = que_wi_scrub_q ? que_wi_scrub_mask_q :
      que_wi_scrub_mask;

  // Reads written into the read queue in this cycle are older than the write.
  wire que_wi_new_read_s2 = que_ri_alloc && (que_ri_line == que_wi_line_s2);
  wire que_wi_new_read_s3 = que_ri_alloc && (que_ri_line == que_wi_line_s3);
  reg [RQ_DEPTH-1:0] que_wi_new_read_vec;
  always @(*) begin
    que_wi_new_read_vec = {RQ_DEPTH{1'b0}};
    que_wi_new_read_vec[que_ri_entry] = 1'b1;
  end

  // ARBITRATION
  pv_msk_arb u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (port_aw_valid),
      .arb_qos    (port_aw_qos),
      .arb_age_cap(que_wi_age_cap),
      .arb_accept (que_wi_take_port),
      .arb_grant  (que_wi_grant)
  );

  assign que_aw_ready = que_wi_grant & {PV_PORTS{que_wi_take_port}};

  always @(*) begin
    que_wi_grant_port = {PV_PORT_W{1'b0}};
    for (port = 0; port < PV_PORTS; port = port + 1) begin
      if (que_wi_grant[port]) begin
        que_wi_grant_port = port[PV_PORT_W-1:0];
      end
    end
  end

  // SCRUB REQUEST AND DROPS
  // Two scrubs can be dropped in one cycle, one here and one in the insertion
  // stage, so the drops are owed and reported one a cycle. The count saturates
  // rather than wraps under a long storm of corrected reads.
  wire [DROP_W:0] que_wi_drop_sum = {1'b0, que_wi_drop_owed_q} +
      {{DROP_W{1'b0}}, que_wi_scrub_busy} + {{DROP_W{1'b0}}, que_wi_scrub_full_s3};
  wire que_wi_drop_out = (que_wi_drop_sum != {(DROP_W + 1) {1'b0}});
  wire [DROP_W:0] que_wi_drop_left = que_wi_drop_sum - {{DROP_W{1'b0}}, que_wi_drop_out};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      que_wi_scrub_q      <= 1'b0;
      que_wi_scrub_line_q <= {PV_LINE_W{1'b0}};
      que_wi_scrub_mask_q <= {PV_MASK_W{1'b0}};
      que_wi_drop_owed_q  <= {DROP_W{1'b0}};
      que_wi_drop_q       <= 1'b0;
    end else begin
      if (que_wi_scrub_load) begin
        que_wi_scrub_q      <= 1'b1;
        que_wi_scrub_line_q <= que_wi_scrub_line;
        que_wi_scrub_mask_q <= que_wi_scrub_mask;
      end else if (que_wi_take) begin
        que_wi_scrub_q <= 1'b0;
      end

      que_wi_drop_owed_q <= que_wi_drop_left[DROP_W] ? {DROP_W{1'b1}} :
          que_wi_drop_left[DROP_W-1:0];
      que_wi_drop_q <= que_wi_drop_out;
    end
  end

  assign que_wi_scrub_drop = que_wi_drop_q;

  // PIPELINE CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      que_wi_valid_s2      <= 1'b0;
      que_wi_valid_s3      <= 1'b0;
      que_wi_port_s2       <= {PV_PORT_W{1'b0}};
      que_wi_port_s3       <= {PV_PORT_W{1'b0}};
      que_wi_scrub_s2      <= 1'b0;
      que_wi_scrub_s3      <= 1'b0;
      que_wi_hit_s3        <= 1'b0;
      que_wi_hit_entry_s3  <= {WQ_W{1'b0}};
      que_wi_reads_s3      <= {RQ_DEPTH{1'b0}};
      que_wi_last_match_s3 <= 1'b0;
      que_wi_last_valid    <= 1'b0;
      que_wi_last_entry    <= {WQ_W{1'b0}};
      que_wi_busy_s3       <= {WQ_DEPTH{1'b0}};
      que_aw_done          <= {PV_PORTS{1'b0}};
    end else begin
      if (que_wi_take) begin
        que_wi_valid_s2 <= que_wi_scrub_any || (|que_wi_grant);
        que_wi_port_s2  <= que_wi_grant_port;
        que_wi_scrub_s2 <= que_wi_scrub_any;
      end

      if (que_wi_move_s2) begin
        que_wi_valid_s3 <= 1'b1;
        que_wi_port_s3 <= que_wi_port_s2;
        que_wi_scrub_s3 <= que_wi_scrub_s2;
        que_wi_hit_s3 <= que_wq_wr_look_hit;
        que_wi_hit_entry_s3 <= que_wq_wr_look_entry;
        que_wi_last_match_s3 <= que_wi_last_match_s2;
        que_wi_reads_s3     <= que_rq_look_match |
            (que_wi_new_read_vec & {RQ_DEPTH{que_wi_new_read_s2}});
      end else if (que_wi_go_s3 || que_wi_scrub_full_s3) begin
        que_wi_valid_s3 <= 1'b0;
      end else if (que_wi_valid_s3) begin
        // Keep the lookup current while waiting
        que_wi_hit_s3 <= que_wi_hit;
        que_wi_hit_entry_s3 <= que_wi_hit_entry;
        // A read entry reused for another line no longer holds the write.
        que_wi_reads_s3     <= (que_wi_reads_s3 & ~(que_wi_new_read_vec & {RQ_DEPTH{que_ri_alloc}})) |
            (que_wi_new_read_vec & {RQ_DEPTH{que_wi_new_read_s3}});
      end

      que_wi_last_valid <= que_wi_go_s3;
      que_wi_last_entry <= que_wi_go_entry;
      que_wi_busy_s3    <= que_wi_busy_next;

      for (port = 0; port < PV_PORTS; port = port + 1) begin
        que_aw_done[port] <= que_wi_go_s3 && !que_wi_scrub_s3 &&
            (que_wi_port_s3 == port[PV_PORT_W-1:0]);
      end
    end
  end

  // PAYLOAD
  // A scrub takes its line, mask and a zero QoS, and its bytes are never written.
  always @(posedge clk) begin
    if (que_wi_take) begin
      que_wi_strb_s2   <= port_aw_strb[que_wi_grant_port*PV_LINE_STRB_W+:PV_LINE_STRB_W];
      que_wi_data_s2   <= port_aw_data[que_wi_grant_port*PV_LINE_DATA_W+:PV_LINE_DATA_W];
      que_wi_poison_s2 <= port_aw_poison[que_wi_grant_port];
      if (que_wi_scrub_any) begin
        que_wi_line_s2       <= que_wi_scrub_line_s1;
        que_wi_qos_s2        <= {PV_AXI_QOS_W{1'b0}};
        que_wi_scrub_mask_s2 <= que_wi_scrub_mask_s1;
      end else begin
        que_wi_line_s2       <= port_aw_line[que_wi_grant_port*PV_LINE_W+:PV_LINE_W];
        que_wi_qos_s2        <= port_aw_qos[que_wi_grant_port*PV_AXI_QOS_W+:PV_AXI_QOS_W];
        que_wi_scrub_mask_s2 <= {PV_MASK_W{1'b0}};
      end
    end
    if (que_wi_move_s2) begin
      que_wi_line_s3       <= que_wi_line_s2;
      que_wi_strb_s3       <= que_wi_strb_s2;
      que_wi_data_s3       <= que_wi_data_s2;
      que_wi_poison_s3     <= que_wi_poison_s2;
      que_wi_qos_s3        <= que_wi_qos_s2;
      que_wi_scrub_mask_s3 <= que_wi_scrub_mask_s2;
    end
  end

  // LOOKUPS
  assign que_wq_wr_look_line  = que_wi_line_s2;
  assign que_rq_look_line     = que_wi_line_s2;

  // MERGE OR ALLOCATE
  assign que_wi_go            = que_wi_go_s3;
  assign que_wi_go_alloc      = !que_wi_merge;
  assign que_wi_go_entry      = que_wi_merge ? que_wi_hit_entry : que_wq_free_entry;
  assign que_wi_go_line       = que_wi_line_s3;
  assign que_wi_go_qos        = que_wi_qos_s3;
  assign que_wi_go_scrub      = que_wi_scrub_s3;
  assign que_wi_go_scrub_mask = que_wi_scrub_mask_s3;

  // The pick leaves out the entry a write in this stage may merge into.
  assign que_wi_busy          = que_wi_busy_s3;

  // The read queue ignores the bits of reads that have issued.
  assign que_wi_war_set       = que_wi_reads_s3 & {RQ_DEPTH{que_wi_go_s3}};

  // A scrub writes nothing to the buffer, which clears an entry when it drains.
  assign que_wm_valid         = que_wi_go_s3 && !que_wi_scrub_s3;
  assign que_wm_entry         = que_wi_go_entry;
  assign que_wm_alloc         = !que_wi_merge;
  assign que_wm_strb          = que_wi_strb_s3;
  assign que_wm_data          = que_wi_data_s3;
  assign que_wm_poison        = que_wi_poison_s3;

endmodule
