// -----------------------------------------------------------------------------
// iv_xbar.sv : request, response and snoop crossbars
// -----------------------------------------------------------------------------

module iv_xbar
  import iv_pkg::*;
#(
    parameter int NUM_PORTS = 16,
    parameter int NUM_BANKS = 8,
    // messages one engine port can hold for one bank (one per credit)
    parameter int PORT_MSGS = REQ_CREDITS,
    // messages the host port can hold for one bank
    parameter int IO_MSGS   = 8
) (
    input logic clk,
    input logic rst_n,

    iv_port_xbar_if.xbar src [NUM_PORTS+1],
    iv_bank_xbar_if.xbar bank[  NUM_BANKS]
);

  localparam int NUM_SRCS = NUM_PORTS + 1;
  localparam int IO_INDEX = NUM_PORTS;
  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int ORDER_DEPTH = NUM_PORTS * PORT_MSGS + IO_MSGS;
  localparam int RSP_W = $bits(iv_rsp_beat_t);
  localparam int SNPR_W = $bits(iv_snp_rsp_beat_t);

  // ---------------------------------------------------------------------------
  // Flattened channels
  // ---------------------------------------------------------------------------
  logic             [ NUM_SRCS-1:0][NUM_BANKS-1:0] req_valid;
  iv_req_beat_t     [ NUM_SRCS-1:0][NUM_BANKS-1:0] req_beat;
  logic             [ NUM_SRCS-1:0][NUM_BANKS-1:0] req_ready;
  logic             [ NUM_SRCS-1:0]                req_enq;
  logic             [ NUM_SRCS-1:0][   BANK_W-1:0] req_enq_bank;
  logic             [NUM_BANKS-1:0]                out_req_valid;
  iv_req_beat_t     [NUM_BANKS-1:0]                out_req_beat;
  logic             [NUM_BANKS-1:0]                out_req_ready;

  logic             [NUM_BANKS-1:0]                rsp_valid;
  iv_rsp_beat_t     [NUM_BANKS-1:0]                rsp_beat;
  logic             [NUM_BANKS-1:0]                rsp_ready;
  logic             [ NUM_SRCS-1:0]                out_rsp_valid;
  iv_rsp_beat_t     [ NUM_SRCS-1:0]                out_rsp_beat;
  logic             [ NUM_SRCS-1:0]                out_rsp_ready;

  logic             [NUM_BANKS-1:0]                rsp_skid_valid;
  iv_rsp_beat_t     [NUM_BANKS-1:0]                rsp_skid_beat;
  logic             [NUM_BANKS-1:0]                rsp_head_valid;
  iv_rsp_beat_t     [NUM_BANKS-1:0]                rsp_head_beat;
  logic             [NUM_BANKS-1:0]                rsp_head_taken;

  logic             [NUM_BANKS-1:0]                snp_valid;
  iv_snp_req_t      [NUM_BANKS-1:0]                snp_req;
  logic             [NUM_BANKS-1:0]                snp_ready;
  logic             [NUM_PORTS-1:0]                out_snp_valid;
  iv_snp_msg_t      [NUM_PORTS-1:0]                out_snp;
  logic             [NUM_PORTS-1:0]                out_snp_ready;
  // watched by the bound checker only
  logic             [NUM_BANKS-1:0][NUM_PORTS-1:0] snp_take;
  logic             [NUM_BANKS-1:0]                snp_held_valid;
  iv_snp_req_t      [NUM_BANKS-1:0]                snp_held_req;
  logic             [NUM_BANKS-1:0]                snp_held_done;

  logic             [NUM_PORTS-1:0]                snpr_valid;
  iv_snp_rsp_beat_t [NUM_PORTS-1:0]                snpr_beat;
  logic             [NUM_PORTS-1:0]                snpr_ready;
  logic             [NUM_BANKS-1:0]                out_snpr_valid;
  iv_snp_rsp_beat_t [NUM_BANKS-1:0]                out_snpr_beat;
  logic             [NUM_BANKS-1:0]                out_snpr_ready;

  logic             [NUM_PORTS-1:0][NUM_BANKS-1:0] delivered;
  logic             [NUM_PORTS-1:0][  NUM_IDS-1:0] port_clear;
  logic             [NUM_BANKS-1:0]                bank_settle_valid;
  logic             [NUM_BANKS-1:0]                bank_done_valid;
  logic             [NUM_BANKS-1:0][   PORT_W-1:0] bank_done_port;
  logic             [NUM_BANKS-1:0][     ID_W-1:0] bank_done_id;
  logic             [NUM_BANKS-1:0][   PORT_W-1:0] bank_settle_port;
  logic             [NUM_BANKS-1:0][     ID_W-1:0] bank_settle_id;
  logic             [NUM_BANKS-1:0][TURN_GROUPS-1:0] bank_owners;
  logic             [NUM_PORTS-1:0][NUM_BANKS-1:0] port_read_banks;
  logic             [NUM_BANKS-1:0][MAX_PORTS-1:0] bank_delivered;

  for (genvar s = 0; s < NUM_SRCS; s++) begin : g_src_io
    assign req_valid[s]     = src[s].req_valid;
    assign req_beat[s]      = src[s].req_beat;
    assign src[s].req_ready = req_ready[s];
    assign req_enq[s]       = src[s].req_enq;
    assign req_enq_bank[s]  = src[s].req_enq_bank;
    assign src[s].rsp_valid = out_rsp_valid[s];
    assign src[s].rsp_beat  = out_rsp_beat[s];
    assign out_rsp_ready[s] = src[s].rsp_ready;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_io
    assign src[p].snp_valid  = out_snp_valid[p];
    assign src[p].snp        = out_snp[p];
    assign out_snp_ready[p]  = src[p].snp_ready;
    assign snpr_valid[p]     = src[p].snpr_valid;
    assign snpr_beat[p]      = src[p].snpr_beat;
    assign src[p].snpr_ready = snpr_ready[p];
    assign delivered[p]      = src[p].delivered;
  end

  // The host port sends no hash operations and has no turn.
  assign src[IO_INDEX].settled      = '0;
  assign src[IO_INDEX].done         = '0;
  assign src[IO_INDEX].group_quiet  = '0;
  assign src[IO_INDEX].pin_quiet    = '0;
  assign src[IO_INDEX].update_quiet = '0;

  // The host port caches nothing, so it gets no snoops, sends no answers and
  // its delivery notices are not needed.
  assign src[IO_INDEX].snp_valid  = 1'b0;
  assign src[IO_INDEX].snp        = '0;
  assign src[IO_INDEX].snpr_ready = 1'b0;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_io
    assign bank[b].req_valid  = out_req_valid[b];
    assign bank[b].req_beat   = out_req_beat[b];
    assign out_req_ready[b]   = bank[b].req_ready;
    assign rsp_valid[b]       = bank[b].rsp_valid;
    assign rsp_beat[b]        = bank[b].rsp_beat;
    assign bank[b].rsp_ready  = rsp_ready[b];
    assign snp_valid[b]       = bank[b].snp_valid;
    assign snp_req[b]         = bank[b].snp_req;
    assign bank[b].snp_ready  = snp_ready[b];
    assign bank[b].snpr_valid = out_snpr_valid[b];
    assign bank[b].snpr_beat  = out_snpr_beat[b];
    assign out_snpr_ready[b]  = bank[b].snpr_ready;
  end

  // ---------------------------------------------------------------------------
  // Request crossbar
  // ---------------------------------------------------------------------------
  // watched by the bound checker only
  logic [NUM_BANKS-1:0] order_refused;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_req
    logic         [NUM_SRCS-1:0] enq;
    logic         [NUM_SRCS-1:0] in_valid;
    iv_req_beat_t [NUM_SRCS-1:0] in_beat;
    logic         [NUM_SRCS-1:0] in_ready;

    for (genvar s = 0; s < NUM_SRCS; s++) begin : g_in
      assign enq[s]          = req_enq[s] && (req_enq_bank[s] == BANK_W'(b));
      assign in_valid[s]     = req_valid[s][b];
      assign in_beat[s]      = req_beat[s][b];
      assign req_ready[s][b] = in_ready[s];
    end

    iv_xbar_req #(
        .NUM_SRCS   (NUM_SRCS),
        .ORDER_DEPTH(ORDER_DEPTH)
    ) u_req (
        .clk          (clk),
        .rst_n        (rst_n),
        .enq          (enq),
        .in_valid     (in_valid),
        .in_beat      (in_beat),
        .in_ready     (in_ready),
        .out_valid    (out_req_valid[b]),
        .out_beat     (out_req_beat[b]),
        .out_ready    (out_req_ready[b]),
        .order_refused(order_refused[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Response skid registers
  // ---------------------------------------------------------------------------
  // A bank's beat that its destination does not take at once waits in a skid
  // register, so rsp_ready is a register output. A beat in the skid register
  // goes ahead of the bank's next one, and the bank loses no cycle while its
  // beats are taken as they come.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_rsp_skid
    assign rsp_ready[b]      = !rsp_skid_valid[b];
    assign rsp_head_valid[b] = rsp_skid_valid[b] || rsp_valid[b];
    assign rsp_head_beat[b]  = rsp_skid_valid[b] ? rsp_skid_beat[b] : rsp_beat[b];

    always_ff @(posedge clk) begin
      if (!rst_n) rsp_skid_valid[b] <= 1'b0;
      else rsp_skid_valid[b] <= rsp_head_valid[b] && !rsp_head_taken[b];
    end

    always_ff @(posedge clk) begin
      if (!rsp_skid_valid[b]) rsp_skid_beat[b] <= rsp_beat[b];
    end
  end

  // ---------------------------------------------------------------------------
  // Response crossbar
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0][ NUM_SRCS-1:0] rsp_route;
  logic [ NUM_SRCS-1:0][NUM_BANKS-1:0] rsp_grant;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_rsp_route
    for (genvar s = 0; s < NUM_SRCS; s++) begin : g_dst
      localparam logic [SRC_W-1:0] DST_ID = (s == IO_INDEX) ? SRC_IO : SRC_W'(s);
      assign rsp_route[b][s] = rsp_head_valid[b] && (rsp_head_beat[b].dst == DST_ID);
    end
  end

  for (genvar s = 0; s < NUM_SRCS; s++) begin : g_rsp
    logic [NUM_BANKS-1:0]            in_valid;
    logic [NUM_BANKS-1:0]            in_last;
    logic [NUM_BANKS-1:0][RSP_W-1:0] in_data;
    logic [    RSP_W-1:0]            out_data;

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_in
      assign in_valid[b] = rsp_route[b][s];
      assign in_last[b]  = rsp_head_beat[b].last;
      assign in_data[b]  = rsp_head_beat[b];
    end

    iv_xbar_merge #(
        .NUM_IN(NUM_BANKS),
        .WIDTH (RSP_W)
    ) u_merge (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_last  (in_last),
        .in_data  (in_data),
        .in_ready (rsp_grant[s]),
        .out_valid(out_rsp_valid[s]),
        .out_data (out_data),
        .out_ready(out_rsp_ready[s])
    );

    assign out_rsp_beat[s] = iv_rsp_beat_t'(out_data);
  end

  always_comb begin
    rsp_head_taken = '0;
    for (int s = 0; s < NUM_SRCS; s++) rsp_head_taken = rsp_head_taken | rsp_grant[s];
  end

  // ---------------------------------------------------------------------------
  // Delivery notices
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_delivered
    for (genvar p = 0; p < MAX_PORTS; p++) begin : g_port
      if (p < NUM_PORTS) begin : g_used
        assign bank_delivered[b][p] = delivered[p][b];
      end else begin : g_unused
        assign bank_delivered[b][p] = 1'b0;
      end
    end
    assign bank[b].delivered = bank_delivered[b];
  end

  // ---------------------------------------------------------------------------
  // Hash turns and settle notices
  // ---------------------------------------------------------------------------
  // Each bank sends at most two notices per cycle from registers, one from
  // its decide stage and one with each hash answer, and a port takes the
  // notices of every bank in the same cycle.
  logic [NUM_PORTS-1:0][NUM_IDS-1:0] port_settled;
  logic [NUM_PORTS-1:0][NUM_IDS-1:0] port_done;

  always_comb begin
    port_settled = '0;
    port_done    = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (bank_settle_valid[b] && bank_settle_port[b] == PORT_W'(p)) begin
          port_settled[p][bank_settle_id[b]] = 1'b1;
        end
        if (bank_done_valid[b] && bank_done_port[b] == PORT_W'(p)) begin
          port_done[p][bank_done_id[b]] = 1'b1;
        end
      end
    end
  end

  // Flags of the hash turn, formed from registers at both ends and
  // registered here, so a port sees them two cycles after the events they
  // reflect. A port's own busy groups and pin and update banks are left out
  // of its flags, because an operation that waits behind an older one of its
  // own port waits for the same cause. Its own open reads are kept per bank
  // in the port.
  logic [NUM_BANKS-1:0]                  read_open;
  logic [NUM_BANKS-1:0]                  bank_owned;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][TURN_GROUPS-1:0] port_busy_groups;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0]                  port_pin_banks;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0]                  port_update_banks;
  logic [NUM_PORTS:0][NUM_BANKS-1:0][TURN_GROUPS-1:0]   busy_before;
  logic [NUM_PORTS:0][NUM_BANKS-1:0][TURN_GROUPS-1:0]   busy_after;
  logic [NUM_PORTS:0][NUM_BANKS-1:0]                    pin_before;
  logic [NUM_PORTS:0][NUM_BANKS-1:0]                    pin_after;
  logic [NUM_PORTS:0][NUM_BANKS-1:0]                    update_before;
  logic [NUM_PORTS:0][NUM_BANKS-1:0]                    update_after;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0][TURN_GROUPS-1:0] group_quiet;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0]                  pin_quiet;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0]                  update_quiet;

  always_comb begin
    read_open = '0;
    for (int p = 0; p < NUM_PORTS; p++) read_open = read_open | port_read_banks[p];
    for (int b = 0; b < NUM_BANKS; b++) bank_owned[b] = |bank_owners[b];
  end

  // other ports' flags as prefix and suffix ORs
  assign busy_before[0]          = '0;
  assign pin_before[0]           = '0;
  assign update_before[0]        = '0;
  assign busy_after[NUM_PORTS]   = '0;
  assign pin_after[NUM_PORTS]    = '0;
  assign update_after[NUM_PORTS] = '0;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_others
    assign busy_before[p+1]   = busy_before[p] | port_busy_groups[p];
    assign pin_before[p+1]    = pin_before[p] | port_pin_banks[p];
    assign update_before[p+1] = update_before[p] | port_update_banks[p];
    assign busy_after[p]      = busy_after[p+1] | port_busy_groups[p];
    assign pin_after[p]       = pin_after[p+1] | port_pin_banks[p];
    assign update_after[p]    = update_after[p+1] | port_update_banks[p];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_quiet  <= '0;
      pin_quiet    <= '0;
      update_quiet <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        group_quiet[p]  <= ~bank_owners & ~busy_before[p] & ~busy_after[p+1];
        pin_quiet[p]    <= ~bank_owned & ~read_open & ~pin_before[p] & ~pin_after[p+1];
        update_quiet[p] <= ~update_before[p] & ~update_after[p+1];
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_turn_src
    assign src[p].settled        = port_settled[p];
    assign src[p].done           = port_done[p];
    assign src[p].group_quiet    = group_quiet[p];
    assign src[p].pin_quiet      = pin_quiet[p];
    assign src[p].update_quiet   = update_quiet[p];
    assign port_clear[p]         = src[p].clear;
    assign port_read_banks[p]    = src[p].read_banks;
    assign port_busy_groups[p]   = src[p].busy_groups;
    assign port_pin_banks[p]     = src[p].pin_banks;
    assign port_update_banks[p]  = src[p].update_banks;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_turn
    assign bank_settle_valid[b] = bank[b].settle_valid;
    assign bank_done_valid[b]   = bank[b].done_valid;
    assign bank_done_port[b]    = bank[b].done_port;
    assign bank_done_id[b]      = bank[b].done_id;
    assign bank_settle_port[b]  = bank[b].settle_port;
    assign bank_settle_id[b]    = bank[b].settle_id;
    assign bank_owners[b]       = bank[b].owners;
    for (genvar p = 0; p < MAX_PORTS; p++) begin : g_port
      if (p < NUM_PORTS) begin : g_used
        assign bank[b].clear[p] = port_clear[p];
      end else begin : g_unused
        assign bank[b].clear[p] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Snoop multicast
  // ---------------------------------------------------------------------------
  iv_xbar_snp #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_BANKS(NUM_BANKS)
  ) u_snp (
      .clk       (clk),
      .rst_n     (rst_n),
      .bank_valid(snp_valid),
      .bank_req  (snp_req),
      .bank_ready(snp_ready),
      .port_valid(out_snp_valid),
      .port_msg  (out_snp),
      .port_ready(out_snp_ready),
      .held_valid(snp_held_valid),
      .held_req  (snp_held_req),
      .held_done (snp_held_done),
      .take      (snp_take)
  );

  // ---------------------------------------------------------------------------
  // Snoop answers
  // ---------------------------------------------------------------------------
  // An answer goes to the bank that owns its line. The grant is registered and
  // the output has a skid register, so snpr_ready depends neither on any
  // port's answer nor on the bank's ready in the same cycle.
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] snpr_grant;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_snpr
    logic [NUM_PORTS-1:0]             in_valid;
    logic [NUM_PORTS-1:0]             in_last;
    logic [NUM_PORTS-1:0][SNPR_W-1:0] in_data;
    logic [   SNPR_W-1:0]             out_data;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_in
      assign in_valid[p] = snpr_valid[p] && (snpr_beat[p].line[BANK_BITS-1:0] == BANK_BITS'(b));
      assign in_last[p]  = snpr_beat[p].last;
      assign in_data[p]  = snpr_beat[p];
    end

    iv_xbar_merge #(
        .NUM_IN   (NUM_PORTS),
        .WIDTH    (SNPR_W),
        .GRANT_REG(1'b1),
        .SKID     (1'b1)
    ) u_merge (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_last  (in_last),
        .in_data  (in_data),
        .in_ready (snpr_grant[b]),
        .out_valid(out_snpr_valid[b]),
        .out_data (out_data),
        .out_ready(out_snpr_ready[b])
    );

    assign out_snpr_beat[b] = iv_snp_rsp_beat_t'(out_data);
  end

  always_comb begin
    snpr_ready = '0;
    for (int b = 0; b < NUM_BANKS; b++) snpr_ready = snpr_ready | snpr_grant[b];
  end

endmodule
