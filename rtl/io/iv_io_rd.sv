// -----------------------------------------------------------------------------
// iv_io_rd.sv : host read bursts, line issue and read data return
// -----------------------------------------------------------------------------

module iv_io_rd
  import iv_pkg::*;
  import iv_io_pkg::*;
#(
    parameter int BURSTS = 8,
    parameter int LINES  = 16,
    parameter int SLOT_W = $clog2(LINES)
) (
    input logic clk,
    input logic rst_n,
    input logic ar_open,
    input logic r_open,

    // read address
    input  logic                  arvalid,
    output logic                  arready,
    input  logic [S_AXI_ID_W-1:0] arid,
    input  logic [    ADDR_W-1:0] araddr,
    input  logic [     LEN_W-1:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,

    // read data
    output logic                  rvalid,
    input  logic                  rready,
    output logic [S_AXI_ID_W-1:0] rid,
    output logic [    BEAT_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,

    // line operations
    output logic                   op_valid,
    input  logic                   op_ready,
    output logic [LINE_ADDR_W-1:0] op_line,
    output logic [     SLOT_W-1:0] op_slot,

    // answers of line operations
    input logic                      fill_valid,
    input logic [        SLOT_W-1:0] fill_slot,
    input logic                      fill_beat,
    input logic                      fill_last,
    input logic                      fill_error,
    input logic [WORDS_PER_BEAT-1:0] fill_poison,
    input logic [        BEAT_W-1:0] fill_data,

    // FIXED burst accepted
    output logic                  fixed_seen,
    output logic [    ADDR_W-1:0] fixed_addr,
    output logic [S_AXI_ID_W-1:0] fixed_id,

    // checker taps
    output logic              out_overflow,
    output logic [ LINES-1:0] slot_busy,
    output logic [ LINES-1:0] slot_filled
);

  localparam int INDEX_W = $clog2(BURSTS);

  logic [BURSTS-1:0] burst_valid;
  localparam int RAM_W = BEAT_W + WORDS_PER_BEAT;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_W = S_AXI_ID_W + 2 + 1 + BEAT_W;
  localparam int OCC_W = $clog2(OUT_DEPTH + 1) + 1;

  // ===========================================================================
  // Burst table
  // ===========================================================================
  // Allocated in read-address order and retired when the last beat of the
  // burst leaves for the output queue.
  io_burst_t [ BURSTS-1:0] info;
  logic      [ BURSTS-1:0] issued;
  logic      [INDEX_W-1:0] alloc_ptr;
  io_burst_t               ar_info;
  logic                    ar_fire;

  iv_io_burst u_decode (
      .id   (arid),
      .addr (araddr),
      .len  (arlen),
      .size (arsize),
      .burst(arburst),
      .info (ar_info)
  );

  assign arready    = ar_open && !burst_valid[alloc_ptr];
  assign ar_fire    = arvalid && arready;
  assign fixed_seen = ar_fire && ar_info.fixed;
  assign fixed_addr = araddr;
  assign fixed_id   = arid;

  always_ff @(posedge clk) begin
    if (ar_fire) info[alloc_ptr] <= ar_info;
  end

  // ===========================================================================
  // Line issue
  // ===========================================================================
  // One line operation per cycle, each with a line slot reserved for its
  // answer. The slots of a burst are queued in issue order for the return.
  logic                   iss_loaded;
  logic [    INDEX_W-1:0] iss_ptr;
  // only the wrap fields of the issuing burst are read
  /* verilator lint_off UNUSEDSIGNAL */
  io_burst_t              iss_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LINE_ADDR_W-1:0] iss_line;
  logic [    COUNT_W-1:0] iss_left;
  logic                   slot_free_any;
  logic [     SLOT_W-1:0] slot_free;
  logic                   order_push_ready;
  logic                   op_take;
  logic                   iss_last_take;
  logic [    INDEX_W-1:0] iss_load_ptr;
  logic                   iss_load;
  logic                   iss_skip;

  always_comb begin
    slot_free     = '0;
    slot_free_any = 1'b0;
    for (int s = LINES - 1; s >= 0; s--) begin
      if (!slot_busy[s]) begin
        slot_free     = SLOT_W'(s);
        slot_free_any = 1'b1;
      end
    end
  end

  assign op_valid      = iss_loaded && slot_free_any && order_push_ready;
  assign op_line       = iss_line;
  assign op_slot       = slot_free;
  assign op_take       = op_valid && op_ready;
  assign iss_last_take = op_take && (iss_left == COUNT_W'(1));

  // A refused burst has no line to issue and is passed over in one cycle.
  assign iss_load_ptr  = iss_loaded ? iss_ptr + INDEX_W'(1) : iss_ptr;
  assign iss_load      = (!iss_loaded || iss_last_take) && burst_valid[iss_load_ptr]
                       && !issued[iss_load_ptr] && !info[iss_load_ptr].fixed;
  assign iss_skip      = !iss_loaded && burst_valid[iss_ptr] && !issued[iss_ptr]
                       && info[iss_ptr].fixed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iss_loaded <= 1'b0;
      iss_ptr    <= '0;
    end else begin
      if (iss_load) begin
        iss_loaded <= 1'b1;
        iss_ptr    <= iss_load_ptr;
      end else if (iss_last_take) begin
        iss_loaded <= 1'b0;
        iss_ptr    <= iss_ptr + INDEX_W'(1);
      end else if (iss_skip) begin
        iss_ptr <= iss_ptr + INDEX_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_take) begin
      iss_line <= next_line(iss_info.wrap, iss_info.line_mask, iss_line);
      iss_left <= iss_left - COUNT_W'(1);
    end
    if (iss_load) begin
      iss_info <= info[iss_load_ptr];
      iss_line <= info[iss_load_ptr].line;
      iss_left <= info[iss_load_ptr].lines;
    end
  end

  // ===========================================================================
  // Return walk
  // ===========================================================================
  // The walk reads one beat per cycle from the line slots, in burst order.
  // A line segment takes the next slot from the order queue, except the last
  // segment of a revisiting WRAP burst, which reuses the burst's first slot.
  logic                   ret_loaded;
  logic [    INDEX_W-1:0] ret_ptr;
  // the line fields of the returning burst are not read
  /* verilator lint_off UNUSEDSIGNAL */
  io_burst_t              ret_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      OFF_W-1:0] ret_offset;
  logic [      LEN_W-1:0] ret_left;
  logic                   ret_first_segment;
  logic                   ret_need_slot;
  logic                   ret_final_segment;
  logic [     SLOT_W-1:0] ret_slot;
  logic [     SLOT_W-1:0] ret_head_slot;

  logic                   order_valid;
  logic [     SLOT_W-1:0] order_slot;
  logic                   order_pop;
  logic [ $clog2(LINES+1)-1:0] order_count;

  logic [      OFF_W-1:0] ret_next_offset;
  logic                   ret_burst_end;
  logic                   ret_segment_end;
  logic [     SLOT_W-1:0] beat_slot;
  logic                   beat_ready;
  logic                   room;
  logic                   beat_go;
  logic                   ret_last_go;
  logic [    INDEX_W-1:0] ret_load_ptr;
  logic                   ret_load;
  logic                   slot_release;

  assign ret_next_offset = next_offset(ret_info.size, ret_info.wrap, ret_info.cmask, ret_offset);
  assign ret_burst_end   = (ret_left == '0);
  assign ret_segment_end = ret_burst_end
                         || (ret_next_offset[OFF_W-1:LINE_OFF_W] != ret_offset[OFF_W-1:LINE_OFF_W]);

  always_comb begin
    if (!ret_need_slot) beat_slot = ret_slot;
    else if (ret_final_segment) beat_slot = ret_head_slot;
    else beat_slot = order_slot;
  end

  assign beat_ready = ret_info.fixed
                    || (slot_filled[beat_slot] && (!ret_need_slot || ret_final_segment || order_valid));
  assign beat_go    = r_open && ret_loaded && room && beat_ready;
  assign order_pop  = beat_go && !ret_info.fixed && ret_need_slot && !ret_final_segment;
  assign ret_last_go = beat_go && ret_burst_end;

  // the first segment of a revisiting burst keeps its slot for the last one
  assign slot_release = beat_go && !ret_info.fixed && ret_segment_end
                      && !(ret_info.revisit && ret_first_segment && !ret_burst_end);

  assign ret_load_ptr = ret_loaded ? ret_ptr + INDEX_W'(1) : ret_ptr;
  assign ret_load     = (!ret_loaded || ret_last_go) && burst_valid[ret_load_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_loaded        <= 1'b0;
      ret_ptr           <= '0;
      ret_need_slot     <= 1'b0;
      ret_first_segment <= 1'b0;
      ret_final_segment <= 1'b0;
    end else begin
      if (beat_go && ret_segment_end) begin
        ret_need_slot     <= 1'b1;
        ret_first_segment <= 1'b0;
        ret_final_segment <= ret_info.revisit && !ret_burst_end
                           && (ret_next_offset[OFF_W-1:LINE_OFF_W]
                               == ret_info.offset[OFF_W-1:LINE_OFF_W]);
      end else if (beat_go) begin
        ret_need_slot <= 1'b0;
      end
      if (ret_load) begin
        ret_loaded        <= 1'b1;
        ret_ptr           <= ret_load_ptr;
        ret_need_slot     <= 1'b1;
        ret_first_segment <= 1'b1;
        ret_final_segment <= 1'b0;
      end else if (ret_last_go) begin
        ret_loaded <= 1'b0;
        ret_ptr    <= ret_ptr + INDEX_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_go) begin
      ret_offset <= ret_next_offset;
      ret_left   <= ret_left - LEN_W'(1);
      ret_slot   <= beat_slot;
      if (ret_first_segment && ret_need_slot) ret_head_slot <= beat_slot;
    end
    if (ret_load) begin
      ret_info   <= info[ret_load_ptr];
      ret_offset <= info[ret_load_ptr].offset;
      ret_left   <= info[ret_load_ptr].len;
    end
  end

  iv_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(LINES)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(op_take),
      .push_ready(order_push_ready),
      .push_data (op_slot),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  (order_slot),
      .count     (order_count)
  );

  // ---------------------------------------------------------------------------
  // Table and slot state
  // ---------------------------------------------------------------------------
  logic [LINES-1:0] slot_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_valid <= '0;
      issued      <= '0;
      alloc_ptr   <= '0;
      slot_busy   <= '0;
      slot_filled <= '0;
      slot_error  <= '0;
    end else begin
      if (iss_last_take) issued[iss_ptr] <= 1'b1;
      if (iss_skip) issued[iss_ptr] <= 1'b1;
      if (ret_last_go) burst_valid[ret_ptr] <= 1'b0;
      if (ar_fire) begin
        burst_valid[alloc_ptr] <= 1'b1;
        issued[alloc_ptr]      <= 1'b0;
        alloc_ptr              <= alloc_ptr + INDEX_W'(1);
      end
      if (slot_release) begin
        slot_busy[beat_slot]   <= 1'b0;
        slot_filled[beat_slot] <= 1'b0;
      end
      if (op_take) begin
        slot_busy[op_slot]   <= 1'b1;
        slot_filled[op_slot] <= 1'b0;
        slot_error[op_slot]  <= 1'b0;
      end
      if (fill_valid && fill_error) slot_error[fill_slot] <= 1'b1;
      if (fill_valid && fill_last) slot_filled[fill_slot] <= 1'b1;
    end
  end

  // ===========================================================================
  // Line data and output
  // ===========================================================================
  // Beats are read one cycle ahead into a four-entry queue. The walk counts
  // the queue and the read in flight, so RREADY reaches no RAM control.
  logic [   RAM_W-1:0]            ram_rdata;
  logic                           flight_valid;
  logic [S_AXI_ID_W-1:0]          flight_id;
  logic                           flight_last;
  logic                           flight_error;
  logic [WORDS_PER_BEAT-1:0]      flight_words;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic                           out_push_ready;
  logic [WORDS_PER_BEAT-1:0]      beat_words;
  logic [BEAT_BYTES-1:0]          beat_lanes;

  assign room = (OCC_W'(out_count) + OCC_W'(flight_valid)) < OCC_W'(OUT_DEPTH);

  assign beat_lanes = lane_mask(ret_info.size, ret_offset[4:0]);
  for (genvar w = 0; w < WORDS_PER_BEAT; w++) begin : g_words
    assign beat_words[w] = |beat_lanes[w*8+:8];
  end

  iv_ram_1r1w #(
      .WIDTH(RAM_W),
      .DEPTH(2 * LINES)
  ) u_lines (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (beat_go && !ret_info.fixed),
      .raddr({beat_slot, ret_offset[5]}),
      .rdata(ram_rdata),
      .we   (fill_valid),
      .waddr({fill_slot, fill_beat}),
      .wdata({fill_poison, fill_data})
  );

  always_ff @(posedge clk) begin
    if (!rst_n) flight_valid <= 1'b0;
    else flight_valid <= beat_go;
  end

  always_ff @(posedge clk) begin
    if (beat_go) begin
      flight_id    <= ret_info.id;
      flight_last  <= ret_burst_end;
      flight_error <= ret_info.fixed || slot_error[beat_slot];
      flight_words <= beat_words;
    end
  end

  logic [1:0]                flight_resp;
  logic [BEAT_W-1:0]         flight_data;
  logic [WORDS_PER_BEAT-1:0] flight_poison;

  assign flight_poison = ram_rdata[BEAT_W+:WORDS_PER_BEAT];
  assign flight_resp   = (flight_error || |(flight_poison & flight_words)) ? AXI_SLVERR : AXI_OKAY;
  assign flight_data   = flight_error ? '0 : ram_rdata[BEAT_W-1:0];

  iv_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(flight_valid),
      .push_ready(out_push_ready),
      .push_data ({flight_id, flight_resp, flight_last, flight_data}),
      .pop_valid (rvalid),
      .pop_ready (rready),
      .pop_data  ({rid, rresp, rlast, rdata}),
      .count     (out_count)
  );

  assign out_overflow = flight_valid && !out_push_ready;

  // the order queue holds at most one entry per busy slot
  logic unused_count;
  assign unused_count = ^order_count;

endmodule
