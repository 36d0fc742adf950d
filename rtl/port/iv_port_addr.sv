// -----------------------------------------------------------------------------
// iv_port_addr.sv : key hash, bucket address and bank select
// -----------------------------------------------------------------------------

module iv_port_addr
  import iv_pkg::*;
#(
    parameter int PORT_INDEX = 0,
    parameter int NUM_BANKS  = 8,
    parameter int SLOTS      = REQ_CREDITS
) (
    input logic clk,
    input logic rst_n,

    // accepted beat, cycle 0
    input logic                     take,
    input logic                     take_beat,
    input logic                     take_last,
    input logic [         ID_W-1:0] take_id,
    input logic [ ENG_OPCODE_W-1:0] take_opcode,
    input logic [       ADDR_W-1:0] take_addr,
    input logic [      TABLE_W-1:0] take_table,
    input logic [  ATOMIC_OP_W-1:0] take_atomic_op,
    input logic                     take_pin,
    input logic [   HREQ_KEY_W-1:0] take_key,
    input logic [$clog2(SLOTS)-1:0] take_slot,
    input logic                     desc_key16,
    input logic [CHAIN_LIMIT_W-1:0] desc_chain_limit_m1,
    input logic [LOG2_BUCKETS_W-1:0] desc_log2_buckets,
    input logic [  LINE_ADDR_W-1:0] desc_base_line,

    // header written into the request buffer at the end of cycle 2
    output logic                             commit_valid,
    output logic         [$clog2(SLOTS)-1:0] commit_slot,
    output logic         [       BANK_W-1:0] commit_bank,
    output iv_req_beat_t                     commit_header
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int SLOT_W = $clog2(SLOTS);
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_POLY = 32'hEDB8_8320;
  localparam int INDEX_W = 32;

  // ---------------------------------------------------------------------------
  // CRC-32 stage as constant XOR masks
  // ---------------------------------------------------------------------------
  // Each 8-byte stage is written as one XOR tree per output bit, because the
  // byte-serial loop synthesizes into a chain too deep for one cycle.
  typedef logic [31:0][31:0] crc_shift_t;
  typedef logic [31:0][63:0] crc_data_t;

  // Run at elaboration only, to form the constant masks, so not covered.
  /* verilator coverage_off */
  function automatic logic [31:0] crc_serial(logic [31:0] crc_in, logic [63:0] data);
    logic [31:0] crc;
    crc = crc_in;
    for (int b = 0; b < 8; b++) begin
      crc = crc ^ {24'b0, data[8*b+:8]};
      for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ CRC_POLY) : (crc >> 1);
    end
    return crc;
  endfunction

  function automatic crc_shift_t crc_shift_masks();
    crc_shift_t masks;
    logic [31:0] column;
    masks = '0;
    for (int j = 0; j < 32; j++) begin
      column = crc_serial(32'(1) << j, '0);
      for (int i = 0; i < 32; i++) masks[i][j] = column[i];
    end
    return masks;
  endfunction

  function automatic crc_data_t crc_data_masks();
    crc_data_t masks;
    logic [31:0] column;
    masks = '0;
    for (int j = 0; j < 64; j++) begin
      column = crc_serial('0, 64'(1) << j);
      for (int i = 0; i < 32; i++) masks[i][j] = column[i];
    end
    return masks;
  endfunction
  /* verilator coverage_on */

  localparam crc_shift_t CRC_SHIFT = crc_shift_masks();
  localparam crc_data_t CRC_DATA = crc_data_masks();

  function automatic logic [31:0] crc_stage(logic [31:0] crc_in, logic [63:0] data);
    logic [31:0] crc;
    for (int i = 0; i < 32; i++) crc[i] = (^(crc_in & CRC_SHIFT[i])) ^ (^(data & CRC_DATA[i]));
    return crc;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 0: checks and descriptor
  // ---------------------------------------------------------------------------
  logic take_hash;

  assign take_hash = is_hash_op(OPCODE_W'(take_opcode));

  // ---------------------------------------------------------------------------
  // Stage 1 registers
  // ---------------------------------------------------------------------------
  logic                      s1_valid;
  logic                      s1_beat;
  logic                      s1_last;
  logic [          ID_W-1:0] s1_id;
  logic [  ENG_OPCODE_W-1:0] s1_opcode;
  logic [        ADDR_W-1:0] s1_addr;
  logic [       TABLE_W-1:0] s1_table;
  logic [   ATOMIC_OP_W-1:0] s1_atomic_op;
  logic                      s1_pin;
  logic [        SLOT_W-1:0] s1_slot;
  logic                      s1_hash;
  logic                      s1_key16;
  logic [ CHAIN_LIMIT_W-1:0] s1_chain_limit_m1;
  logic [LOG2_BUCKETS_W-1:0] s1_log2_buckets;
  logic [   LINE_ADDR_W-1:0] s1_base_line;
  logic [    HREQ_KEY_W-1:0] s1_key;

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= take;
  end

  // The key is loaded without an enable so that the data pins see a register
  // and nothing else.
  always_ff @(posedge clk) begin
    s1_key <= take_key;
  end

  always_ff @(posedge clk) begin
    if (take) begin
      s1_beat           <= take_beat;
      s1_last           <= take_last;
      s1_id             <= take_id;
      s1_opcode         <= take_opcode;
      s1_addr           <= take_addr;
      s1_table          <= take_table;
      s1_atomic_op      <= take_atomic_op;
      s1_pin            <= take_pin;
      s1_slot           <= take_slot;
      s1_hash           <= take_hash && !take_beat;
      s1_key16          <= desc_key16;
      s1_chain_limit_m1 <= desc_chain_limit_m1;
      s1_log2_buckets   <= desc_log2_buckets;
      s1_base_line      <= desc_base_line;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: two CRC stages, final inversion and bucket mask
  // ---------------------------------------------------------------------------
  logic [       31:0] crc_low;
  logic [       31:0] crc_high;
  logic [       31:0] crc_final;
  logic [INDEX_W-1:0] index_mask;
  logic [INDEX_W-1:0] bucket_index;

  assign crc_low      = crc_stage(CRC_INIT, s1_key[63:0]);
  assign crc_high     = crc_stage(crc_low, s1_key[127:64]);
  assign crc_final    = (s1_key16 ? crc_high : crc_low) ^ CRC_INIT;
  assign index_mask   = ~({INDEX_W{1'b1}} << s1_log2_buckets);
  assign bucket_index = crc_final & index_mask;

  // ---------------------------------------------------------------------------
  // Stage 2 registers
  // ---------------------------------------------------------------------------
  logic                    s2_valid;
  logic                    s2_beat;
  logic                    s2_last;
  logic [        ID_W-1:0] s2_id;
  logic [ENG_OPCODE_W-1:0] s2_opcode;
  logic [      ADDR_W-1:0] s2_addr;
  logic [     TABLE_W-1:0] s2_table;
  logic [ ATOMIC_OP_W-1:0] s2_atomic_op;
  logic                    s2_pin;
  logic [      SLOT_W-1:0] s2_slot;
  logic                    s2_hash;
  logic                    s2_key16;
  logic [CHAIN_LIMIT_W-1:0] s2_chain_limit_m1;
  logic [ LINE_ADDR_W-1:0] s2_base_line;
  logic [     INDEX_W-1:0] s2_index;

  always_ff @(posedge clk) begin
    if (!rst_n) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_beat           <= s1_beat;
      s2_last           <= s1_last;
      s2_id             <= s1_id;
      s2_opcode         <= s1_opcode;
      s2_addr           <= s1_addr;
      s2_table          <= s1_table;
      s2_atomic_op      <= s1_atomic_op;
      s2_pin            <= s1_pin;
      s2_slot           <= s1_slot;
      s2_hash           <= s1_hash;
      s2_key16          <= s1_key16;
      s2_chain_limit_m1 <= s1_chain_limit_m1;
      s2_base_line      <= s1_base_line;
      s2_index          <= bucket_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: bucket address add, alone in its stage for timing
  // ---------------------------------------------------------------------------
  logic [LINE_ADDR_W-1:0] bucket_line;
  logic [LINE_ADDR_W-1:0] line;

  assign bucket_line  = s2_base_line + LINE_ADDR_W'(s2_index);
  assign line         = s2_hash ? bucket_line : s2_addr[ADDR_W-1:LINE_OFF_W];

  assign commit_valid = s2_valid;
  assign commit_slot  = s2_slot;
  assign commit_bank  = BANK_W'(line[BANK_BITS-1:0]);

  always_comb begin
    commit_header                = '0;
    commit_header.src            = SRC_W'(PORT_INDEX);
    commit_header.id             = s2_id;
    commit_header.opcode         = iv_opcode_e'({1'b0, s2_opcode});
    commit_header.line           = line;
    commit_header.offset         = s2_addr[LINE_OFF_W-1:0];
    commit_header.atomic_op      = iv_atomic_e'(s2_atomic_op);
    commit_header.table_id       = s2_table;
    commit_header.key16          = s2_key16;
    commit_header.chain_limit_m1 = s2_chain_limit_m1;
    commit_header.pin            = s2_pin;
    commit_header.strobe         = '1;
    commit_header.beat           = s2_beat;
    commit_header.last           = s2_last;
  end

endmodule
