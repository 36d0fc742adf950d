// -----------------------------------------------------------------------------
// iv_hash_decide.sv : bucket parse, key compare and pass decision
// -----------------------------------------------------------------------------

module iv_hash_decide
  import iv_pkg::*;
  import iv_hash_pkg::*;
#(
    parameter int NUM_BANKS = 8
) (
    input  iv_hash_pass_t pass,
    output iv_hash_mid_t  mid
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int SLOT_LSB = 8 * BKT_SLOT_OFF;
  localparam int SLOT8_W = 8 * BKT_SLOT8_BYTES;
  localparam int SLOT16_W = 8 * BKT_SLOT16_BYTES;
  localparam int KEY8_W = 8 * BKT_KEY8_BYTES;
  localparam int MAX_SLOTS = BKT_SLOTS8;
  localparam int SLOT16_INDEX_W = $clog2(BKT_SLOTS16);

  typedef logic [MAX_SLOTS-1:0] slots_t;
  typedef logic [BEATS_PER_LINE-1:0] beats_t;

  // beats that hold any of the bucket bytes first to first + bytes - 1
  function automatic beats_t span_beats(int first, int bytes);
    beats_t beats;
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      beats[b] = (first < (b + 1) * BEAT_BYTES) && (first + bytes > b * BEAT_BYTES);
    end
    return beats;
  endfunction

  localparam beats_t HEADER_BEATS = span_beats(0, BKT_SLOT_OFF);
  localparam beats_t ALL_BEATS = '1;

  // ---------------------------------------------------------------------------
  // Header fields
  // ---------------------------------------------------------------------------
  logic [ BKT_NEXT_W-1:0] next_addr;
  logic [LINE_ADDR_W-1:0] next_line;
  logic [ HASH_VER_W-1:0] version_old;
  logic [ BKT_SLOTS8-1:0] occupancy;
  logic                   next_nonzero;
  logic                   poisoned;

  assign next_addr    = pass.data[BKT_NEXT_LSB+:BKT_NEXT_W];
  assign next_line    = next_addr[BKT_NEXT_W-1:LINE_OFF_W];
  assign version_old  = pass.data[BKT_VERSION_LSB+:HASH_VER_W];
  assign occupancy    = pass.data[BKT_OCC_LSB+:BKT_SLOTS8];
  assign next_nonzero = |next_addr;
  assign poisoned     = |pass.poison;

  // ---------------------------------------------------------------------------
  // Slot fields of both layouts
  // ---------------------------------------------------------------------------
  logic [      KEY8_W-1:0] key8     [ BKT_SLOTS8];
  logic [HASH_VALUE_W-1:0] payload8 [ BKT_SLOTS8];
  logic [  HASH_KEY_W-1:0] key16    [BKT_SLOTS16];
  logic [HASH_VALUE_W-1:0] payload16[BKT_SLOTS16];

  always_comb begin
    for (int i = 0; i < BKT_SLOTS8; i++) begin
      key8[i]     = pass.data[SLOT_LSB+i*SLOT8_W+:KEY8_W];
      payload8[i] = pass.data[SLOT_LSB+i*SLOT8_W+KEY8_W+:HASH_VALUE_W];
    end
    for (int i = 0; i < BKT_SLOTS16; i++) begin
      key16[i]     = pass.data[SLOT_LSB+i*SLOT16_W+:HASH_KEY_W];
      payload16[i] = pass.data[SLOT_LSB+i*SLOT16_W+HASH_KEY_W+:HASH_VALUE_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Parallel compare and free slots
  // ---------------------------------------------------------------------------
  slots_t                    used;
  slots_t                    match;
  slots_t                    free;
  logic                      hit;
  logic                      any_free;
  logic   [ HASH_SLOT_W-1:0] hit_slot;
  logic   [ HASH_SLOT_W-1:0] first_free;
  logic   [HASH_VALUE_W-1:0] payload_old;

  slots_t                    key_equal;

  always_comb begin
    key_equal = '0;
    if (pass.key16) begin
      used = {1'b0, occupancy[BKT_SLOTS16-1:0]};
      for (int i = 0; i < BKT_SLOTS16; i++) key_equal[i] = (key16[i] == pass.key);
    end else begin
      used = occupancy[BKT_SLOTS8-1:0];
      for (int i = 0; i < BKT_SLOTS8; i++) key_equal[i] = (key8[i] == pass.key[KEY8_W-1:0]);
    end
    match    = key_equal & used;
    free     = pass.key16 ? {1'b0, ~used[BKT_SLOTS16-1:0]} : ~used;
    hit      = |match;
    any_free = |free;

    hit_slot = '0;
    for (int i = MAX_SLOTS - 1; i >= 0; i--) begin
      if (match[i]) hit_slot = HASH_SLOT_W'(i);
    end
    first_free = '0;
    for (int i = MAX_SLOTS - 1; i >= 0; i--) begin
      if (free[i]) first_free = HASH_SLOT_W'(i);
    end

    if (pass.key16) begin
      payload_old = payload16[hit_slot[SLOT16_INDEX_W-1:0]];
    end else begin
      payload_old = payload8[0];
      for (int i = 1; i < BKT_SLOTS8; i++) begin
        if (hit_slot == HASH_SLOT_W'(i)) payload_old = payload8[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walk context
  // ---------------------------------------------------------------------------
  logic                   updating;
  logic                   at_limit;
  logic                   follow;
  logic                   free_valid_out;
  logic [LINE_ADDR_W-1:0] free_line_out;
  logic [HASH_SLOT_W-1:0] free_slot_out;

  assign updating       = (pass.opcode == OP_INSERT) || (pass.opcode == OP_UPSERT_ADD);
  assign at_limit       = (pass.depth >= pass.chain_limit_m1);
  assign follow         = !hit && next_nonzero && !at_limit;
  assign free_valid_out = pass.free_valid || any_free;
  assign free_line_out  = pass.free_valid ? pass.free_line : pass.line;
  assign free_slot_out  = pass.free_valid ? pass.free_slot : first_free;

  // ---------------------------------------------------------------------------
  // Pointer checks, finished in the add stage
  // ---------------------------------------------------------------------------
  logic [LINE_ADDR_W:0] next_offset;

  assign next_offset = {1'b0, next_line} - {1'b0, pass.ovf_base_line};

  // ---------------------------------------------------------------------------
  // Slot writes
  // ---------------------------------------------------------------------------
  // Insert writes the key, value and occupancy bit of one slot. The version
  // field is bumped in the add stage.
  logic   [ HASH_SLOT_W-1:0] write_slot;
  logic   [    BUCKET_W-1:0] inserted;
  logic   [    BUCKET_W-1:0] deleted;
  logic   [    BUCKET_W-1:0] linked;
  logic   [    BUCKET_W-1:0] fresh;
  beats_t                    insert_beats;
  beats_t                    add_beats;

  assign write_slot = (pass.mode == HASH_FILL) ? pass.free_slot : first_free;

  always_comb begin
    inserted = pass.data;
    if (pass.key16) begin
      inserted[SLOT_LSB+int'(write_slot[SLOT16_INDEX_W-1:0])*SLOT16_W+:HASH_KEY_W] = pass.key;
      inserted[SLOT_LSB+int'(write_slot[SLOT16_INDEX_W-1:0])*SLOT16_W+HASH_KEY_W+:HASH_VALUE_W] =
          pass.value;
    end else begin
      inserted[SLOT_LSB+int'(write_slot)*SLOT8_W+:KEY8_W] = pass.key[KEY8_W-1:0];
      inserted[SLOT_LSB+int'(write_slot)*SLOT8_W+KEY8_W+:HASH_VALUE_W] = pass.value;
    end
    inserted[BKT_OCC_LSB+int'(write_slot)] = 1'b1;

    deleted = pass.data;
    deleted[BKT_OCC_LSB+int'(hit_slot)] = 1'b0;

    linked = pass.data;
    linked[BKT_NEXT_LSB+:BKT_NEXT_W] = {pass.link_line, {LINE_OFF_W{1'b0}}};

    fresh = '0;
    fresh[BKT_VERSION_LSB+:HASH_VER_W] = HASH_VER_W'(1);
    fresh[BKT_OCC_LSB] = 1'b1;
    if (pass.key16) begin
      fresh[SLOT_LSB+:HASH_KEY_W] = pass.key;
      fresh[SLOT_LSB+HASH_KEY_W+:HASH_VALUE_W] = pass.value;
    end else begin
      fresh[SLOT_LSB+:KEY8_W] = pass.key[KEY8_W-1:0];
      fresh[SLOT_LSB+KEY8_W+:HASH_VALUE_W] = pass.value;
    end
  end

  // payload byte of the hit slot
  int add_byte;

  assign add_byte = pass.key16 ?
      BKT_SLOT_OFF + int'(hit_slot[SLOT16_INDEX_W-1:0]) * BKT_SLOT16_BYTES + BKT_KEY16_BYTES :
      BKT_SLOT_OFF + int'(hit_slot) * BKT_SLOT8_BYTES + BKT_KEY8_BYTES;

  // Beats written by an insert and an upsert-add, the header beats always.
  // A slot number past the last slot takes the last slot's beats.
  beats_t insert_slot_beats;
  beats_t add_slot_beats;

  always_comb begin
    insert_slot_beats = '0;
    add_slot_beats    = '0;
    if (pass.key16) begin
      for (int i = 0; i < BKT_SLOTS16; i++) begin
        if (write_slot[SLOT16_INDEX_W-1:0] >= SLOT16_INDEX_W'(i)) begin
          insert_slot_beats = span_beats(BKT_SLOT_OFF + i * BKT_SLOT16_BYTES, BKT_SLOT16_BYTES);
        end
        if (hit_slot[SLOT16_INDEX_W-1:0] >= SLOT16_INDEX_W'(i)) begin
          add_slot_beats =
              span_beats(BKT_SLOT_OFF + i * BKT_SLOT16_BYTES + BKT_KEY16_BYTES, BKT_VALUE_BYTES);
        end
      end
    end else begin
      for (int i = 0; i < BKT_SLOTS8; i++) begin
        if (write_slot >= HASH_SLOT_W'(i)) begin
          insert_slot_beats = span_beats(BKT_SLOT_OFF + i * BKT_SLOT8_BYTES, BKT_SLOT8_BYTES);
        end
        if (hit_slot >= HASH_SLOT_W'(i)) begin
          add_slot_beats =
              span_beats(BKT_SLOT_OFF + i * BKT_SLOT8_BYTES + BKT_KEY8_BYTES, BKT_VALUE_BYTES);
        end
      end
    end
  end

  assign insert_beats = HEADER_BEATS | insert_slot_beats;
  assign add_beats    = HEADER_BEATS | add_slot_beats;

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  always_comb begin
    mid = '0;
    mid.tag = pass.tag;
    mid.kind = HASH_DONE;
    mid.result = RES_POISON;
    mid.delta = pass.value;
    mid.version_select = HASH_VER_ZERO;
    mid.version_old = version_old;
    mid.bucket_line = pass.line;
    mid.line = pass.line;
    mid.depth = pass.depth;
    mid.free_valid = free_valid_out;
    mid.free_line = free_line_out;
    mid.free_slot = free_slot_out;
    mid.data = pass.data;
    mid.next_misplaced  = (next_addr[LINE_OFF_W-1:0] != '0) ||
                          (next_line[BANK_BITS-1:0] != pass.line[BANK_BITS-1:0]);
    mid.next_below_base = next_offset[LINE_ADDR_W];
    mid.next_offset = next_offset[LINE_ADDR_W-1:0];
    mid.ovf_lines = pass.ovf_lines;

    if (poisoned) begin
      // result stays POISON with nothing written

    end else if (pass.mode == HASH_FILL) begin
      mid.result         = RES_INSERTED;
      mid.payload        = pass.value;
      mid.version_select = HASH_VER_INCR;
      mid.bump_version   = 1'b1;
      mid.write_beats    = insert_beats;
      mid.data           = inserted;

    end else if (pass.mode == HASH_LINK) begin
      mid.result         = RES_INSERTED;
      mid.payload        = pass.value;
      mid.version_select = HASH_VER_ONE;
      mid.bump_version   = 1'b1;
      mid.write_beats    = HEADER_BEATS;
      mid.data           = linked;

    end else if (hit) begin
      mid.payload = payload_old;
      unique case (pass.opcode)
        OP_INSERT: begin
          mid.result         = RES_EXISTS;
          mid.version_select = HASH_VER_OLD;
        end
        OP_UPSERT_ADD: begin
          mid.result         = RES_HIT;
          mid.add            = 1'b1;
          mid.version_select = HASH_VER_INCR;
          mid.bump_version   = 1'b1;
          mid.write_beats    = add_beats;
          for (int p = 0; p < HASH_ADD_POSITIONS; p++) begin
            mid.add_position[p] = (HASH_ADD_BYTE[p] == add_byte);
          end
        end
        OP_DELETE: begin
          mid.result         = RES_HIT;
          mid.version_select = HASH_VER_INCR;
          mid.bump_version   = 1'b1;
          mid.write_beats    = HEADER_BEATS;
          mid.data           = deleted;
        end
        default: begin
          mid.result         = RES_HIT;
          mid.version_select = HASH_VER_OLD;
        end
      endcase

    end else if (follow) begin
      mid.kind       = HASH_NEXT;
      mid.result     = RES_OK;
      mid.line       = next_line;
      mid.depth      = pass.depth + HASH_DEPTH_W'(1);
      mid.check_next = 1'b1;

    end else if (!updating) begin
      mid.result = RES_MISS;

    end else if (pass.free_valid) begin
      mid.kind   = HASH_REVISIT;
      mid.result = RES_OK;
      mid.line   = pass.free_line;

    end else if (any_free) begin
      mid.result         = RES_INSERTED;
      mid.payload        = pass.value;
      mid.version_select = HASH_VER_INCR;
      mid.bump_version   = 1'b1;
      mid.write_beats    = insert_beats;
      mid.data           = inserted;

    end else if (!at_limit) begin
      mid.kind        = HASH_NEW_BUCKET;
      mid.result      = RES_OK;
      mid.write_beats = ALL_BEATS;
      mid.data        = fresh;

    end else begin
      mid.result = RES_CHAIN_LIMIT;
    end
  end

endmodule
