// -----------------------------------------------------------------------------
// tb_secded.sv : SECDED exhaustive single and double error test
// -----------------------------------------------------------------------------

module tb_secded_lane #(
    parameter int DATA_W = 64
) (
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int CHECK_W = $clog2(DATA_W) + 2;
  localparam int CODE_W = DATA_W + CHECK_W;
  localparam int WORDS = 12;

  logic [ DATA_W-1:0] enc_data;
  logic [CHECK_W-1:0] enc_check;
  logic [ DATA_W-1:0] dec_data_in;
  logic [CHECK_W-1:0] dec_check_in;
  logic [ DATA_W-1:0] dec_data_out;
  logic               single_error;
  logic               double_error;

  iv_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  localparam int BEAT_WORDS = 4;
  localparam int BEATS = 64;

  logic [BEAT_WORDS*DATA_W-1:0] beat_data;
  logic [    BEAT_WORDS-1:0] beat_poison;
  logic [BEAT_WORDS*CODE_W-1:0] beat_code;

  iv_secded_beat_enc #(
      .WORDS (BEAT_WORDS),
      .WORD_W(DATA_W)
  ) u_beat_enc (
      .data  (beat_data),
      .poison(beat_poison),
      .code  (beat_code)
  );

  iv_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data_in     (dec_data_in),
      .check_in    (dec_check_in),
      .data_out    (dec_data_out),
      .single_error(single_error),
      .double_error(double_error)
  );

  // ---------------------------------------------------------------------------
  // Reference encoder
  // ---------------------------------------------------------------------------
  // Check bits are the XOR of the code positions of every set data bit, and
  // the top bit is the parity of the whole word.
  function automatic logic [CHECK_W-1:0] reference_check(logic [DATA_W-1:0] data);
    int position;
    int syndrome;
    int index;
    logic [CHECK_W-1:0] check;
    syndrome = 0;
    index    = 0;
    position = 1;
    while (index < DATA_W) begin
      if ((position & (position - 1)) != 0) begin
        if (data[index]) syndrome = syndrome ^ position;
        index++;
      end
      position++;
    end
    check = CHECK_W'(syndrome);
    check[CHECK_W-1] = (^data) ^ (^check[CHECK_W-2:0]);
    return check;
  endfunction

  task automatic decode(input logic [CODE_W-1:0] code);
    {dec_check_in, dec_data_in} = code;
    #1;
  endtask

  initial begin
    logic [DATA_W-1:0] data;
    logic [CHECK_W-1:0] check;
    logic [CODE_W-1:0] code;
    int singles;
    int doubles;
    errors  = 0;
    done    = 1'b0;
    singles = 0;
    doubles = 0;
    wait (start);
    for (int w = 0; w < WORDS; w++) begin
      if (w == 0) data = '0;
      else if (w == 1) data = '1;
      else for (int b = 0; b < DATA_W; b += 32) data[b+:32] = $urandom;

      // encoder against the reference
      enc_data = data;
      #1;
      check = enc_check;
      if (check !== reference_check(data)) begin
        $error("W%0d: check %h, reference %h for %h", DATA_W, check, reference_check(data), data);
        errors++;
      end
      code = {check, data};

      // clean word
      decode(code);
      if (single_error || double_error || dec_data_out !== data) begin
        $error("W%0d: clean word flagged or changed", DATA_W);
        errors++;
      end

      // every single flip is corrected
      for (int i = 0; i < CODE_W; i++) begin
        decode(code ^ (CODE_W'(1) << i));
        singles++;
        if (!single_error || double_error || dec_data_out !== data) begin
          $error("W%0d: flip of bit %0d gave single %0b double %0b data %h", DATA_W, i,
                 single_error, double_error, dec_data_out);
          errors++;
        end
      end

      // every double flip is detected and never called single
      for (int i = 0; i < CODE_W; i++) begin
        for (int j = i + 1; j < CODE_W; j++) begin
          decode(code ^ (CODE_W'(1) << i) ^ (CODE_W'(1) << j));
          doubles++;
          if (single_error || !double_error) begin
            $error("W%0d: flips %0d and %0d gave single %0b double %0b", DATA_W, i, j,
                   single_error, double_error);
            errors++;
          end
        end
      end

      // poison pattern
      decode({check ^ u_enc.POISON_FLIP, data});
      if (single_error || !double_error) begin
        $error("W%0d: poisoned word not reported as double error", DATA_W);
        errors++;
      end
    end

    // beat encoder against the reference, poison inverting the two low check bits
    for (int n = 0; n < BEATS; n++) begin
      for (int b = 0; b < BEAT_WORDS * DATA_W; b += 32) beat_data[b+:32] = $urandom;
      beat_poison = BEAT_WORDS'(n);
      #1;
      for (int w = 0; w < BEAT_WORDS; w++) begin
        data  = beat_data[w*DATA_W+:DATA_W];
        check = reference_check(data) ^ (beat_poison[w] ? CHECK_W'(2'b11) : '0);
        if (beat_code[w*CODE_W+:CODE_W] !== {check, data}) begin
          $error("W%0d: beat %0d word %0d code %h, reference %h", DATA_W, n, w,
                 beat_code[w*CODE_W+:CODE_W], {check, data});
          errors++;
        end
        decode(beat_code[w*CODE_W+:CODE_W]);
        if (single_error || (double_error != beat_poison[w])) begin
          $error("W%0d: beat %0d word %0d poison %0b decoded single %0b double %0b", DATA_W, n,
                 w, beat_poison[w], single_error, double_error);
          errors++;
        end
      end
    end

    $display("tb_secded W%0d: %0d single and %0d double flips, %0d beats, %0d errors", DATA_W,
             singles, doubles, BEATS, errors);
    done = 1'b1;
  end

endmodule

module tb_secded;

  logic start;
  logic done  [2];
  int   errors[2];

  tb_secded_lane #(
      .DATA_W(64)
  ) u_w64 (
      .start (start),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_secded_lane #(
      .DATA_W(27)
  ) u_w27 (
      .start (start),
      .done  (done[1]),
      .errors(errors[1])
  );

  initial begin
    start = 1'b0;
    #10 start = 1'b1;
    wait (done[0] && done[1]);
    if (errors[0] + errors[1] != 0) $error("tb_secded failed");
    else $display("tb_secded passed");
    $finish;
  end

endmodule
