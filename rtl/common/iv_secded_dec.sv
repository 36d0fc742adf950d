// -----------------------------------------------------------------------------
// iv_secded_dec.sv : extended Hamming SECDED decoder
// -----------------------------------------------------------------------------

module iv_secded_dec #(
    parameter  int DATA_W  = 64,
    localparam int CHECK_W = $clog2(DATA_W) + 2
) (
    input  logic [ DATA_W-1:0] data_in,
    input  logic [CHECK_W-1:0] check_in,
    output logic [ DATA_W-1:0] data_out,
    output logic               single_error,
    output logic               double_error
);

  localparam int HAMMING_W = CHECK_W - 1;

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

  localparam int LAST_POSITION = data_position(DATA_W - 1);

  logic [HAMMING_W-1:0] syndrome;
  logic                 parity;
  logic                 syndrome_zero;
  logic                 syndrome_check;
  logic                 syndrome_valid;

  // ---------------------------------------------------------------------------
  // Syndrome and overall parity
  // ---------------------------------------------------------------------------
  always_comb begin
    syndrome = check_in[HAMMING_W-1:0];
    for (int c = 0; c < HAMMING_W; c++) begin
      for (int d = 0; d < DATA_W; d++) begin
        if (((data_position(d) >> c) & 1) == 1) syndrome[c] = syndrome[c] ^ data_in[d];
      end
    end
  end

  assign parity         = (^data_in) ^ (^check_in);
  assign syndrome_zero  = (syndrome == '0);
  assign syndrome_check = ((syndrome & (syndrome - 1'b1)) == '0);
  assign syndrome_valid = (32'(syndrome) <= LAST_POSITION);

  // ---------------------------------------------------------------------------
  // Classification
  // ---------------------------------------------------------------------------
  // An odd error whose syndrome points past the last code position cannot be
  // a single flip, so it is reported as uncorrectable.
  always_comb begin
    single_error = 1'b0;
    double_error = 1'b0;
    if (parity) begin
      if (syndrome_zero || syndrome_check || syndrome_valid) single_error = 1'b1;
      else double_error = 1'b1;
    end else if (!syndrome_zero) begin
      double_error = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Correction
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int d = 0; d < DATA_W; d++) begin
      data_out[d] = data_in[d] ^ (parity && (32'(syndrome) == data_position(d)));
    end
  end

endmodule
