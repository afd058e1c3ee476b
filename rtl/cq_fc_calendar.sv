// Forecast calendar of one port

module cq_fc_calendar
  import cq_pkg::*;
#(
    parameter int FORECAST_CHANNELS = 64,
    parameter int LIDX_W = 10,
    localparam int CH_W = $clog2(FORECAST_CHANNELS),
    localparam int ADDR_W = CH_W + FC_COLUMN_W
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_sweep_busy,
    input  logic         [           ADDR_W-1:0]             i_sweep_addr,
    input  logic                                             i_eng_en,
    input  logic         [           ADDR_W-1:0]             i_eng_addr,
    output logic                                             o_int_free,
    input  logic                                             i_int_en,
    input  logic                                             i_int_we,
    input  logic         [           ADDR_W-1:0]             i_int_addr,
    input  cq_fc_entry_t                                     i_int_wdata,
    output cq_fc_entry_t                                     o_rdata,
    input  logic                                             i_enable,
    input  logic                                             i_sync,
    input  logic         [      FRAME_NUM_W-1:0]             i_frame_number,
    input  logic                                             i_pass_start,
    input  logic                                             i_pass_end,
    input  logic         [      FRAME_NUM_W-1:0]             i_pass_frame,
    input  logic                                             i_bind_take,
    input  logic         [FORECAST_CHANNELS-1:0]             i_bind_seen,
    input  logic         [FORECAST_CHANNELS-1:0]             i_bind_same,
    input  logic         [FORECAST_CHANNELS-1:0][LIDX_W-1:0] i_bind_owner,
    input  logic                                             i_block_valid,
    input  logic         [             CH_W-1:0]             i_block_channel,
    output logic         [FORECAST_CHANNELS-1:0]             o_bind_valid,
    output logic         [FORECAST_CHANNELS-1:0][LIDX_W-1:0] o_bind_owner,
    output logic         [FORECAST_CHANNELS-1:0]             o_chan_pending,
    output logic         [       FC_COLUMNS-1:0]             o_col_pending,
    output logic                                             o_updating
);

  localparam int STEP_W = (CH_W > FC_COLUMN_W) ? CH_W : FC_COLUMN_W;
  localparam logic [STEP_W-1:0] LAST_CHANNEL = STEP_W'(FORECAST_CHANNELS - 1);
  localparam logic [STEP_W-1:0] LAST_COLUMN = STEP_W'(FC_COLUMNS - 1);

  // Binding table
  logic [FORECAST_CHANNELS-1:0] bind_valid_r;
  logic [FORECAST_CHANNELS-1:0][LIDX_W-1:0] bind_owner_r;

  // Pending clears
  logic [FORECAST_CHANNELS-1:0] chan_pending_r;
  logic [FORECAST_CHANNELS-1:0] chan_pending_nxt;
  logic [FC_COLUMNS-1:0] col_pending_r;
  logic [FC_COLUMNS-1:0] col_pending_nxt;
  logic [FC_COLUMNS-1:0] col_ready;
  logic [FORECAST_CHANNELS-1:0] chan_ready;
  logic [FORECAST_CHANNELS-1:0] chan_blocked;
  logic enable_r;
  logic disable_edge;

  // Running estimate pass and the column it holds back
  logic run_valid_r;
  logic [FRAME_NUM_W-1:0] run_frame_r;
  logic defer_valid_r;
  logic [FC_COLUMN_W-1:0] defer_col_r;
  logic defer_now;

  // Clear walker
  logic job_valid_r;
  logic job_column_r;
  logic [STEP_W-1:0] job_index_r;
  logic [STEP_W-1:0] job_step_r;
  logic job_write;
  logic job_last;
  logic [ADDR_W-1:0] job_addr;
  logic pick_column;
  logic pick_channel;
  logic [FC_COLUMN_W-1:0] pick_col_index;
  logic [CH_W-1:0] pick_chan_index;

  // RAM port
  logic ram_en;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  cq_fc_entry_t ram_wdata;

  // Detect the fall of the port's forecast enable
  assign disable_edge = enable_r & ~i_enable;
  assign o_updating = i_bind_take | disable_edge;

  // Hold back the column of a pass that overruns its sync
  // Both frames are compared with the counter before the pass start picks one, because the
  // pass start and end come late from the engines.
  assign defer_now = i_sync & ~i_pass_end & (i_pass_start ? (i_pass_frame == i_frame_number)
      : (run_valid_r & (run_frame_r == i_frame_number)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      run_valid_r <= 1'b0;
      run_frame_r <= '0;
      defer_valid_r <= 1'b0;
      defer_col_r <= '0;
    end else begin
      enable_r <= i_enable;
      if (i_pass_start) begin
        run_valid_r <= 1'b1;
        run_frame_r <= i_pass_frame;
      end else if (i_pass_end) begin
        run_valid_r <= 1'b0;
      end
      if (defer_now) begin
        defer_valid_r <= 1'b1;
        defer_col_r   <= i_frame_number[FC_COLUMN_W-1:0];
      end else if (i_pass_end) begin
        defer_valid_r <= 1'b0;
      end
    end
  end

  // Block the channel of the record being written
  always_comb begin
    chan_blocked = '0;
    chan_blocked[i_block_channel] = i_block_valid;
  end

  // Pick the next clear, columns first
  always_comb begin
    col_ready = col_pending_r;
    if (defer_valid_r) begin
      col_ready[defer_col_r] = 1'b0;
    end
    chan_ready = chan_pending_r & ~chan_blocked;
    pick_col_index = '0;
    for (int c = FC_COLUMNS - 1; c >= 0; c--) begin
      if (col_ready[c]) begin
        pick_col_index = FC_COLUMN_W'(c);
      end
    end
    pick_chan_index = '0;
    for (int ch = FORECAST_CHANNELS - 1; ch >= 0; ch--) begin
      if (chan_ready[ch]) begin
        pick_chan_index = CH_W'(ch);
      end
    end
    pick_column  = |col_ready;
    pick_channel = ~pick_column & (|chan_ready);
  end

  // Step the walker through one column or one channel
  assign job_write = job_valid_r & ~i_sweep_busy & ~i_eng_en;
  assign job_last = job_step_r == (job_column_r ? LAST_CHANNEL : LAST_COLUMN);
  assign job_addr = job_column_r ? {job_step_r[CH_W-1:0], job_index_r[FC_COLUMN_W-1:0]} :
      {job_index_r[CH_W-1:0], job_step_r[FC_COLUMN_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r  <= 1'b0;
      job_column_r <= 1'b0;
      job_index_r  <= '0;
      job_step_r   <= '0;
    end else if (job_valid_r) begin
      if (job_write) begin
        job_step_r <= job_step_r + 1'b1;
        if (job_last) begin
          job_valid_r <= 1'b0;
        end
      end
    end else if (!i_sweep_busy && (pick_column || pick_channel)) begin
      job_valid_r  <= 1'b1;
      job_column_r <= pick_column;
      job_index_r  <= pick_column ? STEP_W'(pick_col_index) : STEP_W'(pick_chan_index);
      job_step_r   <= '0;
    end
  end

  // Set and clear the pending bits, a new request winning over a finishing clear
  always_comb begin
    col_pending_nxt  = col_pending_r;
    chan_pending_nxt = chan_pending_r;
    if (job_write && job_last) begin
      if (job_column_r) begin
        col_pending_nxt[job_index_r[FC_COLUMN_W-1:0]] = 1'b0;
      end else begin
        chan_pending_nxt[job_index_r[CH_W-1:0]] = 1'b0;
      end
    end
    if (i_sync) begin
      col_pending_nxt[i_frame_number[FC_COLUMN_W-1:0]] = 1'b1;
    end
    if (i_bind_take) begin
      chan_pending_nxt = chan_pending_nxt | (bind_valid_r & ~i_bind_same);
    end
    if (disable_edge) begin
      chan_pending_nxt = '1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_pending_r  <= '0;
      chan_pending_r <= '0;
    end else begin
      col_pending_r  <= col_pending_nxt;
      chan_pending_r <= chan_pending_nxt;
    end
  end

  // Take the bindings of a finished estimate pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bind_valid_r <= '0;
      bind_owner_r <= '0;
    end else if (i_bind_take) begin
      bind_valid_r <= i_bind_seen;
      bind_owner_r <= i_bind_owner;
    end
  end

  // Serve the sweep, the engine, the walker and the intake in that order
  assign o_int_free = ~i_sweep_busy & ~i_eng_en & ~job_valid_r;

  always_comb begin
    ram_en = 1'b1;
    ram_we = 1'b1;
    ram_addr = i_int_addr;
    ram_wdata = i_int_wdata;
    if (i_sweep_busy) begin
      ram_addr  = i_sweep_addr;
      ram_wdata = '0;
    end else if (i_eng_en) begin
      ram_we   = 1'b0;
      ram_addr = i_eng_addr;
    end else if (job_valid_r) begin
      ram_addr  = job_addr;
      ram_wdata = '0;
    end else begin
      ram_en = i_int_en;
      ram_we = i_int_we;
    end
  end

  cq_ram_1rw #(
      .DEPTH(FORECAST_CHANNELS * FC_COLUMNS),
      .WIDTH(FC_ENTRY_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(o_rdata)
  );

  assign o_bind_valid   = bind_valid_r;
  assign o_bind_owner   = bind_owner_r;
  assign o_chan_pending = chan_pending_r;
  assign o_col_pending  = col_pending_r;

`ifndef SYNTHESIS
  // One access per clock cycle: the intake only when the port is free
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_int_en |-> o_int_free);

  // No engine read during the sweep
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_busy |-> !i_eng_en);

  // The walker never clears the channel of the record being written
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_write && !job_column_r && i_block_valid |->
      job_index_r[CH_W-1:0] != i_block_channel);

  // The walker never clears a held back column
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_write && job_column_r && defer_valid_r |->
      job_index_r[FC_COLUMN_W-1:0] != defer_col_r);

  // A clear job keeps its pending bit set until it ends
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_valid_r && job_column_r |-> col_pending_r[job_index_r[FC_COLUMN_W-1:0]]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_valid_r && !job_column_r |-> chan_pending_r[job_index_r[CH_W-1:0]]);

  // Pass start and end never meet
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pass_start && i_pass_end));

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_int_en, i_eng_en, i_sync, i_pass_start, i_pass_end, i_bind_take, i_enable}
  ));
`endif

endmodule
