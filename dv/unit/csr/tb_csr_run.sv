// -----------------------------------------------------------------------------
// tb_csr_run.sv : register unit tests for one build
// -----------------------------------------------------------------------------

module tb_csr_run
  import iv_pkg::*;
#(
    parameter int NUM_PORTS = 16,
    parameter int NUM_BANKS = 8,
    parameter int NUM_WAYS  = 16,
    parameter int NUM_MSHRS = 16,
    parameter int NUM_SETS  = 256,
    parameter int SEED      = 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int NUM_SRCS = NUM_PORTS + 2 + NUM_BANKS;
  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int LOG_DEPTH = 16;
  localparam int RANDOM_OPS = 3000;

  // register kinds of the model
  localparam int K_RW = 0;
  localparam int K_STATUS = 1;
  localparam int K_ERR_COUNT = 2;
  localparam int K_LOG_STATUS = 3;
  localparam int K_LOG_OVERFLOW = 4;
  localparam int K_LOG_CODE = 5;
  localparam int K_LOG_INFO = 6;
  localparam int K_LOG_ADDR_LO = 7;
  localparam int K_LOG_ADDR_HI = 8;
  localparam int K_LOG_POP = 9;
  localparam int K_IRQ_STATUS = 10;
  localparam int K_BUMP_LO = 11;
  localparam int K_BUMP_HI = 12;
  localparam int K_MAINT_CTRL = 13;
  localparam int K_MAINT_STATUS = 14;
  localparam int K_PIN_COUNT = 15;
  localparam int K_PIN_LO = 16;
  localparam int K_PIN_HI = 17;

  // ===========================================================================
  // Unit under test
  // ===========================================================================
  logic rst_n;
  logic irq;

  iv_apb_if #(.ADDR_W(APB_ADDR_W)) apb ();
  iv_cfg_if cfg ();
  iv_bump_if bump[NUM_BANKS] ();
  iv_maint_if maint[NUM_BANKS] ();
  iv_err_if err[NUM_SRCS] ();

  logic          [NUM_SRCS-1:0] drive_valid;
  iv_err_event_t [NUM_SRCS-1:0] drive_event;

  for (genvar s = 0; s < NUM_SRCS; s++) begin : g_src
    assign err[s].valid      = drive_valid[s];
    assign err[s].event_data = drive_event[s];
  end

  // the banks' initialization sweep, one set per cycle after reset release
  logic block_ready;

  iv_csr #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_BANKS   (NUM_BANKS),
      .NUM_ERR_SRCS(NUM_SRCS),
      .NUM_WAYS    (NUM_WAYS),
      .NUM_MSHRS   (NUM_MSHRS),
      .NUM_SETS    (NUM_SETS)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .block_ready(block_ready),
      .apb        (apb),
      .cfg        (cfg),
      .bump       (bump),
      .maint      (maint),
      .err        (err),
      .irq        (irq)
  );

  // ===========================================================================
  // Bank sweep models
  // ===========================================================================
  // A bank finishes its part a few cycles after the start, later for higher
  // banks, unless the test holds every bank busy. Pinned lines are reported
  // when the test drives them. Injection done is driven by the tests.
  localparam int SWEEP_CYCLES = 3;

  bit                                    bank_hold;
  logic [NUM_BANKS-1:0]                  pin_drive;
  logic [NUM_BANKS-1:0][LINE_ADDR_W-1:0] pin_drive_line;
  int                                    sweep_starts;
  logic [            1:0]                seen_op;
  logic [LINE_ADDR_W-1:0]                seen_range[4];
  logic [NUM_BANKS-1:0]                  inject_done;
  logic [NUM_BANKS-1:0]                  seen_arm;
  logic [NUM_BANKS-1:0]                  seen_double;
  logic [            1:0]                seen_target[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_maint
    logic bank_done;
    int   remaining;

    always @(posedge clk) begin
      if (!rst_n) begin
        bank_done <= 1'b0;
        remaining <= 0;
      end else if (maint[b].sweep_start) begin
        bank_done <= 1'b0;
        remaining <= SWEEP_CYCLES + b;
      end else if (remaining > 1) begin
        remaining <= remaining - 1;
      end else if (remaining == 1 && !bank_hold) begin
        remaining <= 0;
        bank_done <= 1'b1;
      end
    end

    assign maint[b].sweep_done   = bank_done;
    assign maint[b].pinned_valid = pin_drive[b];
    assign maint[b].pinned_line  = pin_drive_line[b];
    assign maint[b].inject_done  = inject_done[b];
    assign seen_arm[b]           = maint[b].inject_arm;
    assign seen_double[b]        = maint[b].inject_double;
    assign seen_target[b]        = maint[b].inject_target;
  end

  // every bank gets the same scope
  always @(posedge clk) begin
    if (rst_n && maint[0].sweep_start) begin
      sweep_starts++;
      seen_op       <= maint[0].sweep_op;
      seen_range[0] <= maint[0].range0_lo;
      seen_range[1] <= maint[0].range0_hi;
      seen_range[2] <= maint[0].range1_lo;
      seen_range[3] <= maint[0].range1_hi;
    end
  end

  for (genvar b = 1; b < NUM_BANKS; b++) begin : g_same_scope
    always @(posedge clk) begin
      if (rst_n && maint[0].sweep_start) begin
        if (maint[b].sweep_start !== 1'b1 || maint[b].range0_lo !== maint[0].range0_lo ||
            maint[b].range0_hi !== maint[0].range0_hi || maint[b].range1_lo !== maint[0].range1_lo ||
            maint[b].range1_hi !== maint[0].range1_hi || maint[b].sweep_op !== maint[0].sweep_op) begin
          $display("ERROR %m: bank %0d sweep start differs from bank 0", b);
          errors++;
        end
      end
    end
  end

  // each bank's pointers, with no hash traffic
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    /* verilator lint_off UNUSEDSIGNAL */
    logic                   alloc_done;
    logic                   alloc_ok;
    logic [LINE_ADDR_W-1:0] alloc_line;
    logic                   hold;
    /* verilator lint_on UNUSEDSIGNAL */

    iv_hash_alloc #(
        .BANK_INDEX(b),
        .NUM_BANKS (NUM_BANKS)
    ) u_alloc (
        .clk         (clk),
        .rst_n       (rst_n),
        .cfg         (cfg),
        .bump        (bump[b]),
        .alloc_valid (1'b0),
        .alloc_table ('0),
        .alloc_done  (alloc_done),
        .alloc_ok    (alloc_ok),
        .alloc_line  (alloc_line),
        .start_valid (1'b0),
        .start_table ('0),
        .finish_valid(1'b0),
        .finish_table('0),
        .check_table ('0),
        .hold        (hold)
    );
  end

  // ===========================================================================
  // Register model
  // ===========================================================================
  int          reg_kind   [int];
  int          reg_index  [int];
  logic [31:0] reg_value  [int];
  logic [31:0] reg_mask   [int];
  logic [31:0] reg_reset  [int];
  int          mapped_list[$];

  typedef struct {
    logic [4:0]  unit;
    logic [4:0]  code;
    logic [39:0] addr;
    logic [15:0] info;
  } model_entry_t;

  logic         [31:0] m_count       [      1:19];
  logic         [31:0] m_overflow;
  logic         [ 7:0] m_status;
  bit                  m_busy;
  bit                  m_done;
  logic         [31:0] m_pin_count;
  bit                  m_pin_valid;
  logic         [33:0] m_pin_line;
  logic         [ 1:0] m_sweep_op;
  logic         [33:0] m_range         [4];
  model_entry_t        m_log         [         $];
  logic         [33:0] m_bump        [ NUM_BANKS] [NUM_TABLES];
  int                  m_ovf_writes  [NUM_TABLES];
  int                  seen_ovf_reset[NUM_TABLES];
  int                  cycle_count;
  int                  reset_release;

  always_ff @(posedge clk) begin
    block_ready <= rst_n && (cycle_count - reset_release >= NUM_SETS + 4);
  end


  function automatic void add_reg(int addr, int kind, int index, logic [31:0] mask,
                                  logic [31:0] reset);
    reg_kind[addr]  = kind;
    reg_index[addr] = index;
    reg_mask[addr]  = mask;
    reg_reset[addr] = reset;
    mapped_list.push_back(addr);
  endfunction

  function automatic void build_map();
    logic [31:0] class_mask;
    logic [31:0] ways;
    ways = (NUM_WAYS == 32) ? '1 : (32'd1 << NUM_WAYS) - 1;
    add_reg('h0000, K_RW, 0, 0, 32'h4956_4C32);
    add_reg('h0004, K_RW, 0, 0, 32'h0001_0000);
    add_reg('h0008, K_RW, 0, 0,
            (NUM_MSHRS << 24) | (NUM_WAYS << 16) | (NUM_BANKS << 8) | NUM_PORTS);
    add_reg('h000C, K_RW, 0, 0, (16 << 24) | (4 << 16) | NUM_SETS);
    add_reg('h0010, K_STATUS, 0, 0, 0);
    for (int t = 0; t < NUM_TABLES; t++) begin
      add_reg('h0100 + 'h20 * t, K_RW, t, 32'h0000_1F33, 0);
      add_reg('h0104 + 'h20 * t, K_RW, t, 32'hFFFF_FFC0, 0);
      add_reg('h0108 + 'h20 * t, K_RW, t, 32'h0000_00FF, 0);
      add_reg('h010C + 'h20 * t, K_RW, t, 32'hFFFF_FFC0, 0);
      add_reg('h0110 + 'h20 * t, K_RW, t, 32'h0000_00FF, 0);
      add_reg('h0114 + 'h20 * t, K_RW, t, 32'hFFFF_FFFF, 0);
      add_reg('h0118 + 'h20 * t, K_RW, t, 32'h0000_0003, 0);
    end
    for (int c = 0; c < 4; c++) add_reg('h0300 + 4 * c, K_RW, c, ways, ways);
    class_mask = 0;
    for (int p = 0; p < NUM_PORTS; p++) class_mask |= 32'h3 << (2 * p);
    add_reg('h0310, K_RW, 0, class_mask, 0);
    add_reg('h0314, K_RW, 0, 32'hF, 0);
    for (int p = 0; p < NUM_PORTS; p++) add_reg('h0340 + 4 * p, K_RW, p, 32'hFFFF, 0);
    add_reg('h0380, K_RW, 0, 32'hF1, 0);
    add_reg('h0400, K_MAINT_CTRL, 0, 32'hF130, 0);
    add_reg('h0404, K_MAINT_STATUS, 0, 0, 0);
    add_reg('h0408, K_RW, 0, 32'hFFFF_FFC0, 0);
    add_reg('h040C, K_RW, 0, 32'hFF, 0);
    add_reg('h0410, K_RW, 0, 32'hFFFF_FFC0, 0);
    add_reg('h0414, K_RW, 0, 32'hFF, 0);
    add_reg('h0418, K_PIN_COUNT, 0, 0, 0);
    add_reg('h041C, K_PIN_LO, 0, 0, 0);
    add_reg('h0420, K_PIN_HI, 0, 0, 0);
    add_reg('h0430, K_RW, 0, 32'h7131, 0);
    for (int n = 1; n <= 19; n++) add_reg('h0500 + 4 * n, K_ERR_COUNT, n, 0, 0);
    add_reg('h0600, K_LOG_STATUS, 0, 0, 0);
    add_reg('h0604, K_LOG_OVERFLOW, 0, 0, 0);
    add_reg('h0608, K_LOG_CODE, 0, 0, 0);
    add_reg('h060C, K_LOG_INFO, 0, 0, 0);
    add_reg('h0610, K_LOG_ADDR_LO, 0, 0, 0);
    add_reg('h0614, K_LOG_ADDR_HI, 0, 0, 0);
    add_reg('h0618, K_LOG_POP, 0, 0, 0);
    add_reg('h0700, K_IRQ_STATUS, 0, 0, 0);
    add_reg('h0704, K_RW, 0, 32'hFF, 0);
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int t = 0; t < NUM_TABLES; t++) begin
        add_reg('h1000 + 'h100 * b + 'h10 * t, K_BUMP_LO, b * NUM_TABLES + t, 0, 0);
        add_reg('h1004 + 'h100 * b + 'h10 * t, K_BUMP_HI, b * NUM_TABLES + t, 0, 0);
      end
    end
  endfunction

  function automatic void model_reset();
    foreach (reg_reset[a]) reg_value[a] = reg_reset[a];
    for (int n = 1; n <= 19; n++) m_count[n] = 0;
    m_overflow = 0;
    m_status   = 0;
    m_busy      = 0;
    m_done      = 0;
    m_pin_count = 0;
    m_pin_valid = 0;
    m_pin_line  = 0;
    m_log.delete();
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int t = 0; t < NUM_TABLES; t++) m_bump[b][t] = 34'(b);
    end
    for (int t = 0; t < NUM_TABLES; t++) begin
      m_ovf_writes[t]   = 0;
      seen_ovf_reset[t] = 0;
    end
  endfunction

  function automatic logic [33:0] line_of(int lo_addr);
    return {reg_value[lo_addr+4][7:0], reg_value[lo_addr][31:6]};
  endfunction

  function automatic logic [33:0] ovf_base_of(int t);
    return line_of('h010C + 'h20 * t);
  endfunction

  // the lowest line at or above the overflow base that belongs to bank b
  function automatic logic [33:0] start_line(int t, int b);
    logic [33:0] base;
    int          bank_of_base;
    base         = ovf_base_of(t);
    bank_of_base = int'(base % NUM_BANKS);
    return base + 34'((b - bank_of_base + NUM_BANKS) % NUM_BANKS);
  endfunction

  function automatic bit mapped(int addr);
    return reg_kind.exists(addr);
  endfunction

  function automatic bit expect_error(logic [15:0] addr, bit write, logic [3:0] strobe);
    if (!mapped(int'(addr))) return 1;
    if (write && strobe != 4'hF) return 1;
    return 0;
  endfunction

  function automatic logic [31:0] model_read(int addr, bit ready);
    int index;
    index = reg_index[addr];
    unique case (reg_kind[addr])
      K_RW: return reg_value[addr];
      K_STATUS: return {31'd0, ready};
      K_ERR_COUNT: return m_count[index];
      K_LOG_STATUS: return 32'(m_log.size());
      K_LOG_OVERFLOW: return m_overflow;
      K_LOG_CODE:
      return (m_log.size() == 0) ? 0 : {1'b1, 18'd0, m_log[0].unit, 3'd0, m_log[0].code};
      K_LOG_INFO: return (m_log.size() == 0) ? 0 : {16'd0, m_log[0].info};
      K_LOG_ADDR_LO: return (m_log.size() == 0) ? 0 : m_log[0].addr[31:0];
      K_LOG_ADDR_HI: return (m_log.size() == 0) ? 0 : {24'd0, m_log[0].addr[39:32]};
      K_LOG_POP: return 0;
      K_IRQ_STATUS: return {24'd0, m_status};
      K_BUMP_LO: return {m_bump[index/NUM_TABLES][index%NUM_TABLES][25:0], 6'd0};
      K_BUMP_HI: return {24'd0, m_bump[index/NUM_TABLES][index%NUM_TABLES][33:26]};
      K_MAINT_CTRL: return reg_value[addr];
      K_MAINT_STATUS: return {30'd0, m_done, m_busy};
      K_PIN_COUNT: return m_pin_count;
      K_PIN_LO: return {m_pin_line[25:0], 6'd0};
      K_PIN_HI: return {m_pin_valid, 23'd0, m_pin_line[33:26]};
      default: return 'x;
    endcase
  endfunction

  function automatic void model_write(int addr, logic [31:0] data);
    int          index;
    int          b;
    int          t;
    logic [34:0] ovf_end;
    index = reg_index[addr];
    unique case (reg_kind[addr])
      K_RW: begin
        reg_value[addr] = (reg_value[addr] & ~reg_mask[addr]) | (data & reg_mask[addr]);
        if (addr >= 'h0100 && addr < 'h0300 && (addr % 'h20) >= 'h0C && (addr % 'h20) <= 'h18) begin
          t = (addr - 'h0100) / 'h20;
          m_ovf_writes[t]++;
          for (int bank = 0; bank < NUM_BANKS; bank++) m_bump[bank][t] = start_line(t, bank);
        end
      end
      K_ERR_COUNT:    m_count[index] = 0;
      K_LOG_OVERFLOW: m_overflow = 0;
      K_LOG_POP:      if (m_log.size() != 0) void'(m_log.pop_front());
      K_IRQ_STATUS:   m_status &= ~data[7:0];
      K_MAINT_CTRL: begin
        reg_value[addr] = data & reg_mask[addr];
        if (data[0] && !m_busy) begin
          m_busy      = 1;
          m_pin_count = 0;
          m_pin_valid = 0;
          m_sweep_op  = data[5:4];
          // scope of the interface specification, section 13.4, resolved at
          // the start. Ranges are sent modulo 2**34: heads wrap at the top,
          // an overflow region stops there (end sent as 0), and an empty
          // address range is sent as lo == hi.
          if (data[8]) begin
            t = int'(data[15:12]);
            m_range[0] = line_of('h0104 + 'h20 * t);
            m_range[1] = m_range[0] + (34'd1 << reg_value['h0100+'h20*t][12:8]);
            m_range[2] = ovf_base_of(t);
            ovf_end    = {1'b0, m_range[2]} +
                {1'b0, reg_value['h0118+'h20*t][1:0], reg_value['h0114+'h20*t]};
            m_range[3] = ovf_end[34] ? 34'd0 : ovf_end[33:0];
          end else begin
            m_range[0] = line_of('h0408);
            m_range[1] = line_of('h0410);
            if (m_range[1] <= m_range[0]) m_range[0] = m_range[1];
            m_range[2] = 0;
            m_range[3] = 0;
          end
        end
      end
      K_MAINT_STATUS: if (data[1]) m_done = 0;
      K_BUMP_LO: begin
        b = index / NUM_TABLES;
        t = index % NUM_TABLES;
        m_bump[b][t][25:0] = data[31:6];
        m_bump[b][t] = (m_bump[b][t] & ~34'(NUM_BANKS - 1)) | 34'(b);
      end
      K_BUMP_HI: begin
        b = index / NUM_TABLES;
        t = index % NUM_TABLES;
        m_bump[b][t][33:26] = data[7:0];
      end
      default:        ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------------
  function automatic logic [4:0] unit_of(int s);
    if (s < NUM_PORTS) return 5'(s);
    if (s == NUM_PORTS) return 5'd16;
    if (s == NUM_PORTS + 1) return 5'd17;
    return 5'(24 + s - NUM_PORTS - 2);
  endfunction

  function automatic logic [7:0] status_bit(int code);
    if (code == 9 || code == 11 || code == 13) return 8'h01;
    if (code == 8 || code == 10 || code == 12) return 8'h02;
    if ((code >= 1 && code <= 5) || code == 14 || code == 15) return 8'h04;
    if (code == 6 || code == 7) return 8'h08;
    if (code == 16) return 8'h10;
    if (code == 17) return 8'h20;
    return 8'h00;
  endfunction

  function automatic void model_events(logic [NUM_SRCS-1:0] valid,
                                       iv_err_event_t [NUM_SRCS-1:0] events);
    model_entry_t entry;
    int code;
    for (int s = 0; s < NUM_SRCS; s++) begin
      if (valid[s]) begin
        code = int'(events[s].code);
        if (m_count[code] != '1) m_count[code]++;
        if (code != 18 && code != 19) begin
          m_status |= status_bit(code);
          if (events[s].count_only) begin
            if (m_overflow != '1) m_overflow++;
            m_status |= 8'h40;
          end else if (m_log.size() < LOG_DEPTH) begin
            entry.unit = unit_of(s);
            entry.code = 5'(code);
            entry.addr = events[s].addr;
            entry.info = events[s].info;
            m_log.push_back(entry);
          end else begin
            if (m_overflow != '1) m_overflow++;
            m_status |= 8'h40;
          end
        end
      end
    end
  endfunction

  function automatic iv_err_event_t random_event(int s, int code);
    iv_err_event_t ev;
    ev.unit = unit_of(s);
    ev.code = iv_err_code_e'(code);
    ev.addr = {$urandom, $urandom};
    ev.info = 16'($urandom);
    ev.count_only = ($urandom_range(0, 9) == 0);
    return ev;
  endfunction

  // ===========================================================================
  // Bus functions
  // ===========================================================================
  bit ready_expected;
  bit check_zero_wait;

  task automatic apb_xfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strobe, output logic [31:0] rdata, output bit slverr);
    int waits;
    @(negedge clk);
    apb.psel    = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite  = write;
    apb.paddr   = addr;
    apb.pwdata  = wdata;
    apb.pstrb   = write ? strobe : 4'h0;
    apb.pprot   = 3'($urandom);
    @(negedge clk);
    apb.penable = 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (apb.pready) break;
      waits++;
    end
    rdata  = apb.prdata;
    slverr = apb.pslverr;
    apb.psel    <= 1'b0;
    apb.penable <= 1'b0;
    if (check_zero_wait && waits != 0) begin
      $display("ERROR %m: access to %h took %0d wait states", addr, waits);
      errors++;
    end
  endtask

  // one transfer checked against the model, which it then updates
  task automatic checked(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strobe);
    logic [31:0] rdata;
    logic [31:0] expected;
    bit          slverr;
    bit          expected_error;
    expected_error = expect_error(addr, write, strobe);
    expected = (expected_error || write) ? 0 : model_read(int'(addr), ready_expected);
    apb_xfer(write, addr, wdata, strobe, rdata, slverr);
    if (slverr !== expected_error) begin
      $display("ERROR %m: %s %h pslverr %b, expected %b", write ? "write" : "read", addr, slverr,
               expected_error);
      errors++;
    end
    if (rdata !== expected) begin
      $display("ERROR %m: %s %h read %h, expected %h", write ? "write" : "read", addr, rdata,
               expected);
      errors++;
    end
    if (write && !expected_error) begin
      if (reg_kind[int'(addr)] == K_MAINT_CTRL && wdata[0] && !m_busy && !bank_hold) begin
        model_write(int'(addr), wdata);
        idle(SWEEP_CYCLES + NUM_BANKS + 6);
        check_sweep_start();
        sweep_complete();
      end else begin
        model_write(int'(addr), wdata);
      end
    end
  endtask

  // the scope every bank saw at the last start
  task automatic check_sweep_start();
    if (seen_op !== m_sweep_op || seen_range[0] !== m_range[0] || seen_range[1] !== m_range[1] ||
        seen_range[2] !== m_range[2] || seen_range[3] !== m_range[3]) begin
      $display("ERROR %m: sweep op %0d scope %h %h %h %h, expected %0d %h %h %h %h", seen_op,
               seen_range[0], seen_range[1], seen_range[2], seen_range[3], m_sweep_op, m_range[0],
               m_range[1], m_range[2], m_range[3]);
      errors++;
    end
  endtask

  function automatic void sweep_complete();
    m_busy   = 0;
    m_done   = 1;
    m_status |= 8'h80;
  endfunction

  task automatic read_all();
    foreach (mapped_list[i]) checked(1'b0, 16'(mapped_list[i]), 0, 0);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // drives one cycle of events and applies them to the model
  task automatic event_cycle(logic [NUM_SRCS-1:0] valid, iv_err_event_t [NUM_SRCS-1:0] events);
    @(negedge clk);
    drive_valid = valid;
    drive_event = events;
    @(posedge clk);
    if (rst_n) model_events(valid, events);
    @(negedge clk);
    drive_valid = '0;
  endtask

  task automatic random_events(int cycles, int percent);
    logic          [NUM_SRCS-1:0] valid;
    iv_err_event_t [NUM_SRCS-1:0] events;
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      for (int s = 0; s < NUM_SRCS; s++) begin
        valid[s]  = ($urandom % 100) < percent;
        events[s] = random_event(s, 1 + $urandom % 19);
      end
      drive_valid = valid;
      drive_event = events;
      @(posedge clk);
      if (rst_n) model_events(valid, events);
    end
    @(negedge clk);
    drive_valid = '0;
  endtask

  // ===========================================================================
  // Monitors
  // ===========================================================================
  logic rst_seen;

  always @(posedge clk) begin
    rst_seen <= rst_n;
    if (!rst_seen && apb.pready && rst_seen !== 1'bx) begin
      $display("ERROR %m: pready high in the cycle after a reset cycle");
      errors++;
    end
    if (apb.pslverr && !(apb.psel && apb.penable && apb.pready)) begin
      $display("ERROR %m: pslverr outside an access cycle");
      errors++;
    end
    for (int t = 0; t < NUM_TABLES; t++) begin
      if (cfg.ovf_reset[t] === 1'b1) begin
        seen_ovf_reset[t]++;
        if (cfg.desc[t].ovf_base_line !== ovf_base_of(t)) begin
          $display("ERROR %m: ovf_reset[%0d] before the new overflow base", t);
          errors++;
        end
      end
    end
  end

  task automatic check_cfg();
    iv_desc_t d;
    logic [CLASS_W-1:0] expected_class;
    logic [PIN_COUNT_W-1:0] expected_quota;
    for (int t = 0; t < NUM_TABLES; t++) begin
      d.enable         = reg_value['h0100+'h20*t][0];
      d.key16          = reg_value['h0100+'h20*t][1];
      d.chain_limit_m1 = reg_value['h0100+'h20*t][5:4];
      d.log2_buckets   = reg_value['h0100+'h20*t][12:8];
      d.base_line      = line_of('h0104 + 'h20 * t);
      d.ovf_base_line  = ovf_base_of(t);
      d.ovf_lines      = {reg_value['h0118+'h20*t][1:0], reg_value['h0114+'h20*t]};
      if (cfg.desc[t] !== d) begin
        $display("ERROR %m: descriptor %0d is %h, expected %h", t, cfg.desc[t], d);
        errors++;
      end
    end
    for (int c = 0; c < 4; c++) begin
      if (cfg.part_mask[c] !== MAX_WAYS'(reg_value['h0300+4*c])) begin
        $display("ERROR %m: part_mask[%0d] is %h", c, cfg.part_mask[c]);
        errors++;
      end
    end
    for (int r = 0; r < NUM_REQUESTERS; r++) begin
      if (r < NUM_PORTS) expected_class = reg_value['h0310][2*r+:2];
      else if (r == 16) expected_class = reg_value['h0314][1:0];
      else if (r == 17) expected_class = reg_value['h0314][3:2];
      else expected_class = 0;
      if (cfg.req_class[r] !== expected_class) begin
        $display("ERROR %m: req_class[%0d] is %0d, expected %0d", r, cfg.req_class[r],
                 expected_class);
        errors++;
      end
    end
    for (int p = 0; p < MAX_PORTS; p++) begin
      expected_quota = (p < NUM_PORTS) ? reg_value['h0340+4*p][15:0] : 0;
      if (cfg.quota[p] !== expected_quota) begin
        $display("ERROR %m: quota[%0d] is %h, expected %h", p, cfg.quota[p], expected_quota);
        errors++;
      end
    end
    if (cfg.pf_enable !== reg_value['h0380][0] || cfg.pf_distance !== reg_value['h0380][7:4]) begin
      $display("ERROR %m: prefetch control is %b %h", cfg.pf_enable, cfg.pf_distance);
      errors++;
    end
  endtask

  // RAS_INJECT reaches the bank it names, and only that bank
  task automatic check_inject();
    logic [31:0] value;
    value = reg_value['h0430];
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (seen_arm[b] !== (value[0] && value[14:12] == 3'(b)) ||
          seen_target[b] !== value[5:4] || seen_double[b] !== value[8]) begin
        $display("ERROR %m: bank %0d injection arm %b target %0d double %b for RAS_INJECT %h",
                 b, seen_arm[b], seen_target[b], seen_double[b], value);
        errors++;
      end
    end
  endtask

  task automatic check_irq();
    logic expected;
    idle(3);
    expected = |(m_status & reg_value['h0704][7:0]);
    if (irq !== expected) begin
      $display("ERROR %m: irq %b, expected %b (status %h)", irq, expected, m_status);
      errors++;
    end
  endtask

  task automatic check_ovf_resets();
    for (int t = 0; t < NUM_TABLES; t++) begin
      if (seen_ovf_reset[t] != m_ovf_writes[t]) begin
        $display("ERROR %m: table %0d had %0d overflow restarts for %0d writes", t,
                 seen_ovf_reset[t], m_ovf_writes[t]);
        errors++;
      end
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    check_zero_wait = 1'b0;
    idle(cycles);
    @(negedge clk);
    rst_n         = 1'b1;
    reset_release = cycle_count;
    model_reset();
    ready_expected = 1'b0;
  endtask

  // STATUS.READY rises after the initialization sweep, so not before NUM_SETS
  // cycles and not after NUM_SETS + 16 cycles of the external reset release.
  task automatic test_ready();
    logic [31:0] rdata;
    bit          slverr;
    int          now;
    forever begin
      apb_xfer(1'b0, 16'h0010, 0, 0, rdata, slverr);
      now = cycle_count - reset_release;
      if (rdata[0]) break;
      if (now > NUM_SETS + 40) break;
    end
    // READY is polled every two cycles and sampled in the setup cycle, so the
    // completion can follow the limit by three cycles
    if (!rdata[0] || now < NUM_SETS || now > NUM_SETS + 16 + 3) begin
      $display("ERROR %m: STATUS.READY seen after %0d cycles", now);
      errors++;
    end
    ready_expected = 1'b1;
  endtask

  task automatic test_reset_values();
    read_all();
    check_cfg();
  endtask

  task automatic test_unmapped_sweep();
    logic [31:0] rdata;
    bit          slverr;
    for (int a = 0; a < 'h2000; a += 4) checked(1'b0, 16'(a), 0, 0);
    for (int i = 0; i < 200; i++) checked(1'b0, 16'($urandom), 0, 0);
    for (int i = 0; i < 200; i++) checked(1'b1, 16'($urandom), $urandom, 4'hF);
    for (int i = 0; i < 100; i++) begin
      checked(1'b1, 16'(mapped_list[$urandom%mapped_list.size()]), $urandom, 4'($urandom));
    end
    for (int i = 0; i < 100; i++) begin
      checked(1'b1, 16'(mapped_list[$urandom%mapped_list.size()]) | 16'(1 + $urandom % 3), $urandom,
              4'hF);
    end
    read_all();
  endtask

  task automatic test_write_all();
    foreach (mapped_list[i]) begin
      if (reg_kind[mapped_list[i]] inside {K_RW, K_BUMP_LO, K_BUMP_HI}) begin
        checked(1'b1, 16'(mapped_list[i]), $urandom, 4'hF);
      end
    end
    read_all();
    check_cfg();
    check_ovf_resets();
  endtask

  // a pointer read in the cycle after an overflow write returns the new start
  task automatic test_bump_restart_read();
    int table_index;
    int bank;
    for (int i = 0; i < 4 * NUM_BANKS; i++) begin
      table_index = $urandom % NUM_TABLES;
      bank        = $urandom % NUM_BANKS;
      checked(1'b1, 16'('h010C + 'h20 * table_index + 4 * ($urandom % 4)), $urandom, 4'hF);
      checked(1'b0, 16'('h1000 + 'h100 * bank + 'h10 * table_index + 4 * (i % 2)), 0, 0);
    end
    check_ovf_resets();
  endtask

  // every source at once, twice, so the log fills and overflows
  task automatic test_event_burst();
    logic          [NUM_SRCS-1:0] valid;
    iv_err_event_t [NUM_SRCS-1:0] events;
    for (int round = 0; round < 3; round++) begin
      valid = '1;
      for (int s = 0; s < NUM_SRCS; s++) begin
        events[s] = random_event(s, (round == 0) ? 1 + (s % 17) : 1 + $urandom % 19);
      end
      event_cycle(valid, events);
    end
    idle(4);
    read_all();
    check_irq();
    checked(1'b1, 16'h0704, 32'hFF, 4'hF);
    check_irq();

    // drain the log, reading every entry
    for (int i = 0; i < LOG_DEPTH + 2; i++) begin
      checked(1'b0, 16'h0608, 0, 0);
      checked(1'b0, 16'h060C, 0, 0);
      checked(1'b0, 16'h0610, 0, 0);
      checked(1'b0, 16'h0614, 0, 0);
      checked(1'b1, 16'h0618, $urandom, 4'hF);
    end

    // clear status bits one at a time, then the counters
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      checked(1'b1, 16'h0700, 32'h1 << bit_index, 4'hF);
      check_irq();
    end
    for (int n = 1; n <= 19; n++) checked(1'b1, 16'(32'h0500 + 4 * n), 0, 4'hF);
    checked(1'b1, 16'h0604, 0, 4'hF);
    read_all();
  endtask

  task automatic test_event_random();
    for (int round = 0; round < 6; round++) begin
      random_events(5 + $urandom % 20, 1 + $urandom % 30);
      idle(4);
      read_all();
      checked(1'b1, 16'h0704, 32'($urandom), 4'hF);
      check_irq();
      repeat ($urandom % 12) checked(1'b1, 16'h0618, 0, 4'hF);
      if (round % 2 == 1) checked(1'b1, 16'h0700, 32'($urandom), 4'hF);
      check_irq();
    end
  endtask

  task automatic test_random_access();
    int addr;
    bit write;
    for (int i = 0; i < RANDOM_OPS; i++) begin
      unique case ($urandom % 10)
        0: addr = int'(16'($urandom));
        1: addr = mapped_list[$urandom%mapped_list.size()] + 1 + $urandom % 3;
        2, 3: addr = 4 * ($urandom % 'h800);
        default: addr = mapped_list[$urandom%mapped_list.size()];
      endcase
      write = $urandom % 2;
      checked(write, 16'(addr), $urandom, ($urandom % 8 == 0) ? 4'($urandom) : 4'hF);
      if (i % 64 == 0) begin
        random_events(2, 20);
        idle(4);
        check_cfg();
        check_irq();
      end
    end
    read_all();
    check_cfg();
    check_ovf_resets();
  endtask

  // ---------------------------------------------------------------------------
  // Sweeps held busy, pinned reports, completion and table scope
  // ---------------------------------------------------------------------------
  task automatic pin_report(logic [NUM_BANKS-1:0] banks);
    int first;
    first = -1;
    @(negedge clk);
    pin_drive = banks;
    for (int b = 0; b < NUM_BANKS; b++) begin
      pin_drive_line[b] = 34'({$urandom, $urandom});
      if (banks[b]) begin
        m_pin_count++;
        if (first < 0) first = b;
      end
    end
    if (first >= 0 && !m_pin_valid) begin
      m_pin_valid = 1;
      m_pin_line  = pin_drive_line[first];
    end
    @(negedge clk);
    pin_drive = '0;
  endtask

  task automatic test_sweep();
    int starts;
    int table_index;
    bank_hold = 1'b1;
    checked(1'b1, 16'h0704, 32'h80, 4'hF);
    checked(1'b1, 16'h0700, 32'hFF, 4'hF);
    checked(1'b1, 16'h0408, 32'h0001_2340, 4'hF);
    checked(1'b1, 16'h040C, 32'h0000_0012, 4'hF);
    checked(1'b1, 16'h0410, 32'h0004_0000, 4'hF);
    checked(1'b1, 16'h0414, 32'h0000_0012, 4'hF);
    starts = sweep_starts;
    checked(1'b1, 16'h0400, 32'h0000_0011, 4'hF);
    idle(4);
    check_sweep_start();
    checked(1'b0, 16'h0404, 0, 0);

    // a second start while busy is ignored, the fields still change
    checked(1'b1, 16'h0400, 32'h0000_0021, 4'hF);
    checked(1'b0, 16'h0400, 0, 0);
    idle(4);
    if (sweep_starts != starts + 1) begin
      $display("ERROR %m: %0d sweep starts for one accepted start", sweep_starts - starts);
      errors++;
    end

    // pinned lines: two banks in one cycle, the lowest gives the address
    pin_report(NUM_BANKS'(3) << (NUM_BANKS - 2));
    pin_report(NUM_BANKS'(1));
    pin_report('1);
    checked(1'b0, 16'h0418, 0, 0);
    checked(1'b0, 16'h041C, 0, 0);
    checked(1'b0, 16'h0420, 0, 0);
    checked(1'b0, 16'h0404, 0, 0);
    checked(1'b0, 16'h0700, 0, 0);
    check_irq();

    // completion sets DONE and the interrupt, and DONE is cleared by a 1
    bank_hold = 1'b0;
    idle(SWEEP_CYCLES + NUM_BANKS + 6);
    sweep_complete();
    checked(1'b0, 16'h0404, 0, 0);
    checked(1'b0, 16'h0700, 0, 0);
    check_irq();
    checked(1'b1, 16'h0404, 32'h1, 4'hF);
    checked(1'b0, 16'h0404, 0, 0);
    checked(1'b1, 16'h0404, 32'h2, 4'hF);
    checked(1'b0, 16'h0404, 0, 0);
    checked(1'b1, 16'h0700, 32'h80, 4'hF);
    check_irq();

    // a table's head buckets and overflow region, and START clears the count
    table_index = 5;
    checked(1'b1, 16'('h0100 + 'h20 * table_index), 32'h0000_0A01, 4'hF);
    checked(1'b1, 16'('h0104 + 'h20 * table_index), 32'hFFFF_FFC0, 4'hF);
    checked(1'b1, 16'('h0108 + 'h20 * table_index), 32'h0000_0003, 4'hF);
    checked(1'b1, 16'('h010C + 'h20 * table_index), 32'h8000_0000, 4'hF);
    checked(1'b1, 16'('h0110 + 'h20 * table_index), 32'h0000_0004, 4'hF);
    checked(1'b1, 16'('h0114 + 'h20 * table_index), 32'hFFFF_FFF0, 4'hF);
    checked(1'b1, 16'('h0118 + 'h20 * table_index), 32'h0000_0001, 4'hF);
    checked(1'b1, 16'h0400, 32'h0000_5131, 4'hF);
    checked(1'b0, 16'h0404, 0, 0);
    checked(1'b0, 16'h0418, 0, 0);
    checked(1'b0, 16'h0420, 0, 0);

    // heads from two lines below the top wrap to line 0, an overflow region
    // past the top ends there, and an END below START is an empty range
    table_index = 6;
    checked(1'b1, 16'('h0100 + 'h20 * table_index), 32'h0000_0201, 4'hF);
    checked(1'b1, 16'('h0104 + 'h20 * table_index), 32'hFFFF_FF80, 4'hF);
    checked(1'b1, 16'('h0108 + 'h20 * table_index), 32'h0000_00FF, 4'hF);
    checked(1'b1, 16'('h010C + 'h20 * table_index), 32'hFFFF_FE00, 4'hF);
    checked(1'b1, 16'('h0110 + 'h20 * table_index), 32'h0000_00FF, 4'hF);
    checked(1'b1, 16'('h0114 + 'h20 * table_index), 32'h0000_0010, 4'hF);
    checked(1'b1, 16'('h0118 + 'h20 * table_index), 32'h0000_0000, 4'hF);
    checked(1'b1, 16'h0400, 32'h0000_6131, 4'hF);
    checked(1'b1, 16'h0408, 32'h0004_0000, 4'hF);
    checked(1'b1, 16'h0410, 32'h0001_2340, 4'hF);
    checked(1'b1, 16'h0400, 32'h0000_0011, 4'hF);
    read_all();
  endtask

  // reset in the middle of bus and event traffic, then an access in the first
  // cycle after the reset ends
  // ARM clears when the armed bank reports its corrupted write, and the other
  // fields stay
  task automatic test_inject();
    logic [31:0] value;
    int          bank;
    for (int round = 0; round < 48; round++) begin
      value    = $urandom;
      value[0] = (round % 4 != 3);
      if (round % 3 == 0) value[14:12] = 3'(round % NUM_BANKS);
      checked(1'b1, 16'h0430, value, 4'hF);
      idle(2);
      check_inject();
      bank = int'(reg_value['h0430][14:12]);
      if (reg_value['h0430][0] && bank < NUM_BANKS && round % 2 == 0) begin
        @(negedge clk);
        inject_done[bank] = 1'b1;
        @(negedge clk);
        inject_done = '0;
        reg_value['h0430][0] = 1'b0;
        idle(2);
      end
      checked(1'b0, 16'h0430, 0, 0);
      check_inject();
    end
  endtask

  task automatic test_reset_mid_traffic();
    logic [31:0] rdata;
    bit          slverr;
    fork
      begin
        for (int i = 0; i < 40; i++) begin
          checked(1'b1, 16'(mapped_list[$urandom%mapped_list.size()]), $urandom, 4'hF);
        end
      end
      random_events(60, 20);
    join_any
    rst_n = 1'b0;
    check_zero_wait = 1'b0;
    disable fork;
    @(negedge clk);
    drive_valid = '0;
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    idle(8);

    // setup cycle during reset, completion after it
    fork
      apb_xfer(1'b0, 16'h0000, 0, 0, rdata, slverr);
      begin
        idle(2);
        @(negedge clk);
        rst_n         = 1'b1;
        reset_release = cycle_count;
      end
    join
    model_reset();
    ready_expected = 1'b0;
    if (rdata !== 32'h4956_4C32 || slverr) begin
      $display("ERROR %m: first read after reset gave %h %b", rdata, slverr);
      errors++;
    end
    check_zero_wait = 1'b1;
    checked(1'b1, 16'h0700, 32'hFF, 4'hF);
    test_ready();
    read_all();
    check_cfg();
    check_irq();
  endtask

  always @(posedge clk) cycle_count <= cycle_count + 1;

  initial begin
    errors      = 0;
    cycle_count = 0;
    done        = 1'b0;
    drive_valid = '0;
    drive_event = '0;
    bank_hold   = 1'b0;
    pin_drive   = '0;
    pin_drive_line = '0;
    sweep_starts = 0;
    inject_done = '0;
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
    apb.paddr   = '0;
    apb.pwdata  = '0;
    apb.pstrb   = '0;
    apb.pprot   = '0;
    rst_n       = 1'b0;
    void'($urandom(SEED));
    build_map();
    apply_reset(10);

    check_zero_wait = 1'b1;
    test_ready();
    test_reset_values();
    test_unmapped_sweep();
    test_write_all();
    test_bump_restart_read();
    test_event_burst();
    test_event_random();
    test_random_access();
    test_sweep();
    test_inject();
    test_reset_mid_traffic();

    $display("tb_csr_run %0d ports %0d banks: %0d errors", NUM_PORTS, NUM_BANKS, errors);
    done = 1'b1;
  end

endmodule
