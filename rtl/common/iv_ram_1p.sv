// -----------------------------------------------------------------------------
// iv_ram_1p.sv : one-port RAM wrapper
// -----------------------------------------------------------------------------

module iv_ram_1p #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64
) (
    input  logic                     clk,
    // read only by the bound index checker
    input  logic                     rst_n,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

`ifdef IV_ASAP7_MACROS
  localparam bit USE_MACRO = (WIDTH * DEPTH > 4096);

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------
  // Sizes are the macro outlines in units of 0.1 um. The tiling with the
  // smallest total outline, each macro grown by its 2 um placement halo,
  // is chosen.
  localparam int NUM_KINDS = 9;

  function automatic int kind_depth(int kind);
    case (kind)
      0:       return 2048;
      1:       return 256;
      2:       return 256;
      3:       return 256;
      4:       return 128;
      5:       return 64;
      6:       return 64;
      7:       return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int kind_width(int kind);
    case (kind)
      0:       return 39;
      1:       return 256;
      2:       return 34;
      3:       return 32;
      4:       return 64;
      5:       return 256;
      6:       return 28;
      7:       return 25;
      default: return 21;
    endcase
  endfunction

  function automatic int kind_outline(int kind);
    case (kind)
      0:       return (203 + 40) * (1666 + 40);
      1:       return (333 + 40) * (840 + 40);
      2:       return (89 + 40) * (420 + 40);
      3:       return (84 + 40) * (420 + 40);
      4:       return (167 + 40) * (216 + 40);
      5:       return (333 + 40) * (468 + 40);
      6:       return (146 + 40) * (60 + 40);
      7:       return (131 + 40) * (60 + 40);
      default: return (55 + 40) * (112 + 40);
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
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [COLS*MACRO_WIDTH-1:0] wide_wdata;
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_rdata;

    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row        = ROW_W'(addr[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign row        = '0;
    end

    assign wide_wdata = (COLS * MACRO_WIDTH)'(wdata);

    // A single row needs no read mux, and its row register would be read
    // before its first load.
    if (ROWS > 1) begin : g_read_mux
      logic [ROW_W-1:0] read_row;

      always_ff @(posedge clk) begin
        if (en && !we) read_row <= row;
      end

      assign rdata = row_rdata[read_row][WIDTH-1:0];
    end else begin : g_read_one
      assign rdata = row_rdata[0][WIDTH-1:0];
    end

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;
      assign select = en && (row == ROW_W'(r));
      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;
        assign tile_wdata = wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;
        case (KIND)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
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
      if (en) begin
        if (we) mem[addr] <= wdata;
        else rdata <= mem[addr];
      end
    end
  end

endmodule
