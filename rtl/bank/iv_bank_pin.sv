// -----------------------------------------------------------------------------
// iv_bank_pin.sv : decide-stage requests to the pin table
// -----------------------------------------------------------------------------

module iv_bank_pin
  import iv_pkg::*;
  import iv_pin_pkg::*;
#(
    parameter int NUM_PORTS = 16,
    parameter int NUM_WAYS  = 16
) (
    // stage B3 request, hit way from the bypassed row
    input logic                   lead,
    input iv_opcode_e             opcode,
    input logic [      SRC_W-1:0] src,
    input logic [LINE_ADDR_W-1:0] line,
    input logic                   flag,
    input logic                   pin_pass,
    input logic                   hit,
    input logic                   hit_pinned_in,
    input logic [PIN_INDEX_W-1:0] hit_index,
    input logic [   NUM_WAYS-1:0] way_pinned,

    // the pass commits its response, or launches the pin pass of a probe
    input logic commit,

    output logic                   pin_op,
    output logic                   unpin,
    output logic                   flag_granted,
    output logic                   hit_pinned,
    output logic                   taken,
    output logic                   state_write,
    output logic                   new_pinned,
    output logic [PIN_INDEX_W-1:0] new_pin_index,
    output iv_result_e             result,
    output iv_pin_status_e         status,

    iv_pin_if.bank pin
);

  // ===========================================================================
  // Request
  // ===========================================================================
  logic from_engine;
  logic flag_read;
  logic asks;

  assign from_engine = (src < SRC_W'(NUM_PORTS));
  assign pin_op      = (opcode == OP_PIN) || (opcode == OP_UNPIN);
  assign unpin       = (opcode == OP_UNPIN);
  assign flag_read   = flag && ((opcode == OP_READ_SHARED) || (opcode == OP_READ_UNIQUE) ||
      ((opcode == OP_PROBE) && pin_pass));
  assign asks        = lead && from_engine && (pin_op || flag_read);
  assign hit_pinned  = hit && hit_pinned_in;

  // pinned ways in the set
  logic [WAY_COUNT_W-1:0] set_count;

  always_comb begin
    set_count = '0;
    for (int w = 0; w < NUM_WAYS; w++) set_count = set_count + WAY_COUNT_W'(way_pinned[w]);
  end

  assign pin.valid      = asks && commit;
  assign pin.op         = unpin ? PIN_OP_UNPIN : PIN_OP_PIN;
  assign pin.engine     = src[PORT_W-1:0];
  assign pin.line       = line;
  assign pin.pinned     = hit_pinned;
  assign pin.pin_index  = hit_index;
  assign pin.set_pinned = set_count;

  // ===========================================================================
  // Answer
  // ===========================================================================
  // The directory takes a flagged read as pinned as soon as the table would
  // grant it, so a ReadShared that pins is granted S.
  assign flag_granted  = asks && flag_read && pin.granted;
  assign taken         = pin.valid;
  assign state_write   = pin.valid && pin.state_write;
  assign new_pinned    = pin.new_pinned;
  assign new_pin_index = pin.new_pin_index;
  assign result        = pin.result;
  assign status        = pin.valid ? pin.status : PIN_STATUS_NONE;

endmodule
