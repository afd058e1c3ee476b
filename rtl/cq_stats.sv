// Per-T-CONT statistics

module cq_stats
  import cq_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int TCONTS_PER_PORT = 1024,
    localparam int PPE = NUM_PORTS / 2,
    localparam int EIDX_W = $clog2(PPE) + $clog2(TCONTS_PER_PORT)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // Estimate pass
    input logic                     i_stall,
    input logic                     i_comp_start,
    input logic                     i_opens_cycle,
    input logic                     i_valid,
    input logic [       EIDX_W-1:0] i_index,
    input logic [CYCLE_UNITS_W-1:0] i_granted,
    input logic [        OBS_W-1:0] i_used,
    input logic [        OBS_W-1:0] i_idle,

    // Port sums of the computation
    output logic                     o_sum_opens_cycle,
    output logic [PORT_FIGURE_W-1:0] o_sum_used,
    output logic [PORT_FIGURE_W-1:0] o_sum_idle,

    // Software slot
    input  logic                            i_slot_go,
    input  cq_slot_op_e                     i_slot_op,
    input  logic        [       EIDX_W-1:0] i_slot_index,
    output logic                            o_slot_done,
    output logic        [STATS_ENTRY_W-1:0] o_slot_rdata
);

  localparam int HALF_DEPTH = PPE * TCONTS_PER_PORT / 2;
  localparam int HALF_ADDR_W = $clog2(HALF_DEPTH);
  localparam int LANDING_DEPTH = 2;
  localparam int LANE_PAD_W = STATS_LANE_W - STATS_W;

  if (STATS_LATENCY != 3) begin : g_latency_check
    $error("cq_stats writes back three clock cycles after the read");
  end

  // One T-CONT between read and write-back
  typedef struct packed {
    logic [EIDX_W-1:0]        index;
    logic                     zero_base;
    logic [CYCLE_UNITS_W-1:0] granted;
    logic [OBS_W-1:0]         used;
    logic [OBS_W-1:0]         idle;
  } item_t;

  // Init sweep
  logic sweep;
  logic [HALF_ADDR_W-1:0] sweep_addr;

  // Pipeline
  logic issue;
  logic advance;
  logic take_hit;
  logic item_valid_r[1:2];
  item_t item_r[1:2];
  logic consume;
  cq_stats_t base;
  cq_stats_t sum;
  logic write_valid_r;
  logic [EIDX_W-1:0] write_index_r;
  cq_stats_t write_data_r;
  logic write_go;

  // Read landing, in real cycles
  logic [RAM_LATENCY-1:0] land_r;
  logic [RAM_LATENCY-1:0] land_half_r;
  cq_stats_t ram_rdata[2];
  cq_stats_t landed;
  cq_stats_t landing_head;
  logic landing_push;
  logic landing_full;
  logic landing_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // The fill level is only checked through the flags
  logic [$clog2(LANDING_DEPTH+1)-1:0] landing_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read and clear
  logic take_valid_r;
  logic [EIDX_W-1:0] take_index_r;
  logic slot_read;
  logic slot_take;
  logic slot_clear;
  logic slot_take_hit;
  logic slot_stats;
  logic [RAM_LATENCY:0] slot_stage_r;
  logic slot_half_r;
  logic slot_zero_r;
  cq_stats_t slot_entry;
  logic [STATS_ENTRY_W-1:0] slot_rdata_r;

  // Port sums
  logic opens_cycle_r;
  logic [PORT_FIGURE_W-1:0] sum_used_r;
  logic [PORT_FIGURE_W-1:0] sum_idle_r;

  // Clear every entry after reset
  cq_init_sweep #(
      .DEPTH(HALF_DEPTH)
  ) u_sweep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_busy (sweep),
      .o_addr (sweep_addr)
  );

  assign o_init_done = ~sweep;

  // Take one T-CONT per unstalled cycle
  assign advance = ~i_stall;
  assign issue = i_valid & advance;
  assign take_hit = take_valid_r & (take_index_r == i_index);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      item_valid_r[1] <= 1'b0;
      item_valid_r[2] <= 1'b0;
      write_valid_r   <= 1'b0;
    end else if (advance) begin
      item_valid_r[1] <= issue;
      item_valid_r[2] <= item_valid_r[1];
      write_valid_r   <= item_valid_r[2];
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      item_r[1] <= '{
          index: i_index,
          zero_base: take_hit,
          granted: i_granted,
          used: i_used,
          idle: i_idle
      };
      item_r[2] <= item_r[1];
      write_index_r <= item_r[2].index;
      write_data_r <= sum;
    end
  end

  // Queue read data that lands before its stage takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_r <= '0;
      land_half_r <= '0;
    end else begin
      land_r <= {land_r[RAM_LATENCY-2:0], issue};
      land_half_r <= {land_half_r[RAM_LATENCY-2:0], i_index[0]};
    end
  end

  assign landed = ram_rdata[land_half_r[RAM_LATENCY-1]];
  assign consume = item_valid_r[2] & advance;

  // The word that lands in the clock cycle its stage takes it bypasses the queue
  assign landing_push = land_r[RAM_LATENCY-1] & ~(consume & landing_empty);

  cq_fifo #(
      .WIDTH(STATS_STORE_W),
      .DEPTH(LANDING_DEPTH)
  ) u_landing (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (landing_push),
      .i_data (landed),
      .o_full (landing_full),
      .i_pop  (consume & ~landing_empty),
      .o_data (landing_head),
      .o_empty(landing_empty),
      .o_count(landing_count)
  );

  // Add the T-CONT's figures, from zero after a read and clear
  always_comb begin
    base = landing_empty ? landed : landing_head;
    if (item_r[2].zero_base) begin
      base = '0;
    end
    sum.granted = base.granted + STATS_W'(item_r[2].granted);
    sum.used = base.used + STATS_W'(item_r[2].used);
    sum.idle = base.idle + STATS_W'(item_r[2].idle);
  end

  assign write_go = write_valid_r & advance;

  // Decode the slot operation
  assign slot_read = i_slot_go & (i_slot_op == SLOT_STATS_READ);
  assign slot_take = i_slot_go & (i_slot_op == SLOT_STATS_TAKE);
  assign slot_clear = i_slot_go & (i_slot_op == SLOT_STATS_CLEAR);
  assign slot_take_hit = take_valid_r & (take_index_r == i_slot_index);
  assign slot_stats = slot_read | slot_take | slot_clear;

  // Hold a read and clear until the clear or the pass's next read of the entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_valid_r <= 1'b0;
      take_index_r <= '0;
    end else if (slot_take) begin
      take_valid_r <= 1'b1;
      take_index_r <= i_slot_index;
    end else if ((slot_clear & slot_take_hit) | (issue & take_hit)) begin
      take_valid_r <= 1'b0;
    end
  end

  // Even and odd halves
  for (genvar h = 0; h < 2; h++) begin : g_half
    logic pipe_read;
    logic pipe_write;
    logic slot_access;
    logic slot_write;
    logic en;
    logic we;
    logic [HALF_ADDR_W-1:0] addr;
    cq_stats_t wdata;

    assign pipe_read = issue & (i_index[0] == 1'(h));
    assign pipe_write = write_go & (write_index_r[0] == 1'(h));
    assign slot_write = slot_clear & slot_take_hit & (i_slot_index[0] == 1'(h));
    assign slot_access = ((slot_read | slot_take) & (i_slot_index[0] == 1'(h))) | slot_write;
    assign en = sweep | pipe_read | pipe_write | slot_access;
    assign we = sweep | pipe_write | slot_write;

    always_comb begin
      if (sweep) begin
        addr  = sweep_addr;
        wdata = '0;
      end else if (slot_access) begin
        addr  = HALF_ADDR_W'(i_slot_index >> 1);
        wdata = '0;
      end else if (pipe_write) begin
        addr  = HALF_ADDR_W'(write_index_r >> 1);
        wdata = write_data_r;
      end else begin
        addr  = HALF_ADDR_W'(i_index >> 1);
        wdata = write_data_r;
      end
    end

    cq_ram_1rw #(
        .DEPTH(HALF_DEPTH),
        .WIDTH(STATS_STORE_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (en),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(ram_rdata[h])
    );

`ifndef SYNTHESIS
    // One access per half and cycle
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {pipe_read, pipe_write, slot_access}
    ));
`endif
  end

  // Return slot reads, zero while a read and clear of the entry is held
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_stage_r <= '0;
      slot_half_r  <= 1'b0;
      slot_zero_r  <= 1'b0;
    end else begin
      slot_stage_r <= {slot_stage_r[RAM_LATENCY-1:0], slot_stats};
      if (slot_stats) begin
        slot_half_r <= i_slot_index[0];
        slot_zero_r <= slot_clear | slot_take_hit;
      end
    end
  end

  assign slot_entry = slot_zero_r ? '0 : ram_rdata[slot_half_r];

  always_ff @(posedge i_clk) begin
    if (slot_stage_r[RAM_LATENCY-1]) begin
      slot_rdata_r <= {
        LANE_PAD_W'(0),
        slot_entry.idle,
        LANE_PAD_W'(0),
        slot_entry.used,
        LANE_PAD_W'(0),
        slot_entry.granted
      };
    end
  end

  assign o_slot_done  = slot_stage_r[RAM_LATENCY];
  assign o_slot_rdata = slot_rdata_r;

  // Sum the port's used and idle units of the computation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      opens_cycle_r <= 1'b0;
      sum_used_r <= '0;
      sum_idle_r <= '0;
    end else if (i_comp_start) begin
      opens_cycle_r <= i_opens_cycle;
      sum_used_r <= '0;
      sum_idle_r <= '0;
    end else if (issue) begin
      sum_used_r <= sum_used_r + PORT_FIGURE_W'(i_used);
      sum_idle_r <= sum_idle_r + PORT_FIGURE_W'(i_idle);
    end
  end

  assign o_sum_opens_cycle = opens_cycle_r;
  assign o_sum_used = sum_used_r;
  assign o_sum_idle = sum_idle_r;

`ifndef SYNTHESIS
  // Nothing before the sweep ends
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep |-> !i_valid && !i_slot_go);

  // A slot comes while the pass is stalled or has nothing in flight
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_stats |-> !issue && !write_go);

  // A slot never reaches an entry between read and write-back
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_stats |-> !(item_valid_r[1] && item_r[1].index == i_slot_index)
      && !(item_valid_r[2] && item_r[2].index == i_slot_index)
      && !(write_valid_r && write_index_r == i_slot_index));

  // One read and clear at a time, cleared on its own entry
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_take |-> !take_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_clear && take_valid_r |-> slot_take_hit);

  // Landed data never overflows its queue and waits for its stage
  assert property (@(posedge i_clk) disable iff (!i_rst_n) landing_push |-> !landing_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      consume |-> !landing_empty || land_r[RAM_LATENCY-1]);

  // A computation starts with nothing in flight
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comp_start |-> !i_valid && !item_valid_r[1] && !item_valid_r[2] && !write_valid_r);

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_stall, i_comp_start, i_valid, i_slot_go}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(i_index));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_go |-> !$isunknown(
      {i_slot_op, i_slot_index}
  ));
`endif

endmodule
