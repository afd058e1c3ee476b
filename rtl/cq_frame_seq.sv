// Frame sequencer

module cq_frame_seq
  import cq_pkg::*;
#(
    parameter int VARIANT   = VARIANT_XGS,
    parameter int NUM_PORTS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    input logic [NUM_PORTS-1:0] i_frame_sync,
    input cq_port_cfg_t [NUM_PORTS-1:0] i_port_cfg,

    input  cq_quiet_t [NUM_PORTS-1:0] i_quiet,
    output logic      [NUM_PORTS-1:0] o_quiet_applied,
    output logic      [NUM_PORTS-1:0] o_quiet_late,

    input  logic [NUM_PORTS-1:0]              i_commit_armed,
    output logic [NUM_PORTS-1:0]              o_commit_taken,
    input  logic [NUM_PORTS-1:0][SCALE_W-1:0] i_pending_scale,
    output logic [NUM_PORTS-1:0][SCALE_W-1:0] o_assured_scale,

    input logic [NUM_PORTS-1:0][NUM_PROFILES-1:0][ UNIT_W-1:0] i_pending_gap,
    input logic [NUM_PORTS-1:0][NUM_PROFILES-1:0][SHIFT_W-1:0] i_pending_shift,
    input logic [NUM_PORTS-1:0][NUM_PROFILES-1:0]              i_pending_fec,

    output logic        [1:0]             o_req_valid,
    output cq_request_t [1:0]             o_req,
    input  logic        [1:0]             i_req_pop,
    input  logic        [1:0]             i_done,
    input  logic        [1:0][PORT_W-1:0] i_done_port,
    output logic        [1:0]             o_done_in_time,

    output logic [NUM_PORTS-1:0] o_obs_sync,
    output logic [NUM_PORTS-1:0] o_obs_opens_cycle,

    output logic [NUM_PORTS-1:0]                  o_list_sync,
    output logic [NUM_PORTS-1:0][FRAME_NUM_W-1:0] o_list_frame,
    output logic [NUM_PORTS-1:0]                  o_list_requested,
    output logic [NUM_PORTS-1:0]                  o_list_enabled,

    output logic [NUM_PORTS-1:0]                  o_replaced,
    output logic [NUM_PORTS-1:0]                  o_latency_valid,
    output logic [NUM_PORTS-1:0][           31:0] o_latency,
    output logic [NUM_PORTS-1:0][FRAME_NUM_W-1:0] o_frame_number
);

  localparam int PPE = NUM_PORTS / 2;
  localparam int FRAME = frame_units(VARIANT);
  localparam logic [SCALE_W-1:0] SCALE_ONE = SCALE_W'(1 << SCALE_FRAC);

  // Per-port frame state
  logic [NUM_PORTS-1:0][FRAME_NUM_W-1:0] frame_r;
  logic [NUM_PORTS-1:0][UNIT_W-1:0] spill_r;
  logic [NUM_PORTS-1:0][SCALE_W-1:0] scale_r;
  logic [NUM_PORTS-1:0] requested_r;

  // Waiting requests and their ages in clock cycles
  cq_request_t [NUM_PORTS-1:0] req_r;
  logic [NUM_PORTS-1:0] pending_r;
  logic [NUM_PORTS-1:0][31:0] queued_age_r;
  logic [NUM_PORTS-1:0][31:0] started_age_r;

  // Age matrix per engine, older_r[e][i][j] when port i waits longer than j
  logic [1:0][PPE-1:0][PPE-1:0] older_r;

  logic [NUM_PORTS-1:0] sync;
  logic [NUM_PORTS-1:0] queue;
  logic [NUM_PORTS-1:0] replace;
  logic [NUM_PORTS-1:0] pop;
  cq_request_t [NUM_PORTS-1:0] snapshot;
  logic [NUM_PORTS-1:0][UNIT_W-1:0] spill_nxt;
  logic [NUM_PORTS-1:0] applied;
  logic [NUM_PORTS-1:0] late;

  // Computations still running at a sync, so their lists are discarded
  logic [NUM_PORTS-1:0] running_r;
  logic [NUM_PORTS-1:0] late_list_r;
  logic [NUM_PORTS-1:0] finished;
  logic [NUM_PORTS-1:0] late_set;
  logic [NUM_PORTS-1:0] missed_r;

  assign sync = i_frame_sync & {NUM_PORTS{i_init_done}};

  // Build snapshots
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [FRAME_NUM_W-1:0] next_frame;
      logic [FRAME_NUM_W-1:0] cycle_mask;
      logic [FRAME_NUM_W-1:0] distance;
      logic [UNIT_W:0] quiet_stop;

      next_frame = frame_r[p] + 1'b1;
      cycle_mask = FRAME_NUM_W'((1 << i_port_cfg[p].cycle_log2) - 1);
      distance = i_quiet[p].frame - next_frame;
      quiet_stop = {1'b0, i_quiet[p].start} + {1'b0, i_quiet[p].length};

      applied[p] = i_quiet[p].armed && (distance == '0);
      late[p] = i_quiet[p].armed && distance[FRAME_NUM_W-1];

      snapshot[p] = '0;
      snapshot[p].port = PORT_W'(p);
      snapshot[p].frame = next_frame;
      snapshot[p].opens_cycle = (next_frame & cycle_mask) == '0;
      snapshot[p].commit = snapshot[p].opens_cycle && i_commit_armed[p] && i_port_cfg[p].enable;
      snapshot[p].assured_scale = snapshot[p].commit ? i_pending_scale[p] : scale_r[p];
      snapshot[p].spill = spill_r[p];
      snapshot[p].late = late_list_r[p] | late_set[p];
      snapshot[p].cfg = i_port_cfg[p];
      spill_nxt[p] = '0;

      // Give the computation that takes the commit its new profile set
      if (snapshot[p].commit) begin
        snapshot[p].cfg.gap   = i_pending_gap[p];
        snapshot[p].cfg.shift = i_pending_shift[p];
        snapshot[p].cfg.fec   = i_pending_fec[p];
      end

      // Apply a window of nonzero length that starts inside the frame
      if (applied[p] && (i_quiet[p].length != '0) && (i_quiet[p].start < UNIT_W'(FRAME))) begin
        snapshot[p].quiet_start = i_quiet[p].start;
        snapshot[p].quiet_end = (quiet_stop > (UNIT_W + 1)'(FRAME)) ? UNIT_W'(FRAME) :
            quiet_stop[UNIT_W-1:0];
      end

      // Spill the part past the frame end, also of a window that starts at the frame end
      if (applied[p] && (i_quiet[p].start <= UNIT_W'(FRAME)) && (quiet_stop > (UNIT_W + 1)'(FRAME))) begin
        spill_nxt[p] = UNIT_W'(quiet_stop - (UNIT_W + 1)'(FRAME));
      end
    end
  end

  // Queue enabled ports, a waiting request is replaced in place
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) queue[p] = sync[p] && i_port_cfg[p].enable;
  end

  assign replace = queue & pending_r & ~pop;

  // Frame state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r <= '0;
      spill_r <= '0;
      scale_r <= {NUM_PORTS{SCALE_ONE}};
      requested_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (sync[p]) begin
          frame_r[p] <= frame_r[p] + 1'b1;
          spill_r[p] <= spill_nxt[p];
          scale_r[p] <= snapshot[p].assured_scale;
          requested_r[p] <= queue[p];
        end
      end
    end
  end

  // Request registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= '0;
      pending_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (queue[p]) begin
          req_r[p] <= snapshot[p];
          if (replace[p]) begin
            req_r[p].opens_cycle <= snapshot[p].opens_cycle | req_r[p].opens_cycle;
            req_r[p].commit <= snapshot[p].commit | req_r[p].commit;
            req_r[p].late <= snapshot[p].late | req_r[p].late;
          end
          pending_r[p] <= 1'b1;
        end else if (pop[p]) begin
          pending_r[p] <= 1'b0;
        end
      end
    end
  end

  // Mark a port whose running computation misses its sync until a request carrying it is popped
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      finished[p] = 1'b0;
      for (int e = 0; e < 2; e++) begin
        if (i_done[e] && (int'(i_done_port[e]) == p)) finished[p] = 1'b1;
      end
      late_set[p] = sync[p] && running_r[p] && !finished[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r   <= '0;
      late_list_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pop[p]) begin
          running_r[p] <= 1'b1;
        end else if (finished[p]) begin
          running_r[p] <= 1'b0;
        end
        if (late_set[p]) begin
          late_list_r[p] <= 1'b1;
        end else if (pop[p] && req_r[p].late) begin
          late_list_r[p] <= 1'b0;
        end
      end
    end
  end

  // Mark a running computation whose list missed its sync
  // A sync in the clock cycle of the pop is the popped list's own, so that list is already late,
  // while a sync in the clock cycle of the done still finds the list.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      missed_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (pop[p]) begin
          missed_r[p] <= sync[p];
        end else if (late_set[p]) begin
          missed_r[p] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      o_done_in_time[e] = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (i_done[e] && (int'(i_done_port[e]) == p)) o_done_in_time[e] = !missed_r[p];
      end
    end
  end

  // Count the clock cycles since each port's sync was queued and since its request was taken
  // The ages are counted rather than subtracted from a timestamp at the end, so the latency
  // leaves a register with no adder between it and o_latency.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_age_r  <= '0;
      started_age_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        queued_age_r[p]  <= queue[p] ? 32'd1 : queued_age_r[p] + 1'b1;
        started_age_r[p] <= pop[p] ? queued_age_r[p] + 1'b1 : started_age_r[p] + 1'b1;
      end
    end
  end

  // Ages and heads per engine
  for (genvar e = 0; e < 2; e++) begin : g_engine
    logic [PPE-1:0] head;
    logic [PPE-1:0] arriving;

    assign arriving = queue[e*PPE+:PPE] & ~replace[e*PPE+:PPE];

    // Mark new arrivals younger than every waiting port, lower port older
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        older_r[e] <= '0;
      end else begin
        for (int i = 0; i < PPE; i++) begin
          for (int j = 0; j < PPE; j++) begin
            if (arriving[i] && arriving[j]) begin
              older_r[e][i][j] <= (i < j);
            end else if (arriving[i]) begin
              older_r[e][i][j] <= 1'b0;
            end else if (arriving[j]) begin
              older_r[e][i][j] <= 1'b1;
            end
          end
        end
      end
    end

    // Select the oldest waiting port
    always_comb begin
      for (int i = 0; i < PPE; i++) begin
        head[i] = pending_r[e*PPE+i];
        for (int j = 0; j < PPE; j++) begin
          if ((j != i) && pending_r[e*PPE+j] && !older_r[e][i][j]) head[i] = 1'b0;
        end
      end
    end

    always_comb begin
      o_req_valid[e] = |head;
      o_req[e] = '0;
      for (int i = 0; i < PPE; i++) begin
        if (head[i]) o_req[e] = req_r[e*PPE+i];
      end
    end

    assign pop[e*PPE+:PPE] = head & {PPE{i_req_pop[e]}};
  end

  // Latency of finished computations
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_latency_valid <= '0;
      o_latency <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        o_latency_valid[p] <= finished[p];
        if (finished[p]) begin
          o_latency[p] <= started_age_r[p];
        end
      end
    end
  end

  // Sync outputs
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_obs_sync[p] = sync[p];
      o_obs_opens_cycle[p] = snapshot[p].opens_cycle;
      o_list_sync[p] = sync[p];
      o_list_frame[p] = frame_r[p];
      o_list_requested[p] = requested_r[p];
      o_list_enabled[p] = i_port_cfg[p].enable;
      o_quiet_applied[p] = sync[p] && applied[p];
      o_quiet_late[p] = sync[p] && late[p];
      o_commit_taken[p] = queue[p] && snapshot[p].commit;
    end
  end

  assign o_replaced = replace;
  assign o_assured_scale = scale_r;
  assign o_frame_number = frame_r;

`ifndef SYNTHESIS
  // A missed sync flags the port until a request carrying the flag is popped
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_late_check
    a_late_set :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) late_set[p] |=> late_list_r[p]);
    a_late_queued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        late_set[p] && queue[p] |=> req_r[p].late);
    a_late_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pop[p] && req_r[p].late && !late_set[p] |=> !late_list_r[p]);
  end

  // A list in time had no sync since its pop
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_missed_check
    a_missed_set :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        late_set[p] && !pop[p] |=> missed_r[p]);
    a_missed_pop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pop[p] |=> missed_r[p] == $past(
        sync[p]
    ));
  end
  for (genvar e = 0; e < 2; e++) begin : g_in_time_check
    a_in_time_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_in_time[e] |-> i_done[e]);
  end

  // A queued commit carries the pending profile set
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_commit_check
    a_commit_profiles :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_commit_taken[p] |=> req_r[p].commit && req_r[p].cfg.gap == $past(
        i_pending_gap[p]
    ) && req_r[p].cfg.shift == $past(
        i_pending_shift[p]
    ) && req_r[p].cfg.fec == $past(
        i_pending_fec[p]
    ));
  end

  for (genvar e = 0; e < 2; e++) begin : g_check
    a_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_pop[e] |-> o_req_valid[e]);
    a_one_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        pending_r[e*PPE+:PPE] & g_engine[e].head
    ));
    a_head_when_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        |pending_r[e*PPE+:PPE] |-> o_req_valid[e]);
    a_done_port_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_done[e] |-> (int'(i_done_port[e]) / PPE == e));
  end
`endif

endmodule
