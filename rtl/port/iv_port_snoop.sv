// -----------------------------------------------------------------------------
// iv_port_snoop.sv : snoop delivery and snoop answer buffers
// -----------------------------------------------------------------------------

module iv_port_snoop
  import iv_pkg::*;
#(
    parameter int PORT_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    input logic block_ready,

    // snoops from the crossbar
    input  logic        snp_valid,
    // bank unused, answers are routed by line
    /* verilator lint_off UNUSEDSIGNAL */
    input  iv_snp_msg_t snp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        snp_ready,

    // engine snoop pins
    output logic                   eng_snp_valid,
    input  logic                   eng_snp_ready,
    output logic                   eng_snp_kind,
    output logic [LINE_ADDR_W-1:0] eng_snp_line,

    // engine snoop answer pins
    input  logic                   eng_snpr_valid,
    output logic                   eng_snpr_ready,
    input  logic [LINE_ADDR_W-1:0] eng_snpr_line,
    input  logic [     MESI_W-1:0] eng_snpr_state,
    input  logic                   eng_snpr_last,
    input  logic [     BEAT_W-1:0] eng_snpr_data,

    // snoop answers to the crossbar
    output logic             snpr_valid,
    output iv_snp_rsp_beat_t snpr_beat,
    input  logic             snpr_ready
);

  localparam int SNOOP_DEPTH = 2;
  localparam int ANSWER_DEPTH = 2;
  localparam int SNOOP_W = LINE_ADDR_W + 1;
  localparam int COUNT_W = $clog2(ANSWER_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Snoops to the engine
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SNOOP_DEPTH+1)-1:0] snoop_count;  // occupancy not needed
  /* verilator lint_on UNUSEDSIGNAL */

  iv_fifo #(
      .WIDTH(SNOOP_W),
      .DEPTH(SNOOP_DEPTH)
  ) u_snoop_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(snp_valid),
      .push_ready(snp_ready),
      .push_data ({snp.line, snp.kind}),
      .pop_valid (eng_snp_valid),
      .pop_ready (eng_snp_ready),
      .pop_data  ({eng_snp_line, eng_snp_kind}),
      .count     (snoop_count)
  );

  // ---------------------------------------------------------------------------
  // Snoop answers to the crossbar
  // ---------------------------------------------------------------------------
  // An answer is offered only once its last beat is buffered, so the two
  // beats of an M answer leave back to back.
  iv_snp_rsp_beat_t               push_beat;
  logic                           push_fire;
  logic                           second_beat;
  logic                           answer_head_valid;
  logic                           pop_fire;
  logic             [COUNT_W-1:0] whole_answers;
  logic                           answer_room;
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [COUNT_W-1:0] answer_count;  // occupancy not needed
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    push_beat       = '0;
    push_beat.port  = PORT_W'(PORT_INDEX);
    push_beat.line  = eng_snpr_line;
    push_beat.state = iv_mesi_e'(eng_snpr_state);
    push_beat.beat  = second_beat;
    push_beat.last  = eng_snpr_last;
    push_beat.data  = eng_snpr_data;
  end

  iv_fifo #(
      .WIDTH($bits(iv_snp_rsp_beat_t)),
      .DEPTH(ANSWER_DEPTH)
  ) u_answer_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(eng_snpr_valid && block_ready),
      .push_ready(answer_room),
      .push_data (push_beat),
      .pop_valid (answer_head_valid),
      .pop_ready (pop_fire),
      .pop_data  (snpr_beat),
      .count     (answer_count)
  );

  // no answer is taken in reset or during initialization
  assign eng_snpr_ready = answer_room && block_ready;
  assign push_fire      = eng_snpr_valid && eng_snpr_ready;
  assign snpr_valid     = answer_head_valid && (whole_answers != '0);
  assign pop_fire       = snpr_valid && snpr_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_beat   <= 1'b0;
      whole_answers <= '0;
    end else begin
      if (push_fire) second_beat <= !eng_snpr_last;
      whole_answers <= whole_answers + COUNT_W'(push_fire && eng_snpr_last)
                     - COUNT_W'(pop_fire && snpr_beat.last);
    end
  end

endmodule
