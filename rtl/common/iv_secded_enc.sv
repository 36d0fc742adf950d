// -----------------------------------------------------------------------------
// iv_secded_enc.sv : extended Hamming SECDED encoder
// -----------------------------------------------------------------------------

module iv_secded_enc #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = $clog2(DATA_W) + 2
) (
    input  logic [ DATA_W-1:0] data,
    output logic [CHECK_W-1:0] check
);

  // Stored check XOR this pattern marks poisoned data. Two flipped check bits
  // leave overall parity even with a nonzero syndrome, so the word always
  // decodes as a double error. Writers of poisoned data read it through the
  // instance.
  localparam logic [CHECK_W-1:0] POISON_FLIP = CHECK_W'(2'b11);

  localparam int HAMMING_W = CHECK_W - 1;

  // ---------------------------------------------------------------------------
  // Code position of each data bit, skipping powers of two
  // ---------------------------------------------------------------------------
  function automatic int data_position(int index);
    int position;
    int placed;
    position = 0;
    placed   = -1;
    while (placed < index) begin
      position++;
      if ((position & (position - 1)) != 0) placed++;
    end
    return position;
  endfunction

  always_comb begin
    logic overall;
    check = '0;
    for (int c = 0; c < HAMMING_W; c++) begin
      for (int d = 0; d < DATA_W; d++) begin
        if (((data_position(d) >> c) & 1) == 1) check[c] = check[c] ^ data[d];
      end
    end
    overall = ^data;
    for (int c = 0; c < HAMMING_W; c++) overall = overall ^ check[c];
    check[CHECK_W-1] = overall;
  end

endmodule
