// Four-way arbiter by QoS class and round robin, with an age cap per requester
module pv_msk_arb (
    clk,
    rst_n,
    arb_req,
    arb_qos,
    arb_age_cap,
    arb_accept,
    arb_grant
);

  `include "pv_cfg.vh"

  localparam CLASS_W = PV_AXI_QOS_W + 1;  // capped bit above the QoS value

  input wire clk;
  input wire rst_n;
  input wire [PV_PORTS-1:0] arb_req;
  input wire [PV_PORTS*PV_AXI_QOS_W-1:0] arb_qos;
  input wire [PV_AGE_W-1:0] arb_age_cap;
  input wire arb_accept;  // the grant is taken this cycle
  output wire [PV_PORTS-1:0] arb_grant;

  reg [PV_PORTS*PV_AGE_W-1:0] arb_wait_q;
  reg [PV_PORTS-1:0] arb_capped_q;
  reg [PV_PORTS*CLASS_W-1:0] arb_class;
  reg [PV_PORTS-1:0] arb_top;
  integer port;
  integer other;

  // WAIT COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_wait_q   <= {(PV_PORTS * PV_AGE_W) {1'b0}};
      arb_capped_q <= {PV_PORTS{1'b0}};
    end else begin
      for (port = 0; port < PV_PORTS; port = port + 1) begin
        if (!arb_req[port] || (arb_accept && arb_grant[port])) begin
          arb_wait_q[port*PV_AGE_W+:PV_AGE_W] <= {PV_AGE_W{1'b0}};
          arb_capped_q[port] <= 1'b0;
        end else begin
          if (arb_wait_q[port*PV_AGE_W+:PV_AGE_W] != {PV_AGE_W{1'b1}}) begin
            arb_wait_q[port*PV_AGE_W+:PV_AGE_W] <= arb_wait_q[port*PV_AGE_W+:PV_AGE_W] + 1'b1;
          end
          arb_capped_q[port] <= (arb_wait_q[port*PV_AGE_W+:PV_AGE_W] >= arb_age_cap);
        end
      end
    end
  end

  // HIGHEST CLASS AMONG REQUESTS
  always @(*) begin
    for (port = 0; port < PV_PORTS; port = port + 1) begin
      arb_class[port*CLASS_W+:CLASS_W] = arb_req[port] ?
          {arb_capped_q[port], arb_qos[port*PV_AXI_QOS_W+:PV_AXI_QOS_W]} : {CLASS_W{1'b0}};
    end
    for (port = 0; port < PV_PORTS; port = port + 1) begin
      arb_top[port] = arb_req[port];
      for (other = 0; other < PV_PORTS; other = other + 1) begin
        if (arb_class[other*CLASS_W+:CLASS_W] > arb_class[port*CLASS_W+:CLASS_W]) begin
          arb_top[port] = 1'b0;
        end
      end
    end
  end

  // ROUND ROBIN WITHIN THE CLASS
  pv_arb_rr #(
      .N(PV_PORTS)
  ) u_rr (
      .clk       (clk),
      .rst_n     (rst_n),
      .arb_req   (arb_top),
      .arb_accept(arb_accept),
      .arb_grant (arb_grant)
  );

endmodule
