// T-CONT state and scratch tables

module cq_state_store
  import cq_pkg::*;
#(
    parameter  int NUM_PORTS       = 8,
    parameter  int TCONTS_PER_PORT = 1024,
    localparam int PPE             = NUM_PORTS / 2,
    localparam int PIE_W           = (PPE > 1) ? $clog2(PPE) : 1,
    localparam int LIDX_W          = $clog2(TCONTS_PER_PORT),
    localparam int EIDX_W          = $clog2(PPE) + LIDX_W
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // Pass reads
    input logic [ PIE_W-1:0] i_port_in_engine,
    input logic              i_issue,
    input logic [LIDX_W-1:0] i_issue_index,
    input logic              i_round_running,
    input logic              i_place_running,

    // Write-backs
    input logic                     i_est_wb,
    input logic        [LIDX_W-1:0] i_est_wb_index,
    input cq_state_t                i_est_state,
    input cq_scratch_t              i_est_scratch,
    input logic                     i_round_wb,
    input logic        [LIDX_W-1:0] i_round_wb_index,
    input cq_scratch_t              i_round_scratch,
    input logic                     i_place_wb,
    input logic        [LIDX_W-1:0] i_place_wb_index,
    input cq_state_t                i_place_state,

    // Software slot
    input logic                   i_slot_state,
    input logic                   i_slot_write,
    input logic      [EIDX_W-1:0] i_slot_index,
    input cq_state_t              i_slot_wdata,

    // Read data of the even and odd halves
    output cq_state_t   [1:0] o_state_rdata,
    output cq_scratch_t [1:0] o_scratch_rdata
);

  localparam int STATE_DEPTH = PPE * TCONTS_PER_PORT / 2;
  localparam int STATE_ADDR_W = $clog2(STATE_DEPTH);
  localparam int SCRATCH_DEPTH = TCONTS_PER_PORT / 2;
  localparam int SCRATCH_ADDR_W = $clog2(SCRATCH_DEPTH);

  logic sweep;
  logic [STATE_ADDR_W-1:0] sweep_addr;
  logic [STATE_ADDR_W-1:0] issue_state_addr;
  logic state_wb;
  logic [LIDX_W-1:0] state_wb_index;
  cq_state_t state_wb_data;
  logic scratch_wb;
  logic [LIDX_W-1:0] scratch_wb_index;
  cq_scratch_t scratch_wb_data;

  // Clear every state entry after reset
  cq_init_sweep #(
      .DEPTH(STATE_DEPTH)
  ) u_sweep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_busy (sweep),
      .o_addr (sweep_addr)
  );

  assign o_init_done = ~sweep;

  // Select the write-backs of the running pass
  always_comb begin
    state_wb = i_est_wb | i_place_wb;
    state_wb_index = i_est_wb_index;
    state_wb_data = i_est_state;
    if (i_place_running) begin
      state_wb_index = i_place_wb_index;
      state_wb_data  = i_place_state;
    end
    scratch_wb = i_est_wb | i_round_wb;
    scratch_wb_index = i_est_wb_index;
    scratch_wb_data = i_est_scratch;
    if (i_round_running) begin
      scratch_wb_index = i_round_wb_index;
      scratch_wb_data  = i_round_scratch;
    end
  end

  assign issue_state_addr = STATE_ADDR_W'({i_port_in_engine, i_issue_index[LIDX_W-1:1]});

  // State and scratch RAMs, even and odd halves
  for (genvar h = 0; h < 2; h++) begin : g_half
    logic state_read;
    logic state_write;
    logic state_slot;
    logic state_en;
    logic [STATE_ADDR_W-1:0] state_addr;
    cq_state_t state_wdata;
    logic scratch_read;
    logic scratch_write;
    logic [SCRATCH_ADDR_W-1:0] scratch_addr;

    assign state_read = i_issue & ~i_round_running & (i_issue_index[0] == 1'(h));
    assign state_write = state_wb & (state_wb_index[0] == 1'(h));
    assign state_slot = i_slot_state & (i_slot_index[0] == 1'(h));
    assign state_en = sweep | state_read | state_write | state_slot;

    always_comb begin
      if (sweep) begin
        state_addr  = sweep_addr;
        state_wdata = '0;
      end else if (state_slot) begin
        state_addr  = STATE_ADDR_W'(i_slot_index >> 1);
        state_wdata = i_slot_wdata;
      end else if (state_write) begin
        state_addr  = STATE_ADDR_W'({i_port_in_engine, state_wb_index[LIDX_W-1:1]});
        state_wdata = state_wb_data;
      end else begin
        state_addr  = issue_state_addr;
        state_wdata = state_wb_data;
      end
    end

    cq_ram_1rw #(
        .DEPTH(STATE_DEPTH),
        .WIDTH(STATE_W)
    ) u_state (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (state_en),
        .i_we   (sweep | state_write | (state_slot & i_slot_write)),
        .i_addr (state_addr),
        .i_wdata(state_wdata),
        .o_rdata(o_state_rdata[h])
    );

    assign scratch_read = (i_round_running | i_place_running) & i_issue & (i_issue_index[0] == 1'(h));
    assign scratch_write = scratch_wb & (scratch_wb_index[0] == 1'(h));
    assign scratch_addr = scratch_write ? SCRATCH_ADDR_W'(scratch_wb_index >> 1)
        : SCRATCH_ADDR_W'(i_issue_index >> 1);

    cq_ram_1rw #(
        .DEPTH(SCRATCH_DEPTH),
        .WIDTH(SCRATCH_W)
    ) u_scratch (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (scratch_read | scratch_write),
        .i_we   (scratch_write),
        .i_addr (scratch_addr),
        .i_wdata(scratch_wb_data),
        .o_rdata(o_scratch_rdata[h])
    );

`ifndef SYNTHESIS
    // One access per half and cycle
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {state_read, state_write, state_slot}
    ));
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(scratch_read && scratch_write));
`endif
  end

`ifndef SYNTHESIS
  // Nothing reads or writes the tables during the sweep
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep |-> !i_issue && !i_slot_state && !i_est_wb && !i_round_wb && !i_place_wb);

  // One pass writes back at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_place_wb |-> i_place_running && !i_est_wb);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_round_wb |-> i_round_running && !i_est_wb);
`endif

endmodule
