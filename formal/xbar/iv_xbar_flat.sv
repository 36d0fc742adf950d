// -----------------------------------------------------------------------------
// iv_xbar_flat.sv : iv_xbar with its interfaces opened into flat ports
// -----------------------------------------------------------------------------

module iv_xbar_flat
  import iv_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    parameter int NUM_BANKS = 2,
    parameter int PORT_MSGS = 2,
    parameter int IO_MSGS   = 2
) (
    input logic clk,
    input logic rst_n,

    // requesters, host port last
    input  logic         [NUM_PORTS:0][NUM_BANKS-1:0] req_valid,
    input  iv_req_beat_t [NUM_PORTS:0][NUM_BANKS-1:0] req_beat,
    output logic         [NUM_PORTS:0][NUM_BANKS-1:0] req_ready,
    input  logic         [NUM_PORTS:0]                req_enq,
    input  logic         [NUM_PORTS:0][   BANK_W-1:0] req_enq_bank,

    output logic         [NUM_PORTS:0] rsp_valid,
    output iv_rsp_beat_t [NUM_PORTS:0] rsp_beat,
    input  logic         [NUM_PORTS:0] rsp_ready,

    input logic [NUM_PORTS:0][NUM_BANKS-1:0] delivered,

    output logic             [NUM_PORTS:0] snp_valid,
    output iv_snp_msg_t      [NUM_PORTS:0] snp,
    input  logic             [NUM_PORTS:0] snp_ready,
    input  logic             [NUM_PORTS:0] snpr_valid,
    input  iv_snp_rsp_beat_t [NUM_PORTS:0] snpr_beat,
    output logic             [NUM_PORTS:0] snpr_ready,

    // banks
    output logic         [NUM_BANKS-1:0] bank_req_valid,
    output iv_req_beat_t [NUM_BANKS-1:0] bank_req_beat,
    input  logic         [NUM_BANKS-1:0] bank_req_ready,

    input  logic         [NUM_BANKS-1:0] bank_rsp_valid,
    input  iv_rsp_beat_t [NUM_BANKS-1:0] bank_rsp_beat,
    output logic         [NUM_BANKS-1:0] bank_rsp_ready,

    output logic [NUM_BANKS-1:0][MAX_PORTS-1:0] bank_delivered,

    input  logic             [NUM_BANKS-1:0] bank_snp_valid,
    input  iv_snp_req_t      [NUM_BANKS-1:0] bank_snp_req,
    output logic             [NUM_BANKS-1:0] bank_snp_ready,
    output logic             [NUM_BANKS-1:0] bank_snpr_valid,
    output iv_snp_rsp_beat_t [NUM_BANKS-1:0] bank_snpr_beat,
    input  logic             [NUM_BANKS-1:0] bank_snpr_ready
);

  iv_port_xbar_if #(.NUM_BANKS(NUM_BANKS)) src_if[NUM_PORTS+1] ();
  iv_bank_xbar_if bank_if[NUM_BANKS] ();

  for (genvar s = 0; s <= NUM_PORTS; s++) begin : g_src
    assign src_if[s].req_valid    = req_valid[s];
    assign src_if[s].req_beat     = req_beat[s];
    assign req_ready[s]           = src_if[s].req_ready;
    assign src_if[s].req_enq      = req_enq[s];
    assign src_if[s].req_enq_bank = req_enq_bank[s];
    assign rsp_valid[s]           = src_if[s].rsp_valid;
    assign rsp_beat[s]            = src_if[s].rsp_beat;
    assign src_if[s].rsp_ready    = rsp_ready[s];
    assign src_if[s].delivered    = delivered[s];
    assign snp_valid[s]           = src_if[s].snp_valid;
    assign snp[s]                 = src_if[s].snp;
    assign src_if[s].snp_ready    = snp_ready[s];
    assign src_if[s].snpr_valid   = snpr_valid[s];
    assign src_if[s].snpr_beat    = snpr_beat[s];
    assign snpr_ready[s]          = src_if[s].snpr_ready;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign bank_req_valid[b]     = bank_if[b].req_valid;
    assign bank_req_beat[b]      = bank_if[b].req_beat;
    assign bank_if[b].req_ready  = bank_req_ready[b];
    assign bank_if[b].rsp_valid  = bank_rsp_valid[b];
    assign bank_if[b].rsp_beat   = bank_rsp_beat[b];
    assign bank_rsp_ready[b]     = bank_if[b].rsp_ready;
    assign bank_delivered[b]     = bank_if[b].delivered;
    assign bank_if[b].snp_valid  = bank_snp_valid[b];
    assign bank_if[b].snp_req    = bank_snp_req[b];
    assign bank_snp_ready[b]     = bank_if[b].snp_ready;
    assign bank_snpr_valid[b]    = bank_if[b].snpr_valid;
    assign bank_snpr_beat[b]     = bank_if[b].snpr_beat;
    assign bank_if[b].snpr_ready = bank_snpr_ready[b];
  end

  iv_xbar #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_BANKS(NUM_BANKS),
      .PORT_MSGS(PORT_MSGS),
      .IO_MSGS  (IO_MSGS)
  ) u_xbar (
      .clk  (clk),
      .rst_n(rst_n),
      .src  (src_if),
      .bank (bank_if)
  );

endmodule
