// Correction and detection checks of the SECDED decoder, bound into every pv_secded_dec
module pv_secded_chk (
    input logic [71:0] dec_beat,
    input logic [63:0] dec_data,
    input logic        dec_ce,
    input logic        dec_ue,
    input logic        dec_poison,
    input logic [7:0]  dec_syndrome
);

  `include "pv_cmd.vh"
  `include "pv_secded_tab.vh"

  // Check bits of the delivered data, from the table rows
  function automatic logic [7:0] check_bits(logic [63:0] data);
    logic [63:0] rows[8];
    rows = '{PV_ECC_ROW0, PV_ECC_ROW1, PV_ECC_ROW2, PV_ECC_ROW3,
             PV_ECC_ROW4, PV_ECC_ROW5, PV_ECC_ROW6, PV_ECC_ROW7};
    for (int bit_idx = 0; bit_idx < 8; bit_idx++) begin
      check_bits[bit_idx] = ^(data & rows[bit_idx]);
    end
  endfunction

  logic [71:0] nearest;
  int distance;

  always_comb begin
    nearest  = {check_bits(dec_data), dec_data};
    distance = $countones(nearest ^ dec_beat);
  end

  // The decoder has no clock, so these are immediate assertions. A clean beat passes, a
  // corrected one is one bit from the codeword it delivers, any other beat is flagged
  // and passed on raw. With a code distance of four, a double-bit error is never corrected.
  always_comb begin
    a_detected : assert ((dec_syndrome == 8'd0) || dec_ce || dec_ue);
    if (dec_syndrome == 8'd0) begin
      a_clean : assert (!dec_ce && !dec_ue && (dec_data == dec_beat[63:0]));
    end
    if (dec_ce) begin
      a_single : assert (!dec_ue && (distance == 1));
    end
    if (dec_ue) begin
      a_flagged : assert (!dec_ce && (dec_data == dec_beat[63:0]));
    end
    if (dec_poison) begin
      a_poison : assert (dec_ue);
    end
  end

endmodule

bind pv_secded_dec pv_secded_chk u_secded_chk (
    .dec_beat    (dec_beat),
    .dec_data    (dec_data),
    .dec_ce      (dec_ce),
    .dec_ue      (dec_ue),
    .dec_poison  (dec_poison),
    .dec_syndrome(dec_syndrome)
);
