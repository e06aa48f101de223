// SECDED (72,64) encoder with poison
module pv_secded_enc (
    input  wire [63:0] enc_data,
    input  wire        enc_poison,
    output wire [71:0] enc_beat
);

`include "pv_cmd.vh"
`include "pv_secded_tab.vh"

  wire [7:0] enc_check;

  assign enc_check[0] = ^(enc_data & PV_ECC_ROW0);
  assign enc_check[1] = ^(enc_data & PV_ECC_ROW1);
  assign enc_check[2] = ^(enc_data & PV_ECC_ROW2);
  assign enc_check[3] = ^(enc_data & PV_ECC_ROW3);
  assign enc_check[4] = ^(enc_data & PV_ECC_ROW4);
  assign enc_check[5] = ^(enc_data & PV_ECC_ROW5);
  assign enc_check[6] = ^(enc_data & PV_ECC_ROW6);
  assign enc_check[7] = ^(enc_data & PV_ECC_ROW7);

  assign enc_beat = {enc_check ^ (enc_poison ? PV_ECC_POISON : 8'h00), enc_data};

endmodule
