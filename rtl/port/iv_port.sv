// -----------------------------------------------------------------------------
// iv_port.sv : engine port
// -----------------------------------------------------------------------------

module iv_port
  import iv_pkg::*;
#(
    parameter int PORT_INDEX = 0,
    parameter int NUM_BANKS  = 8
) (
    input logic clk,
    input logic rst_n,
    input logic block_ready,

    // requests
    input  logic                    eng_req_valid,
    input  logic [ENG_OPCODE_W-1:0] eng_req_opcode,
    input  logic [        ID_W-1:0] eng_req_id,
    input  logic [      ADDR_W-1:0] eng_req_addr,
    input  logic [     TABLE_W-1:0] eng_req_table,
    input  logic [ ATOMIC_OP_W-1:0] eng_req_atomic_op,
    input  logic                    eng_req_pin,
    input  logic [      BEAT_W-1:0] eng_req_data,
    output logic                    eng_req_credit,

    // responses
    output logic                      eng_rsp_valid,
    input  logic                      eng_rsp_ready,
    output logic [          ID_W-1:0] eng_rsp_id,
    output logic [  ENG_OPCODE_W-1:0] eng_rsp_opcode,
    output logic [      RESULT_W-1:0] eng_rsp_result,
    output logic [        MESI_W-1:0] eng_rsp_state,
    output logic [  PIN_STATUS_W-1:0] eng_rsp_pin_status,
    output logic                      eng_rsp_last,
    output logic [WORDS_PER_BEAT-1:0] eng_rsp_poison,
    output logic [        BEAT_W-1:0] eng_rsp_data,

    // snoops
    output logic                   eng_snp_valid,
    input  logic                   eng_snp_ready,
    output logic                   eng_snp_kind,
    output logic [LINE_ADDR_W-1:0] eng_snp_line,

    // snoop answers
    input  logic                   eng_snpr_valid,
    output logic                   eng_snpr_ready,
    input  logic [LINE_ADDR_W-1:0] eng_snpr_line,
    input  logic [     MESI_W-1:0] eng_snpr_state,
    input  logic                   eng_snpr_last,
    input  logic [     BEAT_W-1:0] eng_snpr_data,

    iv_cfg_if.user       cfg,
    iv_port_xbar_if.port xbar,
    iv_err_if.src        err
);

  localparam int SLOTS = REQ_CREDITS;
  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int COUNT_W = $clog2(SLOTS + 1);

  // ---------------------------------------------------------------------------
  // Crossbar channels
  // ---------------------------------------------------------------------------
  logic             [NUM_BANKS-1:0] req_valid;
  iv_req_beat_t     [NUM_BANKS-1:0] req_beat;
  logic             [NUM_BANKS-1:0] req_ready;
  logic                             req_enq;
  logic             [   BANK_W-1:0] req_enq_bank;
  logic                             rsp_valid;
  iv_rsp_beat_t                     rsp_beat;
  logic                             rsp_ready;
  logic             [NUM_BANKS-1:0] delivered;
  logic                             snp_valid;
  iv_snp_msg_t                      snp;
  logic                             snp_ready;
  logic                             snpr_valid;
  iv_snp_rsp_beat_t                 snpr_beat;
  logic                             snpr_ready;

  assign xbar.req_valid    = req_valid;
  assign xbar.req_beat     = req_beat;
  assign req_ready         = xbar.req_ready;
  assign xbar.req_enq      = req_enq;
  assign xbar.req_enq_bank = req_enq_bank;
  assign rsp_valid         = xbar.rsp_valid;
  assign rsp_beat          = xbar.rsp_beat;
  assign xbar.rsp_ready    = rsp_ready;
  assign xbar.delivered    = delivered;
  assign snp_valid         = xbar.snp_valid;
  assign snp               = xbar.snp;
  assign xbar.snp_ready    = snp_ready;
  assign xbar.snpr_valid   = snpr_valid;
  assign xbar.snpr_beat    = snpr_beat;
  assign snpr_ready        = xbar.snpr_ready;

  // ---------------------------------------------------------------------------
  // Checker taps
  // ---------------------------------------------------------------------------
  // Read only by the bound checker.
  logic                    local_overflow;
  logic [     COUNT_W-1:0] local_count;
  logic [     COUNT_W-1:0] engine_credits;
  logic [     COUNT_W-1:0] return_pending;
  logic [     NUM_IDS-1:0] id_in_use;
  logic                    alloc_possible;
  logic [       SLOTS-1:0] slot_busy;

  // ---------------------------------------------------------------------------
  // Acceptance
  // ---------------------------------------------------------------------------
  logic                      desc_enable;
  logic                      desc_key16;
  logic [ CHAIN_LIMIT_W-1:0] desc_chain_limit_m1;
  logic [LOG2_BUCKETS_W-1:0] desc_log2_buckets;
  logic [   LINE_ADDR_W-1:0] desc_base_line;
  logic                      take;
  logic                      take_beat;
  logic                      take_last;
  logic [          ID_W-1:0] take_id;
  logic [       NUM_IDS-1:0] answer_ok;
  logic [       NUM_IDS-1:0] answer_settled;
  logic [  ENG_OPCODE_W-1:0] take_opcode;
  logic [        ADDR_W-1:0] take_addr;
  logic [       TABLE_W-1:0] take_table;
  logic [   ATOMIC_OP_W-1:0] take_atomic_op;
  logic                      take_pin;
  logic                      local_valid;
  logic [          ID_W-1:0] local_id;
  logic [  ENG_OPCODE_W-1:0] local_opcode;
  logic [       COUNT_W-1:0] slots_freed;
  logic                      local_freed;
  logic                      id_free_valid;
  logic [          ID_W-1:0] id_free;

  assign desc_enable         = cfg.desc[eng_req_table].enable;
  assign desc_key16          = cfg.desc[eng_req_table].key16;
  assign desc_chain_limit_m1 = cfg.desc[eng_req_table].chain_limit_m1;
  assign desc_log2_buckets   = cfg.desc[eng_req_table].log2_buckets;
  assign desc_base_line      = cfg.desc[eng_req_table].base_line;

  iv_port_accept #(
      .PORT_INDEX(PORT_INDEX),
      .SLOTS     (SLOTS)
  ) u_accept (
      .clk              (clk),
      .rst_n            (rst_n),
      .block_ready      (block_ready),
      .eng_req_valid    (eng_req_valid),
      .eng_req_opcode   (eng_req_opcode),
      .eng_req_id       (eng_req_id),
      .eng_req_addr     (eng_req_addr),
      .eng_req_table    (eng_req_table),
      .eng_req_atomic_op(eng_req_atomic_op),
      .eng_req_pin      (eng_req_pin),
      .eng_req_credit   (eng_req_credit),
      .table_enable     (desc_enable),
      .take             (take),
      .take_beat        (take_beat),
      .take_last        (take_last),
      .take_id          (take_id),
      .take_opcode      (take_opcode),
      .take_addr        (take_addr),
      .take_table       (take_table),
      .take_atomic_op   (take_atomic_op),
      .take_pin         (take_pin),
      .local_valid      (local_valid),
      .local_id         (local_id),
      .local_opcode     (local_opcode),
      .slots_freed      (slots_freed),
      .local_freed      (local_freed),
      .id_free_valid    (id_free_valid),
      .id_free          (id_free),
      .engine_credits   (engine_credits),
      .return_pending   (return_pending),
      .id_in_use        (id_in_use),
      .err_valid        (err.valid),
      .err_event        (err.event_data)
  );

  // ---------------------------------------------------------------------------
  // Address pipeline
  // ---------------------------------------------------------------------------
  logic         [SLOT_W-1:0] alloc_slot;
  logic                      commit_valid;
  logic         [SLOT_W-1:0] commit_slot;
  logic         [BANK_W-1:0] commit_bank;
  iv_req_beat_t              commit_header;

  iv_port_addr #(
      .PORT_INDEX(PORT_INDEX),
      .NUM_BANKS (NUM_BANKS),
      .SLOTS     (SLOTS)
  ) u_addr (
      .clk                (clk),
      .rst_n              (rst_n),
      .take               (take),
      .take_beat          (take_beat),
      .take_last          (take_last),
      .take_id            (take_id),
      .take_opcode        (take_opcode),
      .take_addr          (take_addr),
      .take_table         (take_table),
      .take_atomic_op     (take_atomic_op),
      .take_pin           (take_pin),
      .take_key           (eng_req_data[HREQ_KEY_LSB+:HREQ_KEY_W]),
      .take_slot          (alloc_slot),
      .desc_key16         (desc_key16),
      .desc_chain_limit_m1(desc_chain_limit_m1),
      .desc_log2_buckets  (desc_log2_buckets),
      .desc_base_line     (desc_base_line),
      .commit_valid       (commit_valid),
      .commit_slot        (commit_slot),
      .commit_bank        (commit_bank),
      .commit_header      (commit_header)
  );

  // ---------------------------------------------------------------------------
  // Request buffer
  // ---------------------------------------------------------------------------
  iv_port_req_buf #(
      .NUM_BANKS(NUM_BANKS),
      .SLOTS    (SLOTS)
  ) u_req_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc         (take),
      .alloc_data    (eng_req_data),
      .alloc_slot    (alloc_slot),
      .alloc_possible(alloc_possible),
      .commit_valid  (commit_valid),
      .commit_slot   (commit_slot),
      .commit_bank   (commit_bank),
      .commit_header (commit_header),
      .req_valid     (req_valid),
      .req_beat      (req_beat),
      .req_ready     (req_ready),
      .req_enq       (req_enq),
      .req_enq_bank  (req_enq_bank),
      .slots_freed   (slots_freed),
      .slot_busy     (slot_busy)
  );

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  logic hash_issue;

  assign hash_issue = take && is_hash_op(OPCODE_W'(take_opcode));

  iv_port_rsp #(
      .NUM_BANKS(NUM_BANKS),
      .SLOTS    (SLOTS)
  ) u_rsp (
      .clk               (clk),
      .rst_n             (rst_n),
      .rsp_valid         (rsp_valid),
      .rsp_beat          (rsp_beat),
      .rsp_ready         (rsp_ready),
      .hash_issue        (hash_issue),
      .hash_issue_id     (take_id),
      .answer_ok         (answer_ok),
      .answer_settled    (answer_settled),
      .local_valid       (local_valid),
      .local_id          (local_id),
      .local_opcode      (local_opcode),
      .local_freed       (local_freed),
      .local_overflow    (local_overflow),
      .local_count       (local_count),
      .eng_rsp_valid     (eng_rsp_valid),
      .eng_rsp_ready     (eng_rsp_ready),
      .eng_rsp_id        (eng_rsp_id),
      .eng_rsp_opcode    (eng_rsp_opcode),
      .eng_rsp_result    (eng_rsp_result),
      .eng_rsp_state     (eng_rsp_state),
      .eng_rsp_pin_status(eng_rsp_pin_status),
      .eng_rsp_last      (eng_rsp_last),
      .eng_rsp_poison    (eng_rsp_poison),
      .eng_rsp_data      (eng_rsp_data),
      .id_free_valid     (id_free_valid),
      .id_free           (id_free),
      .delivered         (delivered)
  );

  // ---------------------------------------------------------------------------
  // Hash turn
  // ---------------------------------------------------------------------------
  logic hash_answer;
  logic read_answer;

  assign hash_answer = rsp_valid && rsp_ready && is_hash_op(rsp_beat.opcode);
  assign read_answer = rsp_valid && rsp_ready && rsp_beat.last &&
      ((rsp_beat.opcode == OP_READ_SHARED) || (rsp_beat.opcode == OP_READ_UNIQUE) ||
      (rsp_beat.opcode == OP_UPGRADE));

  // The set group is formed from the line's low set bits, whatever the
  // build's set count, and a bank with fewer sets repeats its flags.
  logic [TURN_GROUP_W-1:0] commit_group;

  assign commit_group = commit_header.line[BANK_BITS+:TURN_GROUP_W];

  iv_port_turn #(
      .NUM_BANKS(NUM_BANKS)
  ) u_turn (
      .clk           (clk),
      .rst_n         (rst_n),
      .hash_issue    (hash_issue),
      .hash_issue_id (take_id),
      .commit_valid  (commit_valid),
      .commit_id     (commit_header.id),
      .commit_opcode (commit_header.opcode),
      .commit_bank   (commit_bank),
      .commit_group  (commit_group),
      .commit_deep   (commit_header.chain_limit_m1 != '0),
      .commit_pin    (commit_header.pin),
      .notice        (xbar.settled),
      .done          (xbar.done),
      .answer_ok     (answer_ok),
      .answer_settled(answer_settled),
      .answer        (hash_answer && !rsp_beat.held),
      .answer_id     (rsp_beat.id),
      .read_answer   (read_answer),
      .read_answer_id(rsp_beat.id),
      .group_quiet   (xbar.group_quiet),
      .pin_quiet     (xbar.pin_quiet),
      .update_quiet  (xbar.update_quiet),
      .clear         (xbar.clear),
      .read_banks    (xbar.read_banks),
      .busy_groups   (xbar.busy_groups),
      .pin_banks     (xbar.pin_banks),
      .update_banks  (xbar.update_banks)
  );

  // ---------------------------------------------------------------------------
  // Snoops
  // ---------------------------------------------------------------------------
  iv_port_snoop #(
      .PORT_INDEX(PORT_INDEX)
  ) u_snoop (
      .clk           (clk),
      .rst_n         (rst_n),
      .block_ready   (block_ready),
      .snp_valid     (snp_valid),
      .snp           (snp),
      .snp_ready     (snp_ready),
      .eng_snp_valid (eng_snp_valid),
      .eng_snp_ready (eng_snp_ready),
      .eng_snp_kind  (eng_snp_kind),
      .eng_snp_line  (eng_snp_line),
      .eng_snpr_valid(eng_snpr_valid),
      .eng_snpr_ready(eng_snpr_ready),
      .eng_snpr_line (eng_snpr_line),
      .eng_snpr_state(eng_snpr_state),
      .eng_snpr_last (eng_snpr_last),
      .eng_snpr_data (eng_snpr_data),
      .snpr_valid    (snpr_valid),
      .snpr_beat     (snpr_beat),
      .snpr_ready    (snpr_ready)
  );

endmodule
