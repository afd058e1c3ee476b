// SLA shadow sums of the ports and ONUs

module cq_sla_sums
  import cq_pkg::*;
#(
    parameter int NUM_PORTS = 8,
    parameter int TCONTS_PER_PORT = 1024,
    parameter int ONUS_PER_PORT = 256,
    localparam int SUM_W = 26,
    localparam int WORD_ADDR_W = $clog2(ONUS_PER_PORT) - 1,
    localparam int ONU_SUM_W = $clog2(TCONTS_PER_PORT) + UNIT_W + 1,
    localparam int WORD_W = 2 * (PROFILE_W + ONU_SUM_W)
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

    input logic                 i_index_valid,
    input logic [   PORT_W-1:0] i_index_port,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [    ONU_W-1:0] i_index_onu,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [PROFILE_W-1:0] i_index_profile,

    // Walk reads of the check, in their clock cycle and three clock cycles ahead
    input logic                   i_walk_read,
    input logic [     PORT_W-1:0] i_walk_port,
    input logic [WORD_ADDR_W-1:0] i_walk_word,
    input logic                   i_walk_soon,
    input logic [     PORT_W-1:0] i_walk_soon_port,

    output logic [NUM_PORTS-1:0][ SUM_W-1:0] o_fixed_sum,
    output logic [NUM_PORTS-1:0][ SUM_W-1:0] o_assured_sum,
    output logic [NUM_PORTS-1:0][WORD_W-1:0] o_word_data
);

  localparam int DELTA_W = UNIT_W + 1;
  localparam logic [SUM_W-1:0] SUM_MAX = '1;

  // Guaranteed sum and shadow profile index per ONU, two ONUs to a word of the port's RAM
  localparam int OIDX_W = $clog2(ONUS_PER_PORT);
  localparam int LANE_W = 1;
  localparam int LANES = 1 << LANE_W;
  localparam int WORDS = ONUS_PER_PORT / LANES;
  localparam int AMOUNT_W = UNIT_W + 1;
  localparam int ONU_DELTA_W = AMOUNT_W + 2;
  localparam int LANE_DATA_W = PROFILE_W + ONU_SUM_W;
  localparam int HIGH_W = ONU_SUM_W - ONU_DELTA_W;
  localparam logic [WORD_ADDR_W-1:0] SWEEP_LAST = WORD_ADDR_W'(WORDS - 1);

  // Updates come at least four clock cycles apart
  localparam int SUM_SPACING = 4;

  typedef struct packed {
    logic [PROFILE_W-1:0] profile;
    logic [ONU_SUM_W-1:0] sum;
  } lane_t;

  // Read-modify-write of one RAM word, and its write-back with the change of each lane
  typedef struct packed {
    logic                   valid;
    logic [PORT_W-1:0]      port;
    logic [WORD_ADDR_W-1:0] word;
    logic [LANES-1:0]       sub_lanes;
    logic [LANES-1:0]       add_lanes;
    logic [AMOUNT_W-1:0]    sub_amount;
    logic [AMOUNT_W-1:0]    add_amount;
    logic [LANES-1:0]       set_profile;
    logic [PROFILE_W-1:0]   profile;
  } word_op_t;

  typedef struct packed {
    logic                              valid;
    logic [NUM_PORTS-1:0]              port_select;
    logic                              from_written;
    logic [PORT_W-1:0]                 port;
    logic [WORD_ADDR_W-1:0]            word;
    logic [LANES-1:0][ONU_DELTA_W-1:0] delta;
    logic [LANES-1:0]                  set_profile;
    logic [PROFILE_W-1:0]              profile;
  } word_change_t;

  typedef struct packed {
    logic                   valid;
    logic [PORT_W-1:0]      port;
    logic [WORD_ADDR_W-1:0] word;
    logic [WORD_W-1:0]      data;
  } word_write_t;

  // Port sums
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
  logic total_valid_r;
  logic [PORT_W-1:0] total_port_r;
  logic [SUM_W+1:0] fixed_total_r;
  logic [SUM_W+1:0] assured_total_r;
  logic [SUM_W-1:0] fixed_sum_nxt;
  logic [SUM_W-1:0] assured_sum_nxt;

  // Word updates
  logic sub_need;
  logic add_need;
  logic [OIDX_W-1:0] sub_onu;
  logic [OIDX_W-1:0] add_onu;
  logic [OIDX_W-1:0] index_onu;
  logic [AMOUNT_W-1:0] sub_amount;
  logic [AMOUNT_W-1:0] add_amount;
  logic same_word;
  word_op_t first_op;
  word_op_t second_op;
  word_op_t second_d1_r;
  word_op_t held_op_r;
  word_op_t read_op;
  word_op_t read_op_d1_r;
  logic [NUM_PORTS-1:0] port_free;
  logic first_free;
  logic held_free;
  logic issue_first;
  logic issue_held;
  logic first_wait;
  word_change_t change_nxt;
  word_change_t change_r;
  logic [WORD_W-1:0] word_read;
  lane_t [LANES-1:0] old_lanes;
  logic [LANES-1:0][ONU_DELTA_W:0] low_sum;
  logic [LANES-1:0][HIGH_W-1:0] high_old;
  logic [LANES-1:0][HIGH_W-1:0] high_up;
  logic [LANES-1:0][HIGH_W-1:0] high_down;
  logic [LANES-1:0] step_up;
  logic [LANES-1:0] step_down;
  word_write_t write_nxt;
  word_write_t write_r;
  logic [WORD_W-1:0] written_data_r;

  // Per-port RAMs
  logic sweep_r;
  logic [WORD_ADDR_W-1:0] sweep_addr_r;
  logic [NUM_PORTS-1:0] ram_en;
  logic [NUM_PORTS-1:0] ram_we;
  logic [NUM_PORTS-1:0][WORD_ADDR_W-1:0] ram_addr;
  logic [NUM_PORTS-1:0][WORD_W-1:0] ram_wdata;
  logic [NUM_PORTS-1:0][WORD_W-1:0] ram_rdata;
  logic [NUM_PORTS-1:0] op_reads;
  logic [NUM_PORTS-1:0] op_writes;
  logic [NUM_PORTS-1:0] walk_reads;
  logic [NUM_PORTS-1:0] walk_reads_soon;

  if (HIGH_W < 1) begin : g_lane_check
    $error("cq_sla_sums needs TCONTS_PER_PORT of at least 8");
  end

  // Register the sum update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r   <= 1'b0;
      total_valid_r <= 1'b0;
    end else begin
      sum_valid_r   <= i_sum_valid;
      total_valid_r <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sum_valid) begin
      sum_port_r <= i_sum_port;
      fixed_delta_r <= $signed({1'b0, i_sum_add_fixed}) - $signed({1'b0, i_sum_sub_fixed});
      assured_delta_r <= $signed({1'b0, i_sum_add_assured}) - $signed({1'b0, i_sum_sub_assured});
    end
  end

  // Select the updated port's sums
  // Updates are at least four clock cycles apart, so the sums of the update before are written.
  always_comb begin
    fixed_read   = '0;
    assured_read = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (i_sum_port == PORT_W'(p)) begin
        fixed_read   = fixed_sum_r[p];
        assured_read = assured_sum_r[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sum_valid) begin
      fixed_selected   <= fixed_read;
      assured_selected <= assured_read;
    end
  end

  // Apply the change
  assign fixed_total = $unsigned($signed({2'b00, fixed_selected}) + (SUM_W + 2)'(fixed_delta_r));
  assign assured_total = $unsigned(
      $signed({2'b00, assured_selected}) + (SUM_W + 2)'(assured_delta_r)
  );

  always_ff @(posedge i_clk) begin
    if (sum_valid_r) begin
      total_port_r <= sum_port_r;
      fixed_total_r <= fixed_total;
      assured_total_r <= assured_total;
    end
  end

  // Clamp the sums to their range and write them
  always_comb begin
    fixed_sum_nxt = fixed_total_r[SUM_W-1:0];
    if (fixed_total_r[SUM_W+1]) begin
      fixed_sum_nxt = '0;
    end else if (fixed_total_r[SUM_W]) begin
      fixed_sum_nxt = SUM_MAX;
    end
    assured_sum_nxt = assured_total_r[SUM_W-1:0];
    if (assured_total_r[SUM_W+1]) begin
      assured_sum_nxt = '0;
    end else if (assured_total_r[SUM_W]) begin
      assured_sum_nxt = SUM_MAX;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fixed_sum_r   <= '0;
      assured_sum_r <= '0;
    end else if (total_valid_r) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (total_port_r == PORT_W'(p)) begin
          fixed_sum_r[p]   <= fixed_sum_nxt;
          assured_sum_r[p] <= assured_sum_nxt;
        end
      end
    end
  end

  // Split an update into at most two word operations
  assign sub_need = i_sum_valid & i_sum_sub_guaranteed;
  assign add_need = i_sum_valid & i_sum_add_guaranteed;
  assign sub_onu = i_sum_sub_onu[OIDX_W-1:0];
  assign add_onu = i_sum_add_onu[OIDX_W-1:0];
  assign index_onu = i_index_onu[OIDX_W-1:0];
  assign sub_amount = AMOUNT_W'(i_sum_sub_fixed) + AMOUNT_W'(i_sum_sub_assured);
  assign add_amount = AMOUNT_W'(i_sum_add_fixed) + AMOUNT_W'(i_sum_add_assured);
  assign same_word = sub_onu[OIDX_W-1:LANE_W] == add_onu[OIDX_W-1:LANE_W];

  always_comb begin
    first_op = '0;
    first_op.port = i_sum_port;
    first_op.word = sub_need ? sub_onu[OIDX_W-1:LANE_W] : add_onu[OIDX_W-1:LANE_W];
    first_op.valid = sub_need | add_need;
    first_op.sub_amount = sub_amount;
    first_op.add_amount = add_amount;
    if (sub_need) begin
      first_op.sub_lanes[sub_onu[LANE_W-1:0]] = 1'b1;
    end
    if (add_need && (!sub_need || same_word)) begin
      first_op.add_lanes[add_onu[LANE_W-1:0]] = 1'b1;
    end

    // Take a shadow index as a word operation of its own
    if (i_index_valid) begin
      first_op.valid = 1'b1;
      first_op.port = i_index_port;
      first_op.word = index_onu[OIDX_W-1:LANE_W];
      first_op.set_profile[index_onu[LANE_W-1:0]] = 1'b1;
      first_op.profile = i_index_profile;
    end

    second_op = '0;
    second_op.port = i_sum_port;
    second_op.word = add_onu[OIDX_W-1:LANE_W];
    second_op.valid = sub_need & add_need & ~same_word;
    second_op.add_amount = add_amount;
    second_op.add_lanes[add_onu[LANE_W-1:0]] = 1'b1;
  end

  // Read the first word at once and the second one two clock cycles later
  // A word is written back three clock cycles after its read. A read waits while its port's RAM
  // takes a walk read or a write-back in its clock cycle, or a walk read in that of its own
  // write-back. Only a deactivation's single operation meets the walk, and it waits at most three
  // clock cycles.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_free[p] = !walk_reads[p] && !walk_reads_soon[p] && !op_writes[p];
    end
    first_free = 1'b0;
    held_free  = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (first_op.port == PORT_W'(p)) first_free = port_free[p];
      if (held_op_r.port == PORT_W'(p)) held_free = port_free[p];
    end
  end

  assign issue_held  = held_op_r.valid & held_free;
  assign issue_first = first_op.valid & ~held_op_r.valid & first_free;
  assign first_wait  = first_op.valid & ~issue_first;

  always_comb begin
    read_op = '0;
    if (issue_held) begin
      read_op = held_op_r;
    end else if (issue_first) begin
      read_op = first_op;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_d1_r <= '0;
      held_op_r   <= '0;
    end else begin
      second_d1_r <= second_op;
      if (held_op_r.valid && !issue_held) begin
        held_op_r <= held_op_r;
      end else if (first_wait) begin
        held_op_r <= first_op;
      end else begin
        held_op_r <= second_d1_r;
      end
    end
  end

  // Net the lanes' changes and match earlier write-backs of the word while the read is in flight
  always_comb begin
    change_nxt.valid = read_op_d1_r.valid;
    change_nxt.port = read_op_d1_r.port;
    change_nxt.word = read_op_d1_r.word;
    change_nxt.set_profile = read_op_d1_r.set_profile;
    change_nxt.profile = read_op_d1_r.profile;
    for (int p = 0; p < NUM_PORTS; p++) begin
      change_nxt.port_select[p] = read_op_d1_r.port == PORT_W'(p);
    end
    change_nxt.from_written = write_r.valid && (write_r.port == read_op_d1_r.port) &&
        (write_r.word == read_op_d1_r.word);
    for (int l = 0; l < LANES; l++) begin
      change_nxt.delta[l] = (read_op_d1_r.add_lanes[l] ? ONU_DELTA_W'(read_op_d1_r.add_amount) : '0) -
          (read_op_d1_r.sub_lanes[l] ? ONU_DELTA_W'(read_op_d1_r.sub_amount) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_op_d1_r <= '0;
      change_r <= '0;
    end else begin
      read_op_d1_r <= read_op;
      change_r <= change_nxt;
    end
  end

  // Clear the RAMs after reset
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

  // Take the word read two clock cycles ago, or a write-back of it that the read missed
  // Reads of one port are at least two clock cycles apart, so only the write-back of a read two
  // clock cycles earlier can fall between a read and its data.
  always_comb begin
    word_read = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      word_read |= ram_rdata[p] & {WORD_W{change_r.port_select[p]}};
    end
    if (change_r.from_written) begin
      word_read = written_data_r;
    end
  end

  // Add each lane's change to its low bits, and step its high bits by one either way
  // The change is sign-extended, so the high bits take the old ones, one more or one less, chosen
  // by the carry of the low add and the sign. The three run side by side to keep the carry chain
  // short, because the word comes late from the RAM and is written back in the next clock cycle.
  always_comb begin
    old_lanes = word_read;
    for (int l = 0; l < LANES; l++) begin
      logic [ONU_SUM_W-1:0] old_sum;
      old_sum = old_lanes[l].sum;
      low_sum[l] = {1'b0, old_sum[ONU_DELTA_W-1:0]} + {1'b0, change_r.delta[l]};
      high_old[l] = old_sum[ONU_SUM_W-1:ONU_DELTA_W];
      high_up[l] = high_old[l] + 1'b1;
      high_down[l] = high_old[l] - 1'b1;
      step_up[l] = low_sum[l][ONU_DELTA_W] & ~change_r.delta[l][ONU_DELTA_W-1];
      step_down[l] = ~low_sum[l][ONU_DELTA_W] & change_r.delta[l][ONU_DELTA_W-1];
    end
  end

  // Update the lanes and register the word for its write-back
  always_comb begin
    write_nxt.valid = change_r.valid;
    write_nxt.port  = change_r.port;
    write_nxt.word  = change_r.word;
    for (int l = 0; l < LANES; l++) begin
      lane_t new_lane;
      new_lane.sum = {
        (high_old[l] & {HIGH_W{~step_up[l] & ~step_down[l]}}) |
            (high_up[l] & {HIGH_W{step_up[l]}}) | (high_down[l] & {HIGH_W{step_down[l]}}),
        low_sum[l][ONU_DELTA_W-1:0]
      };
      new_lane.profile = change_r.set_profile[l] ? change_r.profile : old_lanes[l].profile;
      write_nxt.data[l*LANE_DATA_W+:LANE_DATA_W] = new_lane;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= '0;
    end else begin
      write_r <= write_nxt;
    end
  end

  // Keep the last word written for a read that missed it
  always_ff @(posedge i_clk) begin
    if (write_r.valid) begin
      written_data_r <= write_r.data;
    end
  end

  // Share each port's RAM between the sweep, the updates and the walk
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      op_reads[p] = read_op.valid && (read_op.port == PORT_W'(p));
      op_writes[p] = write_r.valid && (write_r.port == PORT_W'(p));
      walk_reads[p] = i_walk_read && (i_walk_port == PORT_W'(p));
      walk_reads_soon[p] = i_walk_soon && (i_walk_soon_port == PORT_W'(p));
      ram_en[p] = sweep_r | op_reads[p] | op_writes[p] | walk_reads[p];
      ram_we[p] = sweep_r | op_writes[p];
      ram_wdata[p] = sweep_r ? '0 : write_r.data;
      if (sweep_r) begin
        ram_addr[p] = sweep_addr_r;
      end else if (op_writes[p]) begin
        ram_addr[p] = write_r.word;
      end else if (op_reads[p]) begin
        ram_addr[p] = read_op.word;
      end else begin
        ram_addr[p] = i_walk_word;
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ram
    cq_ram_1rw #(
        .DEPTH(WORDS),
        .WIDTH(WORD_W)
    ) u_onus (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (ram_en[p]),
        .i_we   (ram_we[p]),
        .i_addr (ram_addr[p]),
        .i_wdata(ram_wdata[p]),
        .o_rdata(ram_rdata[p])
    );
  end

  assign o_init_done   = ~sweep_r;
  assign o_fixed_sum   = fixed_sum_r;
  assign o_assured_sum = assured_sum_r;
  assign o_word_data   = ram_rdata;

`ifndef SYNTHESIS
  // Updates follow the init sweep, one kind at a time, spaced for the word pipeline
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sum_valid || i_index_valid |->
      !sweep_r && !(i_sum_valid && i_index_valid));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sum_valid || i_index_valid |=> !(i_sum_valid || i_index_valid) [* (SUM_SPACING - 1)]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sum_valid |-> {1'b0, i_sum_port} < (PORT_W + 1)'(NUM_PORTS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_index_valid |-> {1'b0, i_index_port} < (PORT_W + 1)'(NUM_PORTS));

  // Sums never go below zero
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sum_valid_r |-> !fixed_total[SUM_W+1] && !assured_total[SUM_W+1]);

  // An ONU's sum stays between zero and its port's T-CONTs at their largest figures
  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    logic signed [ONU_SUM_W+1:0] lane_result;
    assign lane_result = $signed(
        {2'b00, old_lanes[l].sum}
    ) + (ONU_SUM_W + 2)'($signed(
        change_r.delta[l]
    ));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        change_r.valid |-> lane_result >= 0 && lane_result < (ONU_SUM_W + 2)'(1 << ONU_SUM_W));
  end

  // A shadow index or a shadow write never reaches a port whose ONUs the walk reads, so a
  // delayed word operation has no second one behind it
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_wait |-> !second_op.valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_wait |-> !i_index_valid);

  // A waiting operation is never displaced, a second word is read two clock cycles after the
  // first, and reads of one port are never in back-to-back clock cycles
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_op_r.valid && !issue_held |-> !first_op.valid && !second_d1_r.valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_wait |-> ##[1:3] issue_held);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) second_d1_r.valid |=> issue_held);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_op.valid && read_op_d1_r.valid |-> read_op.port != read_op_d1_r.port);

  // Each RAM takes one access per clock cycle
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ram_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {sweep_r, op_reads[p], op_writes[p], walk_reads[p]}
    ));
  end

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_sum_valid, i_index_valid}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sum_valid |-> !$isunknown(
      {i_sum_sub_guaranteed, i_sum_add_guaranteed}
  ));
`endif

endmodule
