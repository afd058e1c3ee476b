// Forecast unit proof harness

module cq_forecast_prop
  import cq_pkg::*;
#(
    parameter  int NUM_PORTS         = 2,
    parameter  int FORECAST_CHANNELS = 2,
    parameter  int TCONTS_PER_PORT   = 4,
    parameter  int SYNC_GAP          = 12,
    localparam int CH_W              = $clog2(FORECAST_CHANNELS),
    localparam int ADDR_W            = CH_W + FC_COLUMN_W,
    localparam int DEPTH             = FORECAST_CHANNELS * FC_COLUMNS
) (
    input logic                                            i_clk,
    input logic                                            i_rst_n,
    input logic                                            i_fc_valid,
    input logic       [      PORT_W-1:0]                   i_fc_port,
    input logic       [FC_CHANNEL_W-1:0]                   i_fc_channel,
    input logic       [   FC_SLOT_W-1:0]                   i_fc_slot,
    input logic       [  FC_BYTES_W-1:0]                   i_fc_bytes,
    input cq_fc_cfg_t [   NUM_PORTS-1:0]                   i_cfg,
    input logic       [   NUM_PORTS-1:0]                   i_sync,
    input logic       [             1:0]                   i_rd_valid,
    input logic       [             1:0][FC_CHANNEL_W-1:0] i_rd_channel,
    input logic       [             1:0][     LOCAL_W-1:0] i_rd_index,
    input logic       [             1:0][ FRAME_NUM_W-1:0] i_rd_frame,
    input logic       [             1:0]                   i_pass_start,
    input logic       [             1:0]                   i_pass_end,
    input logic       [             1:0][ FRAME_NUM_W-1:0] i_pass_frame
);

  localparam int ENGINES = 2;
  localparam int MIRROR_DEPTH = 16;
  localparam int MIRROR_W = $clog2(MIRROR_DEPTH);
  localparam int SUM_W = 12;
  localparam int GAP_W = 4;
  localparam int BYTES_LIMIT_W = 6;
  localparam logic [FRAME_NUM_W-1:0] OPEN_LAST = FRAME_NUM_W'(FC_COLUMNS - 1);
  localparam int PROGRESS_LIMIT = 60;

  // Unit outputs
  logic init_done;
  logic fc_ready;
  logic [1:0] rd_hit;
  logic [1:0][UNIT_W-1:0] rd_units;
  cq_fc_events_t [NUM_PORTS-1:0] events;

  // Sequencer counters and the engines' port and pass marks
  logic [NUM_PORTS-1:0][FRAME_NUM_W-1:0] frame_r;
  logic [NUM_PORTS-1:0][GAP_W-1:0] gap_r;
  logic [1:0][PORT_W-1:0] rd_port;
  logic [1:0][PORT_W-1:0] pass_port;
  logic [1:0] in_pass_r;

  // Mirror of the queue: the units and shares each record brings if it is taken
  logic [MIRROR_DEPTH-1:0][SUM_W-1:0] mirror_units_r;
  logic [MIRROR_DEPTH-1:0][3:0] mirror_shares_r;
  logic [MIRROR_W:0] mirror_fill_r;
  logic push;
  logic any_verdict;
  logic [9:0] verdicts;
  logic record_taken;
  logic [SUM_W-1:0] push_units;
  logic [3:0] push_shares;

  // Ghost counters
  logic [SUM_W-1:0] units_in_r;
  logic [SUM_W-1:0] units_stored_r;
  logic [SUM_W-1:0] units_cleared_r;
  logic [SUM_W-1:0] shares_taken_r;
  logic [SUM_W-1:0] shares_written_r;
  logic [SUM_W-1:0] stored_delta;
  logic [SUM_W-1:0] cleared_delta;
  logic [SUM_W-1:0] written_delta;

  // Calendar RAM ports and contents
  logic [NUM_PORTS-1:0] ram_en;
  logic [NUM_PORTS-1:0] ram_we;
  logic [NUM_PORTS-1:0][ADDR_W-1:0] ram_addr;
  cq_fc_entry_t [NUM_PORTS-1:0] ram_wdata;
  cq_fc_entry_t [NUM_PORTS-1:0] ram_old;
  logic [NUM_PORTS-1:0] column_job;
  logic [NUM_PORTS-1:0] intake_free;
  logic [NUM_PORTS-1:0] column_waits;
  cq_fc_entry_t mem[NUM_PORTS][DEPTH];

  // Running passes, seen from the engines' marks
  logic [NUM_PORTS-1:0] run_valid_r;
  logic [NUM_PORTS-1:0][FRAME_NUM_W-1:0] run_frame_r;

  // Binding model: each pass's reads, taken two clock cycles after its end
  logic [1:0][FORECAST_CHANNELS-1:0] coll_seen_r;
  logic [1:0][FORECAST_CHANNELS-1:0][LOCAL_W-1:0] coll_owner_r;
  logic [1:0] take_r;
  logic [NUM_PORTS-1:0][FORECAST_CHANNELS-1:0] bind_valid_r;
  logic [NUM_PORTS-1:0][FORECAST_CHANNELS-1:0][LOCAL_W-1:0] bind_owner_r;

  // Engine read checks, FC_READ_LATENCY clock cycles deep
  logic [1:0] read_valid_r[FC_READ_LATENCY];
  logic [1:0][FRAME_NUM_W-1:0] read_frame_r[FC_READ_LATENCY];
  cq_fc_entry_t [1:0] read_entry_r[FC_READ_LATENCY];
  logic [1:0] read_owned_r[FC_READ_LATENCY];
  cq_fc_entry_t [1:0] read_entry_first_r;
  logic [1:0] read_owned_first_r;

  // Progress of the record being written
  logic flight;
  logic [7:0] progress_r;
  logic progress_cycle;

  // Properties, each one expression
  logic prop_conserve;
  logic prop_written;
  logic prop_no_excess;
  logic [NUM_PORTS-1:0] prop_open;
  logic [NUM_PORTS-1:0] prop_alias;
  logic [NUM_PORTS-1:0] prop_column_past;
  logic [NUM_PORTS-1:0] prop_running;
  logic [1:0] prop_hit_entry;
  logic [1:0] prop_hit_bound;
  logic [1:0] prop_miss_zero;
  logic prop_one_verdict;
  logic prop_progress;

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_port
    assign rd_port[e]   = PORT_W'(e);
    assign pass_port[e] = PORT_W'(e);
  end

  // Outputs outside the proof stay open
  cq_forecast #(
      .VARIANT(VARIANT_XGS),
      .NUM_PORTS(NUM_PORTS),
      .TCONTS_PER_PORT(TCONTS_PER_PORT),
      .FORECAST_CHANNELS(FORECAST_CHANNELS)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_init_done   (init_done),
      .i_fc_valid    (i_fc_valid),
      .o_fc_ready    (fc_ready),
      .i_fc_port     (i_fc_port),
      .i_fc_channel  (i_fc_channel),
      .i_fc_slot     (i_fc_slot),
      .i_fc_bytes    (i_fc_bytes),
      .i_cfg         (i_cfg),
      .i_sync        (i_sync),
      .i_frame_number(frame_r),
      .i_rd_valid    (i_rd_valid),
      .i_rd_port     (rd_port),
      .i_rd_channel  (i_rd_channel),
      .i_rd_index    (i_rd_index),
      .i_rd_frame    (i_rd_frame),
      .o_rd_hit      (rd_hit),
      .o_rd_units    (rd_units),
      .i_pass_start  (i_pass_start),
      .i_pass_end    (i_pass_end),
      .i_pass_port   (pass_port),
      .i_pass_frame  (i_pass_frame),
      .o_events      (events)
  );

  // Look into the calendars
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_view
    assign ram_en[p] = u_dut.g_port[p].u_calendar.u_ram.i_en;
    assign ram_we[p] = u_dut.g_port[p].u_calendar.u_ram.i_we;
    assign ram_addr[p] = u_dut.g_port[p].u_calendar.u_ram.i_addr;
    assign ram_wdata[p] = u_dut.g_port[p].u_calendar.u_ram.i_wdata;
    assign column_job[p] = u_dut.g_port[p].u_calendar.job_column_r;
    assign intake_free[p] = u_dut.g_port[p].u_calendar.o_int_free;
    assign column_waits[p] = |u_dut.g_port[p].u_calendar.o_col_pending;
    for (genvar a = 0; a < DEPTH; a++) begin : g_entry
      assign mem[p][a] = u_dut.g_port[p].u_calendar.u_ram.g_flop.mem[a];
    end
    assign ram_old[p] = mem[p][ram_addr[p]];
  end

  // Count the frames as the sequencer does, and the clock cycles since each sync
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r <= '0;
      gap_r   <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        frame_r[p] <= frame_r[p] + FRAME_NUM_W'(i_sync[p]);
        if (i_sync[p]) begin
          gap_r[p] <= '0;
        end else if (gap_r[p] != '1) begin
          gap_r[p] <= gap_r[p] + 1'b1;
        end
      end
    end
  end

  // Follow the passes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_pass_r   <= '0;
      run_valid_r <= '0;
      run_frame_r <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (i_pass_start[e]) begin
          in_pass_r[e]   <= 1'b1;
          run_valid_r[e] <= 1'b1;
          run_frame_r[e] <= i_pass_frame[e];
        end else if (i_pass_end[e]) begin
          in_pass_r[e]   <= 1'b0;
          run_valid_r[e] <= 1'b0;
        end
      end
    end
  end

  // Mirror the queue and sum what taken records bring
  assign push = i_fc_valid & fc_ready;
  assign push_shares = 4'b0001 << i_cfg[i_fc_port[0]].slot_log2;
  assign push_units = SUM_W'(({2'b00, i_fc_bytes} + (FC_BYTES_W + 2)'(3)) >> 2) +
      SUM_W'(push_shares) * SUM_W'(i_cfg[i_fc_port[0]].overhead);
  assign any_verdict = |verdicts;
  assign record_taken = events[0].record | events[1].record;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mirror_fill_r <= '0;
      units_in_r <= '0;
      shares_taken_r <= '0;
    end else begin
      if (any_verdict) begin
        for (int slot = 0; slot < MIRROR_DEPTH - 1; slot++) begin
          mirror_units_r[slot]  <= mirror_units_r[slot+1];
          mirror_shares_r[slot] <= mirror_shares_r[slot+1];
        end
      end
      if (push) begin
        mirror_units_r[mirror_fill_r[MIRROR_W-1:0]-MIRROR_W'(any_verdict)]  <= push_units;
        mirror_shares_r[mirror_fill_r[MIRROR_W-1:0]-MIRROR_W'(any_verdict)] <= push_shares;
      end
      mirror_fill_r <= mirror_fill_r + (MIRROR_W + 1)'(push) - (MIRROR_W + 1)'(any_verdict);
      if (record_taken) begin
        units_in_r <= units_in_r + mirror_units_r[0];
        shares_taken_r <= shares_taken_r + SUM_W'(mirror_shares_r[0]);
      end
    end
  end

  // Account every calendar write: shares add units, clears remove them
  always_comb begin
    stored_delta  = '0;
    cleared_delta = '0;
    written_delta = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ram_en[p] && ram_we[p]) begin
        if (ram_old[p].valid) begin
          stored_delta = stored_delta - SUM_W'(ram_old[p].amount);
        end
        if (ram_wdata[p].valid) begin
          stored_delta  = stored_delta + SUM_W'(ram_wdata[p].amount);
          written_delta = written_delta + 1'b1;
        end else if (ram_old[p].valid) begin
          cleared_delta = cleared_delta + SUM_W'(ram_old[p].amount);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      units_stored_r   <= '0;
      units_cleared_r  <= '0;
      shares_written_r <= '0;
    end else begin
      if (init_done) begin
        units_stored_r   <= units_stored_r + stored_delta;
        units_cleared_r  <= units_cleared_r + cleared_delta;
        shares_written_r <= shares_written_r + written_delta;
      end
    end
  end

  // Learn the bindings from each pass's reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coll_seen_r <= '0;
      take_r <= '0;
      bind_valid_r <= '0;
    end else begin
      take_r <= i_pass_end;
      for (int e = 0; e < ENGINES; e++) begin
        if (i_pass_start[e]) begin
          coll_seen_r[e] <= '0;
        end
        if (i_rd_valid[e] && ({1'b0, i_rd_channel[e]} < (FC_CHANNEL_W + 1)'(FORECAST_CHANNELS))) begin
          coll_seen_r[e][i_rd_channel[e][CH_W-1:0]]  <= 1'b1;
          coll_owner_r[e][i_rd_channel[e][CH_W-1:0]] <= i_rd_index[e];
        end
        if (take_r[e]) begin
          bind_valid_r[e] <= coll_seen_r[e];
          bind_owner_r[e] <= coll_owner_r[e];
        end
      end
    end
  end

  // Carry each engine read's entry and binding to its answer, taken in the clock cycle of
  // the RAM access
  for (genvar e = 0; e < ENGINES; e++) begin : g_read
    logic [FC_CHANNEL_W-1:0] channel_r;
    logic [LOCAL_W-1:0] index_r;
    logic [ADDR_W-1:0] addr;
    logic bound;

    always_ff @(posedge i_clk) begin
      channel_r <= i_rd_channel[e];
      index_r   <= i_rd_index[e];
    end

    assign addr = {channel_r[CH_W-1:0], read_frame_r[0][e][FC_COLUMN_W-1:0]};
    assign bound = ({1'b0, channel_r} < (FC_CHANNEL_W + 1)'(FORECAST_CHANNELS)) &&
        bind_valid_r[e][channel_r[CH_W-1:0]] && (bind_owner_r[e][channel_r[CH_W-1:0]] == index_r);

    always_ff @(posedge i_clk) begin
      read_entry_first_r[e] <= mem[e][addr];
      read_owned_first_r[e] <= bound;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < FC_READ_LATENCY; stage++) begin
        read_valid_r[stage] <= '0;
      end
    end else begin
      read_valid_r[0] <= i_rd_valid;
      for (int stage = 1; stage < FC_READ_LATENCY; stage++) begin
        read_valid_r[stage] <= read_valid_r[stage-1];
      end
    end
    read_frame_r[0] <= i_rd_frame;
    for (int stage = 1; stage < FC_READ_LATENCY; stage++) begin
      read_frame_r[stage] <= read_frame_r[stage-1];
    end
    read_entry_r[2] <= read_entry_first_r;
    read_owned_r[2] <= read_owned_first_r;
    for (int stage = 3; stage < FC_READ_LATENCY; stage++) begin
      read_entry_r[stage] <= read_entry_r[stage-1];
      read_owned_r[stage] <= read_owned_r[stage-1];
    end
  end

  // Count the clock cycles a record in flight has the calendar to itself
  assign flight = u_dut.u_intake.flight_r;
  always_comb begin
    progress_cycle = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (u_dut.u_intake.rec_select_r[p] && intake_free[p] && !i_sync[p] && !column_waits[p]) begin
        progress_cycle = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !flight) begin
      progress_r <= '0;
    end else if (progress_cycle && (progress_r != '1)) begin
      progress_r <= progress_r + 1'b1;
    end
  end

  // Nothing lost or duplicated: once the record in flight is written, every unit taken is in
  // the calendar or was cleared from it, and every share was written once
  assign prop_conserve = flight || (units_in_r == units_stored_r + units_cleared_r);
  assign prop_written = flight || (shares_written_r == shares_taken_r);
  assign prop_no_excess = shares_written_r <= shares_taken_r;
  assign verdicts = {
    events[0].record,
    events[0].refused_old,
    events[0].refused_horizon,
    events[0].refused_unbound,
    events[0].refused_disabled,
    events[1].record,
    events[1].refused_old,
    events[1].refused_horizon,
    events[1].refused_unbound,
    events[1].refused_disabled
  };
  assign prop_one_verdict = (verdicts & (verdicts - 1'b1)) == '0;
  assign prop_progress = progress_r <= 8'(PROGRESS_LIMIT);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_write_check
    logic [FRAME_NUM_W-1:0] count;
    logic [FRAME_NUM_W-1:0] distance;
    logic share_write;
    logic clear_write;

    assign count = frame_r[p] + FRAME_NUM_W'(i_sync[p]);
    assign share_write = ram_en[p] & ram_we[p] & ram_wdata[p].valid;
    assign clear_write = ram_en[p] & ram_we[p] & ~ram_wdata[p].valid;
    assign distance = ram_wdata[p].frame - count;

    // A share lands in an open frame, on an entry empty or of the same frame
    assign prop_open[p] = !share_write || ((distance != '0) && (distance <= OPEN_LAST));
    assign prop_alias[p] = !share_write || !ram_old[p].valid ||
        (ram_old[p].frame == ram_wdata[p].frame);

    // A column clear removes only frames whose sync has come, never the running pass's frame
    assign prop_column_past[p] = !clear_write || !column_job[p] || !ram_old[p].valid ||
        ((ram_old[p].frame - count) == '0) || (ram_old[p].frame - count) > 16'h7FFF;
    assign prop_running[p] = !clear_write || !column_job[p] || !ram_old[p].valid ||
        !run_valid_r[p] || (ram_old[p].frame != run_frame_r[p]);
  end

  // A hit returns the entry of the read's frame, for the T-CONT bound to the channel
  for (genvar e = 0; e < ENGINES; e++) begin : g_hit_check
    assign prop_hit_entry[e] = !rd_hit[e] || (read_valid_r[FC_READ_LATENCY-1][e] &&
        read_entry_r[FC_READ_LATENCY-1][e].valid &&
        (read_entry_r[FC_READ_LATENCY-1][e].frame == read_frame_r[FC_READ_LATENCY-1][e]) &&
        (rd_units[e] == read_entry_r[FC_READ_LATENCY-1][e].amount));
    assign prop_hit_bound[e] = !rd_hit[e] || read_owned_r[FC_READ_LATENCY-1][e];
    assign prop_miss_zero[e] = rd_hit[e] || (rd_units[e] == '0);
  end

`ifdef FORMAL
  localparam int START_UNITS_W = 6;
  localparam int START_FRAMES = 3;

  logic started_r = 1'b0;
  logic [SUM_W-1:0] start_units;

  // Sum the units the calendars hold
  always_comb begin
    start_units = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int a = 0; a < DEPTH; a++) begin
        start_units = start_units + (mem[p][a].valid ? SUM_W'(mem[p][a].amount) : '0);
      end
    end
  end

  cq_fc_cfg_t [NUM_PORTS-1:0] cfg_past_r;

  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    cfg_past_r <= i_cfg;
  end

  // Start from the state the init sweep leaves, with any frame counts
  always_comb begin
    assume (i_rst_n);
    if (!started_r) begin
      assume (!u_dut.u_sweep.busy_r);
      assume (u_dut.cfg_r == i_cfg);
      assume (u_dut.rd1_valid_r == '0 && u_dut.rd2_valid_r == '0 && u_dut.rd3_valid_r == '0);
      assume (u_dut.hit_r == '0 && u_dut.units_r == '0);
      assume (u_dut.pass_start_r == '0 && u_dut.pass_end_r == '0);
      assume (u_dut.seen_r == '0 && u_dut.same_r == '0);
      assume (u_dut.u_intake.u_queue.count_r == '0);
      assume (u_dut.u_intake.u_queue.write_pointer_r == u_dut.u_intake.u_queue.read_pointer_r);
      assume (!u_dut.u_intake.check_a_r && !u_dut.u_intake.check_b_r);
      assume (!u_dut.u_intake.flight_r);
      assume (!u_dut.u_intake.read_d1_r && !u_dut.u_intake.read_d2_r);
      assume (u_dut.u_intake.wq_valid_r == '0 && !u_dut.u_intake.last_write_valid_r);
      assume (u_dut.u_intake.events_r == '0);
      assume (mirror_fill_r == '0 && in_pass_r == '0 && run_valid_r == '0 && take_r == '0);
      assume (coll_seen_r == '0);
      assume (units_in_r == start_units && units_stored_r == start_units && units_cleared_r == '0);
      assume (shares_taken_r == '0 && shares_written_r == '0 && progress_r == '0);
      assume (read_valid_r[0] == '0 && read_valid_r[1] == '0 && read_valid_r[2] == '0 &&
              read_valid_r[3] == '0);
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        assume (i_cfg[p].slot_log2 == cfg_past_r[p].slot_log2);
        assume (i_cfg[p].overhead == cfg_past_r[p].overhead);
        assume (i_cfg[p].epoch == cfg_past_r[p].epoch);
      end
    end
  end

  // Start each calendar empty and idle
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_start
    always_comb begin
      if (!started_r) begin
        assume (gap_r[p] == '1);
        assume (u_dut.g_port[p].u_calendar.enable_r == i_cfg[p].enable);
        assume (!u_dut.g_port[p].u_calendar.run_valid_r);
        assume (!u_dut.g_port[p].u_calendar.defer_valid_r);
        assume (!u_dut.g_port[p].u_calendar.job_valid_r);
        assume (u_dut.g_port[p].u_calendar.col_pending_r == '0);
        assume (u_dut.g_port[p].u_calendar.chan_pending_r == '0);
        assume (u_dut.g_port[p].u_calendar.bind_valid_r == bind_valid_r[p]);
        for (int ch = 0; ch < FORECAST_CHANNELS; ch++) begin
          assume (!bind_valid_r[p][ch] ||
                  (LOCAL_W'(u_dut.g_port[p].u_calendar.bind_owner_r[ch]) == bind_owner_r[p][ch]));
        end
        assume (!u_dut.g_port[p].u_calendar.u_ram.read_r);
        // Entries of bound channels only, each in its column and in the frames from the
        // counter to START_FRAMES - 1 past it; the others are empty
        for (int a = 0; a < DEPTH; a++) begin
          assume (mem[p][a].valid ? (bind_valid_r[p][a/FC_COLUMNS] &&
                  (mem[p][a].frame[FC_COLUMN_W-1:0] == FC_COLUMN_W'(a)) &&
                  ((mem[p][a].frame - frame_r[p]) < FRAME_NUM_W'(START_FRAMES)) &&
                  (mem[p][a].amount[UNIT_W-1:START_UNITS_W] == '0)) : (mem[p][a] == '0));
        end
      end
    end
  end

  // Constrain the environment as the specification does
  always_comb begin
    assume ({1'b0, i_fc_port} < (PORT_W + 1)'(NUM_PORTS));
    assume (i_fc_bytes[FC_BYTES_W-1:BYTES_LIMIT_W] == '0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      assume (i_cfg[p].overhead[UNIT_W-1:2] == '0);
      assume (!i_sync[p] || (gap_r[p] >= GAP_W'(SYNC_GAP)));
    end
    for (int e = 0; e < ENGINES; e++) begin
      assume (!(i_pass_start[e] && i_pass_end[e]));
      assume (!i_pass_start[e] || !in_pass_r[e]);
      assume (!i_pass_end[e] || in_pass_r[e]);
      assume (!i_rd_valid[e] || i_pass_start[e] || (in_pass_r[e] && !i_pass_end[e]));
      assume (!i_pass_start[e] || (i_pass_frame[e] == frame_r[e]));
    end
  end

  // Check the properties, one group per proof task
  always_ff @(posedge i_clk) begin
    if (started_r) begin
`ifdef FORMAL_CONSERVE
      assert (prop_conserve);
      assert (prop_written);
      assert (prop_no_excess);
      assert (prop_one_verdict);
`endif
`ifdef FORMAL_PLACE
      for (int p = 0; p < NUM_PORTS; p++) begin
        assert (prop_open[p]);
        assert (prop_alias[p]);
        assert (prop_column_past[p]);
        assert (prop_running[p]);
      end
`endif
`ifdef FORMAL_READ
      for (int e = 0; e < ENGINES; e++) begin
        assert (prop_hit_entry[e]);
        assert (prop_hit_bound[e]);
        assert (prop_miss_zero[e]);
      end
`endif
    end
  end
`else
  // Environment rules, checked in simulation
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_fc_valid || i_fc_bytes[FC_BYTES_W-1:BYTES_LIMIT_W] == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_fc_valid || {1'b0, i_fc_port} < (PORT_W + 1)'(NUM_PORTS));
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_env_port
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_sync[p] || !init_done ||
        (gap_r[p] >= GAP_W'(SYNC_GAP)));
  end
  for (genvar e = 0; e < ENGINES; e++) begin : g_env_engine
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_rd_valid[e] || i_pass_start[e] || (in_pass_r[e] && !i_pass_end[e]));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_pass_start[e] || (i_pass_frame[e] == frame_r[e]));
  end

  // A record in flight is written within PROGRESS_LIMIT clock cycles that the calendar leaves
  // it, checked here only, since the bounded proof is shorter
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prop_progress);

  // Nothing lost or duplicated
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prop_conserve);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prop_written);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prop_no_excess);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prop_one_verdict);
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) prop_open[p]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) prop_alias[p]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) prop_column_past[p]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) prop_running[p]);
  end
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) prop_hit_entry[e]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) prop_hit_bound[e]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) prop_miss_zero[e]);
  end
`endif

endmodule
