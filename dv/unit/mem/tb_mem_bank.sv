// -----------------------------------------------------------------------------
// tb_mem_bank.sv : bank model for the memory master test
// -----------------------------------------------------------------------------

module tb_mem_bank
  import iv_pkg::*;
  import tb_mem_pkg::*;
#(
    parameter int BANK      = 0,
    parameter int NUM_BANKS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    output logic                       rd_valid,
    output iv_mem_rd_t                 rd_req,
    input  logic                       rd_ready,
    output logic                       promote_valid,
    output logic          [MSHR_W-1:0] promote_entry,
    input  logic                       fill_valid,
    input  iv_fill_beat_t              fill,
    output logic                       wb_valid,
    output iv_wb_beat_t                wb_beat,
    input  logic                       wb_ready,
    input  logic                       wb_done_valid,
    input  iv_wb_done_t                wb_done,
    input  logic                       pf_valid,

    output int errors,
    output int fills,
    output int writes,
    output int busy
);

  localparam int BANK_BITS = $clog2(NUM_BANKS);

  // read entries: 0 idle, 1 offered, 2 outstanding
  int                     rd_state   [ MAX_MSHRS];
  int                     rd_beats   [ MAX_MSHRS];
  logic [LINE_ADDR_W-1:0] rd_line    [ MAX_MSHRS];
  bit                     rd_prefetch[ MAX_MSHRS];

  // write-back entries: 0 idle, 1 presenting, 2 waiting for the response
  int                     wb_state   [WB_ENTRIES];
  logic [LINE_ADDR_W-1:0] wb_line    [WB_ENTRIES];
  logic [     BEAT_W-1:0] wb_data    [WB_ENTRIES] [2];
  logic                   wb_poison  [WB_ENTRIES] [2];
  int                     wb_gap;
  int                     wb_current;
  bit                     wb_second;

  int                     read_rate;
  int                     write_rate;

  function automatic int key(int entry);
    return BANK * MAX_MSHRS + entry;
  endfunction

  function automatic int master_of(logic [LINE_ADDR_W-1:0] line);
    return int'(line[BANK_BITS]);
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] random_line(bit for_write);
    logic [LINE_ADDR_W-1:0] line;
    line = {$urandom, $urandom};
    line[30] = for_write;
    line[BANK_BITS-1:0] = BANK_BITS'(BANK);
    return line;
  endfunction

  function automatic bit line_in_write(logic [LINE_ADDR_W-1:0] line);
    for (int w = 0; w < WB_ENTRIES; w++) if (wb_state[w] != 0 && wb_line[w] == line) return 1;
    return 0;
  endfunction

  initial begin
    read_rate  = $urandom_range(20, 60);
    write_rate = $urandom_range(10, 40);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid      <= 1'b0;
      promote_valid <= 1'b0;
      wb_valid      <= 1'b0;
      wb_gap     = 0;
      wb_current = -1;
      wb_second  = 1'b0;
      for (int e = 0; e < MAX_MSHRS; e++) rd_state[e] = 0;
      for (int w = 0; w < WB_ENTRIES; w++) wb_state[w] = 0;
    end else begin
      // -----------------------------------------------------------------------
      // Observe
      // -----------------------------------------------------------------------
      if (pf_valid) begin
        $error("bank %0d: prefetch offered", BANK);
        errors++;
      end

      if (rd_valid && rd_ready) begin
        rd_state[rd_req.entry] = 2;
        rd_beats[rd_req.entry] = 0;
        if (rd_req.prefetch) prefetch_read[key(rd_req.entry)] = 1;
        else demand_since[master_of(rd_req.line)][key(rd_req.entry)] = now;
      end

      if (promote_valid && prefetch_read.exists(key(promote_entry))) begin
        prefetch_read.delete(key(promote_entry));
        demand_since[master_of(rd_line[promote_entry])][key(promote_entry)] = now;
      end

      if (fill_valid) begin
        if (rd_state[fill.entry] != 2) begin
          $error("bank %0d: fill for idle entry %0d", BANK, fill.entry);
          errors++;
        end else begin
          if (int'(fill.beat) != rd_beats[fill.entry]) begin
            $error("bank %0d entry %0d: beat %0d, expected %0d", BANK, fill.entry, fill.beat,
                   rd_beats[fill.entry]);
            errors++;
          end
          if (fill.data !== read_beat(rd_line[fill.entry], fill.beat)) begin
            $error("bank %0d entry %0d line %h beat %0d: wrong data", BANK, fill.entry,
                   rd_line[fill.entry], fill.beat);
            errors++;
          end
          if (fill.error !== read_fails(rd_line[fill.entry])) begin
            $error("bank %0d entry %0d: error flag %0b", BANK, fill.entry, fill.error);
            errors++;
          end
          rd_beats[fill.entry]++;
          if (rd_beats[fill.entry] == 2) begin
            rd_state[fill.entry] = 0;
            fills++;
            if (read_fails(rd_line[fill.entry])) read_error_lines++;
          end
        end
      end

      if (wb_valid && wb_ready) begin
        if (!wb_beat.beat) begin
          wb_second = 1'b1;
          wb_gap    = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 3) : 0;
        end else begin
          wb_state[wb_beat.wb] = 2;
          wb_current = -1;
        end
      end

      if (wb_done_valid) begin
        if (wb_state[wb_done.wb] != 2) begin
          $error("bank %0d: response for idle write-back %0d", BANK, wb_done.wb);
          errors++;
        end else begin
          logic [LINE_ADDR_W-1:0] line;
          line = wb_line[wb_done.wb];
          if (wb_done.error !== write_fails(line)) begin
            $error("bank %0d wb %0d: error flag %0b", BANK, wb_done.wb, wb_done.error);
            errors++;
          end
          if (!write_fails(line)) begin
            if (!store.exists(line)) begin
              $error("bank %0d: line %h acknowledged but not written", BANK, line);
              errors++;
            end else begin
              for (int beat = 0; beat < 2; beat++) begin
                if (store[line].data[beat] !== wb_data[wb_done.wb][beat] ||
                    store[line].poison[beat] !== wb_poison[wb_done.wb][beat]) begin
                  $error("bank %0d: line %h beat %0d landed wrong", BANK, line, beat);
                  errors++;
                end
              end
              store.delete(line);
            end
          end else begin
            write_error_lines++;
          end
          wb_state[wb_done.wb] = 0;
          writes++;
        end
      end

      // -----------------------------------------------------------------------
      // Drive
      // -----------------------------------------------------------------------
      if (rd_valid && rd_ready) rd_valid <= 1'b0;
      if (enable && !(rd_valid && !rd_ready) && $urandom_range(0, 99) < read_rate) begin
        int start;
        start = $urandom_range(0, MAX_MSHRS - 1);
        for (int k = 0; k < MAX_MSHRS; k++) begin
          int e;
          e = (start + k) % MAX_MSHRS;
          if (rd_state[e] == 0) begin
            rd_state[e]    = 1;
            rd_line[e]     = random_line(1'b0);
            rd_prefetch[e] = $urandom_range(0, 2) == 0;
            rd_valid        <= 1'b1;
            rd_req.line     <= rd_line[e];
            rd_req.entry    <= MSHR_W'(e);
            rd_req.prefetch <= rd_prefetch[e];
            break;
          end
        end
      end

      promote_valid <= 1'b0;
      if ($urandom_range(0, 9) == 0) begin
        int e;
        e = $urandom_range(0, MAX_MSHRS - 1);
        if (rd_state[e] == 2 && prefetch_read.exists(key(e))) begin
          promote_valid <= 1'b1;
          promote_entry <= MSHR_W'(e);
        end
      end

      if (!(wb_valid && !wb_ready)) begin
        wb_valid <= 1'b0;
        if (wb_current >= 0) begin
          if (wb_gap > 0) begin
            wb_gap--;
          end else if (wb_second) begin
            wb_valid       <= 1'b1;
            wb_beat.line   <= wb_line[wb_current];
            wb_beat.wb     <= WB_W'(wb_current);
            wb_beat.beat   <= 1'b1;
            wb_beat.last   <= 1'b1;
            wb_beat.poison <= wb_poison[wb_current][1];
            wb_beat.data   <= wb_data[wb_current][1];
          end
        end else if (enable && $urandom_range(0, 99) < write_rate) begin
          for (int w = 0; w < WB_ENTRIES; w++) begin
            if (wb_state[w] == 0) begin
              logic [LINE_ADDR_W-1:0] line;
              do line = random_line(1'b1); while (line_in_write(line));
              wb_state[w] = 1;
              wb_current  = w;
              wb_second   = 1'b0;
              wb_line[w]  = line;
              for (int beat = 0; beat < 2; beat++) begin
                for (int k = 0; k < BEAT_W / 32; k++) wb_data[w][beat][32*k+:32] = $urandom;
                wb_poison[w][beat] = $urandom_range(0, 7) == 0;
              end
              wb_valid       <= 1'b1;
              wb_beat.line   <= line;
              wb_beat.wb     <= WB_W'(w);
              wb_beat.beat   <= 1'b0;
              wb_beat.last   <= 1'b0;
              wb_beat.poison <= wb_poison[w][0];
              wb_beat.data   <= wb_data[w][0];
              break;
            end
          end
        end
      end
    end
  end

  always_comb begin
    busy = 0;
    for (int e = 0; e < MAX_MSHRS; e++) if (rd_state[e] != 0) busy++;
    for (int w = 0; w < WB_ENTRIES; w++) if (wb_state[w] != 0) busy++;
  end

  initial begin
    errors = 0;
    fills  = 0;
    writes = 0;
  end

endmodule
