// Forecast channel owners of the shadow bank

module cq_channel_owners
  import cq_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int TCONTS_PER_PORT = 1024,
    parameter int FORECAST_CHANNELS = 64,
    localparam int LIDX_W = $clog2(TCONTS_PER_PORT),
    localparam int CHANNEL_ADDR_W = $clog2(FORECAST_CHANNELS)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    input logic                      i_rd_en,
    input logic [        PORT_W-1:0] i_rd_port,
    input logic [CHANNEL_ADDR_W-1:0] i_rd_channel,

    // Answer RAM_LATENCY clock cycles after the read
    output logic              o_rd_bound,
    output logic [LIDX_W-1:0] o_rd_index,

    input logic                      i_wr_en,
    input logic [        PORT_W-1:0] i_wr_port,
    input logic [CHANNEL_ADDR_W-1:0] i_wr_channel,
    input logic                      i_wr_bound,
    input logic [        LIDX_W-1:0] i_wr_index
);

  localparam int DEPTH = NUM_PORTS * FORECAST_CHANNELS;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int WORD_W = 1 + LIDX_W;

  logic sweep_busy;
  logic [ADDR_W-1:0] sweep_addr;
  logic enable;
  logic write;
  logic [ADDR_W-1:0] address;
  logic [WORD_W-1:0] wdata;
  logic [WORD_W-1:0] rdata;

  if (FORECAST_CHANNELS < 2 || FORECAST_CHANNELS > (1 << FC_CHANNEL_W) ||
      (FORECAST_CHANNELS & (FORECAST_CHANNELS - 1)) != 0) begin : g_channels_check
    $error("cq_channel_owners needs FORECAST_CHANNELS a power of two from 2 to 64");
  end

  // Empty the table after reset
  cq_init_sweep #(
      .DEPTH(DEPTH)
  ) u_sweep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_busy (sweep_busy),
      .o_addr (sweep_addr)
  );

  // One word per port and channel
  always_comb begin
    enable  = sweep_busy | i_rd_en | i_wr_en;
    write   = sweep_busy | i_wr_en;
    address = ADDR_W'({i_rd_port, i_rd_channel});
    wdata   = {i_wr_bound, i_wr_index};
    if (sweep_busy) begin
      address = sweep_addr;
      wdata   = '0;
    end else if (i_wr_en) begin
      address = ADDR_W'({i_wr_port, i_wr_channel});
    end
  end

  cq_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (enable),
      .i_we   (write),
      .i_addr (address),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  assign o_init_done = ~sweep_busy;
  assign o_rd_bound  = rdata[LIDX_W];
  assign o_rd_index  = rdata[LIDX_W-1:0];

`ifndef SYNTHESIS
  // Accesses follow the sweep, a read and a write never meet
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_busy |-> !i_rd_en && !i_wr_en);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rd_en && i_wr_en));

  // Ports within the build
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en |-> {1'b0, i_rd_port} < (PORT_W + 1)'(NUM_PORTS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en |-> {1'b0, i_wr_port} < (PORT_W + 1)'(NUM_PORTS));

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_rd_en, i_wr_en}));
`endif

endmodule
