// SLA shadow sums and commit check

module cq_sla_ctrl
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int NUM_PORTS = 8,
    parameter int TCONTS_PER_PORT = 1024,
    parameter int ONUS_PER_PORT = 256
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    input logic              i_sum_valid,
    input logic [PORT_W-1:0] i_sum_port,
    input logic [UNIT_W-1:0] i_sum_sub_fixed,
    input logic [UNIT_W-1:0] i_sum_sub_assured,
    input logic              i_sum_sub_guaranteed,
    input logic [UNIT_W-1:0] i_sum_add_fixed,
    input logic [UNIT_W-1:0] i_sum_add_assured,
    input logic              i_sum_add_guaranteed,
    // ONU numbers past ONUS_PER_PORT alias onto the low bits, as in the engine
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ ONU_W-1:0] i_sum_sub_onu,
    input logic [ ONU_W-1:0] i_sum_add_onu,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [NUM_PORTS-1:0][UNIT_W-1:0] i_guar_cap,
    input logic [NUM_PORTS-1:0][NUM_PROFILES-1:0][UNIT_W-1:0] i_gap,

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
  localparam int DELTA_W = UNIT_W + 1;
  localparam logic [SCALE_W-1:0] SCALE_ONE = SCALE_W'(1 << SCALE_FRAC);
  localparam logic [SUM_W-1:0] SUM_MAX = '1;

  // Guaranteed T-CONTs per ONU, four ONUs to a RAM word
  localparam int OIDX_W = $clog2(ONUS_PER_PORT);
  localparam int LANE_W = 2;
  localparam int LANES = 1 << LANE_W;
  localparam int WORDS_PER_PORT = ONUS_PER_PORT / LANES;
  localparam int WORD_SEL_W = OIDX_W - LANE_W;
  localparam int COUNT_DEPTH = NUM_PORTS * WORDS_PER_PORT;
  localparam int COUNT_ADDR_W = $clog2(COUNT_DEPTH);
  localparam int TCONT_COUNT_W = $clog2(TCONTS_PER_PORT) + 1;
  localparam int ONU_COUNT_W = OIDX_W + 1;
  localparam int COUNT_WORD_W = LANES * TCONT_COUNT_W;
  localparam logic [COUNT_ADDR_W-1:0] SWEEP_LAST = COUNT_ADDR_W'(COUNT_DEPTH - 1);
  localparam logic [TCONT_COUNT_W-1:0] TCONT_COUNT_MAX = TCONT_COUNT_W'(TCONTS_PER_PORT);

  // Overhead of one ONU and of the port
  localparam int CHARGE_W = UNIT_W + 1;
  localparam int TOTAL_W = SUM_W + 2;
  localparam int ONUS_LOW_W = ONU_COUNT_W / 2;
  localparam logic [CHARGE_W-1:0] PLOAMU = CHARGE_W'(ploamu_units(VARIANT));

  // Check walk: a lead-in, then one divider slot per port. A port's operands are
  // prepared in the five clock cycles before its division, while the previous port
  // still divides, so the lead-in gives late sum updates time to land.
  localparam int QUO_W = SCALE_FRAC;
  localparam int NUM_W = UNIT_W + SCALE_FRAC;
  localparam int SLOT = QUO_W + 2;
  localparam int CHECK_CYCLES = CHECK_CYCLES_PER_PORT * NUM_PORTS;
  localparam int PHASE_W = $clog2(SLOT);
  localparam logic [PHASE_W-1:0] PHASE_READ = PHASE_W'(0);
  localparam logic [PHASE_W-1:0] PHASE_CHARGE = PHASE_W'(1);
  localparam logic [PHASE_W-1:0] PHASE_PRODUCT = PHASE_W'(2);
  localparam logic [PHASE_W-1:0] PHASE_TOTAL = PHASE_W'(3);
  localparam logic [PHASE_W-1:0] PHASE_COMPARE = PHASE_W'(4);
  localparam logic [PHASE_W-1:0] PHASE_DIVIDE = PHASE_W'(5);
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(SLOT - 1);
  localparam int DONE_PHASE = 5 + QUO_W + 1 - SLOT;
  localparam logic [PHASE_W-1:0] PHASE_DONE = PHASE_W'(DONE_PHASE);
  localparam int LEAD = CHECK_CYCLES - 2 - SLOT * NUM_PORTS - DONE_PHASE;
  localparam int LEAD_W = $clog2(LEAD + 1);
  localparam int WALK_PORT_W = PORT_W + 1;
  localparam logic [WALK_PORT_W-1:0] WALK_END = WALK_PORT_W'(NUM_PORTS);

  // A sum update reaches the counts over four clock cycles
  localparam int SUM_SPACING = 4;

  // Shadow sums
  logic [NUM_PORTS-1:0][SUM_W-1:0] fixed_sum_r;
  logic [NUM_PORTS-1:0][SUM_W-1:0] assured_sum_r;
  logic sum_valid_r;
  logic [PORT_W-1:0] sum_port_r;
  logic signed [DELTA_W-1:0] fixed_delta_r;
  logic signed [DELTA_W-1:0] assured_delta_r;
  logic [SUM_W-1:0] fixed_read;
  logic [SUM_W-1:0] assured_read;
  logic [SUM_W-1:0] fixed_selected;
  logic [SUM_W-1:0] assured_selected;
  logic [SUM_W+1:0] fixed_total;
  logic [SUM_W+1:0] assured_total;
  logic [SUM_W-1:0] fixed_sum_nxt;
  logic [SUM_W-1:0] assured_sum_nxt;

  // Count update operations, one RAM word each
  typedef struct packed {
    logic                    valid;
    logic [PORT_W-1:0]       port;
    logic [COUNT_ADDR_W-1:0] word;
    logic [LANES-1:0]        inc;
    logic [LANES-1:0]        dec;
  } count_op_t;

  logic sub_need;
  logic add_need;
  logic [OIDX_W-1:0] sub_onu;
  logic [OIDX_W-1:0] add_onu;
  logic [COUNT_ADDR_W-1:0] sub_word;
  logic [COUNT_ADDR_W-1:0] add_word;
  logic [LANES-1:0] sub_lane;
  logic [LANES-1:0] add_lane;
  logic same_onu;
  logic same_word;
  count_op_t first_op;
  count_op_t second_op;
  count_op_t second_op_r;
  count_op_t read_op;
  count_op_t read_op_d1_r;
  count_op_t write_op_r;

  // Count RAM and ONUs holding guarantees
  logic sweep_r;
  logic [COUNT_ADDR_W-1:0] sweep_addr_r;
  logic count_en;
  logic count_we;
  logic [COUNT_ADDR_W-1:0] count_addr;
  logic [COUNT_WORD_W-1:0] count_wdata;
  logic [COUNT_WORD_W-1:0] count_rdata;
  logic [COUNT_WORD_W-1:0] count_updated;
  logic signed [1:0] onus_change;
  logic [NUM_PORTS-1:0][ONU_COUNT_W-1:0] onus_r;

  // Check walk
  logic checking_r;
  logic [NUM_PORTS-1:0] set_r;
  logic [LEAD_W-1:0] lead_r;
  logic [PHASE_W-1:0] phase_r;
  logic [WALK_PORT_W-1:0] port_r;
  logic check_start;
  logic walking;
  logic preparing;
  logic publish;
  logic port_in_set;

  // Operands of the port being prepared
  logic [SUM_W-1:0] fixed_check;
  logic [SUM_W-1:0] assured_check;
  logic [UNIT_W-1:0] cap_check;
  logic [NUM_PROFILES-1:0][UNIT_W-1:0] gap_check;
  logic [ONU_COUNT_W-1:0] onus_check;
  logic [SUM_W-1:0] read_fixed_r;
  logic [SUM_W-1:0] read_assured_r;
  logic [UNIT_W-1:0] read_cap_r;
  logic [UNIT_W-1:0] read_gap_low_r;
  logic [UNIT_W-1:0] read_gap_high_r;
  logic [ONU_COUNT_W-1:0] read_onus_r;
  logic [UNIT_W-1:0] gap_low;
  logic [UNIT_W-1:0] gap_high;
  logic [UNIT_W-1:0] gap_max;
  logic [CHARGE_W-1:0] charge_r;
  logic [TOTAL_W-1:0] overhead_low_r;
  logic [TOTAL_W-1:0] overhead_high_r;
  logic [TOTAL_W-1:0] total_r;
  logic [TOTAL_W:0] demand_total;
  logic compare_refused_r;
  logic compare_over_r;
  logic [UNIT_W-1:0] compare_room_r;

  // Divider
  logic divide_start;
  logic divide_busy;
  logic divide_done;
  logic [QUO_W-1:0] divide_quotient;
  logic [PORT_W-1:0] divide_port_r;

  // Results held until the end of the check
  logic [NUM_PORTS-1:0] stage_refused_r;
  logic [NUM_PORTS-1:0] stage_scaled_r;
  logic [NUM_PORTS-1:0][SCALE_W-1:0] stage_scale_r;
  logic [NUM_PORTS-1:0][SCALE_W-1:0] stage_scale_nxt;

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
  if (ONUS_PER_PORT < LANES || ONUS_PER_PORT > TCONTS_PER_PORT) begin : g_onus_check
    $error("cq_sla_ctrl needs ONUS_PER_PORT from 4 to TCONTS_PER_PORT");
  end
  if (LEAD < SUM_SPACING || DONE_PHASE != int'(PHASE_COMPARE)) begin : g_walk_check
    $error("cq_sla_ctrl check walk does not fit CHECK_CYCLES_PER_PORT");
  end

  // Register the sum update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= i_sum_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sum_valid) begin
      sum_port_r <= i_sum_port;
      fixed_delta_r <= $signed({1'b0, i_sum_add_fixed}) - $signed({1'b0, i_sum_sub_fixed});
      assured_delta_r <= $signed({1'b0, i_sum_add_assured}) - $signed({1'b0, i_sum_sub_assured});
    end
  end

  // Select the updated port's sums a clock cycle ahead
  // A change of the same port in that clock cycle is taken from the adder, so the sums are the
  // ones a read in the update's own clock cycle would give.
  always_comb begin
    fixed_read   = '0;
    assured_read = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_sum_port == PORT_W'(p)) begin
        fixed_read   = fixed_sum_r[p];
        assured_read = assured_sum_r[p];
      end
    end
    if (sum_valid_r && (sum_port_r == i_sum_port)) begin
      fixed_read   = fixed_sum_nxt;
      assured_read = assured_sum_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sum_valid) begin
      fixed_selected   <= fixed_read;
      assured_selected <= assured_read;
    end
  end

  // Apply the change, clamped to the sum range
  assign fixed_total = $unsigned($signed({2'b00, fixed_selected}) + (SUM_W + 2)'(fixed_delta_r));
  assign assured_total = $unsigned(
      $signed({2'b00, assured_selected}) + (SUM_W + 2)'(assured_delta_r)
  );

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
    end else if (sum_valid_r) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (sum_port_r == PORT_W'(p)) begin
          fixed_sum_r[p]   <= fixed_sum_nxt;
          assured_sum_r[p] <= assured_sum_nxt;
        end
      end
    end
  end

  // Split the update into at most two count words
  assign sub_need  = i_sum_valid & i_sum_sub_guaranteed;
  assign add_need  = i_sum_valid & i_sum_add_guaranteed;
  assign sub_onu   = i_sum_sub_onu[OIDX_W-1:0];
  assign add_onu   = i_sum_add_onu[OIDX_W-1:0];
  assign sub_word  = (COUNT_ADDR_W'(i_sum_port) << WORD_SEL_W) | COUNT_ADDR_W'(sub_onu >> LANE_W);
  assign add_word  = (COUNT_ADDR_W'(i_sum_port) << WORD_SEL_W) | COUNT_ADDR_W'(add_onu >> LANE_W);
  assign sub_lane  = LANES'(1) << sub_onu[LANE_W-1:0];
  assign add_lane  = LANES'(1) << add_onu[LANE_W-1:0];
  assign same_onu  = sub_onu == add_onu;
  assign same_word = sub_word == add_word;

  always_comb begin
    first_op = '0;
    first_op.port = i_sum_port;
    first_op.word = sub_need ? sub_word : add_word;
    first_op.valid = (sub_need | add_need) & ~(sub_need & add_need & same_onu);
    first_op.dec = sub_need ? sub_lane : '0;
    first_op.inc = (add_need && (!sub_need || same_word)) ? add_lane : '0;

    second_op = '0;
    second_op.port = i_sum_port;
    second_op.word = add_word;
    second_op.valid = sub_need & add_need & ~same_word;
    second_op.inc = add_lane;
  end

  // Read the first word at once and the second one clock cycle later
  assign read_op = first_op.valid ? first_op : second_op_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_op_r  <= '0;
      read_op_d1_r <= '0;
      write_op_r   <= '0;
    end else begin
      second_op_r  <= second_op;
      read_op_d1_r <= read_op;
      write_op_r   <= read_op_d1_r;
    end
  end

  // Clear the counts after reset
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

  // Update the lanes of the word read two clock cycles ago
  always_comb begin
    count_updated = count_rdata;
    onus_change   = '0;
    for (int l = 0; l < LANES; l++) begin
      if (write_op_r.inc[l]) begin
        count_updated[l*TCONT_COUNT_W+:TCONT_COUNT_W] =
            count_rdata[l*TCONT_COUNT_W+:TCONT_COUNT_W] + 1'b1;
        if (count_rdata[l*TCONT_COUNT_W+:TCONT_COUNT_W] == '0) begin
          onus_change = onus_change + 2'sd1;
        end
      end
      if (write_op_r.dec[l]) begin
        count_updated[l*TCONT_COUNT_W+:TCONT_COUNT_W] =
            count_rdata[l*TCONT_COUNT_W+:TCONT_COUNT_W] - 1'b1;
        if (count_rdata[l*TCONT_COUNT_W+:TCONT_COUNT_W] == TCONT_COUNT_W'(1)) begin
          onus_change = onus_change - 2'sd1;
        end
      end
    end
  end

  always_comb begin
    count_en = sweep_r | read_op.valid | write_op_r.valid;
    count_we = sweep_r | write_op_r.valid;
    count_addr = read_op.word;
    count_wdata = count_updated;
    if (sweep_r) begin
      count_addr  = sweep_addr_r;
      count_wdata = '0;
    end else if (write_op_r.valid) begin
      count_addr = write_op_r.word;
    end
  end

  cq_ram_1rw #(
      .DEPTH(COUNT_DEPTH),
      .WIDTH(COUNT_WORD_W)
  ) u_counts (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (count_en),
      .i_we   (count_we),
      .i_addr (count_addr),
      .i_wdata(count_wdata),
      .o_rdata(count_rdata)
  );

  // Count the ONUs holding guarantees
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      onus_r <= '0;
    end else if (write_op_r.valid) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (write_op_r.port == PORT_W'(p)) begin
          onus_r[p] <= onus_r[p] + {{(ONU_COUNT_W - 2) {onus_change[1]}}, onus_change};
        end
      end
    end
  end

  // Walk the ports after the lead-in, one divider slot each
  assign check_start = i_commit_valid & ~checking_r;
  assign walking = checking_r & (lead_r == '0);
  assign preparing = walking & (port_r != WALK_END);
  assign publish = walking & (port_r == WALK_END) & (phase_r == PHASE_DONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r <= 1'b0;
      set_r <= '0;
      lead_r <= '0;
      phase_r <= '0;
      port_r <= '0;
    end else if (check_start) begin
      checking_r <= 1'b1;
      set_r <= i_commit_ports;
      lead_r <= LEAD_W'(LEAD);
      phase_r <= '0;
      port_r <= '0;
    end else if (checking_r) begin
      if (publish) begin
        checking_r <= 1'b0;
      end
      if (lead_r != '0) begin
        lead_r <= lead_r - 1'b1;
      end else if (phase_r == PHASE_LAST) begin
        phase_r <= '0;
        port_r  <= port_r + 1'b1;
      end else begin
        phase_r <= phase_r + 1'b1;
      end
    end
  end

  always_comb begin
    port_in_set = 1'b0;
    fixed_check = '0;
    assured_check = '0;
    cap_check = '0;
    gap_check = '0;
    onus_check = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_r == WALK_PORT_W'(p)) begin
        port_in_set = set_r[p];
        fixed_check = fixed_sum_r[p];
        assured_check = assured_sum_r[p];
        cap_check = i_guar_cap[p];
        gap_check = i_gap[p];
        onus_check = onus_r[p];
      end
    end
  end

  // Read the sums, counts, capacity and gaps
  always_ff @(posedge i_clk) begin
    if (preparing && phase_r == PHASE_READ) begin
      read_fixed_r    <= fixed_check;
      read_assured_r  <= assured_check;
      read_cap_r      <= cap_check;
      read_gap_low_r  <= gap_low;
      read_gap_high_r <= gap_high;
      read_onus_r     <= onus_check;
    end
  end

  // Charge each ONU the largest gap and the PLOAMu
  // The larger gap of each pair is taken as the gaps are read, so the charge's clock cycle
  // holds one compare ahead of the add.
  assign gap_low  = (gap_check[1] > gap_check[0]) ? gap_check[1] : gap_check[0];
  assign gap_high = (gap_check[3] > gap_check[2]) ? gap_check[3] : gap_check[2];
  assign gap_max  = (read_gap_high_r > read_gap_low_r) ? read_gap_high_r : read_gap_low_r;

  always_ff @(posedge i_clk) begin
    if (preparing && phase_r == PHASE_CHARGE) begin
      charge_r <= CHARGE_W'(gap_max) + PLOAMU;
    end
  end

  // Multiply by the low and high halves of the ONU count, then add both products and the fixed sum
  // One product over the whole count, with its carry chain, does not fit a clock cycle, so the
  // halves are added to each other in the total's clock cycle.
  always_ff @(posedge i_clk) begin
    if (preparing && phase_r == PHASE_PRODUCT) begin
      overhead_low_r  <= TOTAL_W'(read_onus_r[ONUS_LOW_W-1:0]) * TOTAL_W'(charge_r);
      overhead_high_r <= TOTAL_W'(read_onus_r[ONU_COUNT_W-1:ONUS_LOW_W]) * TOTAL_W'(charge_r);
    end
    if (preparing && phase_r == PHASE_TOTAL) begin
      total_r <= overhead_low_r + (overhead_high_r << ONUS_LOW_W) + TOTAL_W'(read_fixed_r);
    end
  end

  // Compare against the capacity
  assign demand_total = {1'b0, total_r} + (TOTAL_W + 1)'(read_assured_r);

  always_ff @(posedge i_clk) begin
    if (preparing && phase_r == PHASE_COMPARE) begin
      compare_refused_r <= total_r > TOTAL_W'(read_cap_r);
      compare_over_r <= demand_total > (TOTAL_W + 1)'(read_cap_r);
      compare_room_r <= read_cap_r - total_r[UNIT_W-1:0];
    end
  end

  // Divide the room left by the assured sum
  assign divide_start = preparing & (phase_r == PHASE_DIVIDE) & port_in_set & ~compare_refused_r &
      compare_over_r;

  always_ff @(posedge i_clk) begin
    if (divide_start) begin
      divide_port_r <= port_r[PORT_W-1:0];
    end
  end

  cq_div_serial #(
      .NUM_W(NUM_W),
      .DEN_W(SUM_W),
      .QUO_W(QUO_W)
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

  // Stage each port's result, the quotient in its done cycle
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      stage_scale_nxt[p] = stage_scale_r[p];
      if (divide_done && divide_port_r == PORT_W'(p)) begin
        stage_scale_nxt[p] = SCALE_W'(divide_quotient);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_refused_r <= '0;
      stage_scaled_r  <= '0;
      stage_scale_r   <= '0;
    end else begin
      stage_scale_r <= stage_scale_nxt;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (preparing && phase_r == PHASE_DIVIDE && port_r == WALK_PORT_W'(p)) begin
          stage_refused_r[p] <= compare_refused_r;
          stage_scaled_r[p]  <= ~compare_refused_r & compare_over_r;
          stage_scale_r[p]   <= SCALE_ONE;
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
            pending_scale_r[p] <= stage_scale_nxt[p];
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

  assign o_init_done = ~sweep_r;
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
  // Sum updates follow the init sweep, spaced for the count pipeline
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sum_valid |-> !sweep_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sum_valid |=> !i_sum_valid [* (SUM_SPACING - 1)]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sum_valid |-> {1'b0, i_sum_port} < (PORT_W + 1)'(NUM_PORTS));

  // Sums never go below zero
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sum_valid_r |-> !fixed_total[SUM_W+1] && !assured_total[SUM_W+1]);

  // Counts stay between zero and the T-CONTs of a port
  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_op_r.valid && write_op_r.dec[l] |->
        count_rdata[l*TCONT_COUNT_W+:TCONT_COUNT_W] != '0);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        write_op_r.valid && write_op_r.inc[l] |->
        count_rdata[l*TCONT_COUNT_W+:TCONT_COUNT_W] < TCONT_COUNT_MAX);
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (write_op_r.inc & write_op_r.dec) == '0);
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_onus_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        onus_r[p] <= ONU_COUNT_W'(ONUS_PER_PORT));
  end

  // Reads and writes of the count RAM never meet
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(read_op.valid && (write_op_r.valid || sweep_r)));

  // Arming exactly CHECK_CYCLES_PER_PORT x NUM_PORTS clock cycles after the commit
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_start |=> o_checking [* (CHECK_CYCLES - 1)] ##1 !o_checking);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_start && |i_commit_ports |-> ##CHECK_CYCLES (o_armed | o_refused) != '0);

  // The divider answers in the fifth clock cycle of the next slot
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      divide_done |-> walking && phase_r == PHASE_DONE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) divide_start |-> !divide_busy);

  // A commit is taken only while armed, and a copy only follows a taken commit
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_commit_taken & ~armed_r) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (copy_done_port & ~copy_wait_r) == '0);

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_sum_valid, i_commit_valid, i_commit_taken, i_copy_done}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sum_valid |-> !$isunknown(
      {i_sum_sub_guaranteed, i_sum_add_guaranteed}
  ));
`endif

endmodule
