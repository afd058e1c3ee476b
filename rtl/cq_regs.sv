// Register file and counters

module cq_regs
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int NUM_PORTS = 8,
    parameter int TCONTS_PER_PORT = 1024,
    parameter int ONUS_PER_PORT = 256,
    parameter int FORECAST_CHANNELS = forecast_channels(VARIANT)
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_init_done,
    output logic o_init_done,

    input  logic [11:0] i_axi_awaddr,
    input  logic        i_axi_awvalid,
    output logic        o_axi_awready,
    input  logic [31:0] i_axi_wdata,
    input  logic [ 3:0] i_axi_wstrb,
    input  logic        i_axi_wvalid,
    output logic        o_axi_wready,
    output logic [ 1:0] o_axi_bresp,
    output logic        o_axi_bvalid,
    input  logic        i_axi_bready,
    input  logic [11:0] i_axi_araddr,
    input  logic        i_axi_arvalid,
    output logic        o_axi_arready,
    output logic [31:0] o_axi_rdata,
    output logic [ 1:0] o_axi_rresp,
    output logic        o_axi_rvalid,
    input  logic        i_axi_rready,
    output logic        o_irq,

    input cq_port_events_t [NUM_PORTS-1:0] i_events,
    input logic [NUM_PORTS-1:0] i_replaced,
    input logic [1:0] i_deferred_valid,
    input logic [1:0][PORT_W-1:0] i_deferred_port,
    input logic [1:0][COUNT_W-1:0] i_deferred_count,
    input logic [1:0] i_list_done,
    input logic [1:0][PORT_W-1:0] i_list_port,
    input logic [1:0][31:0] i_list_granted,
    input logic [1:0][31:0] i_list_capacity,
    input logic [1:0][31:0] i_list_dropped,
    input logic [1:0] i_list_opens,
    input logic [1:0][PORT_FIGURE_W-1:0] i_list_used,
    input logic [1:0][PORT_FIGURE_W-1:0] i_list_idle,
    input logic [1:0][31:0] i_list_fc_dropped,
    input logic [1:0] i_list_in_time,
    input logic [1:0][COUNT_W-1:0] i_list_probes,
    input logic [1:0] i_wake_event,
    input logic [1:0][(NUM_PORTS > 2 ? $clog2(NUM_PORTS / 2) : 1)-1:0] i_wake_port,
    input cq_fc_events_t [NUM_PORTS-1:0] i_fc_events,
    input logic [NUM_PORTS-1:0] i_latency_valid,
    input logic [NUM_PORTS-1:0][31:0] i_latency,
    input logic [NUM_PORTS-1:0][FRAME_NUM_W-1:0] i_frame_number,
    input logic [NUM_PORTS-1:0][SCALE_W-1:0] i_assured_scale,
    input logic [NUM_PORTS-1:0] i_overflow_sticky,
    output logic [NUM_PORTS-1:0] o_overflow_clear,

    input logic [NUM_PORTS-1:0] i_commit_taken,
    input logic [NUM_PORTS-1:0][NUM_PROFILES-1:0][UNIT_W-1:0] i_pending_gap,
    input logic [NUM_PORTS-1:0][NUM_PROFILES-1:0][SHIFT_W-1:0] i_pending_shift,
    input logic [NUM_PORTS-1:0][NUM_PROFILES-1:0] i_pending_fec,
    output logic [NUM_PORTS-1:0][NUM_PROFILES-1:0][UNIT_W-1:0] o_shadow_gap,
    output logic [NUM_PORTS-1:0][NUM_PROFILES-1:0][SHIFT_W-1:0] o_shadow_shift,
    output logic [NUM_PORTS-1:0][NUM_PROFILES-1:0] o_shadow_fec,

    output cq_port_cfg_t [NUM_PORTS-1:0] o_port_cfg,
    output cq_fc_cfg_t [NUM_PORTS-1:0] o_fc_cfg,
    output logic [NUM_PORTS-1:0][UNIT_W-1:0] o_guar_cap,
    output cq_quiet_t [NUM_PORTS-1:0] o_quiet,
    input logic [NUM_PORTS-1:0] i_quiet_applied,
    input logic [NUM_PORTS-1:0] i_quiet_late,

    output logic o_commit_valid,
    output logic [NUM_PORTS-1:0] o_commit_ports,
    input logic [NUM_PORTS-1:0] i_commit_pending,
    input logic i_commit_checking,
    input logic [NUM_PORTS-1:0] i_commit_refused,
    input logic [NUM_PORTS-1:0] i_commit_scaled,
    input logic i_irq_refused,
    input logic i_irq_scaled,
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
  localparam int PIE_W = PPE > 1 ? $clog2(PPE) : 1;
  localparam int IRQ_W = 10;
  localparam int DATA_WORDS = TABLE_DATA_W / 32;

  // Global register words, address bits 7:2
  localparam logic [5:0] WORD_ID = 6'd0;
  localparam logic [5:0] WORD_CONFIG0 = 6'd1;
  localparam logic [5:0] WORD_CONFIG1 = 6'd2;
  localparam logic [5:0] WORD_STATUS = 6'd3;
  localparam logic [5:0] WORD_IRQ_STATUS = 6'd4;
  localparam logic [5:0] WORD_IRQ_ENABLE = 6'd5;
  localparam logic [5:0] WORD_OVERFLOW_STICKY = 6'd6;
  localparam logic [5:0] WORD_PROFILE_REFUSED = 6'd7;
  localparam logic [5:0] WORD_TBL_CMD = 6'd8;
  localparam logic [5:0] WORD_TBL_STATUS = 6'd9;
  localparam logic [5:0] WORD_TBL_DATA0 = 6'd12;
  localparam logic [5:0] WORD_TBL_DATA3 = 6'd15;
  localparam int DATA_INDEX_W = $clog2(DATA_WORDS);
  localparam logic [5:0] WORD_COMMIT = 6'd16;
  localparam logic [5:0] WORD_COMMIT_PENDING = 6'd17;
  localparam logic [5:0] WORD_COMMIT_REFUSED = 6'd18;
  localparam logic [5:0] WORD_COMMIT_SCALED = 6'd19;
  localparam logic [5:0] WORD_TBL_DATA4 = 6'd20;
  localparam logic [5:0] WORD_TBL_DATA7 = 6'd23;

  // Identification, release 1.3
  localparam logic [15:0] ID_PREFIX = 16'h4351;
  localparam logic [7:0] RELEASE_MAJOR = 8'd1;
  localparam logic [7:0] RELEASE_MINOR = 8'd3;
  localparam logic [31:0] ID_VALUE = {ID_PREFIX, RELEASE_MAJOR, RELEASE_MINOR};

  typedef struct packed {
    logic              mapped;
    logic              in_global;
    logic              in_param;
    logic              in_counter;
    logic              in_util;
    logic [PORT_W-1:0] port;
    logic [5:0]        word;
  } decode_t;

  // Decode an address into its block, port and word, ignoring the byte offset
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic decode_t decode(input logic [11:0] address);
    decode_t result;
    logic [4:0] param_slot;
    logic [4:0] param_port;
    logic [4:0] counter_port;
    logic [3:0] offset;

    result = '0;
    param_slot = address[10:6];
    param_port = param_slot - 5'd4;
    counter_port = {1'b0, address[9:6]};
    offset = address[5:2];

    if (address[11:8] == 4'h0) begin
      result.in_global = 1'b1;
      result.word = address[7:2];
      result.mapped = (address[7:2] <= WORD_PROFILE_REFUSED) || (address[7:2] == WORD_TBL_CMD) ||
          (address[7:2] == WORD_TBL_STATUS) ||
          ((address[7:2] >= WORD_TBL_DATA0) && (address[7:2] <= WORD_TBL_DATA7));
    end else if (!address[11] && param_slot >= 5'd4 && param_slot < 5'd20) begin
      result.in_param = 1'b1;
      result.port = param_port[PORT_W-1:0];
      result.word = {2'b00, offset};
      result.mapped = (param_port < 5'(NUM_PORTS)) && (offset <= PARAM_WAKE);
    end else if (address[11:10] == 2'b10) begin
      result.in_counter = 1'b1;
      result.port = counter_port[PORT_W-1:0];
      result.word = {2'b00, offset};
      result.mapped = (counter_port < 5'(NUM_PORTS)) && (offset <= COUNTER_GUARANTEE_DROPS);
    end else if (address[11:10] == 2'b11) begin
      result.in_util = 1'b1;
      result.port = counter_port[PORT_W-1:0];
      result.word = {2'b00, offset};
      result.mapped = (counter_port < 5'(NUM_PORTS)) && (offset <= UTIL_WAKES);
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Find the table data word, TBL_DATA0..3 then TBL_DATA4..7
  function automatic logic is_data_word(input logic [5:0] word);
    return ((word >= WORD_TBL_DATA0) && (word <= WORD_TBL_DATA3)) ||
        ((word >= WORD_TBL_DATA4) && (word <= WORD_TBL_DATA7));
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [DATA_INDEX_W-1:0] data_index(input logic [5:0] word);
    return {word[4], word[1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Register requests
  logic write_go;
  logic [11:0] write_addr;
  logic [31:0] write_data;
  logic [3:0] write_strb;
  logic write_error;
  logic [31:0] write_mask;
  logic [31:0] write_bits;
  // The utilization block is read-only, so writes never look at its flag
  /* verilator lint_off UNUSEDSIGNAL */
  decode_t write_decode;
  /* verilator lint_on UNUSEDSIGNAL */
  logic write_global;
  logic [NUM_PORTS-1:0] write_param;
  logic [NUM_PORTS-1:0] write_counter;
  logic read_valid;
  logic [11:0] read_addr;
  decode_t read_decode;
  logic [31:0] read_value;
  logic read_error;

  // Global registers
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_set;
  logic [NUM_PORTS-1:0] miss_any;
  logic [NUM_PORTS-1:0] overrun_any;
  logic [NUM_PORTS-1:0] fifo_overflow_any;
  logic [NUM_PORTS-1:0] quiet_late_any;
  logic [NUM_PORTS-1:0] fc_late_any;
  logic [NUM_PORTS-1:0] overflow_clear_r;
  logic [NUM_PORTS-1:0] profile_refused;
  logic [NUM_PORTS-1:0] profile_refused_r;
  logic [DATA_WORDS-1:0][31:0] tbl_data_r;
  logic tbl_overlap_r;
  logic [MAX_PORTS-1:0] overflow_view;
  logic [MAX_PORTS-1:0] profile_refused_view;
  logic [MAX_PORTS-1:0] pending_view;
  logic [MAX_PORTS-1:0] refused_view;
  logic [MAX_PORTS-1:0] scaled_view;

  // Table engine
  logic cmd_valid;
  logic engine_busy;
  logic [3:0] engine_result;
  logic engine_data_we;
  logic [TABLE_DATA_W-1:0] engine_data;
  logic write_data_word;
  logic [DATA_INDEX_W-1:0] write_data_index;
  logic read_data_word;
  logic [DATA_INDEX_W-1:0] read_data_index;

  // Port events, registered on the way in
  cq_port_events_t [NUM_PORTS-1:0] events_r;
  logic [NUM_PORTS-1:0] replaced_r;

  // List figures, registered on the way in
  logic [NUM_PORTS-1:0] deferred_hit_r;
  logic [NUM_PORTS-1:0] list_hit_r;
  logic [1:0][COUNT_W-1:0] deferred_count_r;
  logic [1:0] list_done_r;
  logic [1:0][31:0] list_granted_r;
  logic [1:0][31:0] list_capacity_r;
  logic [1:0][31:0] list_dropped_r;
  logic [1:0] list_opens_r;
  logic [1:0][PORT_FIGURE_W-1:0] list_used_r;
  logic [1:0][PORT_FIGURE_W-1:0] list_idle_r;
  logic [1:0][31:0] list_fc_dropped_r;
  logic [1:0] drop_any;
  logic [1:0] fc_drop_any;

  // Probe counts of lists in time and wakes, registered on the way in
  logic [NUM_PORTS-1:0] probes_hit_r;
  logic [1:0][COUNT_W-1:0] list_probes_r;
  logic [NUM_PORTS-1:0] wake_hit_r;

  // Read views, padded to the full port count and block size
  logic [MAX_PORTS-1:0][REG_BLOCK_WORDS-1:0][31:0] param_view;
  logic [MAX_PORTS-1:0][REG_BLOCK_WORDS-1:0][31:0] counter_view;
  logic [MAX_PORTS-1:0][UTIL_WORDS-1:0][31:0] util_view;

  if (NUM_PORTS < 2 || NUM_PORTS > MAX_PORTS || NUM_PORTS % 2 != 0) begin : g_ports_check
    $error("cq_regs needs an even NUM_PORTS from 2 to MAX_PORTS");
  end

  // Take requests from the AXI4-Lite endpoint
  cq_axil_slave #(
      .ADDR_W(12),
      .DATA_W(32)
  ) u_axil_slave (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_axi_awaddr (i_axi_awaddr),
      .i_axi_awvalid(i_axi_awvalid),
      .o_axi_awready(o_axi_awready),
      .i_axi_wdata  (i_axi_wdata),
      .i_axi_wstrb  (i_axi_wstrb),
      .i_axi_wvalid (i_axi_wvalid),
      .o_axi_wready (o_axi_wready),
      .o_axi_bresp  (o_axi_bresp),
      .o_axi_bvalid (o_axi_bvalid),
      .i_axi_bready (i_axi_bready),
      .i_axi_araddr (i_axi_araddr),
      .i_axi_arvalid(i_axi_arvalid),
      .o_axi_arready(o_axi_arready),
      .o_axi_rdata  (o_axi_rdata),
      .o_axi_rresp  (o_axi_rresp),
      .o_axi_rvalid (o_axi_rvalid),
      .i_axi_rready (i_axi_rready),
      .o_write_valid(write_go),
      .o_write_addr (write_addr),
      .o_write_data (write_data),
      .o_write_strb (write_strb),
      .i_write_error(write_error),
      .o_read_valid (read_valid),
      .o_read_addr  (read_addr),
      .i_read_data  (read_value),
      .i_read_error (read_error)
  );

  // Decode the write and answer unmapped words with an error
  assign write_decode = decode(write_addr);
  assign write_error  = ~write_decode.mapped;

  always_comb begin
    for (int b = 0; b < 4; b++) write_mask[8*b+:8] = {8{write_strb[b]}};
  end
  assign write_bits   = write_data & write_mask;

  // Route the write to its register
  assign write_global = write_go & write_decode.in_global & write_decode.mapped;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      write_param[p] = write_go && write_decode.in_param && write_decode.mapped &&
          (write_decode.port == PORT_W'(p));
      write_counter[p] = write_go && write_decode.in_counter && write_decode.mapped &&
          (write_decode.port == PORT_W'(p));
    end
  end

  // Decode the read
  assign read_decode = decode(read_addr);
  assign read_error  = ~read_decode.mapped;

  // Pad the per-port status inputs
  always_comb begin
    overflow_view = '0;
    profile_refused_view = '0;
    pending_view = '0;
    refused_view = '0;
    scaled_view = '0;
    overflow_view[NUM_PORTS-1:0] = i_overflow_sticky;
    profile_refused_view[NUM_PORTS-1:0] = profile_refused_r;
    pending_view[NUM_PORTS-1:0] = i_commit_pending;
    refused_view[NUM_PORTS-1:0] = i_commit_refused;
    scaled_view[NUM_PORTS-1:0] = i_commit_scaled;
  end

  // Select the read word
  assign read_data_word  = is_data_word(read_decode.word);
  assign read_data_index = data_index(read_decode.word);

  always_comb begin
    read_value = '0;
    if (read_decode.in_global) begin
      case (read_decode.word)
        WORD_ID: read_value = ID_VALUE;
        WORD_CONFIG0: read_value = {19'd0, 5'(NUM_PORTS), 6'd0, 2'(VARIANT)};
        WORD_CONFIG1: read_value = {7'd0, 9'(ONUS_PER_PORT), 5'd0, 11'(TCONTS_PER_PORT)};
        WORD_STATUS: read_value = {31'd0, i_init_done};
        WORD_IRQ_STATUS: read_value = 32'(irq_status_r);
        WORD_IRQ_ENABLE: read_value = 32'(irq_enable_r);
        WORD_OVERFLOW_STICKY: read_value = 32'(overflow_view);
        WORD_PROFILE_REFUSED: read_value = 32'(profile_refused_view);
        WORD_TBL_STATUS: read_value = {23'd0, tbl_overlap_r, engine_result, 3'd0, engine_busy};
        WORD_COMMIT_PENDING: read_value = {i_commit_checking, 15'd0, pending_view};
        WORD_COMMIT_REFUSED: read_value = 32'(refused_view);
        WORD_COMMIT_SCALED: read_value = 32'(scaled_view);
        default: begin
          if (read_data_word) begin
            read_value = tbl_data_r[read_data_index];
          end
        end
      endcase
    end else if (read_decode.in_param) begin
      read_value = param_view[read_decode.port][read_decode.word[3:0]];
    end else if (read_decode.in_counter) begin
      read_value = counter_view[read_decode.port][read_decode.word[3:0]];
    end else if (read_decode.in_util) begin
      if (read_decode.word[REG_OFFSET_W-1:0] <= UTIL_WAKES) begin
        read_value = util_view[read_decode.port][read_decode.word[REG_OFFSET_W-1:0]];
      end
    end
  end

  // Register the port events
  // A miss, an overrun and a replaced request come straight from the frame sync inputs, and
  // with their counters' carry chains behind them they missed the clock cycle, so every event
  // is counted and raises its interrupt a clock cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r   <= '0;
      replaced_r <= '0;
    end else begin
      events_r   <= i_events;
      replaced_r <= i_replaced;
    end
  end

  // Raise interrupts, clear on a write of one
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      miss_any[p] = events_r[p].miss | replaced_r[p];
      overrun_any[p] = events_r[p].overrun;
      fifo_overflow_any[p] = events_r[p].fifo_overflow;
      quiet_late_any[p] = events_r[p].late_quiet | i_quiet_late[p];
      fc_late_any[p] = i_fc_events[p].late_share | i_fc_events[p].refused_old |
          i_fc_events[p].refused_horizon | i_fc_events[p].refused_unbound |
          i_fc_events[p].refused_disabled;
    end
  end

  // Register the list figures of both engines, with the port they hit already decoded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deferred_hit_r <= '0;
      list_hit_r <= '0;
      list_done_r <= '0;
      probes_hit_r <= '0;
      wake_hit_r <= '0;
    end else begin
      list_done_r <= i_list_done;
      for (int p = 0; p < NUM_PORTS; p++) begin
        deferred_hit_r[p] <= i_deferred_valid[p/PPE] && (i_deferred_port[p/PPE] == PORT_W'(p));
        list_hit_r[p] <= i_list_done[p/PPE] && (i_list_port[p/PPE] == PORT_W'(p));
        probes_hit_r[p] <= i_list_done[p/PPE] && i_list_in_time[p/PPE] &&
            (i_list_port[p/PPE] == PORT_W'(p));
        wake_hit_r[p] <= i_wake_event[p/PPE] && (i_wake_port[p/PPE] == PIE_W'(p % PPE));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    deferred_count_r  <= i_deferred_count;
    list_granted_r    <= i_list_granted;
    list_capacity_r   <= i_list_capacity;
    list_dropped_r    <= i_list_dropped;
    list_opens_r      <= i_list_opens;
    list_used_r       <= i_list_used;
    list_idle_r       <= i_list_idle;
    list_fc_dropped_r <= i_list_fc_dropped;
    list_probes_r     <= i_list_probes;
  end

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      drop_any[e] = list_done_r[e] && (list_dropped_r[e] != '0);
      fc_drop_any[e] = list_done_r[e] && (list_fc_dropped_r[e] != '0);
    end
  end

  assign irq_set = {
    |wake_hit_r,
    |fc_drop_any,
    |fc_late_any,
    |drop_any,
    |quiet_late_any,
    i_irq_scaled,
    i_irq_refused,
    |fifo_overflow_any,
    |overrun_any,
    |miss_any
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      overflow_clear_r <= '0;
    end else begin
      irq_status_r <= irq_status_r | irq_set;
      overflow_clear_r <= '0;
      if (write_global) begin
        case (write_decode.word)
          WORD_IRQ_STATUS: irq_status_r <= (irq_status_r & ~write_bits[IRQ_W-1:0]) | irq_set;
          WORD_IRQ_ENABLE:
          irq_enable_r <= (irq_enable_r & ~write_mask[IRQ_W-1:0]) | write_bits[IRQ_W-1:0];
          WORD_OVERFLOW_STICKY: overflow_clear_r <= write_bits[NUM_PORTS-1:0];
          default: ;
        endcase
      end
    end
  end

  // Keep refused profile writes until a write of one, a new refusal winning
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      profile_refused_r <= '0;
    end else if (write_global && write_decode.word == WORD_PROFILE_REFUSED) begin
      profile_refused_r <= (profile_refused_r & ~write_bits[NUM_PORTS-1:0]) | profile_refused;
    end else begin
      profile_refused_r <= profile_refused_r | profile_refused;
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);
  assign o_overflow_clear = overflow_clear_r;

  // Commit a port set
  assign o_commit_valid = write_global & (write_decode.word == WORD_COMMIT);
  assign o_commit_ports = write_bits[NUM_PORTS-1:0];

  // Start a table command, or flag one written while busy
  assign write_data_word = is_data_word(write_decode.word);
  assign write_data_index = data_index(write_decode.word);

  assign cmd_valid = write_global & (write_decode.word == WORD_TBL_CMD) & ~engine_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_overlap_r <= 1'b0;
      tbl_data_r <= '0;
    end else begin
      if (cmd_valid) begin
        tbl_overlap_r <= 1'b0;
      end else if (write_global && write_decode.word == WORD_TBL_CMD) begin
        tbl_overlap_r <= 1'b1;
      end

      // Hold the data words while a command runs
      if (engine_data_we) begin
        tbl_data_r <= engine_data;
      end else if (write_global && !engine_busy && write_data_word) begin
        tbl_data_r[write_data_index] <= (tbl_data_r[write_data_index] & ~write_mask) | write_bits;
      end
    end
  end

  cq_table_engine #(
      .VARIANT          (VARIANT),
      .NUM_PORTS        (NUM_PORTS),
      .TCONTS_PER_PORT  (TCONTS_PER_PORT),
      .ONUS_PER_PORT    (ONUS_PER_PORT),
      .FORECAST_CHANNELS(FORECAST_CHANNELS)
  ) u_table_engine (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_init_done         (i_init_done),
      .o_init_done         (o_init_done),
      .i_cmd_valid         (cmd_valid),
      .i_cmd_table         (write_bits[2:0]),
      .i_cmd_op            (write_bits[5:4]),
      .i_cmd_port          (write_bits[11:8]),
      .i_cmd_index         (write_bits[25:16]),
      .i_data              (tbl_data_r),
      .o_busy              (engine_busy),
      .o_result            (engine_result),
      .o_data_we           (engine_data_we),
      .o_data              (engine_data),
      .i_shadow_busy       (i_shadow_busy),
      .o_slot_req          (o_slot_req),
      .o_slot_op           (o_slot_op),
      .o_slot_shadow       (o_slot_shadow),
      .o_slot_index        (o_slot_index),
      .o_slot_wdata        (o_slot_wdata),
      .i_slot_done         (i_slot_done),
      .i_slot_rdata        (i_slot_rdata),
      .o_map_req           (o_map_req),
      .o_map_op            (o_map_op),
      .o_map_alloc_id      (o_map_alloc_id),
      .o_map_index         (o_map_index),
      .i_map_done          (i_map_done),
      .i_map_status        (i_map_status),
      .i_map_index         (i_map_index),
      .o_onu_we            (o_onu_we),
      .o_onu_re            (o_onu_re),
      .o_onu_addr          (o_onu_addr),
      .o_onu_wdata         (o_onu_wdata),
      .o_onu_mode          (o_onu_mode),
      .i_onu_rdata         (i_onu_rdata),
      .o_index_valid       (o_index_valid),
      .o_index_port        (o_index_port),
      .o_index_onu         (o_index_onu),
      .o_index_profile     (o_index_profile),
      .o_sum_valid         (o_sum_valid),
      .o_sum_port          (o_sum_port),
      .o_sum_sub_fixed     (o_sum_sub_fixed),
      .o_sum_sub_assured   (o_sum_sub_assured),
      .o_sum_sub_onu       (o_sum_sub_onu),
      .o_sum_sub_guaranteed(o_sum_sub_guaranteed),
      .o_sum_add_fixed     (o_sum_add_fixed),
      .o_sum_add_assured   (o_sum_add_assured),
      .o_sum_add_onu       (o_sum_add_onu),
      .o_sum_add_guaranteed(o_sum_add_guaranteed)
  );

  // Per-port registers and counters
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    localparam int ENGINE = p / PPE;

    cq_port_regs #(
        .VARIANT(VARIANT)
    ) u_port_regs (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_write_param    (write_param[p]),
        .i_write_counter  (write_counter[p]),
        .i_write_word     (write_decode.word[REG_OFFSET_W-1:0]),
        .i_write_mask     (write_mask),
        .i_write_bits     (write_bits),
        .i_events         (events_r[p]),
        .i_replaced       (replaced_r[p]),
        .i_latency_valid  (i_latency_valid[p]),
        .i_latency        (i_latency[p]),
        .i_frame_number   (i_frame_number[p]),
        .i_assured_scale  (i_assured_scale[p]),
        .i_quiet_applied  (i_quiet_applied[p]),
        .i_quiet_late     (i_quiet_late[p]),
        .i_deferred_hit   (deferred_hit_r[p]),
        .i_deferred_count (deferred_count_r[ENGINE]),
        .i_list_hit       (list_hit_r[p]),
        .i_list_granted   (list_granted_r[ENGINE]),
        .i_list_capacity  (list_capacity_r[ENGINE]),
        .i_list_dropped   (list_dropped_r[ENGINE]),
        .i_list_opens     (list_opens_r[ENGINE]),
        .i_list_used      (list_used_r[ENGINE]),
        .i_list_idle      (list_idle_r[ENGINE]),
        .i_list_fc_dropped(list_fc_dropped_r[ENGINE]),
        .i_probes_hit     (probes_hit_r[p]),
        .i_list_probes    (list_probes_r[ENGINE]),
        .i_wake_hit       (wake_hit_r[p]),
        .i_fc_events      (i_fc_events[p]),
        .i_commit_taken   (i_commit_taken[p]),
        .i_pending_gap    (i_pending_gap[p]),
        .i_pending_shift  (i_pending_shift[p]),
        .i_pending_fec    (i_pending_fec[p]),
        .o_shadow_gap     (o_shadow_gap[p]),
        .o_shadow_shift   (o_shadow_shift[p]),
        .o_shadow_fec     (o_shadow_fec[p]),
        .o_profile_refused(profile_refused[p]),
        .o_port_cfg       (o_port_cfg[p]),
        .o_fc_cfg         (o_fc_cfg[p]),
        .o_guar_cap       (o_guar_cap[p]),
        .o_quiet          (o_quiet[p]),
        .o_param_view     (param_view[p]),
        .o_counter_view   (counter_view[p]),
        .o_util_view      (util_view[p])
    );
  end

  for (genvar p = NUM_PORTS; p < MAX_PORTS; p++) begin : g_pad
    assign param_view[p]   = '0;
    assign counter_view[p] = '0;
    assign util_view[p]    = '0;
  end


`ifndef SYNTHESIS
  // No unknown request
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({write_go, read_valid}));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_go |-> !$isunknown(
      {write_addr, write_data, write_strb}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_valid |-> !$isunknown(read_addr));

  // Interrupt status bits hold until a write to IRQ_STATUS
  for (genvar b = 0; b < IRQ_W; b++) begin : g_irq_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        irq_status_r[b] && !(write_global && write_decode.word == WORD_IRQ_STATUS) |=>
        irq_status_r[b]);
  end

  // Sticky overflows are cleared only by a write to OVERFLOW_STICKY
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(write_global && write_decode.word == WORD_OVERFLOW_STICKY) |=> o_overflow_clear == '0);

  // A refused profile write marks its own port only, and a bit holds until a write of one
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      profile_refused
  ) && ((profile_refused & ~write_param) == '0));
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_profile_refused_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        profile_refused_r[p] && !(write_global && write_decode.word == WORD_PROFILE_REFUSED) |=>
        profile_refused_r[p]);
  end

  // A list or a wake hits at most one port of its engine, and probes count only with the list
  for (genvar e = 0; e < 2; e++) begin : g_list_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(list_hit_r[e*PPE+:PPE]));
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wake_hit_r[e*PPE+:PPE]));
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (probes_hit_r & ~list_hit_r) == '0);
`endif

endmodule
