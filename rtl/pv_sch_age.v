// Pairwise age order of the entries of one queue
module pv_sch_age #(
    parameter DEPTH = 64
) (
    clk,
    rst_n,
    alloc,
    older
);

  input wire clk;
  input wire rst_n;
  input wire [DEPTH-1:0] alloc;  // entry written this cycle
  output wire [DEPTH*DEPTH-1:0] older;  // bit i*DEPTH+j: j is older than i

  // Only pairs i < j are stored, the other half is the complement. A new entry is younger
  // than every other, and of two written together the lower index counts as older.
  genvar first;
  genvar second;
  generate
    for (first = 0; first < DEPTH; first = first + 1) begin : g_row
      assign older[first*DEPTH+first] = 1'b0;
      for (second = first + 1; second < DEPTH; second = second + 1) begin : g_pair
        reg older_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            older_q <= 1'b0;
          end else if (alloc[second]) begin
            older_q <= 1'b1;
          end else if (alloc[first]) begin
            older_q <= 1'b0;
          end
        end

        assign older[second*DEPTH+first] = older_q;
        assign older[first*DEPTH+second] = !older_q;
      end
    end
  endgenerate

endmodule
