// -----------------------------------------------------------------------------
// tb_gate_reset.sv : control outputs known after reset from X
// -----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_gate_reset;
  import iv_pkg::*;

  // layout build; the netlist has its parameters built in
  localparam int NUM_PORTS     = 4;
  localparam int NUM_SETS      = 32;

  localparam int PERIOD_PS     = 2000;
  localparam int RUN_CYCLES    = 4;
  localparam int RESET_CYCLES  = 8;
  localparam int CREDIT_CYCLES = NUM_SETS + 16;
  localparam int CHECK_CYCLES  = 256;

  // ---------------------------------------------------------------------------
  // Top-level ports
  // ---------------------------------------------------------------------------
  logic                                   clk;
  logic                                   rst_n;

  logic [NUM_PORTS-1:0]                   eng_req_valid;
  logic [NUM_PORTS*ENG_OPCODE_W-1:0]      eng_req_opcode;
  logic [NUM_PORTS*ID_W-1:0]              eng_req_id;
  logic [NUM_PORTS*ADDR_W-1:0]            eng_req_addr;
  logic [NUM_PORTS*TABLE_W-1:0]           eng_req_table;
  logic [NUM_PORTS*ATOMIC_OP_W-1:0]       eng_req_atomic_op;
  logic [NUM_PORTS-1:0]                   eng_req_pin;
  logic [NUM_PORTS*BEAT_W-1:0]            eng_req_data;
  logic [NUM_PORTS-1:0]                   eng_req_credit;

  logic [NUM_PORTS-1:0]                   eng_rsp_valid;
  logic [NUM_PORTS-1:0]                   eng_rsp_ready;
  logic [NUM_PORTS*ID_W-1:0]              eng_rsp_id;
  logic [NUM_PORTS*ENG_OPCODE_W-1:0]      eng_rsp_opcode;
  logic [NUM_PORTS*RESULT_W-1:0]          eng_rsp_result;
  logic [NUM_PORTS*MESI_W-1:0]            eng_rsp_state;
  logic [NUM_PORTS*PIN_STATUS_W-1:0]      eng_rsp_pin_status;
  logic [NUM_PORTS-1:0]                   eng_rsp_last;
  logic [NUM_PORTS*WORDS_PER_BEAT-1:0]    eng_rsp_poison;
  logic [NUM_PORTS*BEAT_W-1:0]            eng_rsp_data;

  logic [NUM_PORTS-1:0]                   eng_snp_valid;
  logic [NUM_PORTS-1:0]                   eng_snp_ready;
  logic [NUM_PORTS-1:0]                   eng_snp_kind;
  logic [NUM_PORTS*LINE_ADDR_W-1:0]       eng_snp_line;

  logic [NUM_PORTS-1:0]                   eng_snpr_valid;
  logic [NUM_PORTS-1:0]                   eng_snpr_ready;
  logic [NUM_PORTS*LINE_ADDR_W-1:0]       eng_snpr_line;
  logic [NUM_PORTS*MESI_W-1:0]            eng_snpr_state;
  logic [NUM_PORTS-1:0]                   eng_snpr_last;
  logic [NUM_PORTS*BEAT_W-1:0]            eng_snpr_data;

  // memory masters, index 0 and 1
  logic [1:0]                             m_awvalid;
  logic [1:0]                             m_awready;
  logic [1:0][M_AXI_ID_W-1:0]             m_awid;
  logic [1:0][ADDR_W-1:0]                 m_awaddr;
  logic [1:0][7:0]                        m_awlen;
  logic [1:0][2:0]                        m_awsize;
  logic [1:0][1:0]                        m_awburst;
  logic [1:0][3:0]                        m_awcache;
  logic [1:0][2:0]                        m_awprot;
  logic [1:0]                             m_wvalid;
  logic [1:0]                             m_wready;
  logic [1:0][BEAT_W-1:0]                 m_wdata;
  logic [1:0][BEAT_BYTES-1:0]             m_wstrb;
  logic [1:0]                             m_wlast;
  logic [1:0]                             m_wuser;
  logic [1:0]                             m_bvalid;
  logic [1:0]                             m_bready;
  logic [1:0][M_AXI_ID_W-1:0]             m_bid;
  logic [1:0][1:0]                        m_bresp;
  logic [1:0]                             m_arvalid;
  logic [1:0]                             m_arready;
  logic [1:0][M_AXI_ID_W-1:0]             m_arid;
  logic [1:0][ADDR_W-1:0]                 m_araddr;
  logic [1:0][7:0]                        m_arlen;
  logic [1:0][2:0]                        m_arsize;
  logic [1:0][1:0]                        m_arburst;
  logic [1:0][3:0]                        m_arcache;
  logic [1:0][2:0]                        m_arprot;
  logic [1:0]                             m_rvalid;
  logic [1:0]                             m_rready;
  logic [1:0][M_AXI_ID_W-1:0]             m_rid;
  logic [1:0][BEAT_W-1:0]                 m_rdata;
  logic [1:0][1:0]                        m_rresp;
  logic [1:0]                             m_rlast;

  logic                                   s_axi_awvalid;
  logic                                   s_axi_awready;
  logic [S_AXI_ID_W-1:0]                  s_axi_awid;
  logic [ADDR_W-1:0]                      s_axi_awaddr;
  logic [7:0]                             s_axi_awlen;
  logic [2:0]                             s_axi_awsize;
  logic [1:0]                             s_axi_awburst;
  logic [3:0]                             s_axi_awcache;
  logic [2:0]                             s_axi_awprot;
  logic                                   s_axi_wvalid;
  logic                                   s_axi_wready;
  logic [BEAT_W-1:0]                      s_axi_wdata;
  logic [BEAT_BYTES-1:0]                  s_axi_wstrb;
  logic                                   s_axi_wlast;
  logic                                   s_axi_bvalid;
  logic                                   s_axi_bready;
  logic [S_AXI_ID_W-1:0]                  s_axi_bid;
  logic [1:0]                             s_axi_bresp;
  logic                                   s_axi_arvalid;
  logic                                   s_axi_arready;
  logic [S_AXI_ID_W-1:0]                  s_axi_arid;
  logic [ADDR_W-1:0]                      s_axi_araddr;
  logic [7:0]                             s_axi_arlen;
  logic [2:0]                             s_axi_arsize;
  logic [1:0]                             s_axi_arburst;
  logic [3:0]                             s_axi_arcache;
  logic [2:0]                             s_axi_arprot;
  logic                                   s_axi_rvalid;
  logic                                   s_axi_rready;
  logic [S_AXI_ID_W-1:0]                  s_axi_rid;
  logic [BEAT_W-1:0]                      s_axi_rdata;
  logic [1:0]                             s_axi_rresp;
  logic                                   s_axi_rlast;

  logic                                   apb_psel;
  logic                                   apb_penable;
  logic                                   apb_pwrite;
  logic [APB_ADDR_W-1:0]                  apb_paddr;
  logic [31:0]                            apb_pwdata;
  logic [3:0]                             apb_pstrb;
  logic [2:0]                             apb_pprot;
  logic [31:0]                            apb_prdata;
  logic                                   apb_pready;
  logic                                   apb_pslverr;
  logic                                   irq;

  iv_l2 u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .eng_req_valid     (eng_req_valid),
      .eng_req_opcode    (eng_req_opcode),
      .eng_req_id        (eng_req_id),
      .eng_req_addr      (eng_req_addr),
      .eng_req_table     (eng_req_table),
      .eng_req_atomic_op (eng_req_atomic_op),
      .eng_req_pin       (eng_req_pin),
      .eng_req_data      (eng_req_data),
      .eng_req_credit    (eng_req_credit),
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
      .eng_snp_valid     (eng_snp_valid),
      .eng_snp_ready     (eng_snp_ready),
      .eng_snp_kind      (eng_snp_kind),
      .eng_snp_line      (eng_snp_line),
      .eng_snpr_valid    (eng_snpr_valid),
      .eng_snpr_ready    (eng_snpr_ready),
      .eng_snpr_line     (eng_snpr_line),
      .eng_snpr_state    (eng_snpr_state),
      .eng_snpr_last     (eng_snpr_last),
      .eng_snpr_data     (eng_snpr_data),
      .m0_axi_awvalid    (m_awvalid[0]),
      .m0_axi_awready    (m_awready[0]),
      .m0_axi_awid       (m_awid[0]),
      .m0_axi_awaddr     (m_awaddr[0]),
      .m0_axi_awlen      (m_awlen[0]),
      .m0_axi_awsize     (m_awsize[0]),
      .m0_axi_awburst    (m_awburst[0]),
      .m0_axi_awcache    (m_awcache[0]),
      .m0_axi_awprot     (m_awprot[0]),
      .m0_axi_wvalid     (m_wvalid[0]),
      .m0_axi_wready     (m_wready[0]),
      .m0_axi_wdata      (m_wdata[0]),
      .m0_axi_wstrb      (m_wstrb[0]),
      .m0_axi_wlast      (m_wlast[0]),
      .m0_axi_wuser      (m_wuser[0]),
      .m0_axi_bvalid     (m_bvalid[0]),
      .m0_axi_bready     (m_bready[0]),
      .m0_axi_bid        (m_bid[0]),
      .m0_axi_bresp      (m_bresp[0]),
      .m0_axi_arvalid    (m_arvalid[0]),
      .m0_axi_arready    (m_arready[0]),
      .m0_axi_arid       (m_arid[0]),
      .m0_axi_araddr     (m_araddr[0]),
      .m0_axi_arlen      (m_arlen[0]),
      .m0_axi_arsize     (m_arsize[0]),
      .m0_axi_arburst    (m_arburst[0]),
      .m0_axi_arcache    (m_arcache[0]),
      .m0_axi_arprot     (m_arprot[0]),
      .m0_axi_rvalid     (m_rvalid[0]),
      .m0_axi_rready     (m_rready[0]),
      .m0_axi_rid        (m_rid[0]),
      .m0_axi_rdata      (m_rdata[0]),
      .m0_axi_rresp      (m_rresp[0]),
      .m0_axi_rlast      (m_rlast[0]),
      .m1_axi_awvalid    (m_awvalid[1]),
      .m1_axi_awready    (m_awready[1]),
      .m1_axi_awid       (m_awid[1]),
      .m1_axi_awaddr     (m_awaddr[1]),
      .m1_axi_awlen      (m_awlen[1]),
      .m1_axi_awsize     (m_awsize[1]),
      .m1_axi_awburst    (m_awburst[1]),
      .m1_axi_awcache    (m_awcache[1]),
      .m1_axi_awprot     (m_awprot[1]),
      .m1_axi_wvalid     (m_wvalid[1]),
      .m1_axi_wready     (m_wready[1]),
      .m1_axi_wdata      (m_wdata[1]),
      .m1_axi_wstrb      (m_wstrb[1]),
      .m1_axi_wlast      (m_wlast[1]),
      .m1_axi_wuser      (m_wuser[1]),
      .m1_axi_bvalid     (m_bvalid[1]),
      .m1_axi_bready     (m_bready[1]),
      .m1_axi_bid        (m_bid[1]),
      .m1_axi_bresp      (m_bresp[1]),
      .m1_axi_arvalid    (m_arvalid[1]),
      .m1_axi_arready    (m_arready[1]),
      .m1_axi_arid       (m_arid[1]),
      .m1_axi_araddr     (m_araddr[1]),
      .m1_axi_arlen      (m_arlen[1]),
      .m1_axi_arsize     (m_arsize[1]),
      .m1_axi_arburst    (m_arburst[1]),
      .m1_axi_arcache    (m_arcache[1]),
      .m1_axi_arprot     (m_arprot[1]),
      .m1_axi_rvalid     (m_rvalid[1]),
      .m1_axi_rready     (m_rready[1]),
      .m1_axi_rid        (m_rid[1]),
      .m1_axi_rdata      (m_rdata[1]),
      .m1_axi_rresp      (m_rresp[1]),
      .m1_axi_rlast      (m_rlast[1]),
      .s_axi_awvalid     (s_axi_awvalid),
      .s_axi_awready     (s_axi_awready),
      .s_axi_awid        (s_axi_awid),
      .s_axi_awaddr      (s_axi_awaddr),
      .s_axi_awlen       (s_axi_awlen),
      .s_axi_awsize      (s_axi_awsize),
      .s_axi_awburst     (s_axi_awburst),
      .s_axi_awcache     (s_axi_awcache),
      .s_axi_awprot      (s_axi_awprot),
      .s_axi_wvalid      (s_axi_wvalid),
      .s_axi_wready      (s_axi_wready),
      .s_axi_wdata       (s_axi_wdata),
      .s_axi_wstrb       (s_axi_wstrb),
      .s_axi_wlast       (s_axi_wlast),
      .s_axi_bvalid      (s_axi_bvalid),
      .s_axi_bready      (s_axi_bready),
      .s_axi_bid         (s_axi_bid),
      .s_axi_bresp       (s_axi_bresp),
      .s_axi_arvalid     (s_axi_arvalid),
      .s_axi_arready     (s_axi_arready),
      .s_axi_arid        (s_axi_arid),
      .s_axi_araddr      (s_axi_araddr),
      .s_axi_arlen       (s_axi_arlen),
      .s_axi_arsize      (s_axi_arsize),
      .s_axi_arburst     (s_axi_arburst),
      .s_axi_arcache     (s_axi_arcache),
      .s_axi_arprot      (s_axi_arprot),
      .s_axi_rvalid      (s_axi_rvalid),
      .s_axi_rready      (s_axi_rready),
      .s_axi_rid         (s_axi_rid),
      .s_axi_rdata       (s_axi_rdata),
      .s_axi_rresp       (s_axi_rresp),
      .s_axi_rlast       (s_axi_rlast),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq)
  );

  // ---------------------------------------------------------------------------
  // Idle inputs: every receiver ready, no transfer offered
  // ---------------------------------------------------------------------------
  initial begin
    eng_req_valid     = '0;
    eng_req_opcode    = '0;
    eng_req_id        = '0;
    eng_req_addr      = '0;
    eng_req_table     = '0;
    eng_req_atomic_op = '0;
    eng_req_pin       = '0;
    eng_req_data      = '0;
    eng_rsp_ready     = '1;
    eng_snp_ready     = '1;
    eng_snpr_valid    = '0;
    eng_snpr_line     = '0;
    eng_snpr_state    = '0;
    eng_snpr_last     = '0;
    eng_snpr_data     = '0;

    m_awready         = '1;
    m_wready          = '1;
    m_bvalid          = '0;
    m_bid             = '0;
    m_bresp           = '0;
    m_arready         = '1;
    m_rvalid          = '0;
    m_rid             = '0;
    m_rdata           = '0;
    m_rresp           = '0;
    m_rlast           = '0;

    s_axi_awvalid     = 1'b0;
    s_axi_awid        = '0;
    s_axi_awaddr      = '0;
    s_axi_awlen       = '0;
    s_axi_awsize      = '0;
    s_axi_awburst     = '0;
    s_axi_awcache     = '0;
    s_axi_awprot      = '0;
    s_axi_wvalid      = 1'b0;
    s_axi_wdata       = '0;
    s_axi_wstrb       = '0;
    s_axi_wlast       = 1'b0;
    s_axi_bready      = 1'b1;
    s_axi_arvalid     = 1'b0;
    s_axi_arid        = '0;
    s_axi_araddr      = '0;
    s_axi_arlen       = '0;
    s_axi_arsize      = '0;
    s_axi_arburst     = '0;
    s_axi_arcache     = '0;
    s_axi_arprot      = '0;
    s_axi_rready      = 1'b1;

    apb_psel          = 1'b0;
    apb_penable       = 1'b0;
    apb_pwrite        = 1'b0;
    apb_paddr         = '0;
    apb_pwdata        = '0;
    apb_pstrb         = '0;
    apb_pprot         = '0;
  end

  initial begin
    clk = 1'b0;
    forever #(PERIOD_PS / 2 * 1ps) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Control outputs, one name per bit group
  // ---------------------------------------------------------------------------
  localparam int NUM_CONTROLS = 17;

  logic [NUM_CONTROLS-1:0][NUM_PORTS-1:0] control;
  string                                  control_name [NUM_CONTROLS];

  assign control[0]  = NUM_PORTS'(eng_req_credit);
  assign control[1]  = NUM_PORTS'(eng_rsp_valid);
  assign control[2]  = NUM_PORTS'(eng_snp_valid);
  assign control[3]  = NUM_PORTS'(eng_snpr_ready);
  assign control[4]  = NUM_PORTS'(m_awvalid);
  assign control[5]  = NUM_PORTS'(m_wvalid);
  assign control[6]  = NUM_PORTS'(m_bready);
  assign control[7]  = NUM_PORTS'(m_arvalid);
  assign control[8]  = NUM_PORTS'(m_rready);
  assign control[9]  = NUM_PORTS'(s_axi_awready);
  assign control[10] = NUM_PORTS'(s_axi_wready);
  assign control[11] = NUM_PORTS'(s_axi_bvalid);
  assign control[12] = NUM_PORTS'(s_axi_arready);
  assign control[13] = NUM_PORTS'(s_axi_rvalid);
  assign control[14] = NUM_PORTS'(apb_pready);
  assign control[15] = NUM_PORTS'(apb_pslverr);
  assign control[16] = NUM_PORTS'(irq);

  initial begin
    control_name = '{
        "eng_req_credit",
        "eng_rsp_valid",
        "eng_snp_valid",
        "eng_snpr_ready",
        "m*_axi_awvalid",
        "m*_axi_wvalid",
        "m*_axi_bready",
        "m*_axi_arvalid",
        "m*_axi_rready",
        "s_axi_awready",
        "s_axi_wready",
        "s_axi_bvalid",
        "s_axi_arready",
        "s_axi_rvalid",
        "apb_pready",
        "apb_pslverr",
        "irq"
    };
  end

  // ---------------------------------------------------------------------------
  // Unknown start, minimum reset, checks
  // ---------------------------------------------------------------------------
  int                      failures;
  int                      first_credit [NUM_PORTS];
  logic [NUM_CONTROLS-1:0] reported;

  initial begin
    failures = 0;
    reported = '0;
    foreach (first_credit[port]) first_credit[port] = -1;

    // inputs change at the falling edge, away from the sampling edge
    rst_n = 1'b1;
    repeat (RUN_CYCLES) @(negedge clk);

    // A start from known values would pass this test without showing anything.
    if (!$isunknown(control)) begin
      $error("every control output is known before reset: the registers did not start unknown");
      failures++;
    end
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      for (int index = 0; index < NUM_CONTROLS; index++) begin
        if ($isunknown(control[index]) && !reported[index]) begin
          $error("cycle %0d after reset: %s is %b", cycle, control_name[index], control[index]);
          reported[index] = 1'b1;
        end
        if ($isunknown(control[index])) failures++;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (eng_req_credit[port] === 1'b1 && first_credit[port] < 0) first_credit[port] = cycle;
      end
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      if (first_credit[port] < 0 || first_credit[port] > CREDIT_CYCLES) begin
        $error("port %0d: first credit at cycle %0d, limit %0d", port, first_credit[port],
               CREDIT_CYCLES);
        failures++;
      end
    end

    if (failures == 0) begin
      $display("GATE_RESET PASS: %0d control outputs known for %0d cycles, first credit at %0d",
               NUM_CONTROLS, CHECK_CYCLES, first_credit[0]);
    end else begin
      $display("GATE_RESET FAIL: %0d failed checks", failures);
    end
    $finish;
  end

endmodule
