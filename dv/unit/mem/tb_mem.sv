// -----------------------------------------------------------------------------
// tb_mem.sv : memory master unit test
// -----------------------------------------------------------------------------

module tb_mem
  import iv_pkg::*;
  import tb_mem_pkg::*;
#(
    parameter int NUM_BANKS = 8,
    parameter int CYCLES    = 20000
);

  localparam int DRAIN_LIMIT = 5000;
  localparam int DEMAND_SLACK = 4;

  logic clk;
  logic rst_n;
  logic enable;

  iv_cfg_if cfg ();
  iv_bank_mem_if bank[NUM_BANKS] ();
  iv_axi_if #(
      .ID_W  (M_AXI_ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(BEAT_W),
      .USER_W(1)
  ) axi[2] ();
  iv_err_if err ();

  iv_mem #(
      .NUM_BANKS(NUM_BANKS)
  ) u_mem (
      .clk        (clk),
      .rst_n      (rst_n),
      .block_ready(1'b1),
      .cfg        (cfg),
      .bank       (bank),
      .axi        (axi),
      .err        (err)
  );

  assign cfg.desc        = '0;
  assign cfg.part_mask   = '0;
  assign cfg.req_class   = '0;
  assign cfg.quota       = '0;
  assign cfg.pf_enable   = 1'b0;
  assign cfg.pf_distance = '0;
  assign cfg.ovf_reset   = '0;

  // ---------------------------------------------------------------------------
  // Banks and memories
  // ---------------------------------------------------------------------------
  int bank_errors[NUM_BANKS];
  int bank_fills[NUM_BANKS];
  int bank_writes[NUM_BANKS];
  int bank_busy[NUM_BANKS];
  int mem_errors[2];
  int mem_stalls[2];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign bank[b].pf_ready = 1'b0;

    tb_mem_bank #(
        .BANK     (b),
        .NUM_BANKS(NUM_BANKS)
    ) u_bank (
        .clk          (clk),
        .rst_n        (rst_n),
        .enable       (enable),
        .rd_valid     (bank[b].rd_valid),
        .rd_req       (bank[b].rd_req),
        .rd_ready     (bank[b].rd_ready),
        .promote_valid(bank[b].promote_valid),
        .promote_entry(bank[b].promote_entry),
        .fill_valid   (bank[b].fill_valid),
        .fill         (bank[b].fill),
        .wb_valid     (bank[b].wb_valid),
        .wb_beat      (bank[b].wb_beat),
        .wb_ready     (bank[b].wb_ready),
        .wb_done_valid(bank[b].wb_done_valid),
        .wb_done      (bank[b].wb_done),
        .pf_valid     (bank[b].pf_valid),
        .errors       (bank_errors[b]),
        .fills        (bank_fills[b]),
        .writes       (bank_writes[b]),
        .busy         (bank_busy[b])
    );
  end

  for (genvar m = 0; m < 2; m++) begin : g_memory
    tb_axi_mem #(
        .MASTER   (m),
        .NUM_BANKS(NUM_BANKS)
    ) u_memory (
        .clk    (clk),
        .rst_n  (rst_n),
        .awvalid(axi[m].awvalid),
        .awready(axi[m].awready),
        .awid   (axi[m].awid),
        .awaddr (axi[m].awaddr),
        .awlen  (axi[m].awlen),
        .awsize (axi[m].awsize),
        .awburst(axi[m].awburst),
        .awcache(axi[m].awcache),
        .awprot (axi[m].awprot),
        .wvalid (axi[m].wvalid),
        .wready (axi[m].wready),
        .wdata  (axi[m].wdata),
        .wstrb  (axi[m].wstrb),
        .wlast  (axi[m].wlast),
        .wuser  (axi[m].wuser),
        .bvalid (axi[m].bvalid),
        .bready (axi[m].bready),
        .bid    (axi[m].bid),
        .bresp  (axi[m].bresp),
        .arvalid(axi[m].arvalid),
        .arready(axi[m].arready),
        .arid   (axi[m].arid),
        .araddr (axi[m].araddr),
        .arlen  (axi[m].arlen),
        .arsize (axi[m].arsize),
        .arburst(axi[m].arburst),
        .arcache(axi[m].arcache),
        .arprot (axi[m].arprot),
        .rvalid (axi[m].rvalid),
        .rready (axi[m].rready),
        .rid    (axi[m].rid),
        .rdata  (axi[m].rdata),
        .rresp  (axi[m].rresp),
        .rlast  (axi[m].rlast),
        .errors (mem_errors[m]),
        .stalls (mem_stalls[m])
    );
  end

  // ---------------------------------------------------------------------------
  // Demand reads go out before prefetch reads
  // ---------------------------------------------------------------------------
  // A read newly placed on the address channel is checked against the demand
  // reads of that master waiting longer than the pipeline can explain.
  logic [1:0] ar_was_waiting;
  int         priority_errors;
  int         prefetch_issued;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_was_waiting = '0;
    end else begin
      for (int m = 0; m < 2; m++) begin
        logic [M_AXI_ID_W-1:0] id;
        int read_key;
        longint waiting[int];
        id = (m == 0) ? axi[0].arid : axi[1].arid;
        read_key = int'(id[6:0]);
        if ((m == 0 ? axi[0].arvalid : axi[1].arvalid) && !ar_was_waiting[m]) begin
          if (prefetch_read.exists(read_key)) begin
            prefetch_issued++;
            waiting = demand_since[m];
            foreach (waiting[k]) begin
              if (waiting[k] + DEMAND_SLACK < now) begin
                $error("master %0d: prefetch read %h issued at %0d while demand %h waits since %0d",
                       m, id, now, k, waiting[k]);
                priority_errors++;
                break;
              end
            end
            prefetch_read.delete(read_key);
          end
          if (demand_since[m].exists(read_key)) demand_since[m].delete(read_key);
        end
        ar_was_waiting[m] = (m == 0) ? (axi[0].arvalid && !axi[0].arready)
                                     : (axi[1].arvalid && !axi[1].arready);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------
  int read_events;
  int write_events;
  int event_errors;

  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      logic [LINE_ADDR_W-1:0] line;
      line = err.event_data.addr[ADDR_W-1:LINE_OFF_W];
      if (err.event_data.unit != ERR_UNIT_MEM) begin
        $error("error event from unit %0d", err.event_data.unit);
        event_errors++;
      end
      if (err.event_data.code == ERR_MEM_READ) begin
        read_events++;
        if (!read_fails(line) || line[30]) begin
          $error("read error reported for line %h", line);
          event_errors++;
        end
      end else if (err.event_data.code == ERR_MEM_WRITE) begin
        write_events++;
        if (!write_fails(line) || !line[30]) begin
          $error("write error reported for line %h", line);
          event_errors++;
        end
      end else begin
        $error("unexpected error code %0d", err.event_data.code);
        event_errors++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Clock, reset and run
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) now <= now + 1;

  initial begin
    int errors;
    int fills;
    int writes;
    int busy;
    int drain;
    longint stall_total;

    now             = 0;
    priority_errors = 0;
    prefetch_issued = 0;
    read_events     = 0;
    write_events    = 0;
    event_errors    = 0;
    enable          = 1'b0;
    rst_n           = 1'b0;
    repeat (4) @(posedge clk);
    rst_n  <= 1'b1;
    enable <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    enable <= 1'b0;

    drain = 0;
    do begin
      @(posedge clk);
      busy = 0;
      for (int b = 0; b < NUM_BANKS; b++) busy += bank_busy[b];
      drain++;
    end while (busy != 0 && drain < DRAIN_LIMIT);
    repeat (10) @(posedge clk);

    errors = priority_errors + event_errors + mem_errors[0] + mem_errors[1];
    fills  = 0;
    writes = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      errors += bank_errors[b];
      fills += bank_fills[b];
      writes += bank_writes[b];
    end
    if (busy != 0) begin
      $error("%0d reads or writes never completed", busy);
      errors++;
    end
    if (fills < CYCLES / 10 || writes < CYCLES / 20) begin
      $error("too little traffic: %0d lines filled, %0d written", fills, writes);
      errors++;
    end

    // every failed line reported once, or counted as dropped
    if (read_events + write_events + int'(u_mem.err_drop_count) !=
        read_error_lines + write_error_lines || read_events > read_error_lines ||
        write_events > write_error_lines) begin
      $error("error events: %0d read and %0d write logged, %0d dropped, %0d and %0d expected",
             read_events, write_events, u_mem.err_drop_count, read_error_lines, write_error_lines);
      errors++;
    end

    stall_total = mem_stalls[0] + mem_stalls[1];
    if (longint'(u_mem.read_stall_count) != stall_total) begin
      $error("stall counter %0d, memory saw %0d", u_mem.read_stall_count, stall_total);
      errors++;
    end

    $display("tb_mem: %0d banks, %0d lines filled, %0d written, %0d prefetch reads", NUM_BANKS,
             fills, writes, prefetch_issued);
    $display("tb_mem: %0d read and %0d write errors logged, %0d read stall cycles", read_events,
             write_events, stall_total);
    $display("tb_mem: %0d errors", errors);
    if (errors != 0) $error("tb_mem failed");
    else $display("tb_mem passed");
    $finish;
  end

endmodule
