// -----------------------------------------------------------------------------
// iv_bank_decide_err.sv : B3 error events and tag repair
// -----------------------------------------------------------------------------

module iv_bank_decide_err
  import iv_pkg::*;
  import iv_bank_pkg::*;
  import iv_sweep_pkg::*;
#(
    parameter int BANK_INDEX = 0,
    parameter int NUM_WAYS   = 16
) (
    input  action_e                          action,
    input  logic                             alloc_miss,
    // error events read a few fields of the shared flit
    /* verilator lint_off UNUSEDSIGNAL */
    input  bank_flit_t                       b3_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [   NUM_WAYS-1:0] b3_tag_error,
    input  logic           [   NUM_WAYS-1:0] double_error,
    output iv_err_event_t                    err_event,
    output logic                             err_valid,
    output iv_err_event_t                    count_event,
    output logic                             count_valid,
    input  logic                             is_drain,
    input  logic                             is_lead,
    input  logic                             is_tagfix,
    // error events read only the top fields of the request
    /* verilator lint_off UNUSEDSIGNAL */
    input  iv_req_beat_t                     req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [   NUM_WAYS-1:0] single_error,
    output logic                             state_fix,
    input  logic                             sweep_pinned,
    output logic           [LINE_ADDR_W-1:0] tagfix_line,
    output logic                             tagfix_req,
    output logic           [      WAY_W-1:0] tagfix_way,
    input  iv_line_state_t                   way_state   [NUM_WAYS],
    input  logic                             widened
);

  localparam int WAY_BITS = $clog2(NUM_WAYS);

  // ===========================================================================
  // Error events
  // ===========================================================================
  logic           [NUM_WAYS-1:0] any_tag_error;
  logic           [   WAY_W-1:0] error_way;
  // only the holders and flags of the state are read
  /* verilator lint_off UNUSEDSIGNAL */
  iv_line_state_t                error_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          error_held;

  assign any_tag_error = is_lead ? b3_tag_error : '0;

  always_comb begin
    error_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (any_tag_error[w]) error_way = WAY_W'(w);
    end
  end

  assign error_state = way_state[error_way[WAY_BITS-1:0]];
  // a state that cannot be decoded may hide any of these
  assign error_held  = (error_state.sharers != '0) || error_state.exclusive ||
      error_state.dirty || error_state.pinned || double_error[error_way[WAY_BITS-1:0]];

  // A corrected state entry is logged and its row rewritten by the lookup
  // that finds it, unless that lookup logs a tag or uncorrectable error.
  assign state_fix = (is_lead || is_drain || is_tagfix) && (single_error != '0) &&
      (any_tag_error == '0) && !(is_lead && double_error != '0);

  assign tagfix_req  = (any_tag_error != '0);
  assign tagfix_line = b3_flit.line;
  assign tagfix_way  = error_way;

  always_comb begin
    err_valid      = 1'b0;
    err_event      = '0;
    err_event.unit = ERR_UNIT_BANK + ERR_UNIT_W'(BANK_INDEX);
    err_event.addr = {b3_flit.line, LINE_OFF_W'(0)};
    err_event.code = ERR_TAG_PARITY;
    if (any_tag_error != '0) begin
      err_valid      = 1'b1;
      err_event.code = error_held ? ERR_TAG_UNCORR : ERR_TAG_PARITY;
      err_event.info = ERR_INFO_W'(error_way);
    end else if (is_lead && double_error != '0) begin
      err_valid      = 1'b1;
      err_event.code = ERR_STATE_UNCORR;
    end else if (state_fix) begin
      err_valid      = 1'b1;
      err_event.code = ERR_STATE_CORRECTED;
    end
  end

  // Counted-only events are raised beside any tag or state error of the
  // same lookup.
  always_comb begin
    count_valid      = 1'b0;
    count_event      = '0;
    count_event.unit = ERR_UNIT_BANK + ERR_UNIT_W'(BANK_INDEX);
    count_event.addr = {b3_flit.line, LINE_OFF_W'(0)};
    count_event.code = ERR_PART_WIDENED;
    if ((action == ACT_FILL || alloc_miss) && widened) begin
      count_valid      = 1'b1;
      count_event.info = ERR_INFO_W'(req.src);
    end else if (sweep_pinned) begin
      count_valid      = 1'b1;
      count_event.code = ERR_PINNED_IN_SWEEP;
    end
  end

endmodule
