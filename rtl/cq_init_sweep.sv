// Reset init sweep

module cq_init_sweep #(
    parameter  int DEPTH  = 16,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic              o_busy,
    output logic [ADDR_W-1:0] o_addr
);

  localparam logic [ADDR_W-1:0] LAST = ADDR_W'(DEPTH - 1);

  logic busy_r;
  logic [ADDR_W-1:0] addr_r;

  // Step through every row once after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b1;
      addr_r <= '0;
    end else if (busy_r) begin
      addr_r <= addr_r + 1'b1;
      if (addr_r == LAST) begin
        busy_r <= 1'b0;
      end
    end
  end

  assign o_busy = busy_r;
  assign o_addr = addr_r;

`ifndef SYNTHESIS
  // The sweep ends once and never restarts without a reset
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_busy |=> !o_busy);

  // The sweep runs exactly to the last row
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy && o_addr != LAST |=> o_busy);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy && o_addr == LAST |=> !o_busy);
`endif

endmodule
