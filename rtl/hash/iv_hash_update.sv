// -----------------------------------------------------------------------------
// iv_hash_update.sv : payload add, version bump and pointer range check
// -----------------------------------------------------------------------------

module iv_hash_update
  import iv_pkg::*;
  import iv_hash_pkg::*;
(
    input  iv_hash_mid_t mid,
    output iv_hash_dec_t dec,
    output logic         corrupt
);

  logic [HASH_VALUE_W-1:0] sum;
  logic [  HASH_VER_W-1:0] version_next;
  logic [    BUCKET_W-1:0] data;

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------
  iv_add_split #(
      .WIDTH(HASH_VALUE_W)
  ) u_add (
      .a  (mid.payload),
      .b  (mid.delta),
      .sum(sum)
  );

  assign version_next = mid.version_old + HASH_VER_W'(1);
  assign corrupt      = mid.check_next &&
                        (mid.next_misplaced || mid.next_below_base ||
                         (mid.next_offset >= mid.ovf_lines));

  // ---------------------------------------------------------------------------
  // New bucket image
  // ---------------------------------------------------------------------------
  always_comb begin
    data = mid.data;
    if (mid.bump_version) data[BKT_VERSION_LSB+:HASH_VER_W] = version_next;
    for (int p = 0; p < HASH_ADD_POSITIONS; p++) begin
      if (mid.add && mid.add_position[p]) data[8*HASH_ADD_BYTE[p]+:HASH_VALUE_W] = sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  always_comb begin
    dec.tag         = mid.tag;
    dec.kind        = mid.kind;
    dec.result      = mid.result;
    dec.payload     = mid.add ? sum : mid.payload;
    dec.line        = mid.line;
    dec.depth       = mid.depth;
    dec.free_valid  = mid.free_valid;
    dec.free_line   = mid.free_line;
    dec.free_slot   = mid.free_slot;
    dec.write_beats = mid.write_beats;
    dec.data        = data;

    unique case (mid.version_select)
      HASH_VER_OLD:  dec.version = mid.version_old;
      HASH_VER_INCR: dec.version = version_next;
      HASH_VER_ONE:  dec.version = HASH_VER_W'(1);
      default:       dec.version = '0;
    endcase

    // A corrupt pointer ends the walk where it was found.
    if (corrupt) begin
      dec.kind        = HASH_DONE;
      dec.result      = RES_POISON;
      dec.payload     = '0;
      dec.version     = '0;
      dec.line        = mid.bucket_line;
      dec.depth       = mid.depth - HASH_DEPTH_W'(1);
      dec.write_beats = '0;
    end
  end

endmodule
