// -----------------------------------------------------------------------------
// iv_axi_if.sv : AXI4 channel bundle
// -----------------------------------------------------------------------------

interface iv_axi_if #(
    parameter int ID_W   = 8,
    parameter int ADDR_W = 40,
    parameter int DATA_W = 256,
    parameter int USER_W = 1
);

  // write address
  logic                awvalid;
  logic                awready;
  logic [  ID_W-1:0]   awid;
  logic [ADDR_W-1:0]   awaddr;
  logic [       7:0]   awlen;
  logic [       2:0]   awsize;
  logic [       1:0]   awburst;
  logic [       3:0]   awcache;
  logic [       2:0]   awprot;

  // write data
  logic                wvalid;
  logic                wready;
  logic [DATA_W-1:0]   wdata;
  logic [DATA_W/8-1:0] wstrb;
  logic                wlast;
  logic [USER_W-1:0]   wuser;

  // write response
  logic                bvalid;
  logic                bready;
  logic [  ID_W-1:0]   bid;
  logic [       1:0]   bresp;

  // read address
  logic                arvalid;
  logic                arready;
  logic [  ID_W-1:0]   arid;
  logic [ADDR_W-1:0]   araddr;
  logic [       7:0]   arlen;
  logic [       2:0]   arsize;
  logic [       1:0]   arburst;
  logic [       3:0]   arcache;
  logic [       2:0]   arprot;

  // read data
  logic                rvalid;
  logic                rready;
  logic [  ID_W-1:0]   rid;
  logic [DATA_W-1:0]   rdata;
  logic [       1:0]   rresp;
  logic                rlast;

  modport master(
      output awvalid, awid, awaddr, awlen, awsize, awburst, awcache, awprot,
      input awready,
      output wvalid, wdata, wstrb, wlast, wuser,
      input wready,
      input bvalid, bid, bresp,
      output bready,
      output arvalid, arid, araddr, arlen, arsize, arburst, arcache, arprot,
      input arready,
      input rvalid, rid, rdata, rresp, rlast,
      output rready
  );

  modport slave(
      input awvalid, awid, awaddr, awlen, awsize, awburst, awcache, awprot,
      output awready,
      input wvalid, wdata, wstrb, wlast, wuser,
      output wready,
      output bvalid, bid, bresp,
      input bready,
      input arvalid, arid, araddr, arlen, arsize, arburst, arcache, arprot,
      output arready,
      output rvalid, rid, rdata, rresp, rlast,
      input rready
  );

endinterface
