// Read landing queues

module cq_land_queues
  import cq_pkg::*;
#(
    parameter int EST_DEPTH   = 4,
    parameter int PLACE_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Pass reads
    input logic i_issue,
    input logic i_issue_half,
    input logic i_est_running,
    input logic i_round_running,
    input logic i_place_running,
    input logic i_obs_rd_en,
    input logic i_dbru_rd_en,

    // Read data
    input cq_sla_t           i_sla_rd_data,
    input cq_state_t   [1:0] i_state_rdata,
    input cq_scratch_t [1:0] i_scratch_rdata,
    input cq_obs_t           i_obs_rd_data,
    input cq_report_t        i_dbru_rd_data,

    // Stage pops
    input logic i_comp_start,
    input logic i_opens_cycle,
    input logic i_est_consume,
    input logic i_round_consume,
    input logic i_place_consume,

    // Queue heads
    output cq_sla_t     o_sla_head,
    output cq_state_t   o_state_head,
    output cq_obs_t     o_obs_head,
    output cq_report_t  o_report_head,
    output cq_scratch_t o_scratch_head
);

  // Read landing, in real cycles
  logic [RAM_LATENCY-1:0] state_land_r;
  logic [RAM_LATENCY-1:0] state_land_half_r;
  logic [RAM_LATENCY-1:0] sla_land_r;
  logic [RAM_LATENCY-1:0] scratch_land_r;
  logic [RAM_LATENCY-1:0] scratch_land_half_r;
  logic [OBS_LATENCY-1:0] obs_land_r;
  logic [OBS_LATENCY-1:0] report_land_r;
  cq_state_t state_landed;
  cq_scratch_t scratch_landed;

  // Queues
  logic sla_full;
  logic state_full;
  logic obs_full;
  logic scratch_full;
  logic report_full;
  logic sla_empty;
  logic state_empty;
  logic obs_empty;
  logic scratch_empty;
  logic report_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // Queue fill levels are only checked through the full flags
  logic [$clog2(EST_DEPTH+1)-1:0] sla_count;
  logic [$clog2(EST_DEPTH+1)-1:0] state_count;
  logic [$clog2(EST_DEPTH+1)-1:0] obs_count;
  logic [$clog2(PLACE_DEPTH+1)-1:0] scratch_count;
  logic [$clog2(EST_DEPTH+1)-1:0] report_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Follow pass reads to their data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_land_r <= '0;
      state_land_half_r <= '0;
      sla_land_r <= '0;
      scratch_land_r <= '0;
      scratch_land_half_r <= '0;
      obs_land_r <= '0;
      report_land_r <= '0;
    end else begin
      state_land_r <= {state_land_r[RAM_LATENCY-2:0], i_issue & ~i_round_running};
      state_land_half_r <= {state_land_half_r[RAM_LATENCY-2:0], i_issue_half};
      sla_land_r <= {sla_land_r[RAM_LATENCY-2:0], i_est_running & i_issue};
      scratch_land_r <= {
        scratch_land_r[RAM_LATENCY-2:0], (i_round_running | i_place_running) & i_issue
      };
      scratch_land_half_r <= {scratch_land_half_r[RAM_LATENCY-2:0], i_issue_half};
      obs_land_r <= {obs_land_r[OBS_LATENCY-2:0], i_obs_rd_en};
      report_land_r <= {report_land_r[OBS_LATENCY-2:0], i_dbru_rd_en};
    end
  end

  assign state_landed   = i_state_rdata[state_land_half_r[RAM_LATENCY-1]];
  assign scratch_landed = i_scratch_rdata[scratch_land_half_r[RAM_LATENCY-1]];

  // Queue landed read data until its stage takes it
  cq_fifo #(
      .WIDTH(SLA_W),
      .DEPTH(EST_DEPTH)
  ) u_sla_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (sla_land_r[RAM_LATENCY-1]),
      .i_data (i_sla_rd_data),
      .o_full (sla_full),
      .i_pop  (i_est_consume),
      .o_data (o_sla_head),
      .o_empty(sla_empty),
      .o_count(sla_count)
  );

  cq_fifo #(
      .WIDTH(STATE_W),
      .DEPTH(EST_DEPTH)
  ) u_state_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (state_land_r[RAM_LATENCY-1]),
      .i_data (state_landed),
      .o_full (state_full),
      .i_pop  (i_est_consume | i_place_consume),
      .o_data (o_state_head),
      .o_empty(state_empty),
      .o_count(state_count)
  );

  cq_fifo #(
      .WIDTH(OBS_ENTRY_W),
      .DEPTH(EST_DEPTH)
  ) u_obs_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (obs_land_r[OBS_LATENCY-1]),
      .i_data (i_obs_rd_data),
      .o_full (obs_full),
      .i_pop  (i_est_consume & i_opens_cycle),
      .o_data (o_obs_head),
      .o_empty(obs_empty),
      .o_count(obs_count)
  );

  cq_fifo #(
      .WIDTH(REPORT_W),
      .DEPTH(EST_DEPTH)
  ) u_report_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (report_land_r[OBS_LATENCY-1]),
      .i_data (i_dbru_rd_data),
      .o_full (report_full),
      .i_pop  (i_est_consume),
      .o_data (o_report_head),
      .o_empty(report_empty),
      .o_count(report_count)
  );

  cq_fifo #(
      .WIDTH(SCRATCH_W),
      .DEPTH(PLACE_DEPTH)
  ) u_scratch_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (scratch_land_r[RAM_LATENCY-1]),
      .i_data (scratch_landed),
      .o_full (scratch_full),
      .i_pop  (i_round_consume | i_place_consume),
      .o_data (o_scratch_head),
      .o_empty(scratch_empty),
      .o_count(scratch_count)
  );

`ifndef SYNTHESIS
  // Landed data never overflows its queue
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sla_land_r[RAM_LATENCY-1] |-> !sla_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_land_r[RAM_LATENCY-1] |-> !state_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) obs_land_r[OBS_LATENCY-1] |-> !obs_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scratch_land_r[RAM_LATENCY-1] |-> !scratch_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      report_land_r[OBS_LATENCY-1] |-> !report_full);

  // Data waits for its stage, never the other way round
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_est_consume |-> !sla_empty && !state_empty && !report_empty
      && (!i_opens_cycle || !obs_empty));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_place_consume |-> !scratch_empty && !state_empty);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_round_consume |-> !scratch_empty);

  // Queues empty between passes
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comp_start |-> sla_empty && state_empty && obs_empty && scratch_empty && report_empty);
`endif

endmodule
