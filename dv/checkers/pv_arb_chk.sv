// Grant checks of the round-robin arbiter, bound into every pv_arb_rr
module pv_arb_chk #(
    parameter N = 4
) (
    input wire clk,
    input wire rst_n,
    input wire [N-1:0] arb_req,
    input wire arb_accept,
    input wire [N-1:0] arb_grant
);

  // Checks start at the first reset, because the state before it is random.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || !reset_seen);

  // GRANT
  a_grant_requester :
  assert property ((arb_grant & ~arb_req) == '0);
  a_one_grant :
  assert property ($onehot0(arb_grant));
  a_grant_some :
  assert property ((arb_req != '0) |-> (arb_grant != '0));

  // ROUND ROBIN
  // A requester that keeps asking sees at most N-1 accepted grants to the others.
  int passed_q[N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int req = 0; req < N; req++) begin
        passed_q[req] <= 0;
      end
    end else begin
      for (int req = 0; req < N; req++) begin
        if (!arb_req[req] || (arb_accept && arb_grant[req])) begin
          passed_q[req] <= 0;
        end else if (arb_accept) begin
          passed_q[req] <= passed_q[req] + 1;
        end
      end
    end
  end

  genvar gr;
  generate
    for (gr = 0; gr < N; gr = gr + 1) begin : g_req
      a_fair :
      assert property (passed_q[gr] < N);
    end
  endgenerate

endmodule

bind pv_arb_rr pv_arb_chk #(
    .N(N)
) u_arb_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .arb_req   (arb_req),
    .arb_accept(arb_accept),
    .arb_grant (arb_grant)
);
