// Forecast record intake and share pipeline

module cq_fc_intake
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int NUM_PORTS = 8,
    parameter int FORECAST_CHANNELS = 64,
    localparam int CH_W = $clog2(FORECAST_CHANNELS),
    localparam int ADDR_W = CH_W + FC_COLUMN_W
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  logic                                                    i_init_done,
    input  logic                                                    i_fc_valid,
    output logic                                                    o_fc_ready,
    input  logic          [      PORT_W-1:0]                        i_fc_port,
    input  logic          [FC_CHANNEL_W-1:0]                        i_fc_channel,
    input  logic          [   FC_SLOT_W-1:0]                        i_fc_slot,
    input  logic          [  FC_BYTES_W-1:0]                        i_fc_bytes,
    input  cq_fc_cfg_t    [   NUM_PORTS-1:0]                        i_cfg,
    input  logic          [   NUM_PORTS-1:0]                        i_sync,
    input  logic          [   NUM_PORTS-1:0][      FRAME_NUM_W-1:0] i_frame_number,
    input  logic          [   NUM_PORTS-1:0][FORECAST_CHANNELS-1:0] i_bind_valid,
    input  logic          [   NUM_PORTS-1:0][FORECAST_CHANNELS-1:0] i_chan_pending,
    input  logic          [   NUM_PORTS-1:0][       FC_COLUMNS-1:0] i_col_pending,
    input  logic          [   NUM_PORTS-1:0]                        i_updating,
    input  logic          [   NUM_PORTS-1:0]                        i_free,
    input  cq_fc_entry_t  [   NUM_PORTS-1:0]                        i_rdata,
    output logic          [   NUM_PORTS-1:0]                        o_ram_en,
    output logic                                                    o_ram_we,
    output logic          [      ADDR_W-1:0]                        o_ram_addr,
    output cq_fc_entry_t                                            o_ram_wdata,
    output logic          [   NUM_PORTS-1:0]                        o_block_valid,
    output logic          [        CH_W-1:0]                        o_block_channel,
    output cq_fc_events_t [   NUM_PORTS-1:0]                        o_events
);

  localparam int RECORD_W = PORT_W + FC_CHANNEL_W + FC_SLOT_W + FC_BYTES_W;
  localparam int SHARE_W = FC_BYTES_W + 2;
  localparam int K_W = 4;
  localparam int IN_FLIGHT_MAX = 2;
  localparam int FIFO_COUNT_W = $clog2(FC_QUEUE_DEPTH + 1);
  localparam logic [UNIT_W-1:0] UNITS_MAX = '1;
  localparam logic [FRAME_NUM_W-1:0] OPEN_LAST = FRAME_NUM_W'(FC_COLUMNS - 1);
  localparam logic [FRAME_NUM_W-1:0] LATE_LIMIT = FRAME_NUM_W'(4);

  if (FC_COLUMNS != 2 ** FC_COLUMN_W || K_W > FC_COLUMN_W) begin : g_open_check
    $error("cq_fc_intake tests a share's frame open on the column bits of its distance");
  end

  // One record as queued
  typedef struct packed {
    logic [PORT_W-1:0]       port;
    logic [FC_CHANNEL_W-1:0] channel;
    logic [FC_SLOT_W-1:0]    slot;
    logic [FC_BYTES_W-1:0]   bytes;
  } record_t;

  // One share between its read and its write
  typedef struct packed {
    logic [K_W-1:0]         k;
    logic [FRAME_NUM_W-1:0] frame;
    logic [FRAME_NUM_W-1:0] target;
    cq_fc_entry_t           entry;
  } share_t;

  // Queue
  record_t fifo_in;
  record_t head;
  logic fifo_full;
  logic fifo_empty;
  logic fifo_pop;
  logic push;
  logic [FIFO_COUNT_W-1:0] fifo_count;

  // Record under check and in flight
  record_t rec_r;
  logic check_a_r;
  logic check_b_r;
  logic flight_r;
  logic idle;
  logic port_ok;
  logic [CH_W-1:0] rec_channel;

  // Check stage A: per-port parameters and the shares' figures
  cq_fc_cfg_t cfg_a;
  logic bind_a;
  logic pending_a;
  logic updating_a;
  logic [FC_BYTES_W-1:0] units_a;
  logic [FC_BYTES_W-1:0] units_base_a;
  logic [2:0] units_rest_a;
  logic [FRAME_NUM_W-1:0] first_a;
  logic [3:0] length_a;
  logic [SHARE_W-1:0] share_first_wide;
  logic [SHARE_W-1:0] share_other_wide;
  logic [FC_BYTES_W-1:0] units_base_r;
  logic [2:0] units_rest_r;
  logic [UNIT_W-1:0] overhead_r;

  // Check stage B registers
  logic enable_b_r;
  logic bound_b_r;
  logic pending_b_r;
  logic updating_b_r;
  logic [FRAME_NUM_W-1:0] first_r;
  logic [3:0] length_r;
  logic [UNIT_W-1:0] share_first_r;
  logic [UNIT_W-1:0] share_other_r;
  logic [FRAME_NUM_W-1:0] last_b;
  logic too_old;
  logic beyond;
  logic accept;
  logic retry;

  // Frame counter of the record's port, a sync in this clock cycle counting first
  logic [NUM_PORTS-1:0] rec_select_r;
  logic [FRAME_NUM_W-1:0] rec_count_r;
  logic [FRAME_NUM_W-1:0] frame_in;
  logic sync_p;
  logic [FRAME_NUM_W-1:0] counter;
  logic [FC_COLUMN_W-1:0] late_col_r;
  logic [FRAME_NUM_W-1:0] first_distance_r;
  logic [FC_COLUMN_W:0] issue_distance_low;
  logic issue_open;
  logic decide_b;
  logic write_ok;
  logic [FC_COLUMNS-1:0] col_pending_p;
  logic free_p;
  cq_fc_entry_t rdata_p;

  // Share pipeline
  logic [K_W-1:0] next_k_r;
  logic [K_W-1:0] written_r;
  logic [1:0] in_flight;
  logic [FRAME_NUM_W-1:0] issue_frame_r;
  logic [FRAME_NUM_W-1:0] issue_target;
  logic issue_col_pending;
  logic issue;
  logic read_d1_r;
  logic read_d2_r;
  share_t read_d1_share_r;
  share_t read_d2_share_r;
  logic [IN_FLIGHT_MAX-1:0] wq_valid_r;
  share_t wq_r[IN_FLIGHT_MAX];
  logic stale_d2_r;
  logic [IN_FLIGHT_MAX-1:0] wq_stale_r;
  logic pushed_stale;
  logic write_try;
  logic write_now;
  logic replay;
  logic push_wq;
  logic pop_wq;
  logic last_write_valid_r;
  logic [FC_COLUMN_W-1:0] last_write_col_r;
  cq_fc_entry_t last_write_entry_r;
  logic [UNIT_W-1:0] sum_ram;
  logic [UNIT_W-1:0] sum_last;
  logic [UNIT_W-1:0] sum_first;
  logic [UNIT_W-1:0] sum_second;
  share_t pushed;
  logic record_done;

  // Events
  cq_fc_events_t [NUM_PORTS-1:0] events_nxt;
  cq_fc_events_t [NUM_PORTS-1:0] events_r;

  // Check the first frame against the counter
  function automatic logic old_frame(input logic [FRAME_NUM_W-1:0] frame,
                                     input logic [FRAME_NUM_W-1:0] count);
    logic [FRAME_NUM_W-1:0] distance;
    distance = frame - count;
    return distance[FRAME_NUM_W-1] & ((-distance) > LATE_LIMIT);
  endfunction

  // Check the last frame against the horizon
  function automatic logic far_frame(input logic [FRAME_NUM_W-1:0] frame,
                                     input logic [FRAME_NUM_W-1:0] count);
    logic [FRAME_NUM_W-1:0] distance;
    distance = frame - count;
    return ~distance[FRAME_NUM_W-1] & (distance > OPEN_LAST);
  endfunction

  // Place a share against the counter: open frames keep theirs, others go to c + 1
  function automatic logic [FRAME_NUM_W-1:0] place(input logic [FRAME_NUM_W-1:0] frame,
                                                   input logic [FRAME_NUM_W-1:0] count);
    logic [FRAME_NUM_W-1:0] distance;
    distance = frame - count;
    return ((distance != '0) && (distance <= OPEN_LAST)) ? frame : count + 1'b1;
  endfunction

  // Add a share to an entry that holds its frame, or start the entry afresh
  function automatic logic [UNIT_W-1:0] add_share(input cq_fc_entry_t entry,
                                                  input logic [FRAME_NUM_W-1:0] target,
                                                  input logic [UNIT_W-1:0] amount);
    logic [UNIT_W:0] sum;
    sum = {1'b0, amount} + ((entry.valid && (entry.frame == target)) ? {1'b0, entry.amount} : '0);
    return sum[UNIT_W] ? UNITS_MAX : sum[UNIT_W-1:0];
  endfunction

  // Saturate a wide share to the unit width
  function automatic logic [UNIT_W-1:0] saturate(input logic [SHARE_W-1:0] value);
    return (value[SHARE_W-1:UNIT_W] != '0) ? UNITS_MAX : value[UNIT_W-1:0];
  endfunction

  // Queue records in arrival order
  assign o_fc_ready = i_init_done & ~fifo_full;
  assign push = i_fc_valid & o_fc_ready;
  assign fifo_in = '{
          port: i_fc_port,
          channel: i_fc_channel,
          slot: i_fc_slot,
          bytes: i_fc_bytes
      };

  cq_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(FC_QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (fifo_in),
      .o_full (fifo_full),
      .i_pop  (fifo_pop),
      .o_data (head),
      .o_empty(fifo_empty),
      .o_count(fifo_count)
  );

  // Take the head once the previous record is written
  assign idle = ~check_a_r & ~check_b_r & ~flight_r;
  assign fifo_pop = idle & ~fifo_empty;
  assign port_ok = {1'b0, rec_r.port} < (PORT_W + 1)'(NUM_PORTS);
  assign rec_channel = rec_r.channel[CH_W-1:0];

  // Select the record's port
  always_comb begin
    cfg_a = '0;
    bind_a = 1'b0;
    pending_a = 1'b0;
    updating_a = 1'b0;
    sync_p = 1'b0;
    frame_in = '0;
    col_pending_p = '0;
    free_p = 1'b0;
    rdata_p = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg_a = cfg_a | (i_cfg[p] & {$bits(cq_fc_cfg_t) {rec_select_r[p]}});
      bind_a = bind_a | (i_bind_valid[p][rec_channel] & rec_select_r[p]);
      pending_a = pending_a | (i_chan_pending[p][rec_channel] & rec_select_r[p]);
      updating_a = updating_a | (i_updating[p] & rec_select_r[p]);
      sync_p = sync_p | (i_sync[p] & rec_select_r[p]);
      frame_in = frame_in | (i_frame_number[p] & {FRAME_NUM_W{rec_select_r[p]}});
      col_pending_p = col_pending_p | (i_col_pending[p] & {FC_COLUMNS{rec_select_r[p]}});
      free_p = free_p | (i_free[p] & rec_select_r[p]);
      rdata_p = rdata_p | (i_rdata[p] & {FC_ENTRY_W{rec_select_r[p]}});
    end
    if ({1'b0, rec_r.channel} >= (FC_CHANNEL_W + 1)'(FORECAST_CHANNELS)) begin
      bind_a = 1'b0;
    end
  end

  // Follow the record's port counter, which moves in the clock cycle after its sync; the
  // view is right from check stage B on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_count_r <= '0;
      late_col_r  <= '0;
    end else begin
      rec_count_r <= frame_in + FRAME_NUM_W'(sync_p);
      late_col_r  <= FC_COLUMN_W'(frame_in + FRAME_NUM_W'(sync_p) + 1'b1);
    end
  end

  // Keep the first frame's distance from the counter view beside it
  // The first frame holds still while a record's shares are issued, so the distance of a share's
  // frame is this distance plus the share's index, and the counter subtract stays off the path
  // to the issue enable.
  always_ff @(posedge i_clk) begin
    first_distance_r <= first_r - frame_in - FRAME_NUM_W'(sync_p);
  end

  // Leave the calendar alone in a clock cycle with a sync of the record's port, so that every
  // placement sees the counter after the sync and the live sync only gates the RAM enable
  assign counter = rec_count_r;

  // Form the slot's first frame and its shares
  always_comb begin
    case (VARIANT)
      VARIANT_GPON: units_a = rec_r.bytes;
      VARIANT_50G: units_a = FC_BYTES_W'(({4'b0000, rec_r.bytes} + (FC_BYTES_W + 4)'(15)) >> 4);
      default: units_a = FC_BYTES_W'(({2'b00, rec_r.bytes} + (FC_BYTES_W + 2)'(3)) >> 2);
    endcase
    units_base_a = units_a >> cfg_a.slot_log2;
    units_rest_a = units_a[2:0] & ((3'b001 << cfg_a.slot_log2) - 3'b001);
    first_a = cfg_a.epoch + (rec_r.slot << cfg_a.slot_log2);
    length_a = 4'b0001 << cfg_a.slot_log2;
  end

  always_ff @(posedge i_clk) begin
    if (check_a_r) begin
      enable_b_r <= cfg_a.enable;
      bound_b_r <= bind_a;
      pending_b_r <= pending_a;
      updating_b_r <= updating_a;
      first_r <= first_a;
      length_r <= length_a;
      units_base_r <= units_base_a;
      units_rest_r <= units_rest_a;
      overhead_r <= cfg_a.overhead;
    end
  end

  // Add the overhead to the shares while the record is checked
  assign share_first_wide = SHARE_W'(units_base_r) + SHARE_W'(units_rest_r) + SHARE_W'(overhead_r);
  assign share_other_wide = SHARE_W'(units_base_r) + SHARE_W'(overhead_r);

  always_ff @(posedge i_clk) begin
    if (check_b_r) begin
      share_first_r <= saturate(share_first_wide);
      share_other_r <= saturate(share_other_wide);
    end
  end

  // Check the record in the spec's order; a binding change under the check retries it
  assign last_b = first_r + FRAME_NUM_W'(length_r) - 1'b1;
  assign too_old = old_frame(first_r, counter);
  assign beyond = far_frame(last_b, counter);
  assign decide_b = check_b_r & ~sync_p;
  assign retry = decide_b & (updating_b_r | (enable_b_r & bound_b_r & pending_b_r));
  assign accept = decide_b & ~retry & enable_b_r & bound_b_r & ~too_old & ~beyond;

  always_ff @(posedge i_clk) begin
    if (fifo_pop) begin
      rec_r <= head;
    end
  end

  // Decode the record's port once
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_select_r <= '0;
    end else if (fifo_pop) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        rec_select_r[p] <= head.port == PORT_W'(p);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_a_r <= 1'b0;
      check_b_r <= 1'b0;
      flight_r  <= 1'b0;
    end else begin
      check_a_r <= fifo_pop | retry;
      check_b_r <= (check_a_r & port_ok) | (check_b_r & sync_p);
      if (accept) begin
        flight_r <= 1'b1;
      end else if (record_done) begin
        flight_r <= 1'b0;
      end
    end
  end

  // Issue share reads, at most two shares between read and write
  assign in_flight = 2'(read_d1_r) + 2'(read_d2_r) + 2'(wq_valid_r[0]) + 2'(wq_valid_r[1]);
  assign issue_target = place(issue_frame_r, counter);

  // Find whether the share's frame is open
  // A frame is open at a distance of 1 to 31, so only the low five bits of the distance are
  // added; the upper bits of the first frame's distance must then be all zeros, or all ones with
  // a carry out of the low bits.
  assign issue_distance_low = {1'b0, first_distance_r[FC_COLUMN_W-1:0]}
      + (FC_COLUMN_W + 1)'(next_k_r);
  assign issue_open = (issue_distance_low[FC_COLUMN_W-1:0] != '0)
      && (issue_distance_low[FC_COLUMN_W] ? (&first_distance_r[FRAME_NUM_W-1:FC_COLUMN_W])
      : (first_distance_r[FRAME_NUM_W-1:FC_COLUMN_W] == '0));

  // Look both candidate columns up before the placement compare picks one, which keeps the
  // column mux off the path from the counter to the issue enable
  assign issue_col_pending = issue_open ? col_pending_p[issue_frame_r[FC_COLUMN_W-1:0]]
      : col_pending_p[late_col_r];
  assign issue = flight_r & (next_k_r < length_r) & (in_flight < 2'(IN_FLIGHT_MAX)) & free_p &
      ~write_try & ~issue_col_pending & ~sync_p;

  // Write the oldest share if its placement still holds, else replay from it
  // A share whose port has synced since its read was placed against an older counter. It is
  // replayed even where the new counter places it alike, which keeps the counter compare off
  // the path to the write queue's enable.
  assign write_ok = ~wq_stale_r[0];
  assign write_try = wq_valid_r[0] & free_p;
  assign write_now = write_try & ~sync_p & write_ok;
  assign replay = write_try & ~sync_p & ~write_ok;
  assign pop_wq = write_now;
  assign record_done = pop_wq & (written_r + 1'b1 == length_r);

  // Add the share to the RAM entry and to each write the read did not see, then pick the
  // youngest of those writes to the same entry
  assign sum_ram = add_share(rdata_p, read_d2_share_r.target, read_d2_share_r.entry.amount);
  assign sum_last = add_share(
      last_write_entry_r, read_d2_share_r.target, read_d2_share_r.entry.amount
  );
  assign sum_first = add_share(wq_r[0].entry, read_d2_share_r.target, read_d2_share_r.entry.amount);
  assign sum_second = add_share(
      wq_r[1].entry, read_d2_share_r.target, read_d2_share_r.entry.amount
  );

  always_comb begin
    pushed = read_d2_share_r;
    pushed.entry.valid = 1'b1;
    pushed.entry.frame = read_d2_share_r.target;
    pushed.entry.amount = sum_ram;
    if (last_write_valid_r && (last_write_col_r == read_d2_share_r.target[FC_COLUMN_W-1:0])) begin
      pushed.entry.amount = sum_last;
    end
    if (wq_valid_r[0] && (wq_r[0].target[FC_COLUMN_W-1:0] ==
        read_d2_share_r.target[FC_COLUMN_W-1:0])) begin
      pushed.entry.amount = sum_first;
    end
    if (wq_valid_r[1] && (wq_r[1].target[FC_COLUMN_W-1:0] ==
        read_d2_share_r.target[FC_COLUMN_W-1:0])) begin
      pushed.entry.amount = sum_second;
    end
  end

  assign push_wq = read_d2_r & ~replay;
  assign pushed_stale = stale_d2_r | sync_p;

  // Mark shares in flight across a sync of their port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_d2_r <= 1'b0;
      wq_stale_r <= '0;
    end else begin
      stale_d2_r <= sync_p;
      case ({
        push_wq, pop_wq
      })
        2'b10:
        wq_stale_r <= wq_valid_r[0] ? {pushed_stale, wq_stale_r[0] | sync_p}
            : {wq_stale_r[1] | sync_p, pushed_stale};
        2'b01: wq_stale_r <= {1'b0, wq_stale_r[1] | sync_p};
        2'b11:
        wq_stale_r <= wq_valid_r[1] ? {pushed_stale, wq_stale_r[1] | sync_p} : {1'b0, pushed_stale};
        default: wq_stale_r <= wq_stale_r | {IN_FLIGHT_MAX{sync_p}};
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_k_r <= '0;
      written_r <= '0;
      read_d1_r <= 1'b0;
      read_d2_r <= 1'b0;
      wq_valid_r <= '0;
      last_write_valid_r <= 1'b0;
    end else begin
      last_write_valid_r <= write_now;
      if (accept) begin
        next_k_r <= '0;
        issue_frame_r <= first_r;
        written_r <= '0;
      end
      if (replay) begin
        next_k_r <= wq_r[0].k;
        issue_frame_r <= wq_r[0].frame;
        read_d1_r <= 1'b0;
        read_d2_r <= 1'b0;
        wq_valid_r <= '0;
      end else begin
        if (issue) begin
          next_k_r <= next_k_r + 1'b1;
          issue_frame_r <= issue_frame_r + 1'b1;
        end
        read_d1_r <= issue;
        read_d2_r <= read_d1_r;
        // Shift the write queue, pushing behind the survivor
        case ({
          push_wq, pop_wq
        })
          2'b10:   wq_valid_r <= wq_valid_r[0] ? 2'b11 : 2'b01;
          2'b01:   wq_valid_r <= {1'b0, wq_valid_r[1]};
          default: ;
        endcase
      end
      if (write_now) begin
        written_r <= written_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_now) begin
      last_write_col_r   <= wq_r[0].target[FC_COLUMN_W-1:0];
      last_write_entry_r <= wq_r[0].entry;
    end
    if (issue) begin
      read_d1_share_r.k <= next_k_r;
      read_d1_share_r.frame <= issue_frame_r;
      read_d1_share_r.target <= issue_target;
      read_d1_share_r.entry <= '0;
      read_d1_share_r.entry.amount <= (next_k_r == '0) ? share_first_r : share_other_r;
    end
    read_d2_share_r <= read_d1_share_r;
    case ({
      push_wq, pop_wq
    })
      2'b10: begin
        if (wq_valid_r[0]) begin
          wq_r[1] <= pushed;
        end else begin
          wq_r[0] <= pushed;
        end
      end
      2'b01:   wq_r[0] <= wq_r[1];
      2'b11: begin
        if (wq_valid_r[1]) begin
          wq_r[0] <= wq_r[1];
          wq_r[1] <= pushed;
        end else begin
          wq_r[0] <= pushed;
        end
      end
      default: ;
    endcase
  end

  // Drive the RAM of the record's port
  always_comb begin
    o_ram_en = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_ram_en[p] = rec_select_r[p] & (issue | write_now);
    end
  end
  assign o_ram_we = write_try;
  assign o_ram_addr = write_try ? {rec_channel, wq_r[0].target[FC_COLUMN_W-1:0]} :
      {rec_channel, issue_target[FC_COLUMN_W-1:0]};
  assign o_ram_wdata = wq_r[0].entry;

  // Block clears of the channel being written
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_block_valid[p] = flight_r & rec_select_r[p];
    end
  end
  assign o_block_channel = rec_channel;

  // Count records, refusals and late shares of the record's port
  always_comb begin
    events_nxt = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rec_select_r[p]) begin
        events_nxt[p].record = accept;
        events_nxt[p].refused_disabled = decide_b & ~retry & ~enable_b_r;
        events_nxt[p].refused_unbound = decide_b & ~retry & enable_b_r & ~bound_b_r;
        events_nxt[p].refused_old = decide_b & ~retry & enable_b_r & bound_b_r & too_old;
        events_nxt[p].refused_horizon = decide_b & ~retry & enable_b_r & bound_b_r &
            ~too_old & beyond;
        events_nxt[p].late_share = write_now & (wq_r[0].target != wq_r[0].frame);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      events_r <= events_nxt;
    end
  end

  assign o_events = events_r;

`ifndef SYNTHESIS
  // Records move only with valid and ready
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !fifo_full);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !o_fc_ready);

  // The queue never holds more than its depth
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_count <= FIFO_COUNT_W'(FC_QUEUE_DEPTH));

  // One record at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {check_a_r, check_b_r, flight_r}
  ));

  // At most two shares between read and write, never a write queue overflow
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight <= 2'(IN_FLIGHT_MAX));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_wq && !pop_wq |-> !wq_valid_r[1]);

  // Shares leave in order and each is written once
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wq_valid_r[0] |-> wq_r[0].k == written_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flight_r |-> written_r <= next_k_r && next_k_r <= length_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flight_r |-> 3'(in_flight) == 3'(next_k_r - written_r));

  // Nothing is checked, read or written in a clock cycle with a sync of the record's port
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sync_p |-> !accept && !retry && !issue && !write_now && !replay);

  // One RAM access per clock cycle, only on a free port
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(issue && write_now));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (issue || write_try) |-> free_p);

  // A share is never written to a column that waits for its clear
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_now |-> !col_pending_p[wq_r[0].target[FC_COLUMN_W-1:0]]);

  // A written share lands in an open frame
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_now |-> (wq_r[0].target - counter) != '0 &&
      (wq_r[0].target - counter) <= OPEN_LAST);

  // The share to issue lies at the first frame's distance plus its index
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flight_r |-> issue_frame_r - counter == first_distance_r + FRAME_NUM_W'(next_k_r)
      && issue_open == ((issue_frame_r - counter != '0)
      && (issue_frame_r - counter <= OPEN_LAST)));

  // The counter view follows the sequencer's counter
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_b_r || flight_r |-> rec_count_r == frame_in);

  // A share's frame follows from its index
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wq_valid_r[0] |-> wq_r[0].frame == first_r + FRAME_NUM_W'(wq_r[0].k));

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_fc_valid, fifo_pop}));

  // A record's bytes become whole 16-byte blocks in the 25G/50G variant
  if (VARIANT == VARIANT_50G) begin : g_block_check
    logic [FC_BYTES_W+4:0] block_bytes;

    assign block_bytes = (FC_BYTES_W + 5)'(units_a) << 4;

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        check_a_r |-> block_bytes >= (FC_BYTES_W + 5)'(rec_r.bytes)
        && block_bytes < (FC_BYTES_W + 5)'(rec_r.bytes) + (FC_BYTES_W + 5)'(16));
  end
`endif

endmodule
