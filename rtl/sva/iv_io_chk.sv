// -----------------------------------------------------------------------------
// iv_io_chk.sv : host port assertions
// -----------------------------------------------------------------------------

module iv_io_chk
  import iv_pkg::*;
#(
    parameter int NUM_BANKS = 8,
    parameter int W_BURSTS  = 8,
    parameter int R_LINES   = 16,
    parameter int IO_MSGS   = 8
) (
    input logic clk,
    input logic rst_n,
    input logic block_ready,

    // host slave
    input logic                  awvalid,
    input logic                  awready,
    input logic [S_AXI_ID_W-1:0] awid,
    input logic [    ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  wvalid,
    input logic                  wready,
    input logic [    BEAT_W-1:0] wdata,
    input logic [BEAT_BYTES-1:0] wstrb,
    input logic                  wlast,
    input logic                  bvalid,
    input logic                  bready,
    input logic [S_AXI_ID_W-1:0] bid,
    input logic [           1:0] bresp,
    input logic                  arvalid,
    input logic                  arready,
    input logic [S_AXI_ID_W-1:0] arid,
    input logic [    ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic [           2:0] arsize,
    input logic [           1:0] arburst,
    input logic                  rvalid,
    input logic                  rready,
    input logic [S_AXI_ID_W-1:0] rid,
    input logic [    BEAT_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast,

    // crossbar side
    input logic         [NUM_BANKS-1:0] req_valid,
    input iv_req_beat_t [NUM_BANKS-1:0] req_beat,
    input logic         [NUM_BANKS-1:0] req_ready,
    input logic                         req_enq,
    input logic         [   BANK_W-1:0] req_enq_bank,
    input logic                         rsp_valid,
    input iv_rsp_beat_t                 rsp_beat,
    input logic                         rsp_ready,
    input logic         [NUM_BANKS-1:0] delivered,

    // internal state
    input logic [         NUM_IDS-1:0] id_busy,
    input logic [         NUM_IDS-1:0] id_write,
    input logic                        take,
    input logic [            ID_W-1:0] take_id,
    input logic                        wr_take,
    input logic [$clog2(W_BURSTS)-1:0] wr_burst,
    input logic                        ack_valid,
    input logic [$clog2(W_BURSTS)-1:0] ack_burst,
    input logic                        fill_valid,
    input logic [ $clog2(R_LINES)-1:0] fill_slot,
    input logic [         R_LINES-1:0] slot_busy,
    input logic [         R_LINES-1:0] slot_filled,
    input logic                        out_overflow
);

  // properties are judged only after a first real reset
  logic active;

  iv_chk_reset u_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .active(active)
  );

  localparam int INDEX_W = $clog2(W_BURSTS);
  localparam int SHADOW = 32;
  localparam int SHADOW_W = $clog2(SHADOW);
  localparam int MSG_W = $clog2(IO_MSGS + 2) + 1;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  // ===========================================================================
  // Write bursts seen from the pins
  // ===========================================================================
  // One record per accepted write address, at the index of the port's burst
  // table, which is the acceptance count modulo its size. The record counts
  // the burst's beats and line operations. Write responses are matched
  // against a separate queue of IDs, because a burst leaves the table before
  // its response is taken.
  localparam int SEQ_W = 16;

  logic [W_BURSTS-1:0]                 rec_used;
  logic [W_BURSTS-1:0][S_AXI_ID_W-1:0] rec_id;
  logic [W_BURSTS-1:0][     SEQ_W-1:0] rec_seq;
  logic [W_BURSTS-1:0][           8:0] rec_beats_left;
  logic [W_BURSTS-1:0][        ID_W:0] rec_ops;
  logic [   SEQ_W-1:0]                 aw_seq;
  logic [ INDEX_W-1:0]                 rec_data;
  logic [  SHADOW-1:0][S_AXI_ID_W-1:0] resp_id;
  logic [  SHADOW-1:0][     SEQ_W-1:0] resp_seq;
  logic [SHADOW_W-1:0]                 resp_head;
  logic [SHADOW_W-1:0]                 resp_tail;
  logic [  SHADOW_W:0]                 resp_count;
  logic [ INDEX_W-1:0]                 rec_alloc;

  assign rec_alloc = INDEX_W'(aw_seq);

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_used   <= '0;
      aw_seq     <= '0;
      rec_data   <= '0;
      resp_head  <= '0;
      resp_tail  <= '0;
      resp_count <= '0;
    end else begin
      for (int k = 0; k < W_BURSTS; k++) begin
        rec_ops[k] <= rec_ops[k] + (ID_W + 1)'(wr_take && (wr_burst == INDEX_W'(k)))
                    - (ID_W + 1)'(ack_valid && (ack_burst == INDEX_W'(k)));
      end
      if (w_fire) begin
        rec_beats_left[rec_data] <= rec_beats_left[rec_data] - 9'd1;
        if (rec_beats_left[rec_data] == 9'd1) rec_data <= rec_data + INDEX_W'(1);
      end
      if (aw_fire) begin
        rec_used[rec_alloc]       <= 1'b1;
        rec_id[rec_alloc]         <= awid;
        rec_seq[rec_alloc]        <= aw_seq;
        rec_beats_left[rec_alloc] <= 9'(awlen) + 9'd1;
        rec_ops[rec_alloc]        <= '0;
        aw_seq                    <= aw_seq + SEQ_W'(1);
        resp_id[resp_tail]        <= awid;
        resp_seq[resp_tail]       <= aw_seq;
        resp_tail                 <= resp_tail + SHADOW_W'(1);
      end
      if (b_fire) resp_head <= resp_head + SHADOW_W'(1);
      resp_count <= resp_count + (SHADOW_W + 1)'(aw_fire) - (SHADOW_W + 1)'(b_fire);
    end
  end

  // a burst whose data is in and whose line operations are all answered
  logic [W_BURSTS-1:0] rec_done;
  logic [W_BURSTS-1:0] rec_older_same_open;

  always_comb begin
    for (int k = 0; k < W_BURSTS; k++) begin
      rec_done[k] = !rec_used[k] || ((rec_beats_left[k] == '0) && (rec_ops[k] == '0));
    end
    for (int k = 0; k < W_BURSTS; k++) begin
      rec_older_same_open[k] = 1'b0;
      for (int j = 0; j < W_BURSTS; j++) begin
        logic [SEQ_W-1:0] distance;
        distance = rec_seq[k] - rec_seq[j];
        if (j != k && !rec_done[j] && (rec_id[j] == rec_id[k]) && !distance[SEQ_W-1]) begin
          rec_older_same_open[k] = 1'b1;
        end
      end
    end
  end

  // the burst whose response is due next, while its record is not reused
  logic [INDEX_W-1:0] resp_index;
  logic               resp_in_table;

  assign resp_index    = INDEX_W'(resp_seq[resp_head]);
  assign resp_in_table = rec_used[resp_index] && (rec_seq[resp_index] == resp_seq[resp_head]);

  // ---------------------------------------------------------------------------
  // Write ordering and responses
  // ---------------------------------------------------------------------------
  a_write_same_id_order :
  assert property (@(posedge clk) disable iff (!active)
      wr_take |-> rec_used[wr_burst] && !rec_older_same_open[wr_burst]);

  a_write_table_reuse :
  assert property (@(posedge clk) disable iff (!active) aw_fire |-> rec_done[rec_alloc]);

  a_write_response_order :
  assert property (@(posedge clk) disable iff (!active)
      b_fire |-> (resp_count != '0) && (bid == resp_id[resp_head]));

  a_write_response_after_effect :
  assert property (@(posedge clk) disable iff (!active)
      b_fire |-> !resp_in_table || rec_done[resp_index]);

  a_write_ack_known :
  assert property (@(posedge clk) disable iff (!active)
      ack_valid |-> rec_used[ack_burst] && (rec_ops[ack_burst] != '0));

  a_wlast_position :
  assert property (@(posedge clk) disable iff (!active)
      w_fire |-> rec_used[rec_data] && (wlast == (rec_beats_left[rec_data] == 9'd1)));

  a_write_shadow_room :
  assert property (@(posedge clk) disable iff (!active) resp_count <= (SHADOW_W + 1)'(SHADOW));

  // ===========================================================================
  // Read bursts seen from the pins
  // ===========================================================================
  logic [  SHADOW-1:0][S_AXI_ID_W-1:0] read_id;
  logic [  SHADOW-1:0][           7:0] read_len;
  logic [SHADOW_W-1:0]                 read_head;
  logic [SHADOW_W-1:0]                 read_tail;
  logic [  SHADOW_W:0]                 read_count;
  logic [         7:0]                 read_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_head  <= '0;
      read_tail  <= '0;
      read_count <= '0;
      read_beat  <= '0;
    end else begin
      if (ar_fire) begin
        read_id[read_tail]  <= arid;
        read_len[read_tail] <= arlen;
        read_tail           <= read_tail + SHADOW_W'(1);
      end
      if (r_fire) begin
        read_beat <= rlast ? 8'd0 : read_beat + 8'd1;
        if (rlast) read_head <= read_head + SHADOW_W'(1);
      end
      read_count <= read_count + (SHADOW_W + 1)'(ar_fire) - (SHADOW_W + 1)'(r_fire && rlast);
    end
  end

  a_read_order :
  assert property (@(posedge clk) disable iff (!active)
      r_fire |-> (read_count != '0) && (rid == read_id[read_head]));

  a_read_last :
  assert property (@(posedge clk) disable iff (!active)
      r_fire |-> rlast == (read_beat == read_len[read_head]));

  a_read_shadow_room :
  assert property (@(posedge clk) disable iff (!active) read_count <= (SHADOW_W + 1)'(SHADOW));

  // ===========================================================================
  // Acceptance gate
  // ===========================================================================
  a_closed :
  assert property (@(posedge clk) disable iff (!active)
      !block_ready |-> !awready && !wready && !arready);

  // ===========================================================================
  // Handshake stability
  // ===========================================================================
  // verilog_format: off
  a_b_stable :
  assert property (@(posedge clk) disable iff (!active)
      bvalid && !bready |=> bvalid && $stable(bid) && $stable(bresp));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!active)
      rvalid && !rready |=> rvalid && $stable(rid) && $stable(rdata) && $stable(rresp)
      && $stable(rlast));
  // verilog_format: on

  // ---------------------------------------------------------------------------
  // Host hold duties
  // ---------------------------------------------------------------------------
  // The host is reset by rst_n itself and drops its valid signals a cycle
  // before the port's reset falls. Each hold is therefore judged an edge
  // later, from sampled values only and only while the port is still out of
  // reset, because simulators disagree on a disable iff that changes on the
  // checking edge.
  // verilog_format: off
  a_aw_stable :
  assert property (@(posedge clk)
      active && $past(active) && $past(active, 2) && $past(awvalid && !awready, 2)
      |-> $past(awvalid) && ($past(awid) == $past(awid, 2))
      && ($past(awaddr) == $past(awaddr, 2)) && ($past(awlen) == $past(awlen, 2))
      && ($past(awsize) == $past(awsize, 2)) && ($past(awburst) == $past(awburst, 2)));

  a_w_stable :
  assert property (@(posedge clk)
      active && $past(active) && $past(active, 2) && $past(wvalid && !wready, 2)
      |-> $past(wvalid) && ($past(wdata) == $past(wdata, 2))
      && ($past(wstrb) == $past(wstrb, 2)) && ($past(wlast) == $past(wlast, 2)));

  a_ar_stable :
  assert property (@(posedge clk)
      active && $past(active) && $past(active, 2) && $past(arvalid && !arready, 2)
      |-> $past(arvalid) && ($past(arid) == $past(arid, 2))
      && ($past(araddr) == $past(araddr, 2)) && ($past(arlen) == $past(arlen, 2))
      && ($past(arsize) == $past(arsize, 2)) && ($past(arburst) == $past(arburst, 2)));
  // verilog_format: on

  // ===========================================================================
  // Crossbar side
  // ===========================================================================
  logic [NUM_BANKS-1:0][MSG_W-1:0] messages;

  always @(posedge clk) begin
    if (!rst_n) begin
      messages <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        messages[b] <= messages[b] + MSG_W'(req_enq && (req_enq_bank == BANK_W'(b)))
                     - MSG_W'(req_valid[b] && req_ready[b] && req_beat[b].last);
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    // verilog_format: off
    a_req_stable :
    assert property (@(posedge clk) disable iff (!active)
        req_valid[b] && !req_ready[b] |=> req_valid[b] && $stable(req_beat[b]));

    a_req_second_beat :
    assert property (@(posedge clk) disable iff (!active)
        req_valid[b] && req_ready[b] && !req_beat[b].last
        |=> req_valid[b] && req_beat[b].beat && $stable(req_beat[b].id));
    // verilog_format: on

    a_req_enqueued :
    assert property (@(posedge clk) disable iff (!active) req_valid[b] |-> messages[b] != '0);

    a_req_room :
    assert property (@(posedge clk) disable iff (!active) messages[b] <= MSG_W'(IO_MSGS));

    a_req_in_use :
    assert property (@(posedge clk) disable iff (!active)
        req_valid[b] |-> id_busy[req_beat[b].id]
        && (id_write[req_beat[b].id] == (req_beat[b].opcode == OP_IO_WRITE)));
  end

  // ---------------------------------------------------------------------------
  // Request IDs and answers
  // ---------------------------------------------------------------------------
  a_id_fresh :
  assert property (@(posedge clk) disable iff (!active) take |-> !id_busy[take_id]);

  a_rsp_taken :
  assert property (@(posedge clk) disable iff (!active) rsp_ready);

  a_rsp_id_in_use :
  assert property (@(posedge clk) disable iff (!active) rsp_valid |-> id_busy[rsp_beat.id]);

  a_fill_reserved :
  assert property (@(posedge clk) disable iff (!active)
      fill_valid |-> slot_busy[fill_slot] && !slot_filled[fill_slot]);

  a_filled_busy :
  assert property (@(posedge clk) disable iff (!active) (slot_filled & ~slot_busy) == '0);

  a_out_room :
  assert property (@(posedge clk) disable iff (!active) !out_overflow);

  logic              done_last;
  logic [BANK_W-1:0] done_bank;

  always @(posedge clk) begin
    if (!rst_n) done_last <= 1'b0;
    else done_last <= rsp_valid && rsp_ready && rsp_beat.last;
    done_bank <= rsp_beat.bank;
  end

  a_delivered :
  assert property (@(posedge clk) disable iff (!active)
      delivered == (done_last ? (NUM_BANKS'(1) << done_bank) : '0));

  // ===========================================================================
  // Coverage
  // ===========================================================================
  c_same_id_wait :
  cover property (@(posedge clk) disable iff (!active) |rec_older_same_open);

  c_all_ids :
  cover property (@(posedge clk) disable iff (!active) &id_busy);

  c_slots_full :
  cover property (@(posedge clk) disable iff (!active) &slot_busy);

  c_wrap_read :
  cover property (@(posedge clk) disable iff (!active) ar_fire && (arburst == 2'd2));

  c_fixed_write :
  cover property (@(posedge clk) disable iff (!active) aw_fire && (awburst == 2'd0));

  // fields read only in part or only by the stability checks
  logic unused_fields;
  assign unused_fields = ^{rresp, rdata, bresp, rsp_beat};

endmodule
