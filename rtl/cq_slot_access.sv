// Software slot access

module cq_slot_access
  import cq_pkg::*;
#(
    parameter  int NUM_PORTS       = 8,
    parameter  int TCONTS_PER_PORT = 1024,
    localparam int PPE             = NUM_PORTS / 2,
    localparam int PIE_W           = (PPE > 1) ? $clog2(PPE) : 1,
    localparam int LIDX_W          = $clog2(TCONTS_PER_PORT),
    localparam int EIDX_W          = $clog2(PPE) + LIDX_W,
    localparam int SLOT_DATA_W     = TABLE_DATA_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Granted slot
    input  logic                          i_slot_go,
    input  logic                          i_slot_bank,
    input  cq_slot_op_e                   i_slot_op,
    input  logic        [     EIDX_W-1:0] i_slot_index,
    // Only the SLA bits of the slot word are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [SLOT_DATA_W-1:0] i_slot_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          o_slot_state,
    output logic                          o_slot_write,
    output logic                          o_slot_done,
    output logic        [SLOT_DATA_W-1:0] o_slot_rdata,

    // Estimate pass
    input logic    [ PIE_W-1:0] i_port_in_engine,
    input logic                 i_active_bank,
    input logic                 i_est_running,
    input logic                 i_issue,
    input logic    [LIDX_W-1:0] i_issue_index,
    input logic                 i_commit,
    input logic                 i_est_consume,
    input logic    [LIDX_W-1:0] i_est_consume_index,
    input cq_sla_t              i_sla_head,

    // SLA table
    output logic                 o_sla_rd_en,
    output logic                 o_sla_rd_bank,
    output logic    [EIDX_W-1:0] o_sla_rd_index,
    input  cq_sla_t              i_sla_rd_data,
    output logic                 o_sla_wr_en,
    output logic                 o_sla_wr_bank,
    output logic    [EIDX_W-1:0] o_sla_wr_index,
    output cq_sla_t              o_sla_wr_data,

    // State and statistics read data
    input cq_state_t [1:0] i_state_rdata,
    input logic i_stats_done,
    input logic [STATS_ENTRY_W-1:0] i_stats_rdata
);

  logic slot_sla;
  logic slot_state;
  logic slot_write;
  logic [RAM_LATENCY:0] slot_stage_r;
  logic slot_state_r;
  logic slot_half_r;
  logic [SLOT_DATA_W-1:0] slot_rdata_r;
  logic slot_stats_r;

  if (SLOT_DATA_W < STATS_ENTRY_W) begin : g_slot_width_check
    $error("cq_slot_access slot data is narrower than a statistics entry");
  end

  // Decode the slot operation
  assign slot_sla = i_slot_go & ((i_slot_op == SLOT_SLA_READ) | (i_slot_op == SLOT_SLA_WRITE));
  assign slot_state = i_slot_go & ((i_slot_op == SLOT_STATE_READ) | (i_slot_op == SLOT_STATE_WRITE));
  assign slot_write = (i_slot_op == SLOT_SLA_WRITE) | (i_slot_op == SLOT_STATE_WRITE);

  assign o_slot_state = slot_state;
  assign o_slot_write = slot_write;

  // Address the SLA table
  always_comb begin
    o_sla_rd_en = (i_est_running & i_issue) | (slot_sla & ~slot_write);
    o_sla_rd_bank = i_active_bank;
    o_sla_rd_index = EIDX_W'({i_port_in_engine, i_issue_index});
    o_sla_wr_en = i_est_consume & i_commit;
    o_sla_wr_bank = ~i_active_bank;
    o_sla_wr_index = EIDX_W'({i_port_in_engine, i_est_consume_index});
    o_sla_wr_data = i_sla_head;
    if (slot_sla) begin
      o_sla_rd_bank = i_slot_bank;
      o_sla_rd_index = i_slot_index;
      o_sla_wr_en = slot_write;
      o_sla_wr_bank = i_slot_bank;
      o_sla_wr_index = i_slot_index;
      o_sla_wr_data = cq_sla_t'(i_slot_wdata[SLA_W-1:0]);
    end
  end

  // Return slot read data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_stage_r <= '0;
      slot_state_r <= 1'b0;
      slot_stats_r <= 1'b0;
      slot_half_r  <= 1'b0;
    end else begin
      slot_stage_r <= {slot_stage_r[RAM_LATENCY-1:0], i_slot_go};
      if (i_slot_go) begin
        slot_state_r <= slot_state;
        slot_stats_r <= ~slot_sla & ~slot_state;
        slot_half_r  <= i_slot_index[0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_stage_r[RAM_LATENCY-1]) begin
      slot_rdata_r <= slot_state_r ? SLOT_DATA_W'(i_state_rdata[slot_half_r])
          : SLOT_DATA_W'(i_sla_rd_data);
    end
  end

  assign o_slot_done  = slot_stage_r[RAM_LATENCY];
  assign o_slot_rdata = slot_stats_r ? SLOT_DATA_W'(i_stats_rdata) : slot_rdata_r;

`ifndef SYNTHESIS
  // Statistics answer with the slot
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stats_done |-> o_slot_done);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slot_done && slot_stats_r |-> i_stats_done);

  // The slot and the estimate pass never meet on the SLA table
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_sla |-> !(i_est_running && i_issue) && !(i_est_consume && i_commit));
`endif

endmodule
