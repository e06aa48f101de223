// SECDED (72,64) decoder: corrects one bit, detects two, flags poison
module pv_secded_dec (
    input  wire [71:0] dec_beat,
    output wire [63:0] dec_data,     // corrected, or raw when uncorrectable
    output wire        dec_ce,       // single-bit error corrected
    output wire        dec_ue,       // uncorrectable, poison included
    output wire        dec_poison,   // syndrome equals the poison code
    output wire [7:0]  dec_syndrome
);

`include "pv_cmd.vh"
`include "pv_secded_tab.vh"

  wire [63:0] dec_raw = dec_beat[63:0];
  wire [7:0]  dec_chk = dec_beat[71:64];
  wire [7:0]  dec_calc;

  assign dec_calc[0] = ^(dec_raw & PV_ECC_ROW0);
  assign dec_calc[1] = ^(dec_raw & PV_ECC_ROW1);
  assign dec_calc[2] = ^(dec_raw & PV_ECC_ROW2);
  assign dec_calc[3] = ^(dec_raw & PV_ECC_ROW3);
  assign dec_calc[4] = ^(dec_raw & PV_ECC_ROW4);
  assign dec_calc[5] = ^(dec_raw & PV_ECC_ROW5);
  assign dec_calc[6] = ^(dec_raw & PV_ECC_ROW6);
  assign dec_calc[7] = ^(dec_raw & PV_ECC_ROW7);

  assign dec_syndrome = dec_calc ^ dec_chk;

  // FLIP VECTOR
  reg [63:0] dec_flip;
  integer    bit_idx;
  always @(*) begin
    for (bit_idx = 0; bit_idx < 64; bit_idx = bit_idx + 1) begin
      dec_flip[bit_idx] = (dec_syndrome == PV_ECC_COLS[8*bit_idx+:8]);
    end
  end

  wire dec_data_hit  = |dec_flip;
  wire dec_odd       = ^dec_syndrome;
  wire dec_check_hit = dec_odd & ((dec_syndrome & (dec_syndrome - 8'd1)) == 8'd0);

  assign dec_ce     = dec_data_hit | dec_check_hit;
  assign dec_ue     = (dec_syndrome != 8'd0) & ~dec_ce;
  assign dec_poison = (dec_syndrome == PV_ECC_POISON);
  assign dec_data   = dec_data_hit ? (dec_raw ^ dec_flip) : dec_raw;

endmodule
