// -----------------------------------------------------------------------------
// iv_pkg.sv : Ivrea-L2 shared constants and message types
// -----------------------------------------------------------------------------

package iv_pkg;

  // ---------------------------------------------------------------------------
  // Fixed sizes
  // ---------------------------------------------------------------------------
  localparam int ADDR_W = 40;
  localparam int LINE_BYTES = 64;
  localparam int LINE_OFF_W = 6;
  localparam int LINE_ADDR_W = ADDR_W - LINE_OFF_W;
  localparam int BEAT_W = 256;
  localparam int BEAT_BYTES = BEAT_W / 8;
  localparam int BEATS_PER_LINE = LINE_BYTES / BEAT_BYTES;

  // SECDED data word and its check byte
  localparam int WORD_W = 64;
  localparam int WORD_CHECK_W = 8;
  localparam int WORD_CODE_W = WORD_W + WORD_CHECK_W;
  localparam int WORDS_PER_BEAT = BEAT_W / WORD_W;
  localparam int WORD_INDEX_W = $clog2(WORDS_PER_BEAT);

  localparam int MAX_PORTS = 16;
  localparam int MAX_BANKS = 8;
  localparam int MAX_WAYS = 16;
  localparam int MAX_MSHRS = 16;

  localparam int PORT_W = 4;
  localparam int SRC_W = 5;
  localparam int BANK_W = 3;
  localparam int WAY_W = 4;
  localparam int MSHR_W = 4;
  localparam int SET_W = 8;

  localparam int ID_W = 5;
  localparam int NUM_IDS = 32;

  // set groups of a bank that the hash turn tells apart
  localparam int TURN_GROUP_W = 5;
  localparam int TURN_GROUPS = 1 << TURN_GROUP_W;
  localparam int REQ_CREDITS = 4;

  localparam int NUM_TABLES = 16;
  localparam int TABLE_W = 4;
  localparam int NUM_CLASSES = 4;
  localparam int CLASS_W = 2;
  localparam int PIN_ENTRIES = 256;
  localparam int PIN_INDEX_W = 8;
  localparam int PIN_COUNT_W = 16;
  localparam int WB_ENTRIES = 8;
  localparam int WB_W = 3;
  localparam int PF_STREAMS = 8;
  localparam int PF_DISTANCE_W = 4;

  localparam int NUM_MEM_MASTERS = 2;
  localparam int M_AXI_ID_W = 8;
  localparam int S_AXI_ID_W = 8;
  localparam int APB_ADDR_W = 16;

  // requester numbering: engines 0..15, then the host port and the prefetcher
  localparam logic [SRC_W-1:0] SRC_IO = 5'd16;
  localparam logic [SRC_W-1:0] SRC_PREFETCH = 5'd17;
  localparam int NUM_REQUESTERS = 18;

  // ---------------------------------------------------------------------------
  // Opcodes
  // ---------------------------------------------------------------------------
  // Engine opcodes occupy 0..11 of the 4-bit port field. The internal opcodes
  // above 15 are produced by the host port, the prefetcher and maintenance.
  typedef enum logic [4:0] {
    OP_READ_SHARED  = 5'd0,
    OP_READ_UNIQUE  = 5'd1,
    OP_UPGRADE      = 5'd2,
    OP_WRITE_BACK   = 5'd3,
    OP_EVICT        = 5'd4,
    OP_PROBE        = 5'd5,
    OP_INSERT       = 5'd6,
    OP_UPSERT_ADD   = 5'd7,
    OP_DELETE       = 5'd8,
    OP_PIN          = 5'd9,
    OP_UNPIN        = 5'd10,
    OP_ATOMIC       = 5'd11,
    OP_IO_READ      = 5'd16,
    OP_IO_WRITE     = 5'd17,
    OP_PREFETCH     = 5'd18,
    OP_CLEAN        = 5'd19,
    OP_INVALIDATE   = 5'd20,
    OP_CLEAN_INV    = 5'd21,
    OP_SCRUB        = 5'd22
  } iv_opcode_e;

  localparam int OPCODE_W = $bits(iv_opcode_e);
  localparam int ENG_OPCODE_W = 4;
  localparam logic [ENG_OPCODE_W-1:0] ENG_OPCODE_MAX = 4'd11;

  // bucket chain operations
  function automatic logic is_hash_op(logic [OPCODE_W-1:0] opcode);
    return opcode inside {OP_PROBE, OP_INSERT, OP_UPSERT_ADD, OP_DELETE};
  endfunction

  typedef enum logic [3:0] {
    AOP_ADD  = 4'd0,
    AOP_AND  = 4'd1,
    AOP_OR   = 4'd2,
    AOP_XOR  = 4'd3,
    AOP_SWAP = 4'd4,
    AOP_CAS  = 4'd5,
    AOP_SMIN = 4'd6,
    AOP_SMAX = 4'd7,
    AOP_UMIN = 4'd8,
    AOP_UMAX = 4'd9
  } iv_atomic_e;

  typedef enum logic [3:0] {
    RES_OK          = 4'd0,
    RES_HIT         = 4'd1,
    RES_MISS        = 4'd2,
    RES_INSERTED    = 4'd3,
    RES_EXISTS      = 4'd4,
    RES_TABLE_FULL  = 4'd5,
    RES_CHAIN_LIMIT = 4'd6,
    RES_POISON      = 4'd7,
    RES_ERROR       = 4'd8,
    RES_PIN_REFUSED = 4'd9
  } iv_result_e;

  typedef enum logic [1:0] {
    MESI_I = 2'd0,
    MESI_S = 2'd1,
    MESI_E = 2'd2,
    MESI_M = 2'd3
  } iv_mesi_e;

  typedef enum logic [0:0] {
    SNP_INVALIDATE = 1'b0,
    SNP_DOWNGRADE  = 1'b1
  } iv_snoop_e;

  typedef enum logic [1:0] {
    PIN_STATUS_NONE    = 2'd0,
    PIN_STATUS_PINNED  = 2'd1,
    PIN_STATUS_REFUSED = 2'd2
  } iv_pin_status_e;

  localparam int ATOMIC_OP_W = $bits(iv_atomic_e);
  localparam int RESULT_W = $bits(iv_result_e);
  localparam int MESI_W = $bits(iv_mesi_e);
  localparam int PIN_STATUS_W = $bits(iv_pin_status_e);

  // ---------------------------------------------------------------------------
  // Hash bucket layout (byte offsets inside the 64-byte bucket line)
  // ---------------------------------------------------------------------------
  localparam int BKT_NEXT_OFF = 0;  // 40-bit byte address of next bucket
  localparam int BKT_NEXT_BYTES = 5;
  localparam int BKT_VERSION_OFF = 8;  // 32-bit version
  localparam int BKT_OCC_OFF = 12;  // occupancy bits, bit i is slot i
  localparam int BKT_SLOT_OFF = 16;
  localparam int BKT_VERSION_BYTES = 4;
  localparam int BKT_KEY8_BYTES = 8;
  localparam int BKT_KEY16_BYTES = 16;
  localparam int BKT_VALUE_BYTES = 8;
  localparam int BKT_SLOT8_BYTES = BKT_KEY8_BYTES + BKT_VALUE_BYTES;
  localparam int BKT_SLOT16_BYTES = BKT_KEY16_BYTES + BKT_VALUE_BYTES;
  localparam int BKT_SLOTS8 = 3;
  localparam int BKT_SLOTS16 = 2;
  localparam int BKT_SLOT_W = $clog2(BKT_SLOTS8);

  // request data field positions for hash operations and atomics
  localparam int HREQ_KEY_LSB = 0;  // key bytes 0..15
  localparam int HREQ_KEY_W = 8 * BKT_KEY16_BYTES;
  localparam int HREQ_VALUE_LSB = 128;  // payload or delta, 64 bits
  localparam int AREQ_OPERAND_LSB = 0;  // atomic operand, 64 bits
  localparam int AREQ_COMPARE_LSB = 64;  // CAS compare value, 64 bits

  // response data field positions for hash operations
  localparam int HRSP_PAYLOAD_LSB = 0;
  localparam int HRSP_VERSION_LSB = 64;
  localparam int HRSP_DATA_W = 96;  // payload and version, higher bits zero

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  localparam int CHAIN_LIMIT_W = 2;
  localparam int LOG2_BUCKETS_W = 5;

  typedef struct packed {
    logic                      enable;
    logic                      key16;
    logic [CHAIN_LIMIT_W-1:0]  chain_limit_m1;  // chain depth limit minus one
    logic [LOG2_BUCKETS_W-1:0] log2_buckets;
    logic [LINE_ADDR_W-1:0]    base_line;
    logic [LINE_ADDR_W-1:0]    ovf_base_line;
    logic [LINE_ADDR_W-1:0]    ovf_lines;
  } iv_desc_t;

  // sweep operation, as in MAINT_CTRL.OP
  localparam int MAINT_OP_W = 2;
  localparam logic [MAINT_OP_W-1:0] MAINT_OP_NONE = 2'd0;
  localparam logic [MAINT_OP_W-1:0] MAINT_OP_CLEAN = 2'd1;
  localparam logic [MAINT_OP_W-1:0] MAINT_OP_INVALIDATE = 2'd2;
  localparam logic [MAINT_OP_W-1:0] MAINT_OP_CLEAN_INV = 2'd3;

  // error injection target, as in RAS_INJECT.TARGET
  localparam int INJECT_TARGET_W = 2;
  localparam logic [INJECT_TARGET_W-1:0] INJECT_DATA = 2'd0;
  localparam logic [INJECT_TARGET_W-1:0] INJECT_TAG = 2'd1;
  localparam logic [INJECT_TARGET_W-1:0] INJECT_STATE = 2'd2;

  // ---------------------------------------------------------------------------
  // Internal request beat (port or host port to bank)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SRC_W-1:0]         src;
    logic [ID_W-1:0]          id;
    iv_opcode_e               opcode;
    logic [LINE_ADDR_W-1:0]   line;    // bucket line for hash operations
    logic [LINE_OFF_W-1:0]    offset;  // byte offset, atomics only
    iv_atomic_e               atomic_op;
    logic [TABLE_W-1:0]       table_id;
    logic                     key16;
    logic [CHAIN_LIMIT_W-1:0] chain_limit_m1;
    logic                     pin;     // pin on hit
    logic [BEAT_BYTES-1:0]    strobe;  // host writes only
    logic                     beat;
    logic                     last;
    logic [BEAT_W-1:0]        data;
  } iv_req_beat_t;

  // ---------------------------------------------------------------------------
  // Response beat (bank to port or host port)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SRC_W-1:0]          dst;
    logic [BANK_W-1:0]         bank;
    logic [ID_W-1:0]           id;
    iv_opcode_e                opcode;
    iv_result_e                result;
    iv_mesi_e                  state;
    iv_pin_status_e            pin_status;
    logic                      beat;
    logic                      last;
    logic                      held;    // a hash answer that settles by a later notice
    logic [WORDS_PER_BEAT-1:0] poison;
    logic [BEAT_W-1:0]         data;
  } iv_rsp_beat_t;

  // ---------------------------------------------------------------------------
  // Snoops
  // ---------------------------------------------------------------------------
  // bank to snoop path, multicast
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    iv_snoop_e              kind;
    logic [MAX_PORTS-1:0]   targets;
  } iv_snp_req_t;

  // snoop path to one port
  typedef struct packed {
    logic [BANK_W-1:0]      bank;
    logic [LINE_ADDR_W-1:0] line;
    iv_snoop_e              kind;
  } iv_snp_msg_t;

  // snoop answer beat, port to bank; M answers carry two data beats
  typedef struct packed {
    logic [PORT_W-1:0]      port;
    logic [LINE_ADDR_W-1:0] line;
    iv_mesi_e               state;
    logic                   beat;
    logic                   last;
    logic [BEAT_W-1:0]      data;
  } iv_snp_rsp_beat_t;

  // ---------------------------------------------------------------------------
  // Line state and directory
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   dirty;
    logic                   exclusive;       // single sharer holds E or M
    logic [MAX_PORTS-1:0]   sharers;
    logic                   pinned;
    logic [PIN_INDEX_W-1:0] pin_index;
  } iv_line_state_t;

  localparam int STATE_W = $bits(iv_line_state_t);
  localparam int STATE_ECC_W = 7;
  localparam int STATE_CODE_W = STATE_W + STATE_ECC_W;

  // directory decision, evaluated at B3 on the state after bypass
  typedef struct packed {
    iv_opcode_e       opcode;
    logic [SRC_W-1:0] src;
    logic             hit;
    iv_line_state_t   state;
  } iv_dir_in_t;

  typedef struct packed {
    logic                 snoop;             // snoops needed before the grant
    iv_snoop_e            snoop_kind;
    logic [MAX_PORTS-1:0] targets;
    logic                 respond;           // response can be committed now
    iv_mesi_e             grant;
    logic                 with_data;         // response carries the line
    logic                 take_data;         // request data is written to the line
    logic                 state_write;
    iv_line_state_t       next_state;
  } iv_dir_out_t;

  // snoop job, bank to directory engine
  typedef struct packed {
    logic [MSHR_W-1:0]      entry;
    logic [LINE_ADDR_W-1:0] line;
    iv_snoop_e              kind;
    logic [MAX_PORTS-1:0]   targets;
  } iv_snoop_job_t;

  // snoop job outcome
  typedef struct packed {
    logic [MSHR_W-1:0]    entry;
    logic [MAX_PORTS-1:0] still_held;        // answered S or E after a downgrade
    logic                 dirty;             // an M answer supplied data
    logic [PORT_W-1:0]    data_port;
  } iv_snoop_done_t;

  // snoop data beat, directory engine to bank
  typedef struct packed {
    logic [MSHR_W-1:0] entry;
    logic              beat;
    logic [BEAT_W-1:0] data;
  } iv_snoop_data_t;

  // ---------------------------------------------------------------------------
  // Bank to memory ports
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [MSHR_W-1:0]      entry;
    logic                   prefetch;
  } iv_mem_rd_t;

  typedef struct packed {
    logic [MSHR_W-1:0] entry;
    logic              beat;
    logic              error;
    logic [BEAT_W-1:0] data;
  } iv_fill_beat_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line;
    logic [WB_W-1:0]        wb;
    logic                   beat;
    logic                   last;
    logic                   poison;
    logic [BEAT_W-1:0]      data;
  } iv_wb_beat_t;

  typedef struct packed {
    logic [WB_W-1:0] wb;
    logic            error;
  } iv_wb_done_t;

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------
  localparam int ERR_UNIT_W = 5;
  localparam int ERR_CODE_W = 5;
  localparam int ERR_INFO_W = 16;
  localparam int ERR_INFO_OPCODE_LSB = 8;  // engine port events, ID below

  typedef enum logic [ERR_CODE_W-1:0] {
    ERR_DUP_ID          = 5'd1,
    ERR_NO_CREDIT       = 5'd2,
    ERR_BAD_OPCODE      = 5'd3,
    ERR_TABLE_DISABLED  = 5'd4,
    ERR_MISALIGNED      = 5'd5,
    ERR_MEM_READ        = 5'd6,
    ERR_MEM_WRITE       = 5'd7,
    ERR_DATA_CORRECTED  = 5'd8,
    ERR_DATA_UNCORR     = 5'd9,
    ERR_TAG_PARITY      = 5'd10,
    ERR_TAG_UNCORR      = 5'd11,
    ERR_STATE_CORRECTED = 5'd12,
    ERR_STATE_UNCORR    = 5'd13,
    ERR_UNPIN_UNPINNED  = 5'd14,
    ERR_QUOTA_UNDERFLOW = 5'd15,
    ERR_CORRUPT_CHAIN   = 5'd16,
    ERR_IO_FIXED_BURST  = 5'd17,
    ERR_PART_WIDENED    = 5'd18,
    ERR_PINNED_IN_SWEEP = 5'd19
  } iv_err_code_e;

  // unit numbers: engine ports 0..15, host port 16, memory 17, banks 24..31
  localparam logic [ERR_UNIT_W-1:0] ERR_UNIT_IO = 5'd16;
  localparam logic [ERR_UNIT_W-1:0] ERR_UNIT_MEM = 5'd17;
  localparam logic [ERR_UNIT_W-1:0] ERR_UNIT_BANK = 5'd24;

  typedef struct packed {
    logic [ERR_UNIT_W-1:0] unit;
    iv_err_code_e          code;
    logic [ADDR_W-1:0]     addr;
    logic [ERR_INFO_W-1:0] info;
    // a full queue on the way left only a count, not a log entry
    logic                  count_only;
  } iv_err_event_t;

endpackage
