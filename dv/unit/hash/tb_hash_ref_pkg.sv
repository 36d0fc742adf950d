// -----------------------------------------------------------------------------
// tb_hash_ref_pkg.sv : bucket reference model for the hash bench
// -----------------------------------------------------------------------------

package tb_hash_ref_pkg;
  import iv_pkg::*;
  import iv_hash_pkg::*;

  typedef logic [BUCKET_W-1:0] bucket_t;
  typedef longint unsigned u64_t;

  // ---------------------------------------------------------------------------
  // Little-endian byte fields
  // ---------------------------------------------------------------------------
  function automatic logic [127:0] get_field(bucket_t bucket, int offset, int bytes);
    logic [127:0] value = '0;
    for (int i = 0; i < bytes; i++) value[8*i+:8] = bucket[8*(offset+i)+:8];
    return value;
  endfunction

  function automatic bucket_t put_field(bucket_t bucket, int offset, int bytes,
                                        logic [127:0] value);
    bucket_t result = bucket;
    for (int i = 0; i < bytes; i++) result[8*(offset+i)+:8] = value[8*i+:8];
    return result;
  endfunction

  function automatic int slot_count(logic key16);
    return key16 ? 2 : 3;
  endfunction

  function automatic int slot_size(logic key16);
    return key16 ? 24 : 16;
  endfunction

  function automatic int key_size(logic key16);
    return key16 ? 16 : 8;
  endfunction

  function automatic int slot_start(logic key16, int slot);
    return 16 + slot * slot_size(key16);
  endfunction

  function automatic bit occupied(bucket_t bucket, int slot);
    return bucket[8*12+slot];
  endfunction

  function automatic bit key_equal(bucket_t bucket, logic key16, int slot, logic [127:0] key);
    return get_field(bucket, slot_start(key16, slot), key_size(key16)) ==
        (key16 ? key : {64'd0, key[63:0]});
  endfunction

  function automatic u64_t payload_of(bucket_t bucket, logic key16, int slot);
    return u64_t'(get_field(bucket, slot_start(key16, slot) + key_size(key16), 8));
  endfunction

  function automatic logic [31:0] version_of(bucket_t bucket);
    return get_field(bucket, 8, 4) [31:0];
  endfunction

  function automatic u64_t next_of(bucket_t bucket);
    return u64_t'(get_field(bucket, 0, 5));
  endfunction

  function automatic bucket_t bump_version(bucket_t bucket);
    return put_field(bucket, 8, 4, 128'(version_of(bucket) + 32'd1));
  endfunction

  function automatic bucket_t write_slot(bucket_t bucket, logic key16, int slot, logic [127:0] key,
                                         u64_t value);
    bucket_t result = put_field(bucket, slot_start(key16, slot), key_size(key16), key);
    result = put_field(result, slot_start(key16, slot) + key_size(key16), 8, 128'(value));
    result[8*12+slot] = 1'b1;
    return result;
  endfunction

  function automatic bucket_t new_bucket(logic key16, logic [127:0] key, u64_t value);
    bucket_t result = '0;
    result = put_field(result, 8, 4, 128'd1);
    return write_slot(result, key16, 0, key, value);
  endfunction

  // beats touched when bytes [first, last] of a slot change, header included
  function automatic logic [1:0] beats_of(int first, int last);
    return {last >= 32, 1'b1};
  endfunction

  function automatic bit pointer_corrupt(u64_t next, logic [LINE_ADDR_W-1:0] bucket_line,
                                         u64_t ovf_base, u64_t ovf_lines, int num_banks);
    u64_t line = next >> 6;
    if ((next & 64'h3f) != 0) return 1;
    if ((line % u64_t'(num_banks)) != (u64_t'(bucket_line) % u64_t'(num_banks))) return 1;
    if (line < ovf_base) return 1;
    if (line >= ovf_base + ovf_lines) return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // One pass, as the engine contract defines it
  // ---------------------------------------------------------------------------
  typedef struct {
    iv_hash_dec_t dec;
    bit           corrupt;
  } expect_t;

  function automatic expect_t ref_pass(iv_hash_pass_t pass, int num_banks);
    expect_t        e;
    bucket_t        bucket = pass.data;
    int             slots = slot_count(pass.key16);
    int             hit = -1;
    int             first_free = -1;
    u64_t           next = next_of(bucket);
    logic    [31:0] version = version_of(bucket);
    bit             updating = (pass.opcode == OP_INSERT) || (pass.opcode == OP_UPSERT_ADD);
    int             slot;

    for (int s = slots - 1; s >= 0; s--) begin
      if (occupied(bucket, s) && key_equal(bucket, pass.key16, s, pass.key)) hit = s;
      if (!occupied(bucket, s)) first_free = s;
    end

    e.corrupt = 0;
    e.dec = '0;
    e.dec.tag = pass.tag;
    e.dec.kind = HASH_DONE;
    e.dec.line = pass.line;
    e.dec.depth = pass.depth;
    e.dec.free_valid = pass.free_valid || (first_free >= 0);
    e.dec.free_line = pass.free_valid ? pass.free_line : pass.line;
    e.dec.free_slot   = pass.free_valid ? pass.free_slot :
                        (first_free >= 0 ? HASH_SLOT_W'(first_free) : '0);

    if (pass.poison != 0) begin
      e.dec.result = RES_POISON;
      return e;
    end

    if (pass.mode == HASH_FILL || pass.mode == HASH_LINK) begin
      e.dec.result  = RES_INSERTED;
      e.dec.payload = pass.value;
      if (pass.mode == HASH_FILL) begin
        slot = int'(pass.free_slot);
        e.dec.data = bump_version(write_slot(bucket, pass.key16, slot, pass.key, pass.value));
        e.dec.version = version + 32'd1;
        e.dec.write_beats = beats_of(slot_start(pass.key16, slot),
                                     slot_start(pass.key16, slot) + slot_size(pass.key16) - 1);
      end else begin
        e.dec.data = bump_version(put_field(bucket, 0, 5, 128'({pass.link_line, 6'd0})));
        e.dec.version = 32'd1;
        e.dec.write_beats = 2'b01;
      end
      return e;
    end

    if (hit >= 0) begin
      u64_t old_payload = payload_of(bucket, pass.key16, hit);
      int   payload_byte = slot_start(pass.key16, hit) + key_size(pass.key16);
      case (pass.opcode)
        OP_PROBE: begin
          e.dec.result  = RES_HIT;
          e.dec.payload = old_payload;
          e.dec.version = version;
        end
        OP_INSERT: begin
          e.dec.result  = RES_EXISTS;
          e.dec.payload = old_payload;
          e.dec.version = version;
        end
        OP_UPSERT_ADD: begin
          u64_t sum = old_payload + u64_t'(pass.value);
          e.dec.result      = RES_HIT;
          e.dec.payload     = sum;
          e.dec.version     = version + 32'd1;
          e.dec.data        = bump_version(put_field(bucket, payload_byte, 8, 128'(sum)));
          e.dec.write_beats = beats_of(payload_byte, payload_byte + 7);
        end
        default: begin
          bucket_t cleared = bucket;
          cleared[8*12+hit] = 1'b0;
          e.dec.result      = RES_HIT;
          e.dec.payload     = old_payload;
          e.dec.version     = version + 32'd1;
          e.dec.data        = bump_version(cleared);
          e.dec.write_beats = 2'b01;
        end
      endcase
      return e;
    end

    if (next != 0 && pass.depth < pass.chain_limit_m1) begin
      if (pointer_corrupt(
              next, pass.line, u64_t'(pass.ovf_base_line), u64_t'(pass.ovf_lines), num_banks
          )) begin
        e.corrupt    = 1;
        e.dec.result = RES_POISON;
      end else begin
        e.dec.kind   = HASH_NEXT;
        e.dec.result = RES_OK;
        e.dec.line   = LINE_ADDR_W'(next >> 6);
        e.dec.depth  = pass.depth + 1;
      end
      return e;
    end

    if (!updating) begin
      e.dec.result = RES_MISS;
    end else if (pass.free_valid) begin
      e.dec.kind   = HASH_REVISIT;
      e.dec.result = RES_OK;
      e.dec.line   = pass.free_line;
    end else if (first_free >= 0) begin
      e.dec.result = RES_INSERTED;
      e.dec.payload = pass.value;
      e.dec.version = version + 32'd1;
      e.dec.data = bump_version(write_slot(bucket, pass.key16, first_free, pass.key, pass.value));
      e.dec.write_beats = beats_of(
          slot_start(
              pass.key16, first_free
          ),
          slot_start(
              pass.key16, first_free
          ) + slot_size(
              pass.key16) - 1
      );
    end else if (next == 0 && pass.depth < pass.chain_limit_m1) begin
      e.dec.kind        = HASH_NEW_BUCKET;
      e.dec.result      = RES_OK;
      e.dec.data        = new_bucket(pass.key16, pass.key, pass.value);
      e.dec.write_beats = 2'b11;
    end else begin
      e.dec.result = RES_CHAIN_LIMIT;
    end
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequential table semantics
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [LINE_ADDR_W-1:0] head;
    logic                   key16;
    logic [1:0]             chain_limit_m1;
    u64_t                   ovf_base;
    u64_t                   ovf_lines;
  } table_t;

  typedef struct {
    iv_result_e  result;
    u64_t        payload;
    logic [31:0] version;
  } response_t;

  class table_model;
    bucket_t       mem       [u64_t];
    logic    [7:0] poison    [u64_t];
    u64_t          bump;
    int            num_banks;

    function new(int num_banks);
      this.num_banks = num_banks;
    endfunction

    function bucket_t read(u64_t line);
      return mem.exists(line) ? mem[line] : '0;
    endfunction

    function bit poisoned(u64_t line);
      return poison.exists(line) && (poison[line] != 0);
    endfunction

    function response_t run(iv_opcode_e opcode, table_t t, logic [127:0] key, u64_t value);
      response_t rsp = '{RES_POISON, 0, 0};
      u64_t      line = u64_t'(t.head);
      u64_t      free_line = 0;
      int        free_slot = -1;
      int        depth = 0;
      int        limit = int'(t.chain_limit_m1) + 1;
      int        slots = slot_count(t.key16);
      bucket_t   bucket;
      u64_t      next;

      forever begin
        bucket = read(line);
        if (poisoned(line)) return rsp;

        for (int s = 0; s < slots; s++) begin
          if (occupied(bucket, s) && key_equal(bucket, t.key16, s, key)) begin
            u64_t old_payload = payload_of(bucket, t.key16, s);
            rsp.result  = RES_HIT;
            rsp.payload = old_payload;
            rsp.version = version_of(bucket);
            if (opcode == OP_INSERT) begin
              rsp.result = RES_EXISTS;
            end else if (opcode == OP_UPSERT_ADD) begin
              rsp.payload = old_payload + value;
              bucket = put_field(bucket, slot_start(t.key16, s) + key_size(t.key16), 8,
                                 128'(rsp.payload));
              mem[line] = bump_version(bucket);
              rsp.version = version_of(mem[line]);
            end else if (opcode == OP_DELETE) begin
              bucket[8*12+s] = 1'b0;
              mem[line] = bump_version(bucket);
              rsp.version = version_of(mem[line]);
            end
            return rsp;
          end
        end

        for (int s = 0; s < slots; s++) begin
          if (free_slot < 0 && !occupied(bucket, s)) begin
            free_line = line;
            free_slot = s;
          end
        end

        next = next_of(bucket);
        if (next == 0 || depth + 1 >= limit) break;
        if (pointer_corrupt(next, t.head, t.ovf_base, t.ovf_lines, num_banks)) begin
          return rsp;
        end
        line  = next >> 6;
        depth = depth + 1;
      end

      rsp = '{RES_MISS, 0, 0};
      if (opcode == OP_PROBE || opcode == OP_DELETE) return rsp;

      if (free_slot >= 0) begin
        mem[free_line] = bump_version(write_slot(read(free_line), t.key16, free_slot, key, value));
        return '{RES_INSERTED, value, version_of(mem[free_line])};
      end
      if (next != 0 || depth + 1 >= limit) return '{RES_CHAIN_LIMIT, 0, 0};
      if (bump >= t.ovf_base + t.ovf_lines) return '{RES_TABLE_FULL, 0, 0};
      mem[bump] = new_bucket(t.key16, key, value);
      mem[line] = bump_version(put_field(bucket, 0, 5, 128'(bump << 6)));
      bump = bump + u64_t'(num_banks);
      return '{RES_INSERTED, value, 32'd1};
    endfunction
  endclass

endpackage
