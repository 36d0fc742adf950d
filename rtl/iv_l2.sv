// -----------------------------------------------------------------------------
// iv_l2.sv : Ivrea-L2 top level
// -----------------------------------------------------------------------------

module iv_l2
  import iv_pkg::*;
#(
    parameter int NUM_PORTS = 16,
    parameter int NUM_BANKS = 8,
    parameter int NUM_WAYS  = 16,
    parameter int NUM_MSHRS = 16,
    parameter int NUM_SETS  = 256
) (
    input logic clk,
    input logic rst_n,

    // -------------------------------------------------------------------------
    // Engine ports
    // -------------------------------------------------------------------------
    input  logic [NUM_PORTS-1:0]                   eng_req_valid,
    input  logic [NUM_PORTS-1:0][ENG_OPCODE_W-1:0] eng_req_opcode,
    input  logic [NUM_PORTS-1:0][        ID_W-1:0] eng_req_id,
    input  logic [NUM_PORTS-1:0][      ADDR_W-1:0] eng_req_addr,
    input  logic [NUM_PORTS-1:0][     TABLE_W-1:0] eng_req_table,
    input  logic [NUM_PORTS-1:0][ ATOMIC_OP_W-1:0] eng_req_atomic_op,
    input  logic [NUM_PORTS-1:0]                   eng_req_pin,
    input  logic [NUM_PORTS-1:0][      BEAT_W-1:0] eng_req_data,
    output logic [NUM_PORTS-1:0]                   eng_req_credit,

    output logic [NUM_PORTS-1:0]                     eng_rsp_valid,
    input  logic [NUM_PORTS-1:0]                     eng_rsp_ready,
    output logic [NUM_PORTS-1:0][          ID_W-1:0] eng_rsp_id,
    output logic [NUM_PORTS-1:0][  ENG_OPCODE_W-1:0] eng_rsp_opcode,
    output logic [NUM_PORTS-1:0][      RESULT_W-1:0] eng_rsp_result,
    output logic [NUM_PORTS-1:0][        MESI_W-1:0] eng_rsp_state,
    output logic [NUM_PORTS-1:0][  PIN_STATUS_W-1:0] eng_rsp_pin_status,
    output logic [NUM_PORTS-1:0]                     eng_rsp_last,
    output logic [NUM_PORTS-1:0][WORDS_PER_BEAT-1:0] eng_rsp_poison,
    output logic [NUM_PORTS-1:0][        BEAT_W-1:0] eng_rsp_data,

    output logic [NUM_PORTS-1:0]                  eng_snp_valid,
    input  logic [NUM_PORTS-1:0]                  eng_snp_ready,
    output logic [NUM_PORTS-1:0]                  eng_snp_kind,
    output logic [NUM_PORTS-1:0][LINE_ADDR_W-1:0] eng_snp_line,

    input  logic [NUM_PORTS-1:0]                  eng_snpr_valid,
    output logic [NUM_PORTS-1:0]                  eng_snpr_ready,
    input  logic [NUM_PORTS-1:0][LINE_ADDR_W-1:0] eng_snpr_line,
    input  logic [NUM_PORTS-1:0][     MESI_W-1:0] eng_snpr_state,
    input  logic [NUM_PORTS-1:0]                  eng_snpr_last,
    input  logic [NUM_PORTS-1:0][     BEAT_W-1:0] eng_snpr_data,

    // -------------------------------------------------------------------------
    // Memory master 0
    // -------------------------------------------------------------------------
    output logic                  m0_axi_awvalid,
    input  logic                  m0_axi_awready,
    output logic [M_AXI_ID_W-1:0] m0_axi_awid,
    output logic [    ADDR_W-1:0] m0_axi_awaddr,
    output logic [           7:0] m0_axi_awlen,
    output logic [           2:0] m0_axi_awsize,
    output logic [           1:0] m0_axi_awburst,
    output logic [           3:0] m0_axi_awcache,
    output logic [           2:0] m0_axi_awprot,
    output logic                  m0_axi_wvalid,
    input  logic                  m0_axi_wready,
    output logic [    BEAT_W-1:0] m0_axi_wdata,
    output logic [BEAT_BYTES-1:0] m0_axi_wstrb,
    output logic                  m0_axi_wlast,
    output logic                  m0_axi_wuser,
    input  logic                  m0_axi_bvalid,
    output logic                  m0_axi_bready,
    input  logic [M_AXI_ID_W-1:0] m0_axi_bid,
    input  logic [           1:0] m0_axi_bresp,
    output logic                  m0_axi_arvalid,
    input  logic                  m0_axi_arready,
    output logic [M_AXI_ID_W-1:0] m0_axi_arid,
    output logic [    ADDR_W-1:0] m0_axi_araddr,
    output logic [           7:0] m0_axi_arlen,
    output logic [           2:0] m0_axi_arsize,
    output logic [           1:0] m0_axi_arburst,
    output logic [           3:0] m0_axi_arcache,
    output logic [           2:0] m0_axi_arprot,
    input  logic                  m0_axi_rvalid,
    output logic                  m0_axi_rready,
    input  logic [M_AXI_ID_W-1:0] m0_axi_rid,
    input  logic [    BEAT_W-1:0] m0_axi_rdata,
    input  logic [           1:0] m0_axi_rresp,
    input  logic                  m0_axi_rlast,

    // -------------------------------------------------------------------------
    // Memory master 1
    // -------------------------------------------------------------------------
    output logic                  m1_axi_awvalid,
    input  logic                  m1_axi_awready,
    output logic [M_AXI_ID_W-1:0] m1_axi_awid,
    output logic [    ADDR_W-1:0] m1_axi_awaddr,
    output logic [           7:0] m1_axi_awlen,
    output logic [           2:0] m1_axi_awsize,
    output logic [           1:0] m1_axi_awburst,
    output logic [           3:0] m1_axi_awcache,
    output logic [           2:0] m1_axi_awprot,
    output logic                  m1_axi_wvalid,
    input  logic                  m1_axi_wready,
    output logic [    BEAT_W-1:0] m1_axi_wdata,
    output logic [BEAT_BYTES-1:0] m1_axi_wstrb,
    output logic                  m1_axi_wlast,
    output logic                  m1_axi_wuser,
    input  logic                  m1_axi_bvalid,
    output logic                  m1_axi_bready,
    input  logic [M_AXI_ID_W-1:0] m1_axi_bid,
    input  logic [           1:0] m1_axi_bresp,
    output logic                  m1_axi_arvalid,
    input  logic                  m1_axi_arready,
    output logic [M_AXI_ID_W-1:0] m1_axi_arid,
    output logic [    ADDR_W-1:0] m1_axi_araddr,
    output logic [           7:0] m1_axi_arlen,
    output logic [           2:0] m1_axi_arsize,
    output logic [           1:0] m1_axi_arburst,
    output logic [           3:0] m1_axi_arcache,
    output logic [           2:0] m1_axi_arprot,
    input  logic                  m1_axi_rvalid,
    output logic                  m1_axi_rready,
    input  logic [M_AXI_ID_W-1:0] m1_axi_rid,
    input  logic [    BEAT_W-1:0] m1_axi_rdata,
    input  logic [           1:0] m1_axi_rresp,
    input  logic                  m1_axi_rlast,

    // -------------------------------------------------------------------------
    // Host DMA slave
    // -------------------------------------------------------------------------
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [S_AXI_ID_W-1:0] s_axi_awid,
    input  logic [    ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic [           3:0] s_axi_awcache,
    input  logic [           2:0] s_axi_awprot,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    input  logic [    BEAT_W-1:0] s_axi_wdata,
    input  logic [BEAT_BYTES-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    output logic [S_AXI_ID_W-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    input  logic [S_AXI_ID_W-1:0] s_axi_arid,
    input  logic [    ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic [           3:0] s_axi_arcache,
    input  logic [           2:0] s_axi_arprot,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,
    output logic [S_AXI_ID_W-1:0] s_axi_rid,
    output logic [    BEAT_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,

    // -------------------------------------------------------------------------
    // Registers and interrupt
    // -------------------------------------------------------------------------
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [          31:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [          31:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  irq
);

  localparam int NUM_SRCS = NUM_PORTS + 1;
  localparam int ERR_PORT0 = 0;
  localparam int ERR_IO = NUM_PORTS;
  localparam int ERR_MEM = NUM_PORTS + 1;
  localparam int ERR_BANK0 = NUM_PORTS + 2;
  localparam int NUM_ERR_SRCS = NUM_PORTS + 2 + NUM_BANKS;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic rst_sync_n;
  logic rst_port_n;
  logic rst_xbar_n;
  logic rst_bank_n;
  logic rst_mem_n;
  logic rst_io_n;
  logic rst_csr_n;

  iv_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_sync_n)
  );

  // registered fan-out, one copy per unit group
  always_ff @(posedge clk) begin
    rst_port_n <= rst_sync_n;
    rst_xbar_n <= rst_sync_n;
    rst_bank_n <= rst_sync_n;
    rst_mem_n  <= rst_sync_n;
    rst_io_n   <= rst_sync_n;
    rst_csr_n  <= rst_sync_n;
  end

  // ---------------------------------------------------------------------------
  // Block ready after every bank's initialization sweep
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0] bank_init_done;
  logic                 block_ready;

  always_ff @(posedge clk) begin
    if (!rst_port_n) block_ready <= 1'b0;
    else block_ready <= &bank_init_done;
  end

  // ---------------------------------------------------------------------------
  // Unit interfaces
  // ---------------------------------------------------------------------------
  iv_cfg_if cfg ();
  iv_err_if err[NUM_ERR_SRCS] ();
  iv_port_xbar_if #(.NUM_BANKS(NUM_BANKS)) src_xbar[NUM_SRCS] ();
  iv_bank_xbar_if bank_xbar[NUM_BANKS] ();
  iv_bank_mem_if bank_mem[NUM_BANKS] ();
  iv_bump_if bump[NUM_BANKS] ();
  iv_maint_if maint[NUM_BANKS] ();
  iv_axi_if #(
      .ID_W  (M_AXI_ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(BEAT_W),
      .USER_W(1)
  ) m_axi[2] ();
  iv_axi_if #(
      .ID_W  (S_AXI_ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(BEAT_W),
      .USER_W(1)
  ) s_axi ();
  iv_apb_if #(.ADDR_W(APB_ADDR_W)) apb ();

  // ---------------------------------------------------------------------------
  // Engine ports
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    iv_port #(
        .PORT_INDEX(p),
        .NUM_BANKS (NUM_BANKS)
    ) u_port (
        .clk               (clk),
        .rst_n             (rst_port_n),
        .block_ready       (block_ready),
        .eng_req_valid     (eng_req_valid[p]),
        .eng_req_opcode    (eng_req_opcode[p]),
        .eng_req_id        (eng_req_id[p]),
        .eng_req_addr      (eng_req_addr[p]),
        .eng_req_table     (eng_req_table[p]),
        .eng_req_atomic_op (eng_req_atomic_op[p]),
        .eng_req_pin       (eng_req_pin[p]),
        .eng_req_data      (eng_req_data[p]),
        .eng_req_credit    (eng_req_credit[p]),
        .eng_rsp_valid     (eng_rsp_valid[p]),
        .eng_rsp_ready     (eng_rsp_ready[p]),
        .eng_rsp_id        (eng_rsp_id[p]),
        .eng_rsp_opcode    (eng_rsp_opcode[p]),
        .eng_rsp_result    (eng_rsp_result[p]),
        .eng_rsp_state     (eng_rsp_state[p]),
        .eng_rsp_pin_status(eng_rsp_pin_status[p]),
        .eng_rsp_last      (eng_rsp_last[p]),
        .eng_rsp_poison    (eng_rsp_poison[p]),
        .eng_rsp_data      (eng_rsp_data[p]),
        .eng_snp_valid     (eng_snp_valid[p]),
        .eng_snp_ready     (eng_snp_ready[p]),
        .eng_snp_kind      (eng_snp_kind[p]),
        .eng_snp_line      (eng_snp_line[p]),
        .eng_snpr_valid    (eng_snpr_valid[p]),
        .eng_snpr_ready    (eng_snpr_ready[p]),
        .eng_snpr_line     (eng_snpr_line[p]),
        .eng_snpr_state    (eng_snpr_state[p]),
        .eng_snpr_last     (eng_snpr_last[p]),
        .eng_snpr_data     (eng_snpr_data[p]),
        .cfg               (cfg),
        .xbar              (src_xbar[p]),
        .err               (err[ERR_PORT0+p])
    );
  end

  // ---------------------------------------------------------------------------
  // Host DMA port
  // ---------------------------------------------------------------------------
  iv_io #(
      .NUM_BANKS(NUM_BANKS)
  ) u_io (
      .clk        (clk),
      .rst_n      (rst_io_n),
      .block_ready(block_ready),
      .cfg        (cfg),
      .axi        (s_axi),
      .xbar       (src_xbar[NUM_PORTS]),
      .err        (err[ERR_IO])
  );

  // ---------------------------------------------------------------------------
  // Crossbars and snoop path
  // ---------------------------------------------------------------------------
  iv_xbar #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_BANKS(NUM_BANKS)
  ) u_xbar (
      .clk  (clk),
      .rst_n(rst_xbar_n),
      .src  (src_xbar),
      .bank (bank_xbar)
  );

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    iv_bank #(
        .BANK_INDEX(b),
        .NUM_PORTS (NUM_PORTS),
        .NUM_BANKS (NUM_BANKS),
        .NUM_WAYS  (NUM_WAYS),
        .NUM_MSHRS (NUM_MSHRS),
        .NUM_SETS  (NUM_SETS)
    ) u_bank (
        .clk      (clk),
        .rst_n    (rst_bank_n),
        .init_done(bank_init_done[b]),
        .cfg      (cfg),
        .xbar     (bank_xbar[b]),
        .mem      (bank_mem[b]),
        .bump     (bump[b]),
        .maint    (maint[b]),
        .err      (err[ERR_BANK0+b])
    );
  end

  // ---------------------------------------------------------------------------
  // Memory ports
  // ---------------------------------------------------------------------------
  iv_mem #(
      .NUM_BANKS(NUM_BANKS)
  ) u_mem (
      .clk        (clk),
      .rst_n      (rst_mem_n),
      .block_ready(block_ready),
      .cfg        (cfg),
      .bank       (bank_mem),
      .axi        (m_axi),
      .err        (err[ERR_MEM])
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  iv_csr #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_BANKS   (NUM_BANKS),
      .NUM_ERR_SRCS(NUM_ERR_SRCS),
      .NUM_WAYS    (NUM_WAYS),
      .NUM_MSHRS   (NUM_MSHRS),
      .NUM_SETS    (NUM_SETS)
  ) u_csr (
      .clk        (clk),
      .rst_n      (rst_csr_n),
      .block_ready(block_ready),
      .apb        (apb),
      .cfg        (cfg),
      .bump       (bump),
      .maint      (maint),
      .err        (err),
      .irq        (irq)
  );

  // ---------------------------------------------------------------------------
  // Flat port mapping
  // ---------------------------------------------------------------------------
  assign m0_axi_awvalid   = m_axi[0].awvalid;
  assign m_axi[0].awready = m0_axi_awready;
  assign m0_axi_awid      = m_axi[0].awid;
  assign m0_axi_awaddr    = m_axi[0].awaddr;
  assign m0_axi_awlen     = m_axi[0].awlen;
  assign m0_axi_awsize    = m_axi[0].awsize;
  assign m0_axi_awburst   = m_axi[0].awburst;
  assign m0_axi_awcache   = m_axi[0].awcache;
  assign m0_axi_awprot    = m_axi[0].awprot;
  assign m0_axi_wvalid    = m_axi[0].wvalid;
  assign m_axi[0].wready  = m0_axi_wready;
  assign m0_axi_wdata     = m_axi[0].wdata;
  assign m0_axi_wstrb     = m_axi[0].wstrb;
  assign m0_axi_wlast     = m_axi[0].wlast;
  assign m0_axi_wuser     = m_axi[0].wuser;
  assign m_axi[0].bvalid  = m0_axi_bvalid;
  assign m0_axi_bready    = m_axi[0].bready;
  assign m_axi[0].bid     = m0_axi_bid;
  assign m_axi[0].bresp   = m0_axi_bresp;
  assign m0_axi_arvalid   = m_axi[0].arvalid;
  assign m_axi[0].arready = m0_axi_arready;
  assign m0_axi_arid      = m_axi[0].arid;
  assign m0_axi_araddr    = m_axi[0].araddr;
  assign m0_axi_arlen     = m_axi[0].arlen;
  assign m0_axi_arsize    = m_axi[0].arsize;
  assign m0_axi_arburst   = m_axi[0].arburst;
  assign m0_axi_arcache   = m_axi[0].arcache;
  assign m0_axi_arprot    = m_axi[0].arprot;
  assign m_axi[0].rvalid  = m0_axi_rvalid;
  assign m0_axi_rready    = m_axi[0].rready;
  assign m_axi[0].rid     = m0_axi_rid;
  assign m_axi[0].rdata   = m0_axi_rdata;
  assign m_axi[0].rresp   = m0_axi_rresp;
  assign m_axi[0].rlast   = m0_axi_rlast;

  assign m1_axi_awvalid   = m_axi[1].awvalid;
  assign m_axi[1].awready = m1_axi_awready;
  assign m1_axi_awid      = m_axi[1].awid;
  assign m1_axi_awaddr    = m_axi[1].awaddr;
  assign m1_axi_awlen     = m_axi[1].awlen;
  assign m1_axi_awsize    = m_axi[1].awsize;
  assign m1_axi_awburst   = m_axi[1].awburst;
  assign m1_axi_awcache   = m_axi[1].awcache;
  assign m1_axi_awprot    = m_axi[1].awprot;
  assign m1_axi_wvalid    = m_axi[1].wvalid;
  assign m_axi[1].wready  = m1_axi_wready;
  assign m1_axi_wdata     = m_axi[1].wdata;
  assign m1_axi_wstrb     = m_axi[1].wstrb;
  assign m1_axi_wlast     = m_axi[1].wlast;
  assign m1_axi_wuser     = m_axi[1].wuser;
  assign m_axi[1].bvalid  = m1_axi_bvalid;
  assign m1_axi_bready    = m_axi[1].bready;
  assign m_axi[1].bid     = m1_axi_bid;
  assign m_axi[1].bresp   = m1_axi_bresp;
  assign m1_axi_arvalid   = m_axi[1].arvalid;
  assign m_axi[1].arready = m1_axi_arready;
  assign m1_axi_arid      = m_axi[1].arid;
  assign m1_axi_araddr    = m_axi[1].araddr;
  assign m1_axi_arlen     = m_axi[1].arlen;
  assign m1_axi_arsize    = m_axi[1].arsize;
  assign m1_axi_arburst   = m_axi[1].arburst;
  assign m1_axi_arcache   = m_axi[1].arcache;
  assign m1_axi_arprot    = m_axi[1].arprot;
  assign m_axi[1].rvalid  = m1_axi_rvalid;
  assign m1_axi_rready    = m_axi[1].rready;
  assign m_axi[1].rid     = m1_axi_rid;
  assign m_axi[1].rdata   = m1_axi_rdata;
  assign m_axi[1].rresp   = m1_axi_rresp;
  assign m_axi[1].rlast   = m1_axi_rlast;

  assign s_axi.awvalid    = s_axi_awvalid;
  assign s_axi_awready    = s_axi.awready;
  assign s_axi.awid       = s_axi_awid;
  assign s_axi.awaddr     = s_axi_awaddr;
  assign s_axi.awlen      = s_axi_awlen;
  assign s_axi.awsize     = s_axi_awsize;
  assign s_axi.awburst    = s_axi_awburst;
  assign s_axi.awcache    = s_axi_awcache;
  assign s_axi.awprot     = s_axi_awprot;
  assign s_axi.wvalid     = s_axi_wvalid;
  assign s_axi_wready     = s_axi.wready;
  assign s_axi.wdata      = s_axi_wdata;
  assign s_axi.wstrb      = s_axi_wstrb;
  assign s_axi.wlast      = s_axi_wlast;
  assign s_axi.wuser      = 1'b0;
  assign s_axi_bvalid     = s_axi.bvalid;
  assign s_axi.bready     = s_axi_bready;
  assign s_axi_bid        = s_axi.bid;
  assign s_axi_bresp      = s_axi.bresp;
  assign s_axi.arvalid    = s_axi_arvalid;
  assign s_axi_arready    = s_axi.arready;
  assign s_axi.arid       = s_axi_arid;
  assign s_axi.araddr     = s_axi_araddr;
  assign s_axi.arlen      = s_axi_arlen;
  assign s_axi.arsize     = s_axi_arsize;
  assign s_axi.arburst    = s_axi_arburst;
  assign s_axi.arcache    = s_axi_arcache;
  assign s_axi.arprot     = s_axi_arprot;
  assign s_axi_rvalid     = s_axi.rvalid;
  assign s_axi.rready     = s_axi_rready;
  assign s_axi_rid        = s_axi.rid;
  assign s_axi_rdata      = s_axi.rdata;
  assign s_axi_rresp      = s_axi.rresp;
  assign s_axi_rlast      = s_axi.rlast;

  assign apb.psel         = apb_psel;
  assign apb.penable      = apb_penable;
  assign apb.pwrite       = apb_pwrite;
  assign apb.paddr        = apb_paddr;
  assign apb.pwdata       = apb_pwdata;
  assign apb.pstrb        = apb_pstrb;
  assign apb.pprot        = apb_pprot;
  assign apb_prdata       = apb.prdata;
  assign apb_pready       = apb.pready;
  assign apb_pslverr      = apb.pslverr;

endmodule
