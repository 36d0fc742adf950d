// -----------------------------------------------------------------------------
// tb_crc32.sv : CRC-32 against zlib vectors
// -----------------------------------------------------------------------------

module tb_crc32;

  localparam logic [31:0] INIT = 32'hFFFF_FFFF;

  logic [ 63:0] key8;
  logic [127:0] key16;
  logic [ 31:0] crc8;
  logic [ 31:0] crc16;
  logic [ 31:0] crc_low;
  logic [ 31:0] crc_chained;

  iv_crc32_bytes #(
      .BYTES(8)
  ) u_crc8 (
      .crc_in (INIT),
      .data   (key8),
      .crc_out(crc8)
  );

  iv_crc32_bytes #(
      .BYTES(16)
  ) u_crc16 (
      .crc_in (INIT),
      .data   (key16),
      .crc_out(crc16)
  );

  // two chained 8-byte stages, as the port pipeline uses them
  iv_crc32_bytes #(
      .BYTES(8)
  ) u_stage0 (
      .crc_in (INIT),
      .data   (key16[63:0]),
      .crc_out(crc_low)
  );

  iv_crc32_bytes #(
      .BYTES(8)
  ) u_stage1 (
      .crc_in (crc_low),
      .data   (key16[127:64]),
      .crc_out(crc_chained)
  );

  initial begin
    string         path;
    string         header;
    int            fd;
    int            width;
    logic  [127:0] key;
    logic  [ 31:0] expected;
    int            checked  [2];
    int            errors;

    errors  = 0;
    checked = '{0, 0};
    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/crc32_vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open %s", path);
      $finish;
    end
    void'($fgets(header, fd));

    while ($fscanf(
        fd, "%d %h %h", width, key, expected
    ) == 3) begin
      if (width == 8) begin
        key8 = key[63:0];
        #1;
        if ((crc8 ^ INIT) !== expected) begin
          $error("8-byte key %h: crc %h, zlib %h", key8, crc8 ^ INIT, expected);
          errors++;
        end
        checked[0]++;
      end else if (width == 16) begin
        key16 = key;
        #1;
        if ((crc16 ^ INIT) !== expected || (crc_chained ^ INIT) !== expected) begin
          $error("16-byte key %h: crc %h, chained %h, zlib %h", key16, crc16 ^ INIT,
                 crc_chained ^ INIT, expected);
          errors++;
        end
        checked[1]++;
      end else begin
        $error("vector width %0d not handled", width);
        errors++;
      end
    end
    $fclose(fd);

    if (checked[0] < 100 || checked[1] < 100) begin
      $error("only %0d and %0d vectors read", checked[0], checked[1]);
      errors++;
    end
    $display("tb_crc32: %0d 8-byte and %0d 16-byte keys, %0d errors", checked[0], checked[1],
             errors);
    if (errors != 0) $error("tb_crc32 failed");
    else $display("tb_crc32 passed");
    $finish;
  end

endmodule
