// -----------------------------------------------------------------------------
// iv_io_wr.sv : host write bursts, line merge and write responses
// -----------------------------------------------------------------------------

module iv_io_wr
  import iv_pkg::*;
  import iv_io_pkg::*;
#(
    parameter int BURSTS  = 8,
    parameter int INDEX_W = $clog2(BURSTS)
) (
    input logic clk,
    input logic rst_n,
    input logic aw_open,
    input logic w_open,

    // write address
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [S_AXI_ID_W-1:0] awid,
    input  logic [    ADDR_W-1:0] awaddr,
    input  logic [     LEN_W-1:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,

    // write data
    input  logic                  wvalid,
    output logic                  wready,
    input  logic [    BEAT_W-1:0] wdata,
    input  logic [BEAT_BYTES-1:0] wstrb,

    // write response
    output logic                  bvalid,
    input  logic                  bready,
    output logic [S_AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,

    // line operations
    output logic                      op_valid,
    input  logic                      op_ready,
    output logic [   LINE_ADDR_W-1:0] op_line,
    output logic [2*BEAT_W-1:0]       op_data,
    output logic [  LINE_BYTES-1:0]   op_strobe,
    output logic [       INDEX_W-1:0] op_burst,

    // acknowledges of line operations
    input logic               ack_valid,
    input logic [INDEX_W-1:0] ack_burst,
    input logic               ack_error,

    // FIXED burst accepted
    output logic                  fixed_seen,
    output logic [    ADDR_W-1:0] fixed_addr,
    output logic [S_AXI_ID_W-1:0] fixed_id
);

  localparam int PEND_W = ID_W + 1;

  logic [BURSTS-1:0] burst_valid;
  logic [BURSTS-1:0] burst_complete;
  logic [BURSTS-1:0] burst_blocked;

  // ===========================================================================
  // Burst table
  // ===========================================================================
  // Entries are allocated in write-address order and retired in the same
  // order when their response leaves, so the table is a ring.
  io_burst_t [ BURSTS-1:0]             info;
  logic      [ BURSTS-1:0]             data_done;
  logic      [ BURSTS-1:0]             error;
  logic      [ BURSTS-1:0][PEND_W-1:0] pending;
  logic      [ BURSTS-1:0][BURSTS-1:0] older_same_id;
  logic      [INDEX_W-1:0]             alloc_ptr;
  logic      [INDEX_W-1:0]             resp_ptr;
  io_burst_t                           aw_info;
  logic                                aw_fire;
  logic                                op_take;
  logic                                retire;

  iv_io_burst u_decode (
      .id   (awid),
      .addr (awaddr),
      .len  (awlen),
      .size (awsize),
      .burst(awburst),
      .info (aw_info)
  );

  assign awready    = aw_open && !burst_valid[alloc_ptr];
  assign aw_fire    = awvalid && awready;
  assign op_take    = op_valid && op_ready;

  assign fixed_seen = aw_fire && aw_info.fixed;
  assign fixed_addr = awaddr;
  assign fixed_id   = awid;

  for (genvar k = 0; k < BURSTS; k++) begin : g_state
    assign burst_complete[k] = burst_valid[k] && data_done[k] && (pending[k] == '0);
    assign burst_blocked[k]  = |(older_same_id[k] & burst_valid & ~burst_complete);
  end

  // ---------------------------------------------------------------------------
  // Allocation, counts and retirement
  // ---------------------------------------------------------------------------
  logic               w_last_fire;
  logic [INDEX_W-1:0] w_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_valid   <= '0;
      data_done     <= '0;
      error         <= '0;
      pending       <= '0;
      older_same_id <= '0;
      alloc_ptr     <= '0;
    end else begin
      for (int k = 0; k < BURSTS; k++) begin
        pending[k] <= pending[k] + PEND_W'(op_take && (op_burst == INDEX_W'(k)))
                    - PEND_W'(ack_valid && (ack_burst == INDEX_W'(k)));
        if (ack_valid && ack_error && (ack_burst == INDEX_W'(k))) error[k] <= 1'b1;
      end
      if (w_last_fire) data_done[w_ptr] <= 1'b1;
      if (retire) burst_valid[resp_ptr] <= 1'b0;
      if (aw_fire) begin
        burst_valid[alloc_ptr] <= 1'b1;
        data_done[alloc_ptr]   <= 1'b0;
        error[alloc_ptr]       <= 1'b0;
        for (int k = 0; k < BURSTS; k++) begin
          older_same_id[k][alloc_ptr] <= 1'b0;
          older_same_id[alloc_ptr][k] <= burst_valid[k] && (info[k].id == awid)
                                       && (INDEX_W'(k) != alloc_ptr);
        end
        alloc_ptr <= alloc_ptr + INDEX_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) info[alloc_ptr] <= aw_info;
  end

  // ===========================================================================
  // Write data walk
  // ===========================================================================
  // The walk follows the bursts in write-address order. A beat that ends its
  // line segment sends the merged line, so it is taken only when the burst
  // may issue. A WRAP burst that starts inside a line and wraps back into it
  // parks that first segment and sends the line once, with its last beats.
  logic                   w_loaded;
  // the line count and address fields of the walking burst are not read
  /* verilator lint_off UNUSEDSIGNAL */
  io_burst_t              w_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      OFF_W-1:0] w_offset;
  logic [      LEN_W-1:0] w_left;
  logic [LINE_ADDR_W-1:0] w_line;
  logic                   w_first_segment;
  logic [   2*BEAT_W-1:0] merge_data;
  logic [ LINE_BYTES-1:0] merge_strobe;
  logic [   2*BEAT_W-1:0] hold_data;
  logic [ LINE_BYTES-1:0] hold_strobe;

  logic [      OFF_W-1:0] w_next_offset;
  logic                   w_burst_end;
  logic                   w_segment_end;
  logic                   w_park;
  logic                   w_send;
  logic                   w_to_hold;
  logic                   w_fire;
  logic [INDEX_W-1:0]     w_ptr_next;
  logic                   w_load;
  logic [INDEX_W-1:0]     w_load_ptr;

  assign w_next_offset = next_offset(w_info.size, w_info.wrap, w_info.cmask, w_offset);
  assign w_burst_end   = (w_left == '0);

  // Whether a beat ends its line segment is worked out one beat ahead, so the
  // write ready and the issue choice do not wait for the offset add.
  logic                   w_segment_end_q;
  logic                   w_after_end;
  logic                   w_load_end;
  // only the line bits of these offsets are compared
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      OFF_W-1:0] w_after_offset;
  logic [      OFF_W-1:0] w_load_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  io_burst_t              w_load_info;

  assign w_after_offset = next_offset(w_info.size, w_info.wrap, w_info.cmask, w_next_offset);
  assign w_after_end    = (w_left == LEN_W'(1))
                        || (w_after_offset[OFF_W-1:LINE_OFF_W] != w_next_offset[OFF_W-1:LINE_OFF_W]);
  assign w_load_info    = info[w_load_ptr];
  assign w_load_offset  = next_offset(w_load_info.size, w_load_info.wrap, w_load_info.cmask,
                                      w_load_info.offset);
  assign w_load_end     = (w_load_info.len == '0)
                        || (w_load_offset[OFF_W-1:LINE_OFF_W]
                            != w_load_info.offset[OFF_W-1:LINE_OFF_W]);
  assign w_segment_end  = w_segment_end_q;
  assign w_park         = w_info.revisit && w_first_segment && !w_burst_end;
  assign w_send         = w_segment_end && !w_park && !w_info.fixed;

  assign wready   = w_open && w_loaded && (!w_send || (op_ready && !burst_blocked[w_ptr]));
  assign w_fire   = wvalid && wready;
  assign op_valid = w_open && w_loaded && wvalid && w_send && !burst_blocked[w_ptr];

  assign w_last_fire = w_fire && w_burst_end;
  assign w_to_hold   = w_fire && w_segment_end && w_park;

  // next burst to walk, taken straight after the last beat when it is ready
  assign w_ptr_next = w_ptr + INDEX_W'(1);
  assign w_load_ptr = w_loaded ? w_ptr_next : w_ptr;
  assign w_load     = (!w_loaded || w_last_fire) && burst_valid[w_load_ptr] && !data_done[w_load_ptr];

  // ---------------------------------------------------------------------------
  // Merge of one beat into the line
  // ---------------------------------------------------------------------------
  // Bytes without a strobe are sent as zero, so no stale data reaches a bank.
  logic [ BEAT_BYTES-1:0] lanes;
  logic [ BEAT_BYTES-1:0] beat_strobe;
  logic [   2*BEAT_W-1:0] line_data;
  logic [ LINE_BYTES-1:0] line_strobe;

  assign lanes       = lane_mask(w_info.size, w_offset[4:0]);
  assign beat_strobe = wstrb & lanes;

  always_comb begin
    for (int i = 0; i < LINE_BYTES; i++) begin
      logic take_byte;
      take_byte = (w_offset[5] == 1'(i / BEAT_BYTES)) && beat_strobe[i%BEAT_BYTES];
      if (take_byte) line_data[i*8+:8] = wdata[(i%BEAT_BYTES)*8+:8];
      else if (merge_strobe[i]) line_data[i*8+:8] = merge_data[i*8+:8];
      else line_data[i*8+:8] = '0;
      line_strobe[i] = take_byte || merge_strobe[i];
    end
  end

  assign op_line   = w_line;
  assign op_data   = line_data;
  assign op_strobe = line_strobe;
  assign op_burst  = w_ptr;

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------
  logic [LINE_ADDR_W-1:0] w_next_line;
  logic                   w_next_final;

  assign w_next_line  = next_line(w_info.wrap, w_info.line_mask, w_line);
  assign w_next_final = w_info.revisit && !w_first_segment && (w_next_line == w_info.line);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_loaded        <= 1'b0;
      w_ptr           <= '0;
      w_first_segment <= 1'b0;
      w_segment_end_q <= 1'b0;
      merge_strobe    <= '0;
      hold_strobe     <= '0;
    end else begin
      if (w_fire) begin
        if (w_segment_end) begin
          w_first_segment <= 1'b0;
          merge_strobe    <= w_next_final ? hold_strobe : '0;
        end else begin
          merge_strobe <= line_strobe;
        end
        if (w_to_hold) hold_strobe <= line_strobe;
      end
      if (w_last_fire) begin
        w_ptr        <= w_ptr_next;
        merge_strobe <= '0;
      end
      if (w_fire) w_segment_end_q <= w_after_end;
      if (w_load) begin
        w_loaded        <= 1'b1;
        w_ptr           <= w_load_ptr;
        w_first_segment <= 1'b1;
        w_segment_end_q <= w_load_end;
      end else if (w_last_fire) begin
        w_loaded <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_fire) begin
      w_offset <= w_next_offset;
      w_left   <= w_left - LEN_W'(1);
      if (w_segment_end) begin
        w_line     <= next_line(w_info.wrap, w_info.line_mask, w_line);
        merge_data <= hold_data;
      end else begin
        merge_data <= line_data;
      end
      if (w_to_hold) hold_data <= line_data;
    end
    if (w_load) begin
      w_info   <= w_load_info;
      w_offset <= w_load_info.offset;
      w_left   <= w_load_info.len;
      w_line   <= w_load_info.line;
    end
  end

  // ===========================================================================
  // Write responses
  // ===========================================================================
  // The oldest burst answers once its data is in and every line operation is
  // acknowledged. The response queue decouples BREADY from the table.
  logic       b_push_ready;
  logic [1:0] b_count;
  logic [1:0] b_resp;

  assign retire = burst_complete[resp_ptr] && b_push_ready;
  assign b_resp = (info[resp_ptr].fixed || error[resp_ptr]) ? AXI_SLVERR : AXI_OKAY;

  always_ff @(posedge clk) begin
    if (!rst_n) resp_ptr <= '0;
    else if (retire) resp_ptr <= resp_ptr + INDEX_W'(1);
  end

  iv_fifo #(
      .WIDTH(S_AXI_ID_W + 2),
      .DEPTH(2)
  ) u_resp (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(retire),
      .push_ready(b_push_ready),
      .push_data ({info[resp_ptr].id, b_resp}),
      .pop_valid (bvalid),
      .pop_ready (bready),
      .pop_data  ({bid, bresp}),
      .count     (b_count)
  );

  // occupancy is not needed
  logic unused_count;
  assign unused_count = ^b_count;

endmodule
