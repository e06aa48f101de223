// Grant and round-robin properties of pv_arb_rr
module pv_arb_rr_prop #(
    parameter N = 4
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] arb_req,
    input wire         arb_accept
);

  wire [N-1:0] arb_grant;

  pv_arb_rr #(
      .N(N)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .arb_req   (arb_req),
      .arb_accept(arb_accept),
      .arb_grant (arb_grant)
  );

  // RESET FIRST
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // ACCEPTED GRANTS TO OTHERS WHILE A REQUESTER WAITS
  localparam COUNT_W = $clog2(N) + 1;

  reg [COUNT_W-1:0] passed_q[N];
  integer req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (req = 0; req < N; req = req + 1) begin
        passed_q[req] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (req = 0; req < N; req = req + 1) begin
        if (!arb_req[req] || (arb_accept && arb_grant[req])) begin
          passed_q[req] <= {COUNT_W{1'b0}};
        end else if (arb_accept && (passed_q[req] != {COUNT_W{1'b1}})) begin
          passed_q[req] <= passed_q[req] + 1'b1;
        end
      end
    end
  end

  // GRANT
  always @(*) begin
    if (started && rst_n) begin
      assert ((arb_grant & (arb_grant - 1'b1)) == {N{1'b0}});
      assert ((arb_grant & ~arb_req) == {N{1'b0}});
      assert ((arb_req == {N{1'b0}}) || (arb_grant != {N{1'b0}}));
    end
  end

  // ROUND ROBIN
  genvar gr;
  generate
    for (gr = 0; gr < N; gr = gr + 1) begin : g_fair
      always @(*) begin
        if (started && rst_n) assert (passed_q[gr] < N);
      end
    end
  endgenerate

endmodule
