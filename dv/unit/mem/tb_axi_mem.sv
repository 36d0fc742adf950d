// -----------------------------------------------------------------------------
// tb_axi_mem.sv : AXI memory with random latency and backpressure
// -----------------------------------------------------------------------------

module tb_axi_mem
  import iv_pkg::*;
  import tb_mem_pkg::*;
#(
    parameter int MASTER    = 0,
    parameter int NUM_BANKS = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic                  awvalid,
    output logic                  awready,
    input  logic [M_AXI_ID_W-1:0] awid,
    input  logic [    ADDR_W-1:0] awaddr,
    input  logic [           7:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic [           3:0] awcache,
    input  logic [           2:0] awprot,
    input  logic                  wvalid,
    output logic                  wready,
    input  logic [    BEAT_W-1:0] wdata,
    input  logic [BEAT_BYTES-1:0] wstrb,
    input  logic                  wlast,
    input  logic                  wuser,
    output logic                  bvalid,
    input  logic                  bready,
    output logic [M_AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    input  logic                  arvalid,
    output logic                  arready,
    input  logic [M_AXI_ID_W-1:0] arid,
    input  logic [    ADDR_W-1:0] araddr,
    input  logic [           7:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic [           3:0] arcache,
    input  logic [           2:0] arprot,
    output logic                  rvalid,
    input  logic                  rready,
    output logic [M_AXI_ID_W-1:0] rid,
    output logic [    BEAT_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,

    output int errors,
    output int stalls
);

  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct {
    logic [M_AXI_ID_W-1:0]  id;
    logic [LINE_ADDR_W-1:0] line;
    longint                 due;
    int                     beat;
  } burst_t;

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic              last;
    logic              poison;
  } w_beat_t;

  burst_t reads[$];
  burst_t writes[$];
  w_beat_t w_queue[$];
  burst_t responses[$];

  int ar_rate;
  int r_rate;
  int aw_rate;
  int w_rate;
  int max_latency;

  function automatic logic [1:0] error_resp();
    return ($urandom_range(0, 1) == 0) ? 2'b10 : 2'b11;
  endfunction

  initial begin
    errors      = 0;
    stalls      = 0;
    ar_rate     = $urandom_range(50, 95);
    r_rate      = $urandom_range(60, 100);
    aw_rate     = $urandom_range(50, 95);
    w_rate      = $urandom_range(50, 95);
    max_latency = $urandom_range(10, 60);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      reads.delete();
      writes.delete();
      w_queue.delete();
      responses.delete();
    end else begin
      // -----------------------------------------------------------------------
      // Read address
      // -----------------------------------------------------------------------
      if (arvalid && arready) begin
        burst_t burst;
        // memory attributes fixed by the specification: normal, bufferable, data access
        if (arcache != 4'b0011 || arprot != 3'b000) begin
          $error("master %0d: read cache %b prot %b", MASTER, arcache, arprot);
          errors++;
        end
        if (arlen != 8'd1 || arsize != 3'd5 || arburst != 2'b01) begin
          $error("master %0d: read burst len %0d size %0d type %0d", MASTER, arlen, arsize,
                 arburst);
          errors++;
        end
        foreach (reads[i]) begin
          if (reads[i].id == arid) begin
            $error("master %0d: read ID %h reused while outstanding", MASTER, arid);
            errors++;
          end
        end
        burst.id   = arid;
        burst.line = araddr[ADDR_W-1:LINE_OFF_W];
        burst.due  = now + $urandom_range(2, max_latency);
        burst.beat = 0;
        reads.push_back(burst);
      end

      // -----------------------------------------------------------------------
      // Read data, bursts of different IDs interleave
      // -----------------------------------------------------------------------
      if (rvalid && !rready) stalls++;
      if (!rvalid || rready) begin
        int ready[$];
        ready.delete();
        if (rvalid && rready && rlast) begin
          foreach (reads[i])
          if (reads[i].id == rid) begin
            reads.delete(i);
            break;
          end
        end
        rvalid <= 1'b0;
        foreach (reads[i]) if (reads[i].due <= now) ready.push_back(i);
        if (ready.size() > 0 && $urandom_range(0, 99) < r_rate) begin
          int pick;
          pick = ready[$urandom_range(0, ready.size()-1)];
          rvalid <= 1'b1;
          rid    <= reads[pick].id;
          rdata  <= read_beat(reads[pick].line, 1'(reads[pick].beat));
          rresp  <= read_fails(reads[pick].line) ? error_resp() : RESP_OKAY;
          rlast  <= reads[pick].beat == 1;
          reads[pick].beat++;
        end
      end

      // -----------------------------------------------------------------------
      // Write address and data
      // -----------------------------------------------------------------------
      if (awvalid && awready) begin
        burst_t burst;
        if (awcache != 4'b0011 || awprot != 3'b000) begin
          $error("master %0d: write cache %b prot %b", MASTER, awcache, awprot);
          errors++;
        end
        if (awlen != 8'd1 || awsize != 3'd5 || awburst != 2'b01) begin
          $error("master %0d: write burst len %0d size %0d type %0d", MASTER, awlen, awsize,
                 awburst);
          errors++;
        end
        burst.id   = awid;
        burst.line = awaddr[ADDR_W-1:LINE_OFF_W];
        burst.due  = 0;
        burst.beat = 0;
        writes.push_back(burst);
      end

      if (wvalid && wready) begin
        w_beat_t beat;
        if (wstrb != '1) begin
          $error("master %0d: partial strobes %h", MASTER, wstrb);
          errors++;
        end
        beat.data   = wdata;
        beat.last   = wlast;
        beat.poison = wuser;
        w_queue.push_back(beat);
      end

      // a write lands once its address and both data beats are in
      if (writes.size() > 0 && w_queue.size() >= 2) begin
        burst_t burst;
        burst = writes.pop_front();
        if (w_queue[0].last || !w_queue[1].last) begin
          $error("master %0d: wlast on the wrong beat of line %h", MASTER, burst.line);
          errors++;
        end
        if (!write_fails(burst.line)) begin
          stored_line_t stored;
          for (int b = 0; b < 2; b++) begin
            stored.data[b]   = w_queue[b].data;
            stored.poison[b] = w_queue[b].poison;
          end
          store[burst.line] = stored;
        end
        void'(w_queue.pop_front());
        void'(w_queue.pop_front());
        burst.due = now + $urandom_range(1, max_latency / 2 + 1);
        responses.push_back(burst);
      end

      // -----------------------------------------------------------------------
      // Write responses
      // -----------------------------------------------------------------------
      if (!bvalid || bready) begin
        int ready[$];
        ready.delete();
        bvalid <= 1'b0;
        foreach (responses[i]) if (responses[i].due <= now) ready.push_back(i);
        if (ready.size() > 0 && $urandom_range(0, 3) != 0) begin
          int pick;
          pick = ready[$urandom_range(0, ready.size()-1)];
          bvalid <= 1'b1;
          bid    <= responses[pick].id;
          bresp  <= write_fails(responses[pick].line) ? error_resp() : RESP_OKAY;
          responses.delete(pick);
        end
      end

      // ready signals change between edges only
      arready <= $urandom_range(0, 99) < ar_rate;
      awready <= $urandom_range(0, 99) < aw_rate;
      wready  <= $urandom_range(0, 99) < w_rate;
    end
  end

endmodule
