// SLA table, two banks of even and odd halves

module cq_sla_table
  import cq_pkg::*;
#(
    parameter  int ENTRIES = 512,
    localparam int INDEX_W = $clog2(ENTRIES)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    output logic                  o_init_done,
    input  logic                  i_rd_en,
    input  logic                  i_rd_bank,
    input  logic    [INDEX_W-1:0] i_rd_index,
    output cq_sla_t               o_rd_data,
    input  logic                  i_wr_en,
    input  logic                  i_wr_bank,
    input  logic    [INDEX_W-1:0] i_wr_index,
    input  cq_sla_t               i_wr_data
);

  localparam int HALF_DEPTH = ENTRIES / 2;
  localparam int HALF_ADDR_W = $clog2(HALF_DEPTH);
  localparam int RAMS = 4;
  localparam logic [HALF_ADDR_W-1:0] SWEEP_LAST = HALF_ADDR_W'(HALF_DEPTH - 1);

  logic sweep_r;
  logic [HALF_ADDR_W-1:0] sweep_addr_r;
  logic [1:0] rd_select;
  logic [1:0] wr_select;
  logic [1:0] rd_select_r[RAM_LATENCY];
  cq_sla_t rdata[RAMS];

  if (ENTRIES % 2 != 0) begin : g_entries_check
    $error("cq_sla_table needs an even number of entries");
  end

  // Clear every entry after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= 1'b1;
      sweep_addr_r <= '0;
    end else if (sweep_r) begin
      sweep_addr_r <= sweep_addr_r + 1'b1;
      if (sweep_addr_r == SWEEP_LAST) begin
        sweep_r <= 1'b0;
      end
    end
  end

  assign o_init_done = ~sweep_r;

  // Pick the RAM of each access by bank and half
  assign rd_select   = {i_rd_bank, i_rd_index[0]};
  assign wr_select   = {i_wr_bank, i_wr_index[0]};

  for (genvar r = 0; r < RAMS; r++) begin : g_ram
    logic read;
    logic write;
    logic enable;
    logic [HALF_ADDR_W-1:0] address;
    cq_sla_t wdata;

    assign read   = i_rd_en & (rd_select == 2'(r));
    assign write  = i_wr_en & (wr_select == 2'(r));
    assign enable = sweep_r | read | write;

    always_comb begin
      if (sweep_r) begin
        address = sweep_addr_r;
        wdata   = '0;
      end else if (write) begin
        address = i_wr_index[INDEX_W-1:1];
        wdata   = i_wr_data;
      end else begin
        address = i_rd_index[INDEX_W-1:1];
        wdata   = i_wr_data;
      end
    end

    cq_ram_1rw #(
        .DEPTH(HALF_DEPTH),
        .WIDTH(SLA_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (enable),
        .i_we   (sweep_r | write),
        .i_addr (address),
        .i_wdata(wdata),
        .o_rdata(rdata[r])
    );
  end

  // Follow each read to its data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < RAM_LATENCY; stage++) begin
        rd_select_r[stage] <= '0;
      end
    end else begin
      rd_select_r[0] <= rd_select;
      for (int stage = 1; stage < RAM_LATENCY; stage++) begin
        rd_select_r[stage] <= rd_select_r[stage-1];
      end
    end
  end

  assign o_rd_data = rdata[rd_select_r[RAM_LATENCY-1]];

`ifndef SYNTHESIS
  // Read and write in one cycle on different RAMs
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en && i_wr_en |-> rd_select != wr_select);

  // No access during the sweep
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !i_rd_en && !i_wr_en);

  // Indices within the table
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en |-> {1'b0, i_rd_index} < (INDEX_W + 1)'(ENTRIES));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_en |-> {1'b0, i_wr_index} < (INDEX_W + 1)'(ENTRIES));

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_rd_en, i_wr_en}));
`endif

endmodule
