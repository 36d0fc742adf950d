// -----------------------------------------------------------------------------
// iv_crc32_bytes.sv : combinational reflected CRC-32 step
// -----------------------------------------------------------------------------

module iv_crc32_bytes #(
    parameter int BYTES = 8
) (
    input  logic [       31:0] crc_in,
    input  logic [8*BYTES-1:0] data,
    output logic [       31:0] crc_out
);

  localparam logic [31:0] POLY = 32'hEDB8_8320;

  // Byte 0 enters first, least significant bit first. Init and final
  // inversion are left to the caller so that two instances can chain.
  always_comb begin
    logic [31:0] crc;
    crc = crc_in;
    for (int b = 0; b < BYTES; b++) begin
      crc = crc ^ {24'b0, data[8*b+:8]};
      for (int k = 0; k < 8; k++) begin
        crc = crc[0] ? ((crc >> 1) ^ POLY) : (crc >> 1);
      end
    end
    crc_out = crc;
  end

endmodule
