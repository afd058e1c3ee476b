// Indirect table access engine

module cq_table_engine
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int NUM_PORTS = 8,
    parameter int TCONTS_PER_PORT = 1024,
    parameter int ONUS_PER_PORT = 256,
    parameter int FORECAST_CHANNELS = 64
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_init_done,
    output logic o_init_done,

    input  logic                    i_cmd_valid,
    input  logic [             2:0] i_cmd_table,
    input  logic [             1:0] i_cmd_op,
    input  logic [      PORT_W-1:0] i_cmd_port,
    input  logic [     LOCAL_W-1:0] i_cmd_index,
    input  logic [TABLE_DATA_W-1:0] i_data,
    output logic                    o_busy,
    output logic [             3:0] o_result,
    output logic                    o_data_we,
    output logic [TABLE_DATA_W-1:0] o_data,

    input logic [NUM_PORTS-1:0] i_shadow_busy,

    output logic        [1:0]                                                      o_slot_req,
    output cq_slot_op_e [1:0]                                                      o_slot_op,
    output logic        [1:0]                                                      o_slot_shadow,
    output logic        [1:0][$clog2(NUM_PORTS / 2) + $clog2(TCONTS_PER_PORT)-1:0] o_slot_index,
    output logic        [1:0][                                   TABLE_DATA_W-1:0] o_slot_wdata,
    input  logic        [1:0]                                                      i_slot_done,
    input  logic        [1:0][                                   TABLE_DATA_W-1:0] i_slot_rdata,

    output logic           [ NUM_PORTS-1:0]              o_map_req,
    output cq_map_op_e                                   o_map_op,
    output logic           [ALLOC_ID_W-1:0]              o_map_alloc_id,
    output logic           [   LOCAL_W-1:0]              o_map_index,
    input  logic           [ NUM_PORTS-1:0]              i_map_done,
    input  cq_map_status_e [ NUM_PORTS-1:0]              i_map_status,
    input  logic           [ NUM_PORTS-1:0][LOCAL_W-1:0] i_map_index,

    output logic [1:0] o_onu_we,
    output logic [1:0] o_onu_re,
    output logic [(NUM_PORTS > 2 ? $clog2(
NUM_PORTS / 2
) : 1) + $clog2(
ONUS_PER_PORT
)-1:0] o_onu_addr,
    output cq_onu_cfg_t o_onu_wdata,
    output logic o_onu_mode,
    input cq_onu_cfg_t [1:0] i_onu_rdata,

    output logic                 o_index_valid,
    output logic [   PORT_W-1:0] o_index_port,
    output logic [    ONU_W-1:0] o_index_onu,
    output logic [PROFILE_W-1:0] o_index_profile,

    output logic              o_sum_valid,
    output logic [PORT_W-1:0] o_sum_port,
    output logic [UNIT_W-1:0] o_sum_sub_fixed,
    output logic [UNIT_W-1:0] o_sum_sub_assured,
    output logic [ ONU_W-1:0] o_sum_sub_onu,
    output logic              o_sum_sub_guaranteed,
    output logic [UNIT_W-1:0] o_sum_add_fixed,
    output logic [UNIT_W-1:0] o_sum_add_assured,
    output logic [ ONU_W-1:0] o_sum_add_onu,
    output logic              o_sum_add_guaranteed
);

  localparam int PPE = NUM_PORTS / 2;
  localparam int LIDX_W = $clog2(TCONTS_PER_PORT);
  localparam int EIDX_W = $clog2(PPE) + LIDX_W;
  localparam int PIE_W = PPE > 1 ? $clog2(PPE) : 1;
  localparam int OIDX_W = $clog2(ONUS_PER_PORT);
  localparam int ONU_ADDR_W = PIE_W + OIDX_W;
  localparam int DATA_W = TABLE_DATA_W;
  localparam logic [UNIT_W-1:0] MAX_GRANT = UNIT_W'(max_grant(VARIANT));
  localparam int CHANNEL_ADDR_W = $clog2(FORECAST_CHANNELS);
  localparam int MODE_LSB = 8;
  localparam logic [1:0] MODE_REFUSED = 2'd3;

  // Result codes
  localparam logic [3:0] RESULT_DONE = 4'd0;
  localparam logic [3:0] RESULT_BUSY = 4'd1;
  localparam logic [3:0] RESULT_MAP_FULL = 4'd2;
  localparam logic [3:0] RESULT_MAP_DUPLICATE = 4'd3;
  localparam logic [3:0] RESULT_MAP_NOT_FOUND = 4'd4;
  localparam logic [3:0] RESULT_FIXED_SIZE = 4'd5;
  localparam logic [3:0] RESULT_BAD_COMMAND = 4'd6;
  localparam logic [3:0] RESULT_CHANNEL_HELD = 4'd7;

  // Tables
  localparam logic [2:0] TABLE_SHADOW = 3'd0;
  localparam logic [2:0] TABLE_ACTIVE = 3'd1;
  localparam logic [2:0] TABLE_STATE = 3'd2;
  localparam logic [2:0] TABLE_MAP = 3'd3;
  localparam logic [2:0] TABLE_ONU = 3'd4;
  localparam logic [2:0] TABLE_DEACTIVATE = 3'd5;
  localparam logic [2:0] TABLE_STATS = 3'd6;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_CHECK,
    ST_OWNER_WAIT,
    ST_OWNER_CHECK,
    ST_READ_SHADOW,
    ST_WRITE_SHADOW,
    ST_READ_ACTIVE,
    ST_CLEAR_ACTIVE,
    ST_CLEAR_SHADOW,
    ST_CLEAR_STATE,
    ST_READ_STATE,
    ST_MAP,
    ST_MAP_WAIT,
    ST_ONU_READ,
    ST_ONU_CAPTURE,
    ST_READ_STATS,
    ST_CLEAR_STATS
  } state_e;

  // Command
  state_e state_r;
  state_e state_nxt;
  logic [2:0] table_r;
  logic [1:0] op_r;
  logic [PORT_W-1:0] port_r;
  logic [LOCAL_W-1:0] index_r;
  logic engine_r;
  logic engine_nxt;
  logic [3:0] result_r;
  logic [3:0] result_nxt;
  logic finish;

  // Decoded command
  logic is_shadow_read;
  logic is_shadow_write;
  logic is_active_read;
  logic is_state_read;
  logic is_map;
  logic is_onu_read;
  logic is_onu_write;
  logic is_onu_mode;
  logic mode_ok;
  logic is_deactivate;
  logic is_stats_read;
  logic is_stats_take;
  logic known;
  logic port_ok;
  logic index_ok;
  logic channel_ok;
  logic [PORT_W-1:0] port_in_engine;
  cq_sla_t new_entry;
  logic shadow_busy;
  logic init_ready;

  // Channel owners of the shadow bank
  logic owners_init_done;
  logic owner_rd_en;
  logic owner_bound;
  logic [LIDX_W-1:0] owner_index;
  logic channel_held;
  logic owner_wr_en;
  logic [CHANNEL_ADDR_W-1:0] owner_wr_channel;
  logic owner_wr_bound;

  // Engine slot
  logic slot_req_r;
  logic slot_req_nxt;
  cq_slot_op_e slot_op_r;
  cq_slot_op_e slot_op_nxt;
  logic slot_shadow_r;
  logic slot_shadow_nxt;
  logic [EIDX_W-1:0] slot_index_r;
  logic [EIDX_W-1:0] slot_index_nxt;
  logic [DATA_W-1:0] slot_wdata_r;
  logic [DATA_W-1:0] slot_wdata_nxt;
  logic slot_done;
  // The widest entry leaves the top bits of the slot bus unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DATA_W-1:0] slot_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  cq_sla_t slot_entry;
  cq_sla_t entry_r;
  cq_sla_t cleared_entry;

  // Map update
  logic map_req_r;
  logic map_start;
  logic map_done;
  cq_map_op_e map_op_r;
  cq_map_op_e map_op_nxt;
  logic [ALLOC_ID_W-1:0] map_alloc_id_r;
  cq_map_status_e map_status;
  logic [LOCAL_W-1:0] map_index;
  logic [3:0] map_result;
  logic [3:0] map_result_r;

  // ONU config
  logic onu_we_r;
  logic onu_we_nxt;
  logic onu_re_r;
  logic onu_re_nxt;
  logic [ONU_ADDR_W-1:0] onu_addr_r;
  cq_onu_cfg_t onu_rdata;
  logic index_valid_r;

  // Sum update
  logic sum_valid_r;
  logic sum_valid_nxt;
  logic [UNIT_W-1:0] sum_sub_fixed_r;
  logic [UNIT_W-1:0] sum_sub_fixed_nxt;
  logic [UNIT_W-1:0] sum_sub_assured_r;
  logic [UNIT_W-1:0] sum_sub_assured_nxt;
  logic [UNIT_W-1:0] sum_add_fixed_r;
  logic [UNIT_W-1:0] sum_add_fixed_nxt;
  logic [UNIT_W-1:0] sum_add_assured_r;
  logic [UNIT_W-1:0] sum_add_assured_nxt;
  logic [ONU_W-1:0] sum_sub_onu_r;
  logic [ONU_W-1:0] sum_sub_onu_nxt;
  logic sum_sub_guaranteed_r;
  logic sum_sub_guaranteed_nxt;
  logic [ONU_W-1:0] sum_add_onu_r;
  logic [ONU_W-1:0] sum_add_onu_nxt;
  logic sum_add_guaranteed_r;
  logic sum_add_guaranteed_nxt;
  logic old_guaranteed;
  logic new_guaranteed;

  // Data write-back
  logic data_we;
  logic [DATA_W-1:0] data_value;

  if (NUM_PORTS < 2 || NUM_PORTS > MAX_PORTS || NUM_PORTS % 2 != 0) begin : g_ports_check
    $error("cq_table_engine needs an even NUM_PORTS from 2 to MAX_PORTS");
  end
  if (STATE_W > DATA_W) begin : g_state_width_check
    $error("cq_table_engine returns the state entry in the table data words");
  end
  if (RAM_LATENCY != 2) begin : g_latency_check
    $error("cq_table_engine waits one clock cycle between the owner read and its check");
  end

  // Decode the command
  assign is_shadow_read = (table_r == TABLE_SHADOW) && (op_r == 2'd0);
  assign is_shadow_write = (table_r == TABLE_SHADOW) && (op_r == 2'd1);
  assign is_active_read = (table_r == TABLE_ACTIVE) && (op_r == 2'd0);
  assign is_state_read = (table_r == TABLE_STATE) && (op_r == 2'd0);
  assign is_map = (table_r == TABLE_MAP) && (op_r != 2'd3);
  assign is_onu_read = (table_r == TABLE_ONU) && (op_r == 2'd0);
  assign is_onu_write = (table_r == TABLE_ONU) && (op_r == 2'd1);
  assign is_onu_mode = (table_r == TABLE_ONU) && (op_r == 2'd2);
  assign is_deactivate = (table_r == TABLE_DEACTIVATE) && (op_r == 2'd1);
  assign is_stats_read = (table_r == TABLE_STATS) && (op_r == 2'd0);
  assign is_stats_take = (table_r == TABLE_STATS) && (op_r == 2'd1);
  assign known = is_shadow_read | is_shadow_write | is_active_read | is_state_read | is_map |
      is_onu_read | is_onu_write | is_onu_mode | is_deactivate | is_stats_read | is_stats_take;

  // Check the port and the index against the build
  assign port_ok = {1'b0, port_r} < (PORT_W + 1)'(NUM_PORTS);

  always_comb begin
    index_ok = 1'b1;
    if (is_onu_read || is_onu_write || is_onu_mode) begin
      index_ok = {1'b0, index_r} < (LOCAL_W + 1)'(ONUS_PER_PORT);
    end else if (!is_map || map_op_nxt == MAP_INSERT) begin
      index_ok = {1'b0, index_r} < (LOCAL_W + 1)'(TCONTS_PER_PORT);
    end
  end

  // Place the port in its engine
  assign engine_nxt = {1'b0, port_r} >= (PORT_W + 1)'(PPE);
  assign port_in_engine = engine_nxt ? port_r - PORT_W'(PPE) : port_r;

  always_comb begin
    shadow_busy = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_r == PORT_W'(p)) shadow_busy = i_shadow_busy[p];
    end
  end

  assign new_entry = cq_sla_t'(i_data[SLA_W-1:0]);

  // Refuse the mode value 3
  assign mode_ok = ~is_onu_mode | (i_data[MODE_LSB+:2] != MODE_REFUSED);

  // Check the forecast channel against the build
  assign channel_ok = ~new_entry.channel_valid |
      ({1'b0, new_entry.channel} < (FC_CHANNEL_W + 1)'(FORECAST_CHANNELS));

  // Look up the channel's owner while a shadow write within the build is checked
  assign init_ready = i_init_done & owners_init_done;
  assign owner_rd_en = (state_r == ST_CHECK) & init_ready & is_shadow_write & port_ok & index_ok &
      channel_ok;
  assign channel_held = new_entry.active & new_entry.channel_valid & owner_bound &
      (owner_index != index_r[LIDX_W-1:0]);

  cq_channel_owners #(
      .NUM_PORTS        (NUM_PORTS),
      .TCONTS_PER_PORT  (TCONTS_PER_PORT),
      .FORECAST_CHANNELS(FORECAST_CHANNELS)
  ) u_owners (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_init_done (owners_init_done),
      .i_rd_en     (owner_rd_en),
      .i_rd_port   (port_r),
      .i_rd_channel(new_entry.channel[CHANNEL_ADDR_W-1:0]),
      .o_rd_bound  (owner_bound),
      .o_rd_index  (owner_index),
      .i_wr_en     (owner_wr_en),
      .i_wr_port   (port_r),
      .i_wr_channel(owner_wr_channel),
      .i_wr_bound  (owner_wr_bound),
      .i_wr_index  (index_r[LIDX_W-1:0])
  );

  // Take the slot answer of the command's engine
  assign slot_done  = slot_req_r & i_slot_done[engine_r];
  assign slot_rdata = i_slot_rdata[engine_r];
  assign slot_entry = cq_sla_t'(slot_rdata[SLA_W-1:0]);

  always_comb begin
    cleared_entry = entry_r;
    cleared_entry.active = 1'b0;
  end

  // A guaranteed entry is active with a fixed size or an assured figure
  assign old_guaranteed = entry_r.active & ((entry_r.fixed_size != '0) | (entry_r.assured != '0));
  assign new_guaranteed = new_entry.active &
      ((new_entry.fixed_size != '0) | (new_entry.assured != '0));

  // Map operation of the command
  always_comb begin
    map_op_nxt = MAP_DELETE;
    if (table_r == TABLE_MAP) begin
      case (op_r)
        2'd0: map_op_nxt = MAP_LOOKUP;
        2'd1: map_op_nxt = MAP_INSERT;
        default: map_op_nxt = MAP_DELETE;
      endcase
    end
  end

  always_comb begin
    map_done   = 1'b0;
    map_status = MAP_OK;
    map_index  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_r == PORT_W'(p)) begin
        map_done   = map_req_r & i_map_done[p];
        map_status = i_map_status[p];
        map_index  = i_map_index[p];
      end
    end
  end

  always_comb begin
    case (map_status)
      MAP_FULL: map_result = RESULT_MAP_FULL;
      MAP_DUPLICATE: map_result = RESULT_MAP_DUPLICATE;
      MAP_NOT_FOUND: map_result = RESULT_MAP_NOT_FOUND;
      default: map_result = RESULT_DONE;
    endcase
  end

  assign onu_rdata = i_onu_rdata[engine_r];

  // Sequence the command
  always_comb begin
    state_nxt = state_r;
    result_nxt = result_r;
    finish = 1'b0;
    map_start = 1'b0;
    slot_req_nxt = slot_req_r;
    slot_op_nxt = slot_op_r;
    slot_shadow_nxt = slot_shadow_r;
    slot_index_nxt = slot_index_r;
    slot_wdata_nxt = slot_wdata_r;
    onu_we_nxt = 1'b0;
    onu_re_nxt = 1'b0;
    sum_valid_nxt = 1'b0;
    sum_sub_fixed_nxt = sum_sub_fixed_r;
    sum_sub_assured_nxt = sum_sub_assured_r;
    sum_add_fixed_nxt = sum_add_fixed_r;
    sum_add_assured_nxt = sum_add_assured_r;
    sum_sub_onu_nxt = sum_sub_onu_r;
    sum_sub_guaranteed_nxt = sum_sub_guaranteed_r;
    sum_add_onu_nxt = sum_add_onu_r;
    sum_add_guaranteed_nxt = sum_add_guaranteed_r;
    data_we = 1'b0;
    data_value = i_data;
    owner_wr_en = 1'b0;
    owner_wr_channel = entry_r.channel[CHANNEL_ADDR_W-1:0];
    owner_wr_bound = 1'b0;

    case (state_r)
      ST_IDLE: begin
        if (i_cmd_valid) state_nxt = ST_CHECK;
      end

      // Refuse or dispatch
      ST_CHECK: begin
        slot_index_nxt = EIDX_W'({port_in_engine, index_r[LIDX_W-1:0]});
        if (!init_ready) begin
          finish = 1'b1;
          result_nxt = RESULT_BUSY;
        end else if (!known || !port_ok || !index_ok || !mode_ok ||
            (is_shadow_write && !channel_ok)) begin
          finish = 1'b1;
          result_nxt = RESULT_BAD_COMMAND;
        end else if (is_shadow_write && new_entry.fixed_size > MAX_GRANT) begin
          finish = 1'b1;
          result_nxt = RESULT_FIXED_SIZE;
        end else if (is_shadow_read || is_shadow_write) begin
          state_nxt = is_shadow_write ? ST_OWNER_WAIT : ST_READ_SHADOW;
        end else if (is_active_read) begin
          state_nxt = ST_READ_ACTIVE;
        end else if (is_state_read) begin
          state_nxt = ST_READ_STATE;
        end else if (is_map) begin
          state_nxt = ST_MAP;
          map_start = 1'b1;
        end else if (is_onu_read) begin
          state_nxt  = ST_ONU_READ;
          onu_re_nxt = 1'b1;
        end else if (is_onu_write && shadow_busy) begin
          finish = 1'b1;
          result_nxt = RESULT_BUSY;
        end else if (is_onu_write || is_onu_mode) begin
          state_nxt  = ST_ONU_READ;
          onu_we_nxt = 1'b1;
        end else if (is_stats_read || is_stats_take) begin
          state_nxt = ST_READ_STATS;
        end else begin
          state_nxt = ST_READ_ACTIVE;
          map_start = 1'b1;
        end
      end

      // Refuse a channel held by another entry, then a write in the commit window
      ST_OWNER_WAIT: begin
        state_nxt = ST_OWNER_CHECK;
      end

      ST_OWNER_CHECK: begin
        if (channel_held) begin
          finish = 1'b1;
          result_nxt = RESULT_CHANNEL_HELD;
        end else if (shadow_busy) begin
          finish = 1'b1;
          result_nxt = RESULT_BUSY;
        end else begin
          state_nxt = ST_READ_SHADOW;
        end
      end

      ST_READ_SHADOW, ST_READ_ACTIVE, ST_READ_STATE: begin
        if (!slot_req_r) begin
          slot_req_nxt = 1'b1;
          slot_op_nxt = (state_r == ST_READ_STATE) ? SLOT_STATE_READ : SLOT_SLA_READ;
          slot_shadow_nxt = state_r == ST_READ_SHADOW;
        end else if (slot_done) begin
          slot_req_nxt = 1'b0;
          if (is_shadow_write) begin
            state_nxt = ST_WRITE_SHADOW;
          end else if (is_deactivate) begin
            state_nxt = (state_r == ST_READ_ACTIVE) ? ST_CLEAR_ACTIVE : ST_CLEAR_SHADOW;
          end else begin
            finish = 1'b1;
            result_nxt = RESULT_DONE;
            data_we = 1'b1;
            data_value = (state_r == ST_READ_STATE) ? DATA_W'(STATE_W'(slot_rdata)) :
                DATA_W'(slot_rdata[SLA_W-1:0]);
          end
        end
      end

      // Recheck the commit window after the read, then send the sums with the write
      // The old binding is removed with the request and the new one added at done, so the two
      // owner writes fall in different clock cycles.
      ST_WRITE_SHADOW: begin
        if (!slot_req_r) begin
          if (shadow_busy) begin
            finish = 1'b1;
            result_nxt = RESULT_BUSY;
          end else begin
            owner_wr_en = entry_r.active & entry_r.channel_valid;
            slot_req_nxt = 1'b1;
            slot_op_nxt = SLOT_SLA_WRITE;
            slot_shadow_nxt = 1'b1;
            slot_wdata_nxt = DATA_W'(new_entry);
            sum_valid_nxt = 1'b1;
            sum_sub_fixed_nxt = entry_r.active ? entry_r.fixed_size : '0;
            sum_sub_assured_nxt = entry_r.active ? entry_r.assured : '0;
            sum_add_fixed_nxt = new_entry.active ? new_entry.fixed_size : '0;
            sum_add_assured_nxt = new_entry.active ? new_entry.assured : '0;
            sum_sub_onu_nxt = entry_r.onu;
            sum_sub_guaranteed_nxt = old_guaranteed;
            sum_add_onu_nxt = new_entry.onu;
            sum_add_guaranteed_nxt = new_guaranteed;
          end
        end else if (slot_done) begin
          slot_req_nxt = 1'b0;
          finish = 1'b1;
          result_nxt = RESULT_DONE;
          owner_wr_en = new_entry.active & new_entry.channel_valid;
          owner_wr_channel = new_entry.channel[CHANNEL_ADDR_W-1:0];
          owner_wr_bound = 1'b1;
        end
      end

      ST_CLEAR_ACTIVE, ST_CLEAR_SHADOW: begin
        if (!slot_req_r) begin
          slot_req_nxt = 1'b1;
          slot_op_nxt = SLOT_SLA_WRITE;
          slot_shadow_nxt = state_r == ST_CLEAR_SHADOW;
          slot_wdata_nxt = DATA_W'(cleared_entry);
          if (state_r == ST_CLEAR_SHADOW) begin
            owner_wr_en = entry_r.active & entry_r.channel_valid;
            sum_valid_nxt = 1'b1;
            sum_sub_fixed_nxt = entry_r.active ? entry_r.fixed_size : '0;
            sum_sub_assured_nxt = entry_r.active ? entry_r.assured : '0;
            sum_add_fixed_nxt = '0;
            sum_add_assured_nxt = '0;
            sum_sub_onu_nxt = entry_r.onu;
            sum_sub_guaranteed_nxt = old_guaranteed;
            sum_add_onu_nxt = '0;
            sum_add_guaranteed_nxt = 1'b0;
          end
        end else if (slot_done) begin
          slot_req_nxt = 1'b0;
          state_nxt = (state_r == ST_CLEAR_ACTIVE) ? ST_READ_SHADOW : ST_CLEAR_STATE;
        end
      end

      ST_CLEAR_STATE: begin
        if (!slot_req_r) begin
          slot_req_nxt = 1'b1;
          slot_op_nxt = SLOT_STATE_WRITE;
          slot_shadow_nxt = 1'b0;
          slot_wdata_nxt = '0;
        end else if (slot_done) begin
          slot_req_nxt = 1'b0;
          state_nxt = ST_MAP_WAIT;
        end
      end

      // Finish a deactivation with the result of its delete
      ST_MAP_WAIT: begin
        if (!map_req_r) begin
          finish = 1'b1;
          result_nxt = map_result_r;
        end
      end

      ST_MAP: begin
        if (map_done) begin
          finish = 1'b1;
          result_nxt = map_result;
          if (op_r == 2'd0) begin
            data_we = 1'b1;
            data_value[31:0] = '0;
            data_value[ALLOC_ID_W-1:0] = map_alloc_id_r;
            if (map_status == MAP_OK) begin
              data_value[31] = 1'b1;
              data_value[16+:LOCAL_W] = map_index;
            end
          end
        end
      end

      ST_ONU_READ: begin
        state_nxt = ST_ONU_CAPTURE;
      end

      // A read and clear takes the entry, then clears it through a second slot
      ST_READ_STATS: begin
        if (!slot_req_r) begin
          slot_req_nxt = 1'b1;
          slot_op_nxt = is_stats_take ? SLOT_STATS_TAKE : SLOT_STATS_READ;
          slot_shadow_nxt = 1'b0;
        end else if (slot_done) begin
          slot_req_nxt = 1'b0;
          data_we = 1'b1;
          data_value = slot_rdata;
          if (is_stats_take) begin
            state_nxt = ST_CLEAR_STATS;
          end else begin
            finish = 1'b1;
            result_nxt = RESULT_DONE;
          end
        end
      end

      ST_CLEAR_STATS: begin
        if (!slot_req_r) begin
          slot_req_nxt = 1'b1;
          slot_op_nxt = SLOT_STATS_CLEAR;
          slot_shadow_nxt = 1'b0;
        end else if (slot_done) begin
          slot_req_nxt = 1'b0;
          finish = 1'b1;
          result_nxt = RESULT_DONE;
        end
      end

      // Return the read fields; a write ends here too, so index updates stay four apart
      ST_ONU_CAPTURE: begin
        finish = 1'b1;
        result_nxt = RESULT_DONE;
        data_we = is_onu_read;
        data_value = DATA_W'({
          onu_rdata.wake,
          2'd0,
          onu_rdata.mode,
          2'd0,
          onu_rdata.profile,
          1'b0,
          onu_rdata.ploam_request,
          onu_rdata.shadow_profile
        });
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase

    if (finish) state_nxt = ST_IDLE;
  end

  // Command and step registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      table_r <= '0;
      op_r <= '0;
      port_r <= '0;
      index_r <= '0;
      engine_r <= 1'b0;
      result_r <= RESULT_DONE;
      entry_r <= '0;
    end else begin
      state_r  <= state_nxt;
      result_r <= result_nxt;
      if (state_r == ST_IDLE && i_cmd_valid) begin
        table_r <= i_cmd_table;
        op_r <= i_cmd_op;
        port_r <= i_cmd_port;
        index_r <= i_cmd_index;
      end
      if (state_r == ST_CHECK) begin
        engine_r <= engine_nxt;
      end
      if (slot_done) begin
        entry_r <= slot_entry;
      end
    end
  end

  // Slot, ONU and sum registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_req_r <= 1'b0;
      slot_op_r <= SLOT_SLA_READ;
      slot_shadow_r <= 1'b0;
      slot_index_r <= '0;
      slot_wdata_r <= '0;
      onu_we_r <= 1'b0;
      onu_re_r <= 1'b0;
      onu_addr_r <= '0;
      index_valid_r <= 1'b0;
      sum_valid_r <= 1'b0;
      sum_sub_fixed_r <= '0;
      sum_sub_assured_r <= '0;
      sum_add_fixed_r <= '0;
      sum_add_assured_r <= '0;
      sum_sub_onu_r <= '0;
      sum_sub_guaranteed_r <= 1'b0;
      sum_add_onu_r <= '0;
      sum_add_guaranteed_r <= 1'b0;
    end else begin
      slot_req_r <= slot_req_nxt;
      slot_op_r <= slot_op_nxt;
      slot_shadow_r <= slot_shadow_nxt;
      slot_index_r <= slot_index_nxt;
      slot_wdata_r <= slot_wdata_nxt;
      onu_we_r <= onu_we_nxt;
      onu_re_r <= onu_re_nxt;
      index_valid_r <= onu_we_nxt & ~is_onu_mode;
      if (state_r == ST_CHECK) begin
        onu_addr_r <= ONU_ADDR_W'({port_in_engine, index_r[OIDX_W-1:0]});
      end
      sum_valid_r <= sum_valid_nxt;
      sum_sub_fixed_r <= sum_sub_fixed_nxt;
      sum_sub_assured_r <= sum_sub_assured_nxt;
      sum_add_fixed_r <= sum_add_fixed_nxt;
      sum_add_assured_r <= sum_add_assured_nxt;
      sum_sub_onu_r <= sum_sub_onu_nxt;
      sum_sub_guaranteed_r <= sum_sub_guaranteed_nxt;
      sum_add_onu_r <= sum_add_onu_nxt;
      sum_add_guaranteed_r <= sum_add_guaranteed_nxt;
    end
  end

  // Map request, held until done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_req_r <= 1'b0;
      map_op_r <= MAP_LOOKUP;
      map_alloc_id_r <= '0;
      map_result_r <= RESULT_DONE;
    end else begin
      if (map_start) begin
        map_req_r <= 1'b1;
        map_op_r <= map_op_nxt;
        map_alloc_id_r <= i_data[ALLOC_ID_W-1:0];
      end else if (map_done) begin
        map_req_r <= 1'b0;
        map_result_r <= map_result;
      end
    end
  end

  // Outputs
  assign o_init_done = owners_init_done;
  assign o_busy = state_r != ST_IDLE;
  assign o_result = result_r;
  assign o_data_we = data_we;
  assign o_data = data_value;

  assign o_slot_req = {slot_req_r & engine_r, slot_req_r & ~engine_r};
  assign o_slot_op = {slot_op_r, slot_op_r};
  assign o_slot_shadow = {slot_shadow_r, slot_shadow_r};
  assign o_slot_index = {slot_index_r, slot_index_r};
  assign o_slot_wdata = {slot_wdata_r, slot_wdata_r};

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      o_map_req[p] = map_req_r && (port_r == PORT_W'(p));
    end
  end
  assign o_map_op = map_op_r;
  assign o_map_alloc_id = map_alloc_id_r;
  assign o_map_index = index_r;

  assign o_onu_we = {onu_we_r & engine_r, onu_we_r & ~engine_r};
  assign o_onu_re = {onu_re_r & engine_r, onu_re_r & ~engine_r};
  assign o_onu_addr = onu_addr_r;
  assign o_onu_mode = onu_we_r & is_onu_mode;
  always_comb begin
    o_onu_wdata = '0;
    o_onu_wdata.shadow_profile = i_data[PROFILE_W-1:0];
    o_onu_wdata.ploam_request = i_data[PROFILE_W];
    o_onu_wdata.mode = cq_onu_mode_e'(i_data[MODE_LSB+:2]);
  end

  // Tell the commit check the ONU's new shadow index
  assign o_index_valid = index_valid_r;
  assign o_index_port = port_r;
  assign o_index_onu = index_r[ONU_W-1:0];
  assign o_index_profile = i_data[PROFILE_W-1:0];

  assign o_sum_valid = sum_valid_r;
  assign o_sum_port = port_r;
  assign o_sum_sub_fixed = sum_sub_fixed_r;
  assign o_sum_sub_assured = sum_sub_assured_r;
  assign o_sum_add_fixed = sum_add_fixed_r;
  assign o_sum_add_assured = sum_add_assured_r;
  assign o_sum_sub_onu = sum_sub_onu_r;
  assign o_sum_sub_guaranteed = sum_sub_guaranteed_r;
  assign o_sum_add_onu = sum_add_onu_r;
  assign o_sum_add_guaranteed = sum_add_guaranteed_r;

`ifndef SYNTHESIS
  // Slot requests held and stable until done
  for (genvar e = 0; e < 2; e++) begin : g_slot_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_slot_req[e] && !i_slot_done[e] |=> o_slot_req[e] && $stable(
        o_slot_op[e]
    ) && $stable(
        o_slot_shadow[e]
    ) && $stable(
        o_slot_index[e]
    ) && $stable(
        o_slot_wdata[e]
    ));
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_done[e] |-> o_slot_req[e]);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_onu_re[e] |=> !$isunknown(
        i_onu_rdata[e]
    ));
  end

  // Map requests held and stable until done
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_map_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_map_req[p] && !i_map_done[p] |=> o_map_req[p] && $stable(
        o_map_op
    ) && $stable(
        o_map_alloc_id
    ) && $stable(
        o_map_index
    ));
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_map_done[p] |-> o_map_req[p]);
  end

  // An ONU write goes out with its index update, never in the commit window of its port; a mode
  // write has no index update, never carries the mode value 3 and is not checked for the window
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_index_valid == ((|o_onu_we) && !o_onu_mode));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_onu_mode |-> (|o_onu_we));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_onu_mode |-> o_onu_wdata.mode != cq_onu_mode_e'(MODE_REFUSED));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_CHECK && is_onu_write && onu_we_nxt |-> !shadow_busy);

  // Index and sum updates are at least four clock cycles apart
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_index_valid || o_sum_valid |=> !(o_index_valid || o_sum_valid) [* 3]);

  // Every request after the check carries a port and an index within the build
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owner_wr_en || (|o_slot_req) || (|o_onu_we) || (|o_onu_re) || (|o_map_req) || o_sum_valid
      || o_index_valid |-> port_ok && index_ok);

  // One request of each kind at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_slot_req));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_map_req));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_onu_we, o_onu_re}));

  // Commands only while idle, and a started command ends
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> !o_busy);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |=> o_busy);

  // No unknown control
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_cmd_valid, i_slot_done, i_map_done}
  ));
`endif

endmodule
