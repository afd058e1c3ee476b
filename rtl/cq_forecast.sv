// Forecast unit

module cq_forecast
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int NUM_PORTS = 8,
    parameter int TCONTS_PER_PORT = 1024,
    parameter int FORECAST_CHANNELS = forecast_channels(VARIANT)
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    output logic                                               o_init_done,
    input  logic                                               i_fc_valid,
    output logic                                               o_fc_ready,
    input  logic          [      PORT_W-1:0]                   i_fc_port,
    input  logic          [FC_CHANNEL_W-1:0]                   i_fc_channel,
    input  logic          [   FC_SLOT_W-1:0]                   i_fc_slot,
    input  logic          [  FC_BYTES_W-1:0]                   i_fc_bytes,
    input  cq_fc_cfg_t    [   NUM_PORTS-1:0]                   i_cfg,
    input  logic          [   NUM_PORTS-1:0]                   i_sync,
    input  logic          [   NUM_PORTS-1:0][ FRAME_NUM_W-1:0] i_frame_number,
    input  logic          [             1:0]                   i_rd_valid,
    input  logic          [             1:0][      PORT_W-1:0] i_rd_port,
    input  logic          [             1:0][FC_CHANNEL_W-1:0] i_rd_channel,
    input  logic          [             1:0][     LOCAL_W-1:0] i_rd_index,
    input  logic          [             1:0][ FRAME_NUM_W-1:0] i_rd_frame,
    output logic          [             1:0]                   o_rd_hit,
    output logic          [             1:0][      UNIT_W-1:0] o_rd_units,
    input  logic          [             1:0]                   i_pass_start,
    input  logic          [             1:0]                   i_pass_end,
    input  logic          [             1:0][      PORT_W-1:0] i_pass_port,
    input  logic          [             1:0][ FRAME_NUM_W-1:0] i_pass_frame,
    output cq_fc_events_t [   NUM_PORTS-1:0]                   o_events
);

  localparam int ENGINES = 2;
  localparam int CH_W = $clog2(FORECAST_CHANNELS);
  localparam int LIDX_W = $clog2(TCONTS_PER_PORT);
  localparam int ADDR_W = CH_W + FC_COLUMN_W;
  localparam int DEPTH = FORECAST_CHANNELS * FC_COLUMNS;

  if (FORECAST_CHANNELS < 2 || FORECAST_CHANNELS > 64 ||
      (FORECAST_CHANNELS & (FORECAST_CHANNELS - 1)) != 0) begin : g_channels_check
    $error("cq_forecast needs FORECAST_CHANNELS a power of two from 2 to 64");
  end

  // Init sweep
  logic sweep_busy;
  logic [ADDR_W-1:0] sweep_addr;

  // Engine reads, stage 1: the RAM access and the table lookups
  logic [ENGINES-1:0] rd1_valid_r;
  logic [ENGINES-1:0][PORT_W-1:0] rd1_port_r;
  logic [ENGINES-1:0][FC_CHANNEL_W-1:0] rd1_channel_r;
  logic [ENGINES-1:0][LOCAL_W-1:0] rd1_index_r;
  logic [ENGINES-1:0][FRAME_NUM_W-1:0] rd1_frame_r;
  logic [ENGINES-1:0] rd1_ok;
  logic [ENGINES-1:0] rd1_owned;
  logic [ENGINES-1:0] rd1_bound;

  // Engine reads, stages 2 and 3, and the answer
  logic [ENGINES-1:0] rd2_valid_r;
  logic [ENGINES-1:0] rd2_ok_r;
  logic [ENGINES-1:0][PORT_W-1:0] rd2_port_r;
  logic [ENGINES-1:0][FRAME_NUM_W-1:0] rd2_frame_r;
  logic [ENGINES-1:0] rd3_valid_r;
  logic [ENGINES-1:0] rd3_ok_r;
  logic [ENGINES-1:0][PORT_W-1:0] rd3_port_r;
  logic [ENGINES-1:0][FRAME_NUM_W-1:0] rd3_frame_r;
  cq_fc_entry_t [ENGINES-1:0] rd3_entry;
  logic [ENGINES-1:0] hit_r;
  logic [ENGINES-1:0][UNIT_W-1:0] units_r;

  // Bindings read by each engine's running pass
  logic [ENGINES-1:0] pass_start_r;
  logic [ENGINES-1:0] pass_end_r;
  logic [ENGINES-1:0][PORT_W-1:0] pass_port_r;
  logic [ENGINES-1:0][FORECAST_CHANNELS-1:0] seen_r;
  logic [ENGINES-1:0][FORECAST_CHANNELS-1:0] same_r;
  logic [ENGINES-1:0][FORECAST_CHANNELS-1:0][LIDX_W-1:0] owner_r;

  // Per-port views
  logic [NUM_PORTS-1:0] eng_en;
  logic [NUM_PORTS-1:0][ADDR_W-1:0] eng_addr;
  logic [NUM_PORTS-1:0] pass_start_p;
  logic [NUM_PORTS-1:0] pass_end_p;
  logic [NUM_PORTS-1:0][FRAME_NUM_W-1:0] pass_frame_p;
  logic [NUM_PORTS-1:0] bind_take;
  logic [NUM_PORTS-1:0][FORECAST_CHANNELS-1:0] bind_seen;
  logic [NUM_PORTS-1:0][FORECAST_CHANNELS-1:0] bind_same;
  logic [NUM_PORTS-1:0][FORECAST_CHANNELS-1:0][LIDX_W-1:0] bind_owner;
  logic [NUM_PORTS-1:0][FORECAST_CHANNELS-1:0] bind_valid;
  logic [NUM_PORTS-1:0][FORECAST_CHANNELS-1:0][LIDX_W-1:0] table_owner;
  logic [NUM_PORTS-1:0][FORECAST_CHANNELS-1:0] chan_pending;
  logic [NUM_PORTS-1:0][FC_COLUMNS-1:0] col_pending;
  logic [NUM_PORTS-1:0] updating;
  logic [NUM_PORTS-1:0] int_free;
  logic [NUM_PORTS-1:0] int_en;
  logic int_we;
  logic [ADDR_W-1:0] int_addr;
  cq_fc_entry_t int_wdata;
  cq_fc_entry_t [NUM_PORTS-1:0] rdata;
  logic [NUM_PORTS-1:0] block_valid;
  logic [CH_W-1:0] block_channel;
  logic [NUM_PORTS-1:0] sync_taken;
  cq_fc_cfg_t [NUM_PORTS-1:0] cfg_r;

  // Clear every entry of every port in parallel after reset
  cq_init_sweep #(
      .DEPTH(DEPTH)
  ) u_sweep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_busy (sweep_busy),
      .o_addr (sweep_addr)
  );

  assign o_init_done = ~sweep_busy;

  // Ignore syncs until the sweep ends
  assign sync_taken  = i_sync & {NUM_PORTS{~sweep_busy}};

  // Register the per-port parameters, a change applying one clock cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else begin
      cfg_r <= i_cfg;
    end
  end

  // Register the engine reads and pass marks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd1_valid_r  <= '0;
      pass_start_r <= '0;
      pass_end_r   <= '0;
    end else begin
      rd1_valid_r  <= i_rd_valid;
      pass_start_r <= i_pass_start;
      pass_end_r   <= i_pass_end;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      rd1_port_r[e] <= i_rd_port[e];
      rd1_channel_r[e] <= i_rd_channel[e];
      rd1_index_r[e] <= i_rd_index[e];
      rd1_frame_r[e] <= i_rd_frame[e];
      pass_port_r[e] <= i_pass_port[e];
    end
  end

  // Look up the binding and the clears of the read's port and channel
  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      logic enable;
      logic valid;
      logic pending;
      logic [LIDX_W-1:0] owner;
      enable  = 1'b0;
      valid   = 1'b0;
      pending = 1'b0;
      owner   = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rd1_port_r[e] == PORT_W'(p)) begin
          enable  = cfg_r[p].enable;
          valid   = bind_valid[p][rd1_channel_r[e][CH_W-1:0]];
          pending = chan_pending[p][rd1_channel_r[e][CH_W-1:0]];
          owner   = table_owner[p][rd1_channel_r[e][CH_W-1:0]];
        end
      end
      rd1_bound[e] = ({1'b0, rd1_port_r[e]} < (PORT_W + 1)'(NUM_PORTS)) &
          ({1'b0, rd1_channel_r[e]} < (FC_CHANNEL_W + 1)'(FORECAST_CHANNELS));
      rd1_owned[e] = valid & (LOCAL_W'(owner) == rd1_index_r[e]);
      rd1_ok[e] = rd1_bound[e] & enable & rd1_owned[e] & ~pending;
    end
  end

  // Route each engine read to its port's RAM
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      eng_en[p] = 1'b0;
      eng_addr[p] = '0;
      pass_start_p[p] = 1'b0;
      pass_end_p[p] = 1'b0;
      pass_frame_p[p] = '0;
      bind_take[p] = 1'b0;
      bind_seen[p] = '0;
      bind_same[p] = '0;
      bind_owner[p] = '0;
      for (int e = 0; e < ENGINES; e++) begin
        if (rd1_valid_r[e] && rd1_bound[e] && (rd1_port_r[e] == PORT_W'(p))) begin
          eng_en[p]   = 1'b1;
          eng_addr[p] = {rd1_channel_r[e][CH_W-1:0], rd1_frame_r[e][FC_COLUMN_W-1:0]};
        end
        if (i_pass_start[e] && (i_pass_port[e] == PORT_W'(p))) begin
          pass_start_p[p] = 1'b1;
          pass_frame_p[p] = i_pass_frame[e];
        end
        if (i_pass_end[e] && (i_pass_port[e] == PORT_W'(p))) begin
          pass_end_p[p] = 1'b1;
        end
        if (pass_end_r[e] && (pass_port_r[e] == PORT_W'(p))) begin
          bind_take[p]  = 1'b1;
          bind_seen[p]  = seen_r[e];
          bind_same[p]  = same_r[e];
          bind_owner[p] = owner_r[e];
        end
      end
    end
  end

  // Collect the pass's bindings, starting afresh at its first read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
      same_r <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (pass_start_r[e]) begin
          seen_r[e] <= '0;
          same_r[e] <= '0;
        end
        if (rd1_valid_r[e] && rd1_bound[e]) begin
          seen_r[e][rd1_channel_r[e][CH_W-1:0]] <= 1'b1;
          same_r[e][rd1_channel_r[e][CH_W-1:0]] <= rd1_owned[e];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      if (rd1_valid_r[e] && rd1_bound[e]) begin
        owner_r[e][rd1_channel_r[e][CH_W-1:0]] <= rd1_index_r[e][LIDX_W-1:0];
      end
    end
  end

  // Carry the read to the RAM data and answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd2_valid_r <= '0;
      rd3_valid_r <= '0;
      hit_r <= '0;
      units_r <= '0;
    end else begin
      rd2_valid_r <= rd1_valid_r;
      rd3_valid_r <= rd2_valid_r;
      for (int e = 0; e < ENGINES; e++) begin
        hit_r[e] <= rd3_valid_r[e] & rd3_ok_r[e] & rd3_entry[e].valid &
            (rd3_entry[e].frame == rd3_frame_r[e]);
        units_r[e] <= (rd3_valid_r[e] && rd3_ok_r[e] && rd3_entry[e].valid &&
            (rd3_entry[e].frame == rd3_frame_r[e])) ? rd3_entry[e].amount : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rd2_ok_r <= rd1_ok;
    rd2_port_r <= rd1_port_r;
    rd2_frame_r <= rd1_frame_r;
    rd3_ok_r <= rd2_ok_r;
    rd3_port_r <= rd2_port_r;
    rd3_frame_r <= rd2_frame_r;
  end

  // Select the answering port's RAM data
  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      rd3_entry[e] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rd3_port_r[e] == PORT_W'(p)) begin
          rd3_entry[e] = rdata[p];
        end
      end
    end
  end

  assign o_rd_hit   = hit_r;
  assign o_rd_units = units_r;

  // Intake and share pipeline
  cq_fc_intake #(
      .VARIANT(VARIANT),
      .NUM_PORTS(NUM_PORTS),
      .FORECAST_CHANNELS(FORECAST_CHANNELS)
  ) u_intake (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (o_init_done),
      .i_fc_valid     (i_fc_valid),
      .o_fc_ready     (o_fc_ready),
      .i_fc_port      (i_fc_port),
      .i_fc_channel   (i_fc_channel),
      .i_fc_slot      (i_fc_slot),
      .i_fc_bytes     (i_fc_bytes),
      .i_cfg          (cfg_r),
      .i_sync         (i_sync),
      .i_frame_number (i_frame_number),
      .i_bind_valid   (bind_valid),
      .i_chan_pending (chan_pending),
      .i_col_pending  (col_pending),
      .i_updating     (updating),
      .i_free         (int_free),
      .i_rdata        (rdata),
      .o_ram_en       (int_en),
      .o_ram_we       (int_we),
      .o_ram_addr     (int_addr),
      .o_ram_wdata    (int_wdata),
      .o_block_valid  (block_valid),
      .o_block_channel(block_channel),
      .o_events       (o_events)
  );

  // Calendar of each port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    cq_fc_calendar #(
        .FORECAST_CHANNELS(FORECAST_CHANNELS),
        .LIDX_W(LIDX_W)
    ) u_calendar (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_sweep_busy   (sweep_busy),
        .i_sweep_addr   (sweep_addr),
        .i_eng_en       (eng_en[p]),
        .i_eng_addr     (eng_addr[p]),
        .o_int_free     (int_free[p]),
        .i_int_en       (int_en[p]),
        .i_int_we       (int_we),
        .i_int_addr     (int_addr),
        .i_int_wdata    (int_wdata),
        .o_rdata        (rdata[p]),
        .i_enable       (cfg_r[p].enable),
        .i_sync         (sync_taken[p]),
        .i_frame_number (i_frame_number[p]),
        .i_pass_start   (pass_start_p[p]),
        .i_pass_end     (pass_end_p[p]),
        .i_pass_frame   (pass_frame_p[p]),
        .i_bind_take    (bind_take[p]),
        .i_bind_seen    (bind_seen[p]),
        .i_bind_same    (bind_same[p]),
        .i_bind_owner   (bind_owner[p]),
        .i_block_valid  (block_valid[p]),
        .i_block_channel(block_channel),
        .o_bind_valid   (bind_valid[p]),
        .o_bind_owner   (table_owner[p]),
        .o_chan_pending (chan_pending[p]),
        .o_col_pending  (col_pending[p]),
        .o_updating     (updating[p])
    );
  end

`ifndef SYNTHESIS
  // The two engines never read one port's calendar in one clock cycle
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(rd1_valid_r[0] && rd1_valid_r[1] && rd1_bound[0] && rd1_bound[1] &&
          rd1_port_r[0] == PORT_W'(p) && rd1_port_r[1] == PORT_W'(p)));
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_check
    // Exactly FC_READ_LATENCY clock cycles from read to answer
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_hit[e] |-> $past(
        i_rd_valid[e], FC_READ_LATENCY
    ));

    // No units without a hit
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_rd_hit[e] |-> o_rd_units[e] == '0);

    // No read during the init sweep
    assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_busy |-> !i_rd_valid[e]);

    // Pass marks come one at a time
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pass_start[e] && i_pass_end[e]));

    // No unknown control
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
        {i_rd_valid[e], i_pass_start[e], i_pass_end[e]}
    ));
  end

  // The sweep ends once
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_init_done |=> o_init_done);
`endif

endmodule
