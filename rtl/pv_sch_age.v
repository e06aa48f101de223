// Pairwise age order of the scheduler candidates
module pv_sch_age (
    clk,
    rst_n,
    cand_alloc,
    age_older
);

  `include "pv_cfg.vh"
  `include "pv_sch_cand.vh"

  input wire clk;
  input wire rst_n;
  input wire [PV_CANDS-1:0] cand_alloc;  // entry written this cycle
  output wire [PV_CANDS*PV_CANDS-1:0] age_older;  // bit i*PV_CANDS+j: j is older than i

  // Only pairs i < j are stored, the other half is the complement. A new entry is younger
  // than every other, and of two written together the lower index counts as older.
  genvar first;
  genvar second;
  generate
    for (first = 0; first < PV_CANDS; first = first + 1) begin : g_row
      assign age_older[first*PV_CANDS+first] = 1'b0;
      for (second = first + 1; second < PV_CANDS; second = second + 1) begin : g_pair
        reg older_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            older_q <= 1'b0;
          end else if (cand_alloc[second]) begin
            older_q <= 1'b1;
          end else if (cand_alloc[first]) begin
            older_q <= 1'b0;
          end
        end

        assign age_older[second*PV_CANDS+first] = older_q;
        assign age_older[first*PV_CANDS+second] = !older_q;
      end
    end
  endgenerate

endmodule
