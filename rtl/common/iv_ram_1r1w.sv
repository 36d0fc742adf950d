// -----------------------------------------------------------------------------
// iv_ram_1r1w.sv : one-read one-write RAM wrapper
// -----------------------------------------------------------------------------

module iv_ram_1r1w #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64
) (
    input  logic                     clk,
    // read only by the bound index checker
    input  logic                     rst_n,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata
);

`ifdef IV_ASAP7_MACROS
  localparam bit USE_MACRO = (WIDTH * DEPTH > 4096);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  // Outlines in units of 0.1 um, grown by the 2 um halo. The write mask
  // pins are tied high because every write covers the whole word.
  localparam int NUM_KINDS = 3;

  function automatic int kind_depth(int kind);
    case (kind)
      0:       return 128;
      1:       return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int kind_width(int kind);
    case (kind)
      0:       return 64;
      1:       return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int kind_outline(int kind);
    case (kind)
      0:       return (84 + 40) * (336 + 40);
      1:       return (84 + 40) * (280 + 40);
      default: return (61 + 40) * (168 + 40);
    endcase
  endfunction

  function automatic int best_kind();
    int best;
    int best_cost;
    best      = 0;
    best_cost = 0;
    for (int kind = 0; kind < NUM_KINDS; kind++) begin
      int rows;
      int cols;
      int cost;
      rows = (DEPTH + kind_depth(kind) - 1) / kind_depth(kind);
      cols = (WIDTH + kind_width(kind) - 1) / kind_width(kind);
      cost = rows * cols * kind_outline(kind);
      if (kind == 0 || cost < best_cost) begin
        best      = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int KIND = best_kind();
  localparam int MACRO_DEPTH = kind_depth(KIND);
  localparam int MACRO_WIDTH = kind_width(KIND);
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef IV_ASAP7_MACROS
    // -------------------------------------------------------------------------
    // Address split and read mux
    // -------------------------------------------------------------------------
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [COLS*MACRO_WIDTH-1:0] wide_wdata;
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;

    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
      assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
      assign read_row    = ROW_W'(raddr[ADDR_W-1:MACRO_ADDR_W]);
      assign write_row   = ROW_W'(waddr[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_row
      assign macro_raddr = MACRO_ADDR_W'(raddr);
      assign macro_waddr = MACRO_ADDR_W'(waddr);
      assign read_row    = '0;
      assign write_row   = '0;
    end

    assign wide_wdata = (COLS * MACRO_WIDTH)'(wdata);

    // A single row needs no read mux, and its row register would be read
    // before its first load.
    if (ROWS > 1) begin : g_read_mux
      logic [ROW_W-1:0] read_row_q;

      always_ff @(posedge clk) begin
        if (re) read_row_q <= read_row;
      end

      assign rdata = row_rdata[read_row_q][WIDTH-1:0];
    end else begin : g_read_one
      assign rdata = row_rdata[0][WIDTH-1:0];
    end

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic read_select;
      logic write_select;
      assign read_select  = re && (read_row == ROW_W'(r));
      assign write_select = we && (write_row == ROW_W'(r));
      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;
        assign tile_wdata = wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
        case (KIND)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_select),
                .wen_in   (write_select),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1),
                .rdata_out(tile_rdata)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_select),
                .wen_in   (write_select),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1),
                .rdata_out(tile_rdata)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_select),
                .wen_in   (write_select),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1),
                .rdata_out(tile_rdata)
            );
          end
        endcase
      end
    end
`endif
  end else begin : g_array
    // -------------------------------------------------------------------------
    // Behavioural array, flops when small
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (re) rdata <= mem[raddr];
    end

    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
    end
  end

endmodule
