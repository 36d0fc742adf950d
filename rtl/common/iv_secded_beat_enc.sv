// -----------------------------------------------------------------------------
// iv_secded_beat_enc.sv : SECDED encoder for a beat of words
// -----------------------------------------------------------------------------

module iv_secded_beat_enc #(
    parameter  int WORDS   = 4,
    parameter  int WORD_W  = 64,
    localparam int CHECK_W = $clog2(WORD_W) + 2,
    localparam int CODE_W  = WORD_W + CHECK_W
) (
    input  logic [WORDS*WORD_W-1:0] data,
    input  logic [       WORDS-1:0] poison,
    output logic [WORDS*CODE_W-1:0] code
);

  // A poisoned word is stored with the encoder's poison pattern on its check
  // bits, so every later read decodes it as a double error.
  for (genvar i = 0; i < WORDS; i++) begin : g_word
    logic [CHECK_W-1:0] check;

    iv_secded_enc #(
        .DATA_W(WORD_W)
    ) u_enc (
        .data (data[i*WORD_W+:WORD_W]),
        .check(check)
    );

    assign code[i*CODE_W+:CODE_W] = {
      poison[i] ? (check ^ u_enc.POISON_FLIP) : check, data[i*WORD_W+:WORD_W]
    };
  end

endmodule
