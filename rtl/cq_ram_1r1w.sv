// Two-port flop RAM

module cq_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_wen,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    input  logic                     i_ren,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int FLOP_LIMIT_BITS = 4096;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam logic [ADDR_W:0] ADDR_END = (ADDR_W + 1)'(DEPTH);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] mem_view[2**ADDR_W];
  logic [WIDTH-1:0] array_rdata_r;
  logic read_r;

  if (DEPTH * WIDTH > FLOP_LIMIT_BITS) begin : g_size_check
    $error("cq_ram_1r1w holds at most %0d bits", FLOP_LIMIT_BITS);
  end

  // Track reads for the output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= i_ren;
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

  // Write the array and sample the read word
  always_ff @(posedge i_clk) begin
    if (i_wen) begin
      mem[i_waddr] <= i_wdata;
    end
    if (i_ren) begin
      array_rdata_r <= mem_view[i_raddr];
    end
  end

  // Register the read word
  always_ff @(posedge i_clk) begin
    if (read_r) begin
      o_rdata <= array_rdata_r;
    end
  end

`ifndef SYNTHESIS
  // Addresses within the array
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wen |-> {1'b0, i_waddr} < ADDR_END);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ren |-> {1'b0, i_raddr} < ADDR_END);

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_wen, i_ren}));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wen |-> !$isunknown(i_waddr));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ren |-> !$isunknown(i_raddr));
`endif

endmodule
