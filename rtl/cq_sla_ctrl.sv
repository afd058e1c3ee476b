// SLA shadow sums and commit check

module cq_sla_ctrl
  import cq_pkg::*;
#(
    // VARIANT is unused here and kept for a uniform parameter set
    /* verilator lint_off UNUSEDPARAM */
    parameter int VARIANT   = VARIANT_XGS,
    /* verilator lint_on UNUSEDPARAM */
    parameter int NUM_PORTS = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_sum_valid,
    input logic [PORT_W-1:0] i_sum_port,
    input logic [UNIT_W-1:0] i_sum_sub_fixed,
    input logic [UNIT_W-1:0] i_sum_sub_assured,
    input logic [UNIT_W-1:0] i_sum_add_fixed,
    input logic [UNIT_W-1:0] i_sum_add_assured,

    input logic [NUM_PORTS-1:0][UNIT_W-1:0] i_guar_cap,

    input logic                             i_commit_valid,
    input logic [NUM_PORTS-1:0]             i_commit_ports,
    input logic [NUM_PORTS-1:0]             i_commit_taken,
    input logic [          1:0]             i_copy_done,
    input logic [          1:0][PORT_W-1:0] i_copy_port,

    output logic                              o_checking,
    output logic [NUM_PORTS-1:0]              o_pending,
    output logic [NUM_PORTS-1:0]              o_armed,
    output logic [NUM_PORTS-1:0][SCALE_W-1:0] o_pending_scale,
    output logic [NUM_PORTS-1:0]              o_refused,
    output logic [NUM_PORTS-1:0]              o_scaled,
    output logic                              o_irq_refused,
    output logic                              o_irq_scaled,
    output logic [NUM_PORTS-1:0]              o_shadow_busy
);

  localparam int SUM_W = 26;
  localparam int PHASE_W = $clog2(CHECK_CYCLES_PER_PORT);
  localparam int NUM_W = UNIT_W + SCALE_FRAC;
  localparam logic [SCALE_W-1:0] SCALE_ONE = SCALE_W'(1 << SCALE_FRAC);
  localparam logic [SUM_W-1:0] SUM_MAX = '1;

  // Check phases inside one port's slot
  localparam logic [PHASE_W-1:0] PHASE_READ = PHASE_W'(0);
  localparam logic [PHASE_W-1:0] PHASE_COMPARE = PHASE_W'(1);
  localparam logic [PHASE_W-1:0] PHASE_DIVIDE = PHASE_W'(2);
  localparam logic [PHASE_W-1:0] PHASE_CAPTURE_LAST = PHASE_W'(CHECK_CYCLES_PER_PORT - 3);
  localparam logic [PHASE_W-1:0] PHASE_PUBLISH = PHASE_W'(CHECK_CYCLES_PER_PORT - 2);
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(CHECK_CYCLES_PER_PORT - 1);
  localparam logic [PORT_W-1:0] LAST_PORT = PORT_W'(NUM_PORTS - 1);

  // Shadow sums
  logic [NUM_PORTS-1:0][SUM_W-1:0] fixed_sum_r;
  logic [NUM_PORTS-1:0][SUM_W-1:0] assured_sum_r;
  logic [SUM_W-1:0] fixed_selected;
  logic [SUM_W-1:0] assured_selected;
  logic [SUM_W+1:0] fixed_total;
  logic [SUM_W+1:0] assured_total;
  logic [SUM_W-1:0] fixed_sum_nxt;
  logic [SUM_W-1:0] assured_sum_nxt;

  // Check walk
  logic checking_r;
  logic [NUM_PORTS-1:0] set_r;
  logic [PHASE_W-1:0] phase_r;
  logic [PORT_W-1:0] port_r;
  logic check_start;
  logic publish;
  logic port_in_set;

  // Operands of the port being checked
  logic [SUM_W-1:0] read_fixed_r;
  logic [SUM_W-1:0] read_assured_r;
  logic [UNIT_W-1:0] read_cap_r;
  logic [SUM_W-1:0] fixed_selected_check;
  logic [SUM_W-1:0] assured_selected_check;
  logic [UNIT_W-1:0] cap_selected;
  logic compare_refused_r;
  logic compare_over_r;
  logic [UNIT_W-1:0] compare_room_r;
  logic [SUM_W:0] demand_total;

  // Divider
  logic divide_start;
  logic divide_busy;
  logic divide_done;
  logic [SCALE_W-1:0] divide_quotient;

  // Results held until the end of the check
  logic [NUM_PORTS-1:0] stage_refused_r;
  logic [NUM_PORTS-1:0] stage_scaled_r;
  logic [NUM_PORTS-1:0][SCALE_W-1:0] stage_scale_r;

  // Published results and commit window
  logic [NUM_PORTS-1:0] armed_r;
  logic [NUM_PORTS-1:0][SCALE_W-1:0] pending_scale_r;
  logic [NUM_PORTS-1:0] refused_r;
  logic [NUM_PORTS-1:0] scaled_r;
  logic irq_refused_r;
  logic irq_scaled_r;
  logic [NUM_PORTS-1:0] copy_wait_r;
  logic [NUM_PORTS-1:0] copy_done_port;

  if (NUM_PORTS < 2 || NUM_PORTS > MAX_PORTS) begin : g_ports_check
    $error("cq_sla_ctrl needs NUM_PORTS from 2 to MAX_PORTS");
  end

  // Select the updated port's sums
  always_comb begin
    fixed_selected   = '0;
    assured_selected = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_sum_port == PORT_W'(p)) begin
        fixed_selected   = fixed_sum_r[p];
        assured_selected = assured_sum_r[p];
      end
    end
  end

  // Add the new entry and take off the old one, clamped to the sum range
  assign fixed_total = {2'b00, fixed_selected} + (SUM_W + 2)'(i_sum_add_fixed) -
      (SUM_W + 2)'(i_sum_sub_fixed);
  assign assured_total = {2'b00, assured_selected} + (SUM_W + 2)'(i_sum_add_assured) -
      (SUM_W + 2)'(i_sum_sub_assured);

  always_comb begin
    fixed_sum_nxt = fixed_total[SUM_W-1:0];
    if (fixed_total[SUM_W+1]) begin
      fixed_sum_nxt = '0;
    end else if (fixed_total[SUM_W]) begin
      fixed_sum_nxt = SUM_MAX;
    end
    assured_sum_nxt = assured_total[SUM_W-1:0];
    if (assured_total[SUM_W+1]) begin
      assured_sum_nxt = '0;
    end else if (assured_total[SUM_W]) begin
      assured_sum_nxt = SUM_MAX;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fixed_sum_r   <= '0;
      assured_sum_r <= '0;
    end else if (i_sum_valid) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_sum_port == PORT_W'(p)) begin
          fixed_sum_r[p]   <= fixed_sum_nxt;
          assured_sum_r[p] <= assured_sum_nxt;
        end
      end
    end
  end

  // Walk the ports, one slot of CHECK_CYCLES_PER_PORT each
  assign check_start = i_commit_valid & ~checking_r;
  assign publish = checking_r & (port_r == LAST_PORT) & (phase_r == PHASE_PUBLISH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r <= 1'b0;
      set_r <= '0;
      phase_r <= '0;
      port_r <= '0;
    end else if (check_start) begin
      checking_r <= 1'b1;
      set_r <= i_commit_ports;
      phase_r <= '0;
      port_r <= '0;
    end else if (checking_r) begin
      if (publish) begin
        checking_r <= 1'b0;
      end
      if (phase_r == PHASE_LAST) begin
        phase_r <= '0;
        port_r  <= port_r + 1'b1;
      end else begin
        phase_r <= phase_r + 1'b1;
      end
    end
  end

  always_comb begin
    port_in_set = 1'b0;
    fixed_selected_check = '0;
    assured_selected_check = '0;
    cap_selected = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_r == PORT_W'(p)) begin
        port_in_set = set_r[p];
        fixed_selected_check = fixed_sum_r[p];
        assured_selected_check = assured_sum_r[p];
        cap_selected = i_guar_cap[p];
      end
    end
  end

  // Read the sums and capacity
  always_ff @(posedge i_clk) begin
    if (checking_r && phase_r == PHASE_READ) begin
      read_fixed_r   <= fixed_selected_check;
      read_assured_r <= assured_selected_check;
      read_cap_r     <= cap_selected;
    end
  end

  // Compare against the capacity
  assign demand_total = {1'b0, read_fixed_r} + {1'b0, read_assured_r};

  always_ff @(posedge i_clk) begin
    if (checking_r && phase_r == PHASE_COMPARE) begin
      compare_refused_r <= read_fixed_r > SUM_W'(read_cap_r);
      compare_over_r <= demand_total > (SUM_W + 1)'(read_cap_r);
      compare_room_r <= read_cap_r - read_fixed_r[UNIT_W-1:0];
    end
  end

  // Divide the room left by the assured sum
  assign divide_start = checking_r & (phase_r == PHASE_DIVIDE) & port_in_set &
      ~compare_refused_r & compare_over_r;

  cq_div_serial #(
      .NUM_W(NUM_W),
      .DEN_W(SUM_W),
      .QUO_W(SCALE_W)
  ) u_divide (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (divide_start),
      .i_num     ({compare_room_r, SCALE_FRAC'(0)}),
      .i_den     (read_assured_r),
      .o_busy    (divide_busy),
      .o_done    (divide_done),
      .o_quotient(divide_quotient)
  );

  // Stage each port's result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_refused_r <= '0;
      stage_scaled_r  <= '0;
      stage_scale_r   <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (checking_r && port_r == PORT_W'(p)) begin
          if (phase_r == PHASE_DIVIDE) begin
            stage_refused_r[p] <= compare_refused_r;
            stage_scaled_r[p]  <= ~compare_refused_r & compare_over_r;
            stage_scale_r[p]   <= SCALE_ONE;
          end
          if (divide_done) begin
            stage_scale_r[p] <= divide_quotient;
          end
        end
      end
    end
  end

  // Match copy completions to ports
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      copy_done_port[p] = (i_copy_done[0] && i_copy_port[0] == PORT_W'(p)) ||
          (i_copy_done[1] && i_copy_port[1] == PORT_W'(p));
    end
  end

  // Publish every checked port at once, then track the commit window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '0;
      pending_scale_r <= {NUM_PORTS{SCALE_ONE}};
      refused_r <= '0;
      scaled_r <= '0;
      irq_refused_r <= 1'b0;
      irq_scaled_r <= 1'b0;
      copy_wait_r <= '0;
    end else begin
      irq_refused_r <= publish & |(set_r & stage_refused_r);
      irq_scaled_r  <= publish & |(set_r & stage_scaled_r);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (publish && set_r[p]) begin
          armed_r[p]   <= ~stage_refused_r[p];
          refused_r[p] <= stage_refused_r[p];
          scaled_r[p]  <= stage_scaled_r[p];
          if (!stage_refused_r[p]) begin
            pending_scale_r[p] <= stage_scale_r[p];
          end
        end else if (i_commit_taken[p]) begin
          armed_r[p] <= 1'b0;
        end
        if (i_commit_taken[p]) begin
          copy_wait_r[p] <= 1'b1;
        end else if (copy_done_port[p]) begin
          copy_wait_r[p] <= 1'b0;
        end
      end
    end
  end

  assign o_checking = checking_r;
  assign o_pending = ({NUM_PORTS{checking_r}} & set_r) | armed_r;
  assign o_armed = armed_r;
  assign o_pending_scale = pending_scale_r;
  assign o_refused = refused_r;
  assign o_scaled = scaled_r;
  assign o_irq_refused = irq_refused_r;
  assign o_irq_scaled = irq_scaled_r;
  assign o_shadow_busy = ({NUM_PORTS{checking_r}} & set_r) | armed_r | copy_wait_r;

`ifndef SYNTHESIS
  // Sums never go below zero
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sum_valid |-> !fixed_total[SUM_W+1] && !assured_total[SUM_W+1]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sum_valid |-> {1'b0, i_sum_port} < (PORT_W + 1)'(NUM_PORTS));

  // Arming exactly CHECK_CYCLES_PER_PORT x NUM_PORTS clock cycles after the commit
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_start |=> o_checking [* (CHECK_CYCLES_PER_PORT * NUM_PORTS - 1)] ##1 !o_checking);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_start && |i_commit_ports |-> ##(CHECK_CYCLES_PER_PORT * NUM_PORTS)
      (o_armed | o_refused) != '0);

  // The divider answers inside its port's slot
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      divide_done |-> checking_r && phase_r <= PHASE_CAPTURE_LAST);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) divide_start |-> !divide_busy);

  // A commit is taken only while armed, and a copy only follows a taken commit
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_commit_taken & ~armed_r) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (copy_done_port & ~copy_wait_r) == '0);

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_sum_valid, i_commit_valid, i_commit_taken, i_copy_done}
  ));
`endif

endmodule
