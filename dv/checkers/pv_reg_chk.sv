// Assertions on the APB front end and the register crossing
module pv_reg_chk (
    input wire pclk,
    input wire presetn,
    input wire clk,
    input wire rst_n,
    input wire apb_psel,
    input wire apb_penable,
    input wire apb_pready,
    input wire xreq,
    input wire [11:0] xaddr,
    input wire xwrite,
    input wire [31:0] xwdata,
    input wire [3:0] xstrb,
    input wire xack,
    input wire [31:0] xrdata,
    input wire xerr,
    input wire reg_upd_stop,
    input wire reg_init_start,
    input wire apb_core_up,
    input wire apb_xack,
    input wire apb_linked,
    input wire file_xreq,
    input wire file_req_seen,
    input wire file_access
);

  // Checks start at the first reset, because the state before it is random.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic apb_reset_seen;

  initial apb_reset_seen = 1'b0;

  always @(posedge pclk) begin
    if (!presetn) begin
      apb_reset_seen <= 1'b1;
    end
  end

  // APB: PREADY only in an access phase
  a_ready_access :
  assert property (@(posedge pclk) disable iff (!presetn || !apb_reset_seen) apb_pready |-> apb_psel && apb_penable);

  // Request payload holds while the request is up
  a_payload_stable :
  assert property (@(posedge pclk) disable iff (!presetn || !apb_reset_seen)
      xreq && $past(xreq) |-> $stable(xaddr) && $stable(xwrite) && $stable(xwdata));

  // Acknowledge data holds while the acknowledge is up
  a_ack_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      xack && $past(xack) |-> $stable(xrdata) && $stable(xerr));

  a_init_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) reg_init_start |=> !reg_init_start);

  // CROSSING
  // The pclk state machine and the clk-side write enables read only flops of their
  // own domain. A zero-delay run cannot show two flops taking one reset edge
  // differently, so these checks fail whenever such an input changes away from a
  // clock edge of its reader, which is where that can happen on silicon.
  realtime pclk_edge;
  realtime clk_edge;

  initial pclk_edge = -1.0;
  initial clk_edge = -1.0;

  always @(posedge pclk) pclk_edge = $realtime;
  always @(posedge clk) clk_edge = $realtime;

  always @(apb_core_up or apb_xack or apb_linked) begin
    if (presetn && apb_reset_seen) begin
      a_pclk_inputs_sync :
      assert ($realtime == pclk_edge)
      else $error("core state, link or acknowledge changed between pclk edges");
    end
  end

  always @(file_xreq or xack) begin
    if (rst_n && reset_seen) begin
      a_clk_inputs_sync :
      assert ($realtime == clk_edge)
      else $error("request or acknowledge changed between clk edges");
    end
  end

  // The write enables read the request payload without a synchronizer, so it must hold from
  // the clk edge that first sees the request to the access that takes it. An APB reset puts
  // the pclk side back to idle while the clk side can still take the request.
  logic [48:0] seen_payload;

  always @(posedge clk) begin
    if (xreq && !file_req_seen) begin
      seen_payload <= {xaddr, xwrite, xwdata, xstrb};
    end
  end

  a_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      file_access |-> ({xaddr, xwrite, xwdata, xstrb} == seen_payload));

  // One register access for each request
  logic served;

  always @(posedge clk) begin
    if (!rst_n || !file_xreq) begin
      served <= 1'b0;
    end else if (file_access) begin
      served <= 1'b1;
    end
  end

  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) file_access |-> !served);

  c_update : cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) $fell(reg_upd_stop));

endmodule

bind pv_reg pv_reg_chk u_reg_chk (
    .pclk          (pclk),
    .presetn       (presetn),
    .clk           (clk),
    .rst_n         (rst_n),
    .apb_psel      (apb_psel),
    .apb_penable   (apb_penable),
    .apb_pready    (apb_pready),
    .xreq          (xreq),
    .xaddr         (xaddr),
    .xwrite        (xwrite),
    .xwdata        (xwdata),
    .xstrb         (xstrb),
    .xack          (xack),
    .xrdata        (xrdata),
    .xerr          (xerr),
    .reg_upd_stop  (reg_upd_stop),
    .reg_init_start(reg_init_start),
    .apb_core_up   (u_apb.core_up),
    .apb_xack      (u_apb.xack),
    .apb_linked    (u_apb.linked),
    .file_xreq     (u_file.xreq),
    .file_req_seen (u_file.u_req_sync.sync_stage_q[0]),
    .file_access   (u_file.access)
);
