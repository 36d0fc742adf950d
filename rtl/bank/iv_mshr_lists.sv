// -----------------------------------------------------------------------------
// iv_mshr_lists.sv : replay buffer and wait lists
// -----------------------------------------------------------------------------

module iv_mshr_lists
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int NUM_MSHRS = 16,
    parameter int RB_SLOTS  = 24
) (
    input logic clk,
    input logic rst_n,

    // decide stage
    // the list fields of the command
    /* verilator lint_off UNUSEDSIGNAL */
    input  b3_cmd_t                        cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  iv_req_beat_t                   b3_req,
    input  logic                           b3_replay,
    input  logic         [LINE_ADDR_W-1:0] b3_line,
    output logic                           park_match,
    output list_id_t                       park_list,

    // list state for the transaction table
    input  logic                 res_event,
    input  logic [NUM_MSHRS-1:0] lock_ready,
    input  logic [NUM_MSHRS-1:0] way_ready,
    output logic [NUM_MSHRS-1:0] lock_empty,
    output logic [NUM_MSHRS-1:0] way_empty,
    output logic [NUM_MSHRS-1:0] lock_busy,
    output logic [NUM_MSHRS-1:0] way_busy,
    output logic [NUM_MSHRS-1:0] lock_push,
    output logic [NUM_MSHRS-1:0] way_push,
    output logic [       RB_W:0] rb_free,

    // replays into the issue stage
    output logic       rp_valid,
    output bank_flit_t rp_flit,
    input  logic       rp_take
);

  localparam int NUM_LISTS = 2 * NUM_MSHRS + 1;
  localparam int RES_LIST = 2 * NUM_MSHRS;
  localparam int SLOT_BITS = $clog2(RB_SLOTS);
  localparam int ENTRY_BITS = $clog2(NUM_MSHRS);

  typedef logic [SLOT_BITS-1:0] slot_t;

  function automatic int list_number(list_id_t id);
    case (id.kind)
      LIST_LOCK: return int'(id.index);
      LIST_WAY:  return NUM_MSHRS + int'(id.index);
      default:   return RES_LIST;
    endcase
  endfunction

  function automatic list_id_t list_id(int number);
    list_id_t id;
    if (number == RES_LIST) begin
      id.kind  = LIST_RES;
      id.index = '0;
    end else if (number >= NUM_MSHRS) begin
      id.kind  = LIST_WAY;
      id.index = MSHR_W'(number - NUM_MSHRS);
    end else begin
      id.kind  = LIST_LOCK;
      id.index = MSHR_W'(number);
    end
    return id;
  endfunction

  // ===========================================================================
  // Slot and list state
  // ===========================================================================
  logic     [   RB_SLOTS-1:0] slot_valid;
  logic     [LINE_ADDR_W-1:0] slot_line  [ RB_SLOTS];
  list_id_t                   slot_list  [ RB_SLOTS];
  slot_t                      slot_next  [ RB_SLOTS];
  // older[i][j]: slot i arrived before slot j
  logic     [   RB_SLOTS-1:0] older      [ RB_SLOTS];

  slot_t                      head       [NUM_LISTS];
  slot_t                      tail       [NUM_LISTS];
  logic     [  NUM_LISTS-1:0] filled;
  logic     [  NUM_LISTS-1:0] inflight;
  logic                       res_armed;

  // ===========================================================================
  // Parked request match
  // ===========================================================================
  // Only requests that arrived before this flit count. The flit follows the
  // youngest of them, so requests to one line keep their arrival order
  // however the older ones move between lists.
  logic     [   RB_SLOTS-1:0] same_line;
  logic     [   RB_SLOTS-1:0] ahead;
  logic     [   RB_SLOTS-1:0] youngest;
  slot_t                      own_slot;

  assign own_slot = cmd.slot[SLOT_BITS-1:0];

  for (genvar i = 0; i < RB_SLOTS; i++) begin : g_match
    assign same_line[i] = slot_valid[i] && (slot_line[i] == b3_line);
    assign ahead[i]     = same_line[i] && (!b3_replay || older[i][own_slot]);
  end

  for (genvar i = 0; i < RB_SLOTS; i++) begin : g_youngest
    assign youngest[i] = ahead[i] && ((ahead & older[i]) == '0);
  end

  always_comb begin
    park_match = |ahead;
    park_list  = '0;
    for (int i = 0; i < RB_SLOTS; i++) begin
      if (youngest[i]) park_list = slot_list[i];
    end
  end

  // ===========================================================================
  // List update
  // ===========================================================================
  logic  res_pop;
  logic  do_pop;
  logic  do_push;
  int    pop_number;
  /* verilator lint_off UNUSEDSIGNAL */
  int    push_number;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t free_slot;
  slot_t push_slot;
  logic  rb_write;

  always_comb begin
    free_slot = '0;
    for (int i = RB_SLOTS - 1; i >= 0; i--) begin
      if (!slot_valid[i]) free_slot = slot_t'(i);
    end
  end

  assign do_pop      = cmd.valid && cmd.pop;
  assign do_push     = cmd.valid && cmd.push;
  assign pop_number  = list_number(cmd.from_list);
  assign push_number = list_number(cmd.to_list);
  assign push_slot   = cmd.new_slot ? free_slot : own_slot;
  assign rb_write    = do_push && cmd.new_slot;

  always_comb begin
    lock_push = '0;
    way_push  = '0;
    if (do_push && cmd.to_list.kind == LIST_LOCK) begin
      lock_push[cmd.to_list.index[ENTRY_BITS-1:0]] = 1'b1;
    end
    if (do_push && cmd.to_list.kind == LIST_WAY) begin
      way_push[cmd.to_list.index[ENTRY_BITS-1:0]] = 1'b1;
    end
  end

  assign res_pop = do_pop && (pop_number == RES_LIST);

  // ---------------------------------------------------------------------------
  // Replay launch
  // ---------------------------------------------------------------------------
  logic         [NUM_LISTS-1:0] eligible;
  logic         [NUM_LISTS-1:0] grant;
  logic                         launch;
  logic                         launch_follower;
  logic                         rp_from_ram;
  logic                         rp_held;
  bank_flit_t                   rp_hold;
  slot_t                        rp_slot_q;
  list_id_t                     rp_list_q;
  slot_t                        read_slot;
  iv_req_beat_t                 read_req;
  int                           launch_number;

  always_comb begin
    eligible = '0;
    for (int e = 0; e < NUM_MSHRS; e++) begin
      eligible[e]           = filled[e] && !inflight[e] && lock_ready[e];
      eligible[NUM_MSHRS+e] = filled[NUM_MSHRS+e] && !inflight[NUM_MSHRS+e] && way_ready[e];
    end
    eligible[RES_LIST] = filled[RES_LIST] && !inflight[RES_LIST] && res_armed;
  end

  iv_rr_arb #(
      .N(NUM_LISTS)
  ) u_launch_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (eligible),
      .grant  (grant),
      .advance(launch)
  );

  always_comb begin
    launch_number = 0;
    for (int l = 0; l < NUM_LISTS; l++) begin
      if (grant[l]) launch_number = l;
    end
  end

  // A second flit is fetched as its first issues, so it is offered in the
  // next cycle as the issue stage expects.
  assign launch_follower = rp_take && rp_flit.pair;
  assign launch = !launch_follower && (|eligible) && (!rp_valid || rp_take);
  assign read_slot = launch_follower ? slot_next[rp_flit.slot[SLOT_BITS-1:0]] : head[launch_number];

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      filled     <= '0;
      inflight   <= '0;
      res_armed  <= 1'b0;
      rb_free    <= (RB_W + 1)'(RB_SLOTS);
      for (int l = 0; l < NUM_LISTS; l++) begin
        head[l] <= '0;
        tail[l] <= '0;
      end
      for (int i = 0; i < RB_SLOTS; i++) begin
        slot_next[i] <= '0;
        slot_list[i] <= '0;
        older[i]     <= '0;
      end
    end else begin
      // pop the head of the list the flit was replayed from
      if (do_pop) begin
        if (head[pop_number] == tail[pop_number]) filled[pop_number] <= 1'b0;
        else head[pop_number] <= slot_next[head[pop_number]];
        if (!do_push) slot_valid[own_slot] <= 1'b0;
      end

      // append at the tail of the target list
      if (do_push) begin
        if (!filled[push_number]) begin
          head[push_number]   <= push_slot;
          filled[push_number] <= 1'b1;
        end else begin
          slot_next[tail[push_number]] <= push_slot;
        end
        tail[push_number]     <= push_slot;
        slot_valid[push_slot] <= 1'b1;
        slot_list[push_slot]  <= cmd.to_list;
        if (cmd.new_slot) begin
          for (int i = 0; i < RB_SLOTS; i++) begin
            older[i][push_slot] <= slot_valid[i];
            older[push_slot][i] <= 1'b0;
          end
        end
      end

      // replay in flight from launch until its last flit passes decide
      if (cmd.valid && cmd.release_list) inflight[pop_number] <= 1'b0;
      if (launch) inflight[launch_number] <= 1'b1;

      // the resource list replays once per freed resource or departure
      if (res_event || res_pop) res_armed <= 1'b1;
      else if (launch && launch_number == RES_LIST) res_armed <= 1'b0;

      rb_free <= rb_free - (RB_W + 1)'(rb_write) + (RB_W + 1)'(do_pop && !do_push);
    end
  end

  always_ff @(posedge clk) begin
    if (do_push) slot_line[push_slot] <= b3_line;
  end

  // ===========================================================================
  // Replay buffer storage
  // ===========================================================================
  iv_ram_1r1w #(
      .WIDTH(REQ_W),
      .DEPTH(RB_SLOTS)
  ) u_replay_ram (
      .clk  (clk),
      .re   (launch || launch_follower),
      .raddr(read_slot),
      .rdata(read_req),
      .we   (rb_write),
      .waddr(push_slot),
      .wdata(b3_req)
  );

  // ---------------------------------------------------------------------------
  // Replay offer
  // ---------------------------------------------------------------------------
  // The RAM output is offered the cycle after the read and copied into a
  // holding register if the issue stage does not take it at once.
  bank_flit_t ram_flit;

  always_comb begin
    ram_flit           = '0;
    ram_flit.op        = BOP_REQ;
    ram_flit.replay    = 1'b1;
    ram_flit.slot      = RB_W'(rp_slot_q);
    ram_flit.list      = rp_list_q;
    ram_flit.token     = (rp_list_q.kind == LIST_LOCK);
    ram_flit.entry     = rp_list_q.index;
    ram_flit.pair      = (read_req.beat == 1'b0) && !read_req.last;
    ram_flit.follower  = (read_req.beat == 1'b1);
    ram_flit.last_flit = read_req.last;
    ram_flit.line      = read_req.line;
    ram_flit.req       = read_req;
  end

  assign rp_flit = rp_held ? rp_hold : ram_flit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rp_valid    <= 1'b0;
      rp_from_ram <= 1'b0;
      rp_held     <= 1'b0;
      rp_slot_q   <= '0;
      rp_list_q   <= '0;
    end else begin
      if (launch || launch_follower) begin
        rp_valid    <= 1'b1;
        rp_from_ram <= 1'b1;
        rp_held     <= 1'b0;
        rp_slot_q   <= read_slot;
        rp_list_q   <= launch_follower ? rp_flit.list : list_id(launch_number);
      end else if (rp_take) begin
        rp_valid <= 1'b0;
        rp_held  <= 1'b0;
      end else if (rp_valid && rp_from_ram) begin
        rp_held     <= 1'b1;
        rp_from_ram <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rp_valid && rp_from_ram && !rp_take) rp_hold <= ram_flit;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  for (genvar e = 0; e < NUM_MSHRS; e++) begin : g_out
    assign lock_empty[e] = !filled[e];
    assign way_empty[e]  = !filled[NUM_MSHRS+e];
    assign lock_busy[e]  = inflight[e];
    assign way_busy[e]   = inflight[NUM_MSHRS+e];
  end

endmodule
