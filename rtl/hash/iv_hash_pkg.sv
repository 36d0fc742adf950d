// -----------------------------------------------------------------------------
// iv_hash_pkg.sv : hash engine pass and decision types
// -----------------------------------------------------------------------------

package iv_hash_pkg;
  import iv_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int HASH_TAG_W = 8;
  localparam int HASH_DEPTH_W = CHAIN_LIMIT_W;
  localparam int HASH_SLOT_W = BKT_SLOT_W;
  localparam int HASH_KEY_W = 8 * BKT_KEY16_BYTES;
  localparam int HASH_VALUE_W = 8 * BKT_VALUE_BYTES;
  localparam int HASH_VER_W = 8 * BKT_VERSION_BYTES;
  localparam int BUCKET_W = 8 * LINE_BYTES;
  localparam int BUCKET_WORDS = BUCKET_W / WORD_W;

  // bit positions inside the bucket image, byte 0 in bits 7:0
  localparam int BKT_NEXT_LSB = 8 * BKT_NEXT_OFF;
  localparam int BKT_NEXT_W = 8 * BKT_NEXT_BYTES;
  localparam int BKT_VERSION_LSB = 8 * BKT_VERSION_OFF;
  localparam int BKT_OCC_LSB = 8 * BKT_OCC_OFF;

  // ---------------------------------------------------------------------------
  // Pass kinds
  // ---------------------------------------------------------------------------
  // WALK reads a chain bucket. FILL writes the key into the free slot recorded
  // by an earlier WALK. LINK points the tail at a new overflow bucket.
  typedef enum logic [1:0] {
    HASH_WALK = 2'd0,
    HASH_FILL = 2'd1,
    HASH_LINK = 2'd2
  } iv_hash_mode_e;

  typedef enum logic [1:0] {
    HASH_DONE       = 2'd0,
    HASH_NEXT       = 2'd1,
    HASH_REVISIT    = 2'd2,
    HASH_NEW_BUCKET = 2'd3
  } iv_hash_kind_e;

  // ---------------------------------------------------------------------------
  // Bucket pass, bank to engine
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [HASH_TAG_W-1:0]    tag;
    iv_opcode_e               opcode;
    iv_hash_mode_e            mode;
    logic                     key16;
    logic [CHAIN_LIMIT_W-1:0] chain_limit_m1;
    logic [HASH_DEPTH_W-1:0]  depth;
    logic [HASH_KEY_W-1:0]    key;
    logic [HASH_VALUE_W-1:0]  value;
    logic                     free_valid;
    logic [LINE_ADDR_W-1:0]   free_line;
    logic [HASH_SLOT_W-1:0]   free_slot;
    logic [LINE_ADDR_W-1:0]   link_line;
    logic [LINE_ADDR_W-1:0]   ovf_base_line;
    logic [LINE_ADDR_W-1:0]   ovf_lines;
    logic [LINE_ADDR_W-1:0]   line;
    logic [BUCKET_W-1:0]      data;
    logic [BUCKET_WORDS-1:0]  poison;
  } iv_hash_pass_t;

  // ---------------------------------------------------------------------------
  // Decision, engine to bank
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [HASH_TAG_W-1:0]     tag;
    iv_hash_kind_e             kind;
    iv_result_e                result;
    logic [HASH_VALUE_W-1:0]   payload;
    logic [HASH_VER_W-1:0]     version;
    logic [LINE_ADDR_W-1:0]    line;
    logic [HASH_DEPTH_W-1:0]   depth;
    logic                      free_valid;
    logic [LINE_ADDR_W-1:0]    free_line;
    logic [HASH_SLOT_W-1:0]    free_slot;
    logic [BEATS_PER_LINE-1:0] write_beats;
    logic [BUCKET_W-1:0]       data;
  } iv_hash_dec_t;

  // ---------------------------------------------------------------------------
  // Between the compare and add stages
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    HASH_VER_ZERO = 2'd0,
    HASH_VER_OLD  = 2'd1,
    HASH_VER_INCR = 2'd2,
    HASH_VER_ONE  = 2'd3
  } iv_hash_ver_e;

  // payload fields that an UpsertAdd can update, by starting byte
  localparam int HASH_ADD_POSITIONS = 4;
  localparam int HASH_ADD_BYTE[HASH_ADD_POSITIONS] = '{24, 32, 40, 56};

  typedef struct packed {
    logic [HASH_TAG_W-1:0]         tag;
    iv_hash_kind_e                 kind;
    iv_result_e                    result;
    logic [HASH_VALUE_W-1:0]       payload;
    logic [HASH_VALUE_W-1:0]       delta;
    logic                          add;
    logic [HASH_ADD_POSITIONS-1:0] add_position;
    iv_hash_ver_e                  version_select;
    logic [HASH_VER_W-1:0]         version_old;
    logic                          bump_version;
    logic [LINE_ADDR_W-1:0]        bucket_line;
    logic [LINE_ADDR_W-1:0]        line;
    logic [HASH_DEPTH_W-1:0]       depth;
    logic                          free_valid;
    logic [LINE_ADDR_W-1:0]        free_line;
    logic [HASH_SLOT_W-1:0]        free_slot;
    logic [BEATS_PER_LINE-1:0]     write_beats;
    logic [BUCKET_W-1:0]           data;
    logic                          check_next;
    logic                          next_misplaced;
    logic                          next_below_base;
    logic [LINE_ADDR_W-1:0]        next_offset;
    logic [LINE_ADDR_W-1:0]        ovf_lines;
  } iv_hash_mid_t;

endpackage
