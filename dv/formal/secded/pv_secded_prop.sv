// Correction and detection of the SECDED code over free data and free error positions
module pv_secded_prop (
    input wire [63:0] data,
    input wire [6:0]  first_pos,   // beat bit flipped by a single or double error
    input wire [6:0]  second_pos,  // second bit of a double error
    input wire        poison
);

  // ENCODE
  wire [71:0] beat_clean;
  wire [71:0] beat_poison;

  pv_secded_enc u_enc (
      .enc_data  (data),
      .enc_poison(1'b0),
      .enc_beat  (beat_clean)
  );

  pv_secded_enc u_enc_poison (
      .enc_data  (data),
      .enc_poison(1'b1),
      .enc_beat  (beat_poison)
  );

  // ERRORS
  wire [71:0] first_flip = 72'd1 << first_pos;
  wire [71:0] second_flip = 72'd1 << second_pos;
  wire [71:0] beat_single = beat_clean ^ first_flip;
  wire [71:0] beat_double = beat_clean ^ first_flip ^ second_flip;
  wire [71:0] beat_sent = poison ? beat_poison : beat_clean;

  always @(*) begin
    assume (first_pos < 7'd72);
    assume (second_pos < 7'd72);
    assume (first_pos != second_pos);
  end

  // DECODE
  wire [63:0] sent_data, single_data, double_data;
  wire sent_ce, single_ce, double_ce;
  wire sent_ue, single_ue, double_ue;
  wire sent_poison, single_poison, double_poison;
  wire [7:0] sent_syndrome, single_syndrome, double_syndrome;

  pv_secded_dec u_dec_sent (
      .dec_beat    (beat_sent),
      .dec_data    (sent_data),
      .dec_ce      (sent_ce),
      .dec_ue      (sent_ue),
      .dec_poison  (sent_poison),
      .dec_syndrome(sent_syndrome)
  );

  pv_secded_dec u_dec_single (
      .dec_beat    (beat_single),
      .dec_data    (single_data),
      .dec_ce      (single_ce),
      .dec_ue      (single_ue),
      .dec_poison  (single_poison),
      .dec_syndrome(single_syndrome)
  );

  pv_secded_dec u_dec_double (
      .dec_beat    (beat_double),
      .dec_data    (double_data),
      .dec_ce      (double_ce),
      .dec_ue      (double_ue),
      .dec_poison  (double_poison),
      .dec_syndrome(double_syndrome)
  );

  always @(*) begin
    // Every single-bit error is corrected
    assert (single_ce && !single_ue && (single_data == data));

    // Every double-bit error is flagged and never corrected
    assert (double_ue && !double_ce);

    // A clean beat passes, and a poisoned one is flagged as poison and never corrected
    assert (!sent_ce && (sent_data == data));
    assert (sent_ue == poison);
    assert (sent_poison == poison);
  end

endmodule
