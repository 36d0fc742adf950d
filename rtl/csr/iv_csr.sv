// -----------------------------------------------------------------------------
// iv_csr.sv : APB register unit
// -----------------------------------------------------------------------------

module iv_csr
  import iv_pkg::*;
  import iv_csr_pkg::*;
#(
    parameter int NUM_PORTS    = 16,
    parameter int NUM_BANKS    = 8,
    parameter int NUM_ERR_SRCS = 26,
    parameter int NUM_WAYS     = 16,
    parameter int NUM_MSHRS    = 16,
    parameter int NUM_SETS     = 256
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           block_ready,
    iv_apb_if.slave apb,
    iv_cfg_if.csr   cfg,
    iv_bump_if.csr  bump       [   NUM_BANKS],
    iv_maint_if.csr maint      [   NUM_BANKS],
    iv_err_if.dst   err        [NUM_ERR_SRCS],
    output logic           irq
);

  localparam logic [MAX_WAYS-1:0] WAY_MASK = MAX_WAYS'((33'd1 << NUM_WAYS) - 33'd1);

  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_BUILD0,
    REG_BUILD1,
    REG_STATUS,
    REG_DESC_CTRL,
    REG_BASE_LO,
    REG_BASE_HI,
    REG_OVF_BASE_LO,
    REG_OVF_BASE_HI,
    REG_OVF_LINES_LO,
    REG_OVF_LINES_HI,
    REG_PART_MASK,
    REG_REQ_CLASS0,
    REG_REQ_CLASS1,
    REG_QUOTA,
    REG_PF_CTRL,
    REG_MAINT_CTRL,
    REG_MAINT_STATUS,
    REG_MAINT_START_LO,
    REG_MAINT_START_HI,
    REG_MAINT_END_LO,
    REG_MAINT_END_HI,
    REG_MAINT_PINNED_COUNT,
    REG_MAINT_PINNED_ADDR_LO,
    REG_MAINT_PINNED_ADDR_HI,
    REG_RAS_INJECT,
    REG_ERR_COUNT,
    REG_ERR_LOG_STATUS,
    REG_ERR_LOG_OVERFLOW,
    REG_ERR_LOG_CODE,
    REG_ERR_LOG_INFO,
    REG_ERR_LOG_ADDR_LO,
    REG_ERR_LOG_ADDR_HI,
    REG_ERR_LOG_POP,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_BUMP_LO,
    REG_BUMP_HI
  } csr_reg_e;

  typedef struct packed {csr_reg_e kind;} csr_sel_t;

  // ===========================================================================
  // Address decode
  // ===========================================================================
  function automatic csr_sel_t decode(logic [APB_ADDR_W-1:0] addr);
    csr_sel_t sel;
    sel.kind = REG_NONE;
    if (addr[15:12] == 4'h1) begin
      if (!addr[11] && !addr[3] && 32'(addr[10:8]) < NUM_BANKS) begin
        sel.kind = addr[2] ? REG_BUMP_HI : REG_BUMP_LO;
      end
    end else if (addr[15:11] == 5'd0) begin
      unique case (addr[10:8])
        3'h0: begin
          unique case (addr[7:0])
            8'h00:   sel.kind = REG_ID;
            8'h04:   sel.kind = REG_VERSION;
            8'h08:   sel.kind = REG_BUILD0;
            8'h0C:   sel.kind = REG_BUILD1;
            8'h10:   sel.kind = REG_STATUS;
            default: sel.kind = REG_NONE;
          endcase
        end
        3'h1, 3'h2: begin
          unique case (addr[4:2])
            3'd0:    sel.kind = REG_DESC_CTRL;
            3'd1:    sel.kind = REG_BASE_LO;
            3'd2:    sel.kind = REG_BASE_HI;
            3'd3:    sel.kind = REG_OVF_BASE_LO;
            3'd4:    sel.kind = REG_OVF_BASE_HI;
            3'd5:    sel.kind = REG_OVF_LINES_LO;
            3'd6:    sel.kind = REG_OVF_LINES_HI;
            default: sel.kind = REG_NONE;
          endcase
        end
        3'h3: begin
          if (addr[7:4] == 4'h0) begin
            sel.kind = REG_PART_MASK;
          end else if (addr[7:0] == 8'h10) begin
            sel.kind = REG_REQ_CLASS0;
          end else if (addr[7:0] == 8'h14) begin
            sel.kind = REG_REQ_CLASS1;
          end else if (addr[7:6] == 2'b01 && 32'(addr[5:2]) < NUM_PORTS) begin
            sel.kind = REG_QUOTA;
          end else if (addr[7:0] == 8'h80) begin
            sel.kind = REG_PF_CTRL;
          end
        end
        3'h4: begin
          unique case (addr[7:0])
            8'h00:   sel.kind = REG_MAINT_CTRL;
            8'h04:   sel.kind = REG_MAINT_STATUS;
            8'h08:   sel.kind = REG_MAINT_START_LO;
            8'h0C:   sel.kind = REG_MAINT_START_HI;
            8'h10:   sel.kind = REG_MAINT_END_LO;
            8'h14:   sel.kind = REG_MAINT_END_HI;
            8'h18:   sel.kind = REG_MAINT_PINNED_COUNT;
            8'h1C:   sel.kind = REG_MAINT_PINNED_ADDR_LO;
            8'h20:   sel.kind = REG_MAINT_PINNED_ADDR_HI;
            8'h30:   sel.kind = REG_RAS_INJECT;
            default: sel.kind = REG_NONE;
          endcase
        end
        3'h5: begin
          if (addr[7:2] != 6'd0 && 32'(addr[7:2]) <= NUM_ERR_CODES) begin
            sel.kind = REG_ERR_COUNT;
          end
        end
        3'h6: begin
          unique case (addr[7:0])
            8'h00:   sel.kind = REG_ERR_LOG_STATUS;
            8'h04:   sel.kind = REG_ERR_LOG_OVERFLOW;
            8'h08:   sel.kind = REG_ERR_LOG_CODE;
            8'h0C:   sel.kind = REG_ERR_LOG_INFO;
            8'h10:   sel.kind = REG_ERR_LOG_ADDR_LO;
            8'h14:   sel.kind = REG_ERR_LOG_ADDR_HI;
            8'h18:   sel.kind = REG_ERR_LOG_POP;
            default: sel.kind = REG_NONE;
          endcase
        end
        3'h7: begin
          unique case (addr[7:0])
            8'h00:   sel.kind = REG_IRQ_STATUS;
            8'h04:   sel.kind = REG_IRQ_ENABLE;
            default: sel.kind = REG_NONE;
          endcase
        end
        // Every value of the three bits is listed above.
        /* verilator coverage_off */
        default: sel.kind = REG_NONE;
        /* verilator coverage_on */
      endcase
    end
    return sel;
  endfunction

  // ===========================================================================
  // APB slave
  // ===========================================================================
  // Decode and read data are registered in the setup cycle, so an access
  // completes in its first cycle with prdata and pslverr straight from flops.
  // A bump pointer read is the one exception: the banks' pointers are
  // registered in the setup cycle and formatted into prdata in the access
  // cycle (bump_value).
  logic                      apb_psel;
  logic                      apb_penable;
  logic                      apb_pwrite;
  logic     [APB_ADDR_W-1:0] apb_paddr;
  logic     [ APB_DATA_W-1:0] apb_pwdata;
  logic     [           3:0] apb_pstrb;
  logic                      apb_pready;
  logic                      apb_pslverr;
  logic     [ APB_DATA_W-1:0] apb_prdata;

  csr_sel_t                  sel;
  logic                      access_error;
  logic                      before_access;
  logic                      write_fire;
  logic     [ APB_DATA_W-1:0] read_value;
  logic     [ APB_DATA_W-1:0] bump_value;

  assign apb_psel = apb.psel;
  assign apb_penable = apb.penable;
  assign apb_pwrite = apb.pwrite;
  assign apb_paddr = apb.paddr;
  assign apb_pwdata = apb.pwdata;
  assign apb_pstrb = apb.pstrb;

  assign sel = decode(apb_paddr);
  assign access_error  = sel.kind == REG_NONE || apb_paddr[1:0] != 2'b00 ||
      (apb_pwrite && apb_pstrb != 4'hF);
  assign before_access = apb_psel && !(apb_penable && apb_pready);
  assign write_fire    = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_pready  <= 1'b0;
      apb_pslverr <= 1'b0;
      apb_prdata  <= '0;
    end else begin
      apb_pready  <= 1'b1;
      apb_pslverr <= before_access && access_error;
      apb_prdata  <= (before_access && !apb_pwrite && !access_error) ? read_value : '0;
    end
  end

  // protection attributes are ignored
  logic unused_pprot;
  assign unused_pprot = ^apb.pprot;

  assign apb.pready   = apb_pready;
  assign apb.pslverr  = apb_pslverr;
  assign apb.prdata   = apb_prdata | bump_value;

  // ===========================================================================
  // Write strobes
  // ===========================================================================
  logic                  write_desc;
  logic [   TABLE_W-1:0] table_index;
  logic [    PORT_W-1:0] port_index;
  logic [   CLASS_W-1:0] class_index;
  logic [ERR_CODE_W-1:0] code_index;
  logic [    BANK_W-1:0] bump_bank;
  logic [   TABLE_W-1:0] bump_table;
  logic [NUM_TABLES-1:0] ovf_write;
  logic [NUM_TABLES-1:0] ovf_reset;

  // Register numbers are taken from the address bits directly, so the wide
  // read multiplexers start without waiting for the decode.
  assign table_index = {apb_paddr[9], apb_paddr[7:5]};
  assign port_index  = apb_paddr[5:2];
  assign class_index = apb_paddr[3:2];
  assign code_index  = apb_paddr[6:2];
  assign bump_bank   = apb_paddr[10:8];
  assign bump_table  = apb_paddr[7:4];

  assign write_desc = write_fire && sel.kind inside {
      REG_DESC_CTRL, REG_BASE_LO, REG_BASE_HI, REG_OVF_BASE_LO, REG_OVF_BASE_HI,
      REG_OVF_LINES_LO, REG_OVF_LINES_HI};

  always_comb begin
    ovf_write = '0;
    if (write_fire && sel.kind inside {REG_OVF_BASE_LO, REG_OVF_BASE_HI, REG_OVF_LINES_LO,
                                       REG_OVF_LINES_HI}) begin
      ovf_write[table_index] = 1'b1;
    end
  end

  // The restart pulse follows the write by a cycle, so the banks see it
  // together with the new descriptor.
  always_ff @(posedge clk) begin
    if (!rst_n) ovf_reset <= '0;
    else ovf_reset <= ovf_write;
  end

  // ===========================================================================
  // Descriptors
  // ===========================================================================
  iv_desc_t [NUM_TABLES-1:0] desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc <= '0;
    end else if (write_desc) begin
      unique case (sel.kind)
        REG_DESC_CTRL: begin
          desc[table_index].enable         <= apb_pwdata[DESC_ENABLE_BIT];
          desc[table_index].key16          <= apb_pwdata[DESC_KEY16_BIT];
          desc[table_index].chain_limit_m1 <= apb_pwdata[DESC_CHAIN_LIMIT_LSB+:CHAIN_LIMIT_W];
          desc[table_index].log2_buckets   <= apb_pwdata[DESC_LOG2_BUCKETS_LSB+:LOG2_BUCKETS_W];
        end
        REG_BASE_LO:
        desc[table_index].base_line[0+:ADDR_LO_LINE_W] <= apb_pwdata[ADDR_LO_LSB+:ADDR_LO_LINE_W];
        REG_BASE_HI:
        desc[table_index].base_line[ADDR_LO_LINE_W+:ADDR_HI_W] <= apb_pwdata[0+:ADDR_HI_W];
        REG_OVF_BASE_LO:
        desc[table_index].ovf_base_line[0+:ADDR_LO_LINE_W] <=
            apb_pwdata[ADDR_LO_LSB+:ADDR_LO_LINE_W];
        REG_OVF_BASE_HI:
        desc[table_index].ovf_base_line[ADDR_LO_LINE_W+:ADDR_HI_W] <= apb_pwdata[0+:ADDR_HI_W];
        REG_OVF_LINES_LO: desc[table_index].ovf_lines[0+:APB_DATA_W] <= apb_pwdata;
        REG_OVF_LINES_HI:
        desc[table_index].ovf_lines[APB_DATA_W+:LINES_HI_W] <= apb_pwdata[0+:LINES_HI_W];
        // write_desc is set for the seven kinds above only.
        /* verilator coverage_off */
        default:          ;
        /* verilator coverage_on */
      endcase
    end
  end

  // ===========================================================================
  // Partitions, classes, quotas and prefetch
  // ===========================================================================
  logic [NUM_CLASSES-1:0][   MAX_WAYS-1:0] part_mask;
  logic [  NUM_PORTS-1:0][    CLASS_W-1:0] engine_class;
  logic [    CLASS_W-1:0]                  host_class;
  logic [    CLASS_W-1:0]                  prefetch_class;
  logic [  NUM_PORTS-1:0][PIN_COUNT_W-1:0] quota;
  logic                                    pf_enable;
  logic [PF_DISTANCE_W-1:0]                pf_distance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_mask      <= {NUM_CLASSES{WAY_MASK}};
      engine_class   <= '0;
      host_class     <= '0;
      prefetch_class <= '0;
      quota          <= '0;
      pf_enable      <= 1'b0;
      pf_distance    <= '0;
    end else if (write_fire) begin
      unique case (sel.kind)
        REG_PART_MASK: part_mask[class_index] <= apb_pwdata[MAX_WAYS-1:0] & WAY_MASK;
        REG_REQ_CLASS0: begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            engine_class[p] <= apb_pwdata[p*CLASS_ENGINE_STRIDE+:CLASS_W];
          end
        end
        REG_REQ_CLASS1: begin
          host_class     <= apb_pwdata[CLASS_HOST_LSB+:CLASS_W];
          prefetch_class <= apb_pwdata[CLASS_PREFETCH_LSB+:CLASS_W];
        end
        REG_QUOTA: begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (port_index == PORT_W'(p)) quota[p] <= apb_pwdata[PIN_COUNT_W-1:0];
          end
        end
        REG_PF_CTRL: begin
          pf_enable   <= apb_pwdata[PF_ENABLE_BIT];
          pf_distance <= apb_pwdata[PF_DISTANCE_LSB+:PF_DISTANCE_W];
        end
        default:       ;
      endcase
    end
  end

  // ===========================================================================
  // Sweeps
  // ===========================================================================
  logic                                    sweep_start;
  logic [ MAINT_OP_W-1:0]                  sweep_op;
  logic [LINE_ADDR_W-1:0]                  range0_lo;
  logic [LINE_ADDR_W-1:0]                  range0_hi;
  logic [LINE_ADDR_W-1:0]                  range1_lo;
  logic [LINE_ADDR_W-1:0]                  range1_hi;
  logic [  NUM_BANKS-1:0]                  bank_done;
  logic [  NUM_BANKS-1:0]                  bank_pinned;
  logic [  NUM_BANKS-1:0][LINE_ADDR_W-1:0] bank_pinned_line;
  logic [ APB_DATA_W-1:0]                  maint_ctrl_value;
  logic [ APB_DATA_W-1:0]                  maint_status_value;
  logic [ APB_DATA_W-1:0]                  maint_start_lo_value;
  logic [ APB_DATA_W-1:0]                  maint_start_hi_value;
  logic [ APB_DATA_W-1:0]                  maint_end_lo_value;
  logic [ APB_DATA_W-1:0]                  maint_end_hi_value;
  logic [ APB_DATA_W-1:0]                  maint_pinned_count_value;
  logic [ APB_DATA_W-1:0]                  maint_pinned_lo_value;
  logic [ APB_DATA_W-1:0]                  maint_pinned_hi_value;
  logic                                    maint_done;

  iv_csr_maint #(
      .NUM_BANKS(NUM_BANKS)
  ) u_maint (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_write        (write_fire && sel.kind == REG_MAINT_CTRL),
      .status_write      (write_fire && sel.kind == REG_MAINT_STATUS),
      .start_lo_write    (write_fire && sel.kind == REG_MAINT_START_LO),
      .start_hi_write    (write_fire && sel.kind == REG_MAINT_START_HI),
      .end_lo_write      (write_fire && sel.kind == REG_MAINT_END_LO),
      .end_hi_write      (write_fire && sel.kind == REG_MAINT_END_HI),
      .wdata             (apb_pwdata),
      .desc              (desc),
      .sweep_start       (sweep_start),
      .sweep_op          (sweep_op),
      .range0_lo         (range0_lo),
      .range0_hi         (range0_hi),
      .range1_lo         (range1_lo),
      .range1_hi         (range1_hi),
      .bank_done         (bank_done),
      .bank_pinned       (bank_pinned),
      .bank_pinned_line  (bank_pinned_line),
      .ctrl_value        (maint_ctrl_value),
      .status_value      (maint_status_value),
      .start_lo_value    (maint_start_lo_value),
      .start_hi_value    (maint_start_hi_value),
      .end_lo_value      (maint_end_lo_value),
      .end_hi_value      (maint_end_hi_value),
      .pinned_count_value(maint_pinned_count_value),
      .pinned_lo_value   (maint_pinned_lo_value),
      .pinned_hi_value   (maint_pinned_hi_value),
      .maint_done        (maint_done)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_maint
    assign maint[b].sweep_start = sweep_start;
    assign maint[b].sweep_op    = sweep_op;
    assign maint[b].range0_lo   = range0_lo;
    assign maint[b].range0_hi   = range0_hi;
    assign maint[b].range1_lo   = range1_lo;
    assign maint[b].range1_hi   = range1_hi;
    assign bank_done[b]         = maint[b].sweep_done;
    assign bank_pinned[b]       = maint[b].pinned_valid;
    assign bank_pinned_line[b]  = maint[b].pinned_line;
  end

  // ===========================================================================
  // Error injection
  // ===========================================================================
  // ARM stays set until the armed bank reports its corrupted write. A bank
  // number beyond the build arms no bank. Every write drops the bank's arm
  // for a cycle, so a bank that has just corrupted a write is armed afresh
  // even when the write meets its done.
  logic                    ras_arm;
  logic [RAS_TARGET_W-1:0] ras_target;
  logic                    ras_double;
  logic [  RAS_BANK_W-1:0] ras_bank;
  logic [NUM_BANKS-1:0] inject_done;
  logic                 ras_write;
  logic [NUM_BANKS-1:0] inject_arm;

  assign ras_write = write_fire && sel.kind == REG_RAS_INJECT;

  // The arm is registered per bank, so it leaves this unit straight from a
  // flop.
  always_ff @(posedge clk) begin
    if (!rst_n) inject_arm <= '0;
    else if (ras_write || inject_done != '0) inject_arm <= '0;
    else for (int b = 0; b < NUM_BANKS; b++) inject_arm[b] <= ras_arm && ras_bank == RAS_BANK_W'(b);
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_inject
    assign maint[b].inject_arm    = inject_arm[b];
    assign maint[b].inject_target = ras_target;
    assign maint[b].inject_double = ras_double;
    assign inject_done[b]         = maint[b].inject_done;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ras_arm    <= 1'b0;
      ras_target <= '0;
      ras_double <= 1'b0;
      ras_bank   <= '0;
    end else if (ras_write) begin
      ras_arm    <= apb_pwdata[RAS_ARM_BIT];
      ras_target <= apb_pwdata[RAS_TARGET_LSB+:RAS_TARGET_W];
      ras_double <= apb_pwdata[RAS_DOUBLE_BIT];
      ras_bank   <= apb_pwdata[RAS_BANK_LSB+:RAS_BANK_W];
    end else if (inject_done != '0) begin
      ras_arm <= 1'b0;
    end
  end

  // ===========================================================================
  // Status
  // ===========================================================================
  // Initialization ends within NUM_SETS + 16 cycles of the external reset
  // release, and this unit leaves reset two cycles after that release.
  logic status_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) status_ready <= 1'b0;
    else status_ready <= block_ready;
  end

  // ===========================================================================
  // Error log and interrupt
  // ===========================================================================
  logic          [NUM_ERR_SRCS-1:0]                 src_valid;
  iv_err_event_t [NUM_ERR_SRCS-1:0]                 src_event;
  logic          [ NUM_ERR_CODES:1]                 count_clear;
  logic          [ NUM_ERR_CODES:1][APB_DATA_W-1:0] err_count;
  logic                                             overflow_clear;
  logic          [  APB_DATA_W-1:0]                 overflow_count;
  logic                                             log_pop;
  logic          [ LOG_COUNT_W-1:0]                 log_count;
  logic                                             log_valid;
  logic          [  ERR_UNIT_W-1:0]                 log_unit;
  logic          [  ERR_CODE_W-1:0]                 log_code;
  logic          [      ADDR_W-1:0]                 log_addr;
  logic          [  ERR_INFO_W-1:0]                 log_info;
  logic          [    IRQ_BITS-1:0]                 irq_clear;
  logic          [    IRQ_BITS-1:0]                 irq_enable;
  logic          [    IRQ_BITS-1:0]                 irq_status;

  for (genvar s = 0; s < NUM_ERR_SRCS; s++) begin : g_src
    assign src_valid[s] = err[s].valid;
    assign src_event[s] = err[s].event_data;
  end

  always_comb begin
    for (int n = 1; n <= NUM_ERR_CODES; n++) begin
      count_clear[n] = write_fire && sel.kind == REG_ERR_COUNT && code_index == ERR_CODE_W'(n);
    end
  end

  assign overflow_clear = write_fire && sel.kind == REG_ERR_LOG_OVERFLOW;
  assign log_pop = write_fire && sel.kind == REG_ERR_LOG_POP;
  assign irq_clear = (write_fire && sel.kind == REG_IRQ_STATUS) ? apb_pwdata[IRQ_BITS-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) irq_enable <= '0;
    else if (write_fire && sel.kind == REG_IRQ_ENABLE) irq_enable <= apb_pwdata[IRQ_BITS-1:0];
  end

  iv_csr_err #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_BANKS(NUM_BANKS),
      .NUM_SRCS (NUM_ERR_SRCS)
  ) u_err (
      .clk           (clk),
      .rst_n         (rst_n),
      .src_valid     (src_valid),
      .src_event     (src_event),
      .count_clear   (count_clear),
      .count         (err_count),
      .overflow_clear(overflow_clear),
      .overflow_count(overflow_count),
      .log_pop       (log_pop),
      .log_count     (log_count),
      .log_valid     (log_valid),
      .log_unit      (log_unit),
      .log_code      (log_code),
      .log_addr      (log_addr),
      .log_info      (log_info),
      .irq_clear     (irq_clear),
      .irq_enable    (irq_enable),
      .maint_done    (maint_done),
      .irq_status    (irq_status),
      .irq           (irq)
  );

  // ===========================================================================
  // Bump pointers
  // ===========================================================================
  // The pointers live in the banks. A write reaches the addressed bank only,
  // and every bank returns its pointer of the addressed table. Both
  // directions are registered at the bank ports. A write is decided in its
  // setup cycle and reaches the bank in its access cycle, and the pointers
  // are sampled at the end of a read's setup cycle, when prdata is loaded
  // for the other registers.
  logic     [  NUM_BANKS-1:0]                  bump_write_lo;
  logic     [  NUM_BANKS-1:0]                  bump_write_hi;
  logic     [    TABLE_W-1:0]                  bump_write_table;
  logic     [ APB_DATA_W-1:0]                  bump_write_data;
  logic     [  NUM_BANKS-1:0][LINE_ADDR_W-1:0] bank_line;
  logic     [  NUM_BANKS-1:0][LINE_ADDR_W-1:0] bank_line_q;
  csr_reg_e                                    bump_read_kind;
  logic     [     BANK_W-1:0]                  bump_read_bank;
  logic     [LINE_ADDR_W-1:0]                  bump_line;
  logic     [ APB_DATA_W-1:0]                  bump_lo;
  logic     [ APB_DATA_W-1:0]                  bump_hi;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bump_write_lo  <= '0;
      bump_write_hi  <= '0;
      bump_read_kind <= REG_NONE;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        bump_write_lo[b] <= before_access && apb_pwrite && !access_error &&
            sel.kind == REG_BUMP_LO && bump_bank == BANK_W'(b);
        bump_write_hi[b] <= before_access && apb_pwrite && !access_error &&
            sel.kind == REG_BUMP_HI && bump_bank == BANK_W'(b);
      end
      bump_read_kind <= (before_access && !apb_pwrite && !access_error &&
          sel.kind inside {REG_BUMP_LO, REG_BUMP_HI}) ? sel.kind : REG_NONE;
    end
  end

  always_ff @(posedge clk) begin
    bump_write_table <= bump_table;
    bump_write_data  <= apb_pwdata;
    bump_read_bank   <= bump_bank;
    bank_line_q      <= bank_line;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bump
    assign bump[b].write_lo    = bump_write_lo[b];
    assign bump[b].write_hi    = bump_write_hi[b];
    assign bump[b].write_table = bump_write_table;
    assign bump[b].write_data  = bump_write_data;
    assign bump[b].read_table  = bump_table;
    assign bank_line[b]        = bump[b].read_line;
  end

  always_comb begin
    bump_line = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bump_read_bank == BANK_W'(b)) bump_line = bank_line_q[b];
    end
  end

  assign bump_lo = addr_lo(bump_line);
  assign bump_hi = addr_hi(bump_line);

  always_comb begin
    unique case (bump_read_kind)
      REG_BUMP_LO: bump_value = bump_lo;
      REG_BUMP_HI: bump_value = bump_hi;
      default:     bump_value = '0;
    endcase
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  iv_desc_t                   read_desc;
  logic     [ APB_DATA_W-1:0] class0;
  logic     [PIN_COUNT_W-1:0] read_quota;
  logic     [ APB_DATA_W-1:0] read_count;

  assign read_desc = desc[table_index];

  always_comb begin
    class0     = '0;
    read_quota = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      class0[p*CLASS_ENGINE_STRIDE+:CLASS_W] = engine_class[p];
      if (port_index == PORT_W'(p)) read_quota = quota[p];
    end
  end

  always_comb begin
    read_count = '0;
    for (int n = 1; n <= NUM_ERR_CODES; n++) begin
      if (code_index == ERR_CODE_W'(n)) read_count = err_count[n];
    end
  end

  always_comb begin
    read_value = '0;
    unique case (sel.kind)
      REG_ID: read_value = CSR_ID;
      REG_VERSION: read_value = CSR_VERSION;
      REG_BUILD0: begin
        read_value[BUILD_PORTS_LSB+:BUILD_PORTS_W] = BUILD_PORTS_W'(NUM_PORTS);
        read_value[BUILD_BANKS_LSB+:BUILD_BANKS_W] = BUILD_BANKS_W'(NUM_BANKS);
        read_value[BUILD_WAYS_LSB+:BUILD_WAYS_W]   = BUILD_WAYS_W'(NUM_WAYS);
        read_value[BUILD_MSHRS_LSB+:BUILD_MSHRS_W] = BUILD_MSHRS_W'(NUM_MSHRS);
      end
      REG_BUILD1: begin
        read_value[BUILD_SETS_LSB+:BUILD_SETS_W]       = BUILD_SETS_W'(NUM_SETS);
        read_value[BUILD_CREDITS_LSB+:BUILD_CREDITS_W] = BUILD_CREDITS_W'(REQ_CREDITS);
        read_value[BUILD_TABLES_LSB+:BUILD_TABLES_W]   = BUILD_TABLES_W'(NUM_TABLES);
      end
      REG_STATUS: read_value[STATUS_READY_BIT] = status_ready;
      REG_DESC_CTRL: begin
        read_value[DESC_ENABLE_BIT]                             = read_desc.enable;
        read_value[DESC_KEY16_BIT]                              = read_desc.key16;
        read_value[DESC_CHAIN_LIMIT_LSB+:CHAIN_LIMIT_W]         = read_desc.chain_limit_m1;
        read_value[DESC_LOG2_BUCKETS_LSB+:LOG2_BUCKETS_W]       = read_desc.log2_buckets;
      end
      REG_BASE_LO: read_value = addr_lo(read_desc.base_line);
      REG_BASE_HI: read_value = addr_hi(read_desc.base_line);
      REG_OVF_BASE_LO: read_value = addr_lo(read_desc.ovf_base_line);
      REG_OVF_BASE_HI: read_value = addr_hi(read_desc.ovf_base_line);
      REG_OVF_LINES_LO: read_value = read_desc.ovf_lines[0+:APB_DATA_W];
      REG_OVF_LINES_HI: read_value[0+:LINES_HI_W] = read_desc.ovf_lines[APB_DATA_W+:LINES_HI_W];
      REG_PART_MASK: read_value = APB_DATA_W'(part_mask[class_index]);
      REG_REQ_CLASS0: read_value = class0;
      REG_REQ_CLASS1: begin
        read_value[CLASS_HOST_LSB+:CLASS_W]     = host_class;
        read_value[CLASS_PREFETCH_LSB+:CLASS_W] = prefetch_class;
      end
      REG_QUOTA: read_value = APB_DATA_W'(read_quota);
      REG_PF_CTRL: begin
        read_value[PF_ENABLE_BIT]                   = pf_enable;
        read_value[PF_DISTANCE_LSB+:PF_DISTANCE_W]  = pf_distance;
      end
      REG_MAINT_CTRL: read_value = maint_ctrl_value;
      REG_MAINT_STATUS: read_value = maint_status_value;
      REG_MAINT_START_LO: read_value = maint_start_lo_value;
      REG_MAINT_START_HI: read_value = maint_start_hi_value;
      REG_MAINT_END_LO: read_value = maint_end_lo_value;
      REG_MAINT_END_HI: read_value = maint_end_hi_value;
      REG_MAINT_PINNED_COUNT: read_value = maint_pinned_count_value;
      REG_MAINT_PINNED_ADDR_LO: read_value = maint_pinned_lo_value;
      REG_MAINT_PINNED_ADDR_HI: read_value = maint_pinned_hi_value;
      REG_RAS_INJECT: begin
        read_value[RAS_ARM_BIT]                   = ras_arm;
        read_value[RAS_TARGET_LSB+:RAS_TARGET_W]  = ras_target;
        read_value[RAS_DOUBLE_BIT]                = ras_double;
        read_value[RAS_BANK_LSB+:RAS_BANK_W]      = ras_bank;
      end
      REG_ERR_COUNT: read_value = read_count;
      REG_ERR_LOG_STATUS: read_value = APB_DATA_W'(log_count);
      REG_ERR_LOG_OVERFLOW: read_value = overflow_count;
      REG_ERR_LOG_CODE: begin
        read_value[LOG_CODE_LSB+:ERR_CODE_W] = log_code;
        read_value[LOG_UNIT_LSB+:ERR_UNIT_W] = log_unit;
        read_value[LOG_VALID_BIT]            = log_valid;
      end
      REG_ERR_LOG_INFO: read_value = APB_DATA_W'(log_info);
      REG_ERR_LOG_ADDR_LO: read_value = log_addr[0+:APB_DATA_W];
      REG_ERR_LOG_ADDR_HI: read_value = APB_DATA_W'(log_addr[APB_DATA_W+:ADDR_HI_W]);
      REG_IRQ_STATUS: read_value = APB_DATA_W'(irq_status);
      REG_IRQ_ENABLE: read_value = APB_DATA_W'(irq_enable);
      default: read_value = '0;
    endcase
  end

  // ===========================================================================
  // Configuration outputs
  // ===========================================================================
  always_comb begin
    cfg.req_class = '0;
    cfg.quota     = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.req_class[p] = engine_class[p];
      cfg.quota[p]     = quota[p];
    end
    cfg.req_class[SRC_IO]       = host_class;
    cfg.req_class[SRC_PREFETCH] = prefetch_class;
  end

  assign cfg.desc        = desc;
  assign cfg.part_mask   = part_mask;
  assign cfg.pf_enable   = pf_enable;
  assign cfg.pf_distance = pf_distance;
  assign cfg.ovf_reset   = ovf_reset;

endmodule
