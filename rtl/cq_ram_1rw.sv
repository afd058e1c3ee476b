// Single-port RAM wrapper

module cq_ram_1rw #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int FLOP_LIMIT_BITS = 4096;
  localparam logic [ADDR_W:0] ADDR_END = (ADDR_W + 1)'(DEPTH);
  localparam int SHAPE_COUNT = 9;
  localparam int HALO = 40;

  // Macro shapes of the PDK
  // These functions run at elaboration only, so they are kept out of coverage.
  /* verilator coverage_off */
  function automatic int shape_depth(input int shape);
    case (shape)
      0: return 64;
      1: return 64;
      2: return 64;
      3: return 64;
      4: return 128;
      5: return 256;
      6: return 256;
      7: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int shape_width(input int shape);
    case (shape)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      default: return 39;
    endcase
  endfunction

  // Footprint in units of 0.01 um2, plus the placement halo
  function automatic int shape_footprint(input int shape);
    case (shape)
      0: return (55 + HALO) * (112 + HALO);
      1: return (131 + HALO) * (60 + HALO);
      2: return (146 + HALO) * (60 + HALO);
      3: return (333 + HALO) * (468 + HALO);
      4: return (167 + HALO) * (216 + HALO);
      5: return (84 + HALO) * (420 + HALO);
      6: return (89 + HALO) * (420 + HALO);
      7: return (333 + HALO) * (840 + HALO);
      default: return (203 + HALO) * (1666 + HALO);
    endcase
  endfunction

  // Choose the tiling of least area
  function automatic int best_shape(input int depth, input int width);
    int best;
    int best_cost;
    int cost;
    best = 0;
    best_cost = 0;
    for (int shape = 0; shape < SHAPE_COUNT; shape++) begin
      cost = ((depth + shape_depth(shape) - 1) / shape_depth(shape)) *
          ((width + shape_width(shape) - 1) / shape_width(shape)) * shape_footprint(shape);
      if (shape == 0 || cost < best_cost) begin
        best = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction
  /* verilator coverage_on */

  logic read_r;

  // Track reads for the output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= i_en & ~i_we;
    end
  end

  if (DEPTH * WIDTH <= FLOP_LIMIT_BITS) begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] mem_view[2**ADDR_W];
    logic [ADDR_W-1:0] read_addr_r;

    // Write the array and hold the read address
    always_ff @(posedge i_clk) begin
      if (i_en & i_we) begin
        mem[i_addr] <= i_wdata;
      end
      if (i_en & ~i_we) begin
        read_addr_r <= i_addr;
      end
    end

    // Pad the read view to a power of two, so a read past the end gives zero
    for (genvar i = 0; i < 2 ** ADDR_W; i++) begin : g_view
      if (i < DEPTH) begin : g_entry
        assign mem_view[i] = mem[i];
      end else begin : g_pad
        assign mem_view[i] = '0;
      end
    end

    // Register the selected word
    always_ff @(posedge i_clk) begin
      if (read_r) begin
        o_rdata <= mem_view[read_addr_r];
      end
    end

  end else begin : g_macro
    localparam int SHAPE = best_shape(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = shape_depth(SHAPE);
    localparam int MACRO_WIDTH = shape_width(SHAPE);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [MACRO_ADDR_W+ROW_W-1:0] addr_wide;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [PADDED_WIDTH-1:0] wdata_padded;
    logic [PADDED_WIDTH-1:0] rdata_row[2**ROW_W];
    // The pad bits of the last column are never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PADDED_WIDTH-1:0] rdata_selected;
    /* verilator lint_on UNUSEDSIGNAL */

    // Pad the address and write word
    always_comb begin
      addr_wide = '0;
      addr_wide[ADDR_W-1:0] = i_addr;
      wdata_padded = '0;
      wdata_padded[WIDTH-1:0] = i_wdata;
    end

    // Split the address into row and macro word
    assign macro_addr = addr_wide[MACRO_ADDR_W-1:0];
    assign row = addr_wide[MACRO_ADDR_W+:ROW_W];


    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;

      assign select = i_en & (row == ROW_W'($unsigned(r)));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [MACRO_WIDTH-1:0] wd;
        logic [MACRO_WIDTH-1:0] rd;

        assign wd = wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH] = rd;

        case (SHAPE)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk(i_clk),
                .ce_in(select),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk(i_clk),
                .ce_in(select),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk(i_clk),
                .ce_in(select),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk(i_clk),
                .ce_in(select),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk(i_clk),
                .ce_in(select),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk(i_clk),
                .ce_in(select),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk(i_clk),
                .ce_in(select),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk(i_clk),
                .ce_in(select),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(i_clk),
                .ce_in(select),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wd),
                .rd_out(rd)
            );
          end
        endcase
      end
    end

    // Tie off the rows past the end
    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_unused_row
      assign rdata_row[r] = '0;
    end

    // Select the row of the last read
    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] row_r;

      always_ff @(posedge i_clk) begin
        if (i_en & ~i_we) begin
          row_r <= row;
        end
      end

      assign rdata_selected = rdata_row[row_r];
    end else begin : g_single_row
      assign rdata_selected = rdata_row[0];
    end

    // Register the selected word
    always_ff @(posedge i_clk) begin
      if (read_r) begin
        o_rdata <= rdata_selected[WIDTH-1:0];
      end
    end

  end

`ifndef SYNTHESIS
  // Address within the array
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> {1'b0, i_addr} < ADDR_END);

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_en));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> !$isunknown({i_we, i_addr}));
`endif

endmodule
