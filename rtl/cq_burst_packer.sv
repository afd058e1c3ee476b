// Burst packer

module cq_burst_packer
  import cq_pkg::*;
#(
    parameter int VARIANT = VARIANT_XGS,
    parameter int PPE = 4,
    parameter int ONUS_PER_PORT = 256,
    localparam int PIE_W = (PPE > 1) ? $clog2(PPE) : 1,
    localparam int OIDX_W = $clog2(ONUS_PER_PORT),
    localparam int TOTAL_W = 24
) (
    input logic i_clk,
    input logic i_rst_n,

    // ONU config port
    input  logic                           i_onu_we,
    input  logic                           i_onu_re,
    input  logic        [PIE_W+OIDX_W-1:0] i_onu_addr,
    input  cq_onu_cfg_t                    i_onu_wdata,
    output cq_onu_cfg_t                    o_onu_rdata,

    // Computation parameters
    input logic                                 i_comp_start,
    input logic [       PIE_W-1:0]              i_port,
    input logic [NUM_PROFILES-1:0][ UNIT_W-1:0] i_gap,
    input logic [NUM_PROFILES-1:0][SHIFT_W-1:0] i_shift,
    input logic [NUM_PROFILES-1:0]              i_fec,
    input logic [      UNIT_W-1:0]              i_quiet_start,
    input logic [      UNIT_W-1:0]              i_quiet_end,
    input logic [      UNIT_W-1:0]              i_spill,
    input logic [      OIDX_W-1:0]              i_onu_start,

    // Figures of an ONU in force
    input  logic                      i_charge_en,
    input  logic         [OIDX_W-1:0] i_charge_onu,
    output cq_onu_view_t              o_charge,

    // Accumulate
    input logic              i_acc_valid,
    input logic [OIDX_W-1:0] i_acc_onu,
    input logic [UNIT_W-1:0] i_acc_units,
    input logic [       1:0] i_acc_records,
    input logic              i_acc_surplus,

    // Layout
    input  logic               i_layout_start,
    output logic               o_layout_done,
    output logic [COUNT_W-1:0] o_deferred_count,
    output logic [TOTAL_W-1:0] o_gap_total,
    output logic [COUNT_W-1:0] o_records_used,

    // Placement
    input  logic                        i_place_valid,
    input  logic       [    OIDX_W-1:0] i_place_onu,
    input  logic       [    UNIT_W-1:0] i_place_units,
    input  logic       [           1:0] i_place_records,
    input  logic       [ALLOC_ID_W-1:0] i_place_alloc_id,
    input  logic                        i_place_dbru,
    output logic                        o_place_valid,
    output logic                        o_place_deferred,
    output logic       [    UNIT_W-1:0] o_place_units,
    output logic                        o_rec_valid,
    output logic       [    SLOT_W-1:0] o_rec_slot,
    output cq_record_t                  o_rec,
    output logic       [   TOTAL_W-1:0] o_granted_units
);

  // o_layout_done comes exactly ONUS_PER_PORT + LAYOUT_TURNAROUND clock
  // cycles after i_layout_start. Record k of a placed T-CONT leaves
  // PLACE_LATENCY + k clock cycles after its i_place_valid, and
  // o_granted_units counts it one clock cycle later.
  localparam int LAYOUT_TURNAROUND = 4;

  localparam int CFG_ADDR_W = PIE_W + OIDX_W;
  localparam int SUM_W = WORK_UNITS_W;
  localparam int BURST_W = 18;
  localparam logic [UNIT_W-1:0] FRAME_UNITS = UNIT_W'(frame_units(VARIANT));
  localparam logic [UNIT_W-1:0] PLOAM_UNITS = UNIT_W'(ploamu_units(VARIANT));
  localparam logic [COUNT_W:0] RECORD_LIMIT = (COUNT_W + 1)'(RECORDS_PER_FRAME);
  localparam logic [OIDX_W-1:0] LAST_ONU = OIDX_W'(ONUS_PER_PORT - 1);
  localparam logic [PIE_W:0] PORT_END = (PIE_W + 1)'(PPE);



  // Placement
  logic place_read;
  logic [OIDX_W-1:0] place_onu;
  logic place_write;
  cq_work_entry_t place_entry;
  logic place_open;
  logic place_trimmed;

  // ONU config table
  cq_onu_cfg_t onu_cfg_r[PPE][ONUS_PER_PORT];
  cq_onu_cfg_t onu_rdata_r;
  logic [PIE_W-1:0] cfg_access_port;
  logic [OIDX_W-1:0] cfg_access_onu;
  cq_onu_cfg_t cfg_access_read;
  cq_onu_cfg_t layout_read;
  cq_onu_cfg_t layout_cfg_r;
  cq_onu_cfg_t layout_cfg;
  cq_onu_cfg_t charge_cfg;
  cq_onu_view_t charge_r;

  // Computation parameters
  logic [PIE_W-1:0] port_r;
  logic [NUM_PROFILES-1:0][UNIT_W-1:0] gap_r;
  logic [NUM_PROFILES-1:0][SHIFT_W-1:0] shift_r;
  logic [NUM_PROFILES-1:0] fec_r;
  logic [UNIT_W-1:0] quiet_start_r;
  logic [UNIT_W-1:0] quiet_end_r;
  logic [UNIT_W-1:0] spill_r;
  logic [OIDX_W-1:0] onu_start_r;

  // Work table
  cq_work_entry_t work_r[ONUS_PER_PORT];
  logic [ONUS_PER_PORT-1:0] holds_r;
  logic [OIDX_W-1:0] work_read_onu;
  logic [OIDX_W-1:0] read_onu_nxt;
  logic [OIDX_W-1:0] read_onu_r;
  logic [ONUS_PER_PORT-1:0] read_select_nxt;
  logic [ONUS_PER_PORT-1:0] read_select_r;
  logic ploam_read_nxt;
  logic ploam_read_r;
  cq_work_entry_t work_read;
  cq_work_entry_t table_read;
  logic place_write_r;
  logic [OIDX_W-1:0] place_write_onu_r;
  cq_work_entry_t place_write_entry_r;
  logic place_forward_r;
  logic work_read_holds;
  logic work_write;
  logic [OIDX_W-1:0] work_write_onu;
  cq_work_entry_t work_write_data;

  // Accumulate read stage
  logic acc_valid_r;
  logic [OIDX_W-1:0] acc_onu_r;
  logic [UNIT_W-1:0] acc_units_r;
  logic [1:0] acc_records_r;
  logic acc_forward;
  logic [SUM_W-1:0] acc_base_units;
  logic [COUNT_W-1:0] acc_base_records;

  // Accumulate add stage
  logic add_valid_r;
  logic [OIDX_W-1:0] add_onu_r;
  logic [UNIT_W-1:0] add_units_r;
  logic [1:0] add_records_r;
  logic [SUM_W-1:0] add_base_units_r;
  logic [COUNT_W-1:0] add_base_records_r;
  logic [SUM_W:0] acc_units_sum;
  logic [COUNT_W:0] acc_records_sum;
  cq_work_entry_t acc_entry;

  // Layout walk
  logic walk_r;
  logic [OIDX_W-1:0] walk_index_r;
  logic [OIDX_W-1:0] walk_onu_r;
  logic [OIDX_W-1:0] walk_onu_nxt;

  // Layout burst figures
  logic fig_valid_r;
  logic fig_last_r;
  logic [OIDX_W-1:0] fig_onu_r;
  logic fig_holds_r;
  logic [COUNT_W-1:0] fig_records_r;
  logic [PROFILE_W-1:0] fig_profile_r;
  logic fig_ploam_r;
  logic [UNIT_W-1:0] fig_gap_r;
  logic [BURST_W-1:0] fig_burst_r;
  logic [SUM_W-1:0] fig_head_r;
  logic [UNIT_W-1:0] walk_gap;
  logic [SUM_W-1:0] walk_head;
  logic [BURST_W-1:0] walk_burst;

  // Layout limits
  logic lim_valid_r;
  logic lim_last_r;
  logic [OIDX_W-1:0] lim_onu_r;
  logic lim_holds_r;
  logic [COUNT_W-1:0] lim_records_r;
  logic [PROFILE_W-1:0] lim_profile_r;
  logic lim_ploam_r;
  logic [UNIT_W-1:0] lim_gap_r;
  logic [BURST_W-1:0] lim_burst_r;
  logic lim_cross_any_r;
  logic [UNIT_W-1:0] lim_cross_limit_r;
  logic lim_frame_ok_r;
  logic [UNIT_W-1:0] lim_frame_limit_r;
  logic lim_late_fits_r;
  logic [UNIT_W-1:0] lim_late_end_r;
  logic lim_head_ok_r;
  logic [UNIT_W-1:0] lim_head_limit_r;
  logic lim_late_head_fits_r;
  logic [BURST_W:0] fig_late_end;
  logic [SUM_W:0] fig_late_head_end;

  // Layout loop
  logic [UNIT_W-1:0] cursor_r;
  logic [UNIT_W-1:0] cursor_nxt;
  logic [COUNT_W-1:0] used_r;
  logic [COUNT_W-1:0] used_nxt;
  logic [COUNT_W:0] used_sum;
  logic loop_crosses;
  logic loop_fits_whole;
  logic loop_head_fits;
  logic loop_fits_frame;
  logic loop_fits_records;
  logic [UNIT_W-1:0] loop_whole_end;
  logic loop_place;
  logic loop_defer;
  logic [UNIT_W-1:0] loop_start;
  logic [COUNT_W-1:0] deferred_count_r;
  logic [TOTAL_W-1:0] gap_total_r;

  // Layout write-back
  logic put_valid_r;
  logic put_last_r;
  logic [OIDX_W-1:0] put_onu_r;
  logic put_holds_r;
  logic put_defer_r;
  logic [UNIT_W-1:0] put_start_r;
  logic [UNIT_W-1:0] put_gap_r;
  logic [COUNT_W-1:0] put_base_r;
  logic [PROFILE_W-1:0] put_profile_r;
  logic put_ploam_r;
  cq_work_entry_t put_entry;
  logic layout_done_r;


  if (ONUS_PER_PORT < 4 || ONUS_PER_PORT > 256 || (1 << OIDX_W) != ONUS_PER_PORT)
  begin : g_onus_check
    $error("cq_burst_packer needs ONUS_PER_PORT a power of two from 4 to 256");
  end

  if (PPE < 1 || PPE > MAX_PORTS / 2) begin : g_ppe_check
    $error("cq_burst_packer needs PPE from 1 to %0d", MAX_PORTS / 2);
  end

  // Write and read the ONU config, rows beyond PPE read as zero
  assign cfg_access_port = i_onu_addr[CFG_ADDR_W-1:OIDX_W];
  assign cfg_access_onu  = i_onu_addr[OIDX_W-1:0];

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PPE; port++) begin
      if (!i_rst_n) begin
        for (int onu = 0; onu < ONUS_PER_PORT; onu++) begin
          onu_cfg_r[port][onu] <= '0;
        end
      end else if (i_onu_we && (cfg_access_port == PIE_W'(port))) begin
        onu_cfg_r[port][cfg_access_onu] <= i_onu_wdata;
      end
    end
  end

  always_comb begin
    cfg_access_read = '0;
    layout_read = '0;
    charge_cfg = '0;
    for (int port = 0; port < PPE; port++) begin
      if (cfg_access_port == PIE_W'(port)) begin
        cfg_access_read = onu_cfg_r[port][cfg_access_onu];
      end
      if (port_r == PIE_W'(port)) begin
        layout_read = onu_cfg_r[port][walk_onu_nxt];
        charge_cfg  = onu_cfg_r[port][i_charge_onu];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      onu_rdata_r <= '0;
    end else if (i_onu_re) begin
      onu_rdata_r <= cfg_access_read;
    end
  end

  assign o_onu_rdata = onu_rdata_r;

  // Read the walk's ONU config a clock cycle ahead
  // A write of that entry in the same clock cycle is taken over, so the walk sees the config as
  // a read in its own clock cycle would.
  always_ff @(posedge i_clk) begin
    if (i_onu_we && (cfg_access_port == port_r) && (cfg_access_onu == walk_onu_nxt)) begin
      layout_cfg_r <= i_onu_wdata;
    end else begin
      layout_cfg_r <= layout_read;
    end
  end

  assign layout_cfg = layout_cfg_r;

  // Sample the computation parameters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_r <= '0;
      gap_r <= '0;
      shift_r <= '0;
      fec_r <= '0;
      quiet_start_r <= '0;
      quiet_end_r <= '0;
      spill_r <= '0;
      onu_start_r <= '0;
    end else if (i_comp_start) begin
      port_r <= i_port;
      gap_r <= i_gap;
      shift_r <= i_shift;
      fec_r <= i_fec;
      quiet_start_r <= i_quiet_start;
      quiet_end_r <= i_quiet_end;
      spill_r <= i_spill;
      onu_start_r <= i_onu_start;
    end
  end

  // Look up the figures of the ONU's active profile and its PLOAM request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      charge_r <= '0;
    end else if (i_charge_en) begin
      charge_r.profile <= charge_cfg.profile;
      charge_r.gap <= gap_r[charge_cfg.profile];
      charge_r.shift <= shift_r[charge_cfg.profile];
      charge_r.fec <= fec_r[charge_cfg.profile];
      charge_r.ploam_request <= charge_cfg.ploam_request;
    end
  end

  assign o_charge = charge_r;

  // Share one work table read port between the phases
  // The address is formed a clock cycle early from the inputs of the placement, walk and
  // accumulate registers, so the table's read mux starts at a register. The phases never
  // overlap, and the accumulate ONU holds the port whenever no placement or walk runs.
  always_comb begin
    read_onu_nxt = i_acc_valid ? i_acc_onu : acc_onu_r;
    if (i_place_valid) begin
      read_onu_nxt = i_place_onu;
    end else if (i_layout_start) begin
      read_onu_nxt = onu_start_r;
    end else if (walk_r && (walk_index_r != LAST_ONU)) begin
      read_onu_nxt = walk_onu_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    read_onu_r <= read_onu_nxt;
  end

  assign work_read_onu = read_onu_r;

  // Decode the read address into a one-hot select a clock cycle early
  // Each select bit drives the gates of one entry only, so the table read is an AND-OR tree
  // that starts at a register, with neither the address decode nor its fan-out on the path.
  always_comb begin
    for (int onu = 0; onu < ONUS_PER_PORT; onu++) begin
      read_select_nxt[onu] = read_onu_nxt == OIDX_W'(onu);
    end
  end

  always_ff @(posedge i_clk) begin
    read_select_r <= read_select_nxt;
  end

  // Read the PLOAMu owed a clock cycle early, taking over a write that lands with the read
  // The owed flag picks the room, the burst end and the record sizes of a placement, so it leaves
  // a register of its own instead of the table read, ahead of its fan-out.
  always_comb begin
    ploam_read_nxt = 1'b0;
    for (int onu = 0; onu < ONUS_PER_PORT; onu++) begin
      ploam_read_nxt |= read_select_nxt[onu] & work_r[onu].ploam_owed;
    end
    if (work_write && (work_write_onu == read_onu_nxt)) begin
      ploam_read_nxt = work_write_data.ploam_owed;
    end
  end

  always_ff @(posedge i_clk) begin
    ploam_read_r <= ploam_read_nxt;
  end

  // Read the table, or the placement write that has not landed yet
  // A placement writes its entry a clock cycle after its read, which keeps the table's write
  // fan-out off the read path. The next placement may read the same ONU in that clock cycle.
  always_comb begin
    table_read = '0;
    work_read_holds = 1'b0;
    for (int onu = 0; onu < ONUS_PER_PORT; onu++) begin
      table_read |= read_select_r[onu] ? work_r[onu] : '0;
      work_read_holds |= read_select_r[onu] & holds_r[onu];
    end
    table_read.ploam_owed = ploam_read_r;
  end

  assign work_read = place_forward_r ? place_write_entry_r : table_read;

  // Register accumulate inputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_valid_r <= 1'b0;
    end else begin
      acc_valid_r <= i_acc_valid && ((i_acc_records != '0) || i_acc_surplus);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_acc_valid) begin
      acc_onu_r <= i_acc_onu;
      acc_units_r <= i_acc_units;
      acc_records_r <= i_acc_records;
    end
  end

  // Read the ONU's sums, or take them from the add stage when it holds the same ONU
  // The add stage writes the table at the end of this clock cycle, so the read here is one
  // accumulation behind for that ONU.
  assign acc_forward = add_valid_r && (add_onu_r == acc_onu_r);

  always_comb begin
    if (acc_forward) begin
      acc_base_units   = acc_entry.units_cursor;
      acc_base_records = acc_entry.records_slot;
    end else begin
      acc_base_units   = work_read_holds ? work_read.units_cursor : '0;
      acc_base_records = work_read_holds ? work_read.records_slot : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_valid_r <= 1'b0;
    end else begin
      add_valid_r <= acc_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_valid_r) begin
      add_onu_r <= acc_onu_r;
      add_units_r <= acc_units_r;
      add_records_r <= acc_records_r;
      add_base_units_r <= acc_base_units;
      add_base_records_r <= acc_base_records;
    end
  end

  // Add into the ONU with saturation
  always_comb begin
    acc_units_sum = {1'b0, add_base_units_r} + (SUM_W + 1)'(add_units_r);
    acc_records_sum = {1'b0, add_base_records_r} + (COUNT_W + 1)'(add_records_r);
    acc_entry = '0;
    acc_entry.units_cursor = acc_units_sum[SUM_W] ? '1 : acc_units_sum[SUM_W-1:0];
    acc_entry.records_slot = acc_records_sum[COUNT_W] ? '1 : acc_records_sum[COUNT_W-1:0];
  end

  // Walk the ONUs of the port
  always_comb begin
    walk_onu_nxt = walk_onu_r;
    if (i_layout_start) begin
      walk_onu_nxt = onu_start_r;
    end else if (walk_r) begin
      walk_onu_nxt = walk_onu_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r <= 1'b0;
      walk_index_r <= '0;
      walk_onu_r <= '0;
    end else if (i_layout_start) begin
      walk_r <= 1'b1;
      walk_index_r <= '0;
      walk_onu_r <= onu_start_r;
    end else if (walk_r) begin
      walk_r <= walk_index_r != LAST_ONU;
      walk_index_r <= walk_index_r + 1'b1;
      walk_onu_r <= walk_onu_r + 1'b1;
    end
  end

  // Size the burst
  assign walk_gap   = gap_r[layout_cfg.profile];
  assign walk_head  = SUM_W'(walk_gap) + (layout_cfg.ploam_request ? SUM_W'(PLOAM_UNITS) : '0);
  assign walk_burst = BURST_W'(walk_head) + BURST_W'(work_read.units_cursor);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fig_valid_r <= 1'b0;
      fig_last_r  <= 1'b0;
    end else begin
      fig_valid_r <= walk_r;
      fig_last_r  <= walk_r && (walk_index_r == LAST_ONU);
    end
  end

  always_ff @(posedge i_clk) begin
    fig_onu_r <= walk_onu_r;
    fig_holds_r <= work_read_holds;
    fig_records_r <= work_read.records_slot;
    fig_profile_r <= layout_cfg.profile;
    fig_ploam_r <= layout_cfg.ploam_request;
    fig_gap_r <= walk_gap;
    fig_burst_r <= walk_burst;
    fig_head_r <= walk_head;
  end

  // Turn the burst into limits on the cursor
  assign fig_late_end = (BURST_W + 1)'(quiet_end_r) + (BURST_W + 1)'(fig_burst_r);
  assign fig_late_head_end = (SUM_W + 1)'(quiet_end_r) + (SUM_W + 1)'(fig_head_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lim_valid_r <= 1'b0;
      lim_last_r  <= 1'b0;
    end else begin
      lim_valid_r <= fig_valid_r;
      lim_last_r  <= fig_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    lim_onu_r <= fig_onu_r;
    lim_holds_r <= fig_holds_r;
    lim_records_r <= fig_records_r;
    lim_profile_r <= fig_profile_r;
    lim_ploam_r <= fig_ploam_r;
    lim_gap_r <= fig_gap_r;
    lim_burst_r <= fig_burst_r;
    lim_cross_any_r <= fig_burst_r > BURST_W'(quiet_start_r);
    lim_cross_limit_r <= quiet_start_r - fig_burst_r[UNIT_W-1:0];
    lim_frame_ok_r <= fig_burst_r <= BURST_W'(FRAME_UNITS);
    lim_frame_limit_r <= FRAME_UNITS - fig_burst_r[UNIT_W-1:0];
    lim_late_fits_r <= fig_late_end <= (BURST_W + 1)'(FRAME_UNITS);
    lim_late_end_r <= fig_late_end[UNIT_W-1:0];
    lim_head_ok_r <= fig_head_r < SUM_W'(FRAME_UNITS);
    lim_head_limit_r <= FRAME_UNITS - fig_head_r[UNIT_W-1:0];
    lim_late_head_fits_r <= fig_late_head_end < (SUM_W + 1)'(FRAME_UNITS);
  end

  // Place, trim or defer one burst per clock cycle
  always_comb begin
    loop_crosses = (cursor_r < quiet_end_r) && (lim_cross_any_r || (cursor_r > lim_cross_limit_r));
    loop_fits_whole = loop_crosses ? lim_late_fits_r :
        (lim_frame_ok_r && (cursor_r <= lim_frame_limit_r));
    loop_head_fits = loop_crosses ? lim_late_head_fits_r :
        (lim_head_ok_r && (cursor_r < lim_head_limit_r));
    loop_fits_frame = loop_fits_whole || loop_head_fits;
    loop_whole_end = cursor_r + lim_burst_r[UNIT_W-1:0];
    used_sum = {1'b0, used_r} + {1'b0, lim_records_r};
    loop_fits_records = used_sum <= RECORD_LIMIT;
    loop_place = lim_valid_r && lim_holds_r && loop_fits_frame && loop_fits_records;
    loop_defer = lim_valid_r && lim_holds_r && !(loop_fits_frame && loop_fits_records);
    loop_start = loop_crosses ? quiet_end_r : cursor_r;
    cursor_nxt = cursor_r;
    used_nxt = used_r;
    if (i_layout_start) begin
      cursor_nxt = spill_r;
      used_nxt   = '0;
    end else if (loop_place) begin
      if (!loop_fits_whole) begin
        cursor_nxt = FRAME_UNITS;
      end else if (loop_crosses) begin
        cursor_nxt = lim_late_end_r;
      end else begin
        cursor_nxt = loop_whole_end;
      end
      used_nxt = used_sum[COUNT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cursor_r <= '0;
      used_r <= '0;
      deferred_count_r <= '0;
      gap_total_r <= '0;
    end else if (i_comp_start) begin
      cursor_r <= '0;
      used_r <= '0;
      deferred_count_r <= '0;
      gap_total_r <= '0;
    end else begin
      cursor_r <= cursor_nxt;
      used_r   <= used_nxt;
      if (i_layout_start) begin
        deferred_count_r <= '0;
        gap_total_r <= '0;
      end else if (lim_valid_r && lim_holds_r) begin
        deferred_count_r <= deferred_count_r + COUNT_W'(loop_defer);
        gap_total_r <= gap_total_r + TOTAL_W'(lim_gap_r);
      end
    end
  end

  // Write the burst back to its ONU
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      put_valid_r <= 1'b0;
      put_last_r <= 1'b0;
      layout_done_r <= 1'b0;
    end else begin
      put_valid_r <= lim_valid_r;
      put_last_r <= lim_last_r;
      layout_done_r <= put_valid_r && put_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    put_onu_r <= lim_onu_r;
    put_holds_r <= lim_holds_r;
    put_defer_r <= loop_defer;
    put_start_r <= loop_start;
    put_gap_r <= lim_gap_r;
    put_base_r <= used_r;
    put_profile_r <= lim_profile_r;
    put_ploam_r <= lim_ploam_r;
  end

  always_comb begin
    put_entry = '0;
    put_entry.units_cursor = SUM_W'(put_start_r) + SUM_W'(put_gap_r);
    put_entry.records_slot = put_base_r;
    put_entry.deferred = put_defer_r;
    put_entry.ploam_owed = put_ploam_r;
    put_entry.profile = put_profile_r;
  end

  assign o_layout_done = layout_done_r;
  assign o_deferred_count = deferred_count_r;
  assign o_gap_total = gap_total_r;
  assign o_records_used = used_r;

  cq_burst_place #(
      .VARIANT      (VARIANT),
      .ONUS_PER_PORT(ONUS_PER_PORT)
  ) u_place (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_comp_start    (i_comp_start),
      .i_place_valid   (i_place_valid),
      .i_place_onu     (i_place_onu),
      .i_place_units   (i_place_units),
      .i_place_records (i_place_records),
      .i_place_alloc_id(i_place_alloc_id),
      .i_place_dbru    (i_place_dbru),
      .o_read          (place_read),
      .o_read_onu      (place_onu),
      .i_work_read     (work_read),
      .i_work_holds    (work_read_holds),
      .o_write         (place_write),
      .o_write_entry   (place_entry),
      .o_open          (place_open),
      .o_trimmed       (place_trimmed),
      .o_place_valid   (o_place_valid),
      .o_place_deferred(o_place_deferred),
      .o_place_units   (o_place_units),
      .o_rec_valid     (o_rec_valid),
      .o_rec_slot      (o_rec_slot),
      .o_rec           (o_rec),
      .o_granted_units (o_granted_units)
  );

  // Hold the placement's write for a clock cycle
  // Its ONU is compared with the next read address here, so the forward select of the next
  // clock cycle leaves a register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_write_r   <= 1'b0;
      place_forward_r <= 1'b0;
    end else begin
      place_write_r   <= place_read & place_write;
      place_forward_r <= place_read & place_write & (place_onu == read_onu_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (place_read) begin
      place_write_onu_r   <= place_onu;
      place_write_entry_r <= place_entry;
    end
  end

  // Pick the one work table writer of this clock cycle
  always_comb begin
    work_write = 1'b0;
    work_write_onu = put_onu_r;
    work_write_data = put_entry;
    if (add_valid_r) begin
      work_write = 1'b1;
      work_write_onu = add_onu_r;
      work_write_data = acc_entry;
    end else if (place_write_r) begin
      work_write = 1'b1;
      work_write_onu = place_write_onu_r;
      work_write_data = place_write_entry_r;
    end else if (put_valid_r) begin
      work_write = put_holds_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (work_write) begin
      work_r[work_write_onu] <= work_write_data;
    end
  end

  // Clear the valid vector at the computation start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holds_r <= '0;
    end else if (i_comp_start) begin
      holds_r <= '0;
    end else if (acc_valid_r) begin
      holds_r[acc_onu_r] <= 1'b1;
    end
  end


`ifndef SYNTHESIS
  // Burst bounds kept for the checks only
  logic [UNIT_W-1:0] check_burst_first[ONUS_PER_PORT];
  logic [BURST_W:0] check_burst_end[ONUS_PER_PORT];
  logic [COUNT_W:0] check_slot_end[ONUS_PER_PORT];
  logic [BURST_W:0] loop_end;
  logic [BURST_W:0] loop_placed_end;
  logic [BURST_W:0] loop_head_end;
  logic [BURST_W:0] rec_end;
  logic [BURST_W:0] check_previous_end_r;

  assign loop_end = (BURST_W + 1)'(loop_start) + (BURST_W + 1)'(lim_burst_r);
  assign loop_placed_end = (loop_end > (BURST_W + 1)'(FRAME_UNITS)) ? (BURST_W + 1)'(FRAME_UNITS)
      : loop_end;
  assign loop_head_end = (BURST_W + 1)'(loop_start) + (BURST_W + 1)'(lim_gap_r) +
      (lim_ploam_r ? (BURST_W + 1)'(PLOAM_UNITS) : '0);
  assign rec_end = (BURST_W + 1)'(o_rec.start) + (BURST_W + 1)'(o_rec.size);

  // Hold the end of the last placed burst, the spill before the first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_comp_start) begin
      check_previous_end_r <= '0;
    end else if (i_layout_start) begin
      check_previous_end_r <= (BURST_W + 1)'(spill_r);
    end else if (loop_place) begin
      check_previous_end_r <= loop_placed_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (loop_place) begin
      check_burst_first[lim_onu_r] <= loop_start + lim_gap_r;
      check_burst_end[lim_onu_r] <= loop_placed_end;
      check_slot_end[lim_onu_r] <= used_sum;
    end
  end

  // The early read address is the ONU of the phase that reads
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (acc_valid_r | place_read | walk_r) |-> work_read_onu == (place_read ? place_onu
      : (walk_r ? walk_onu_r : acc_onu_r)));

  // The one-hot select matches the read address
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (acc_valid_r | place_read | walk_r) |-> read_select_r == ONUS_PER_PORT'(1) << read_onu_r);

  // The PLOAMu owed read ahead is the table's, where a placement reads an ONU that holds records
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_read && work_read_holds |-> ploam_read_r == work_r[read_onu_r].ploam_owed);

  // The config read ahead is the walked ONU's config
  cq_onu_cfg_t layout_live;

  always_comb begin
    layout_live = '0;
    for (int port = 0; port < PPE; port++) begin
      if (port_r == PIE_W'(port)) begin
        layout_live = onu_cfg_r[port][walk_onu_r];
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_r |-> layout_cfg == layout_live);

  // The forward select is the held write's ONU against the read address
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_forward_r == (place_write_r && (place_write_onu_r == work_read_onu)));

  // A held placement write meets no other writer
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_write_r |-> !add_valid_r && !put_valid_r);

  // One phase uses the work table at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {acc_valid_r | add_valid_r, place_read, walk_r | fig_valid_r | lim_valid_r | put_valid_r}
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_layout_start | i_comp_start) |-> !(walk_r | fig_valid_r | lim_valid_r | put_valid_r));

  // The last accumulation is written before the walk reads the table
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_layout_start | i_comp_start) |-> !acc_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comp_start |-> {1'b0, i_port} < PORT_END);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_layout_start |-> ##(ONUS_PER_PORT + LAYOUT_TURNAROUND) o_layout_done);

  // Surplus units without records go to an ONU that holds records
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acc_valid_r && (acc_records_r == '0) |-> work_read_holds);

  // A trimmed grant ends its burst at the frame end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_trimmed |-> check_burst_end[place_onu] == (BURST_W + 1)'(FRAME_UNITS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_write && (work_read.units_cursor == SUM_W'(check_burst_first[place_onu])) |-> place_open);

  // Placed bursts do not overlap, stay in bounds and keep room for the head
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loop_place |-> (loop_start >= cursor_r) && (cursor_r >= spill_r));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loop_place |-> (BURST_W + 1)'(cursor_nxt) == loop_placed_end);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loop_place |-> (loop_end <= (BURST_W + 1)'(FRAME_UNITS)) ||
      (loop_head_end < (BURST_W + 1)'(FRAME_UNITS)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loop_defer && loop_fits_records |->
      (loop_end > (BURST_W + 1)'(FRAME_UNITS)) && (loop_head_end >= (BURST_W + 1)'(FRAME_UNITS)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loop_place |-> !((loop_start < quiet_end_r) && (loop_placed_end > (BURST_W + 1)'(quiet_start_r))));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) loop_place |-> used_sum <= RECORD_LIMIT);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      loop_place |-> (BURST_W + 1)'(loop_start) >= check_previous_end_r);

  // Records stay inside their burst and slot range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_write |->
      (work_read.units_cursor >= SUM_W'(check_burst_first[place_onu])) &&
      ((BURST_W + 1)'(place_entry.units_cursor) <= check_burst_end[place_onu]) &&
      ((COUNT_W + 1)'(place_entry.records_slot) <= check_slot_end[place_onu]));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid |-> (o_rec.size != '0) && (rec_end <= (BURST_W + 1)'(FRAME_UNITS)));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |-> o_rec.start >= spill_r);
`endif

`ifdef FORMAL
  // Start from reset and keep the computation order
  logic formal_started_r = 1'b0;
  logic formal_layout_busy;
  logic [BURST_W:0] formal_whole_end;
  logic [BURST_W:0] formal_end;
  logic [BURST_W:0] formal_head_end;
  logic [BURST_W:0] formal_previous_end_r;

  assign formal_layout_busy = walk_r | fig_valid_r | lim_valid_r | put_valid_r;
  assign formal_whole_end = (BURST_W + 1)'(loop_start) + (BURST_W + 1)'(lim_burst_r);
  assign formal_end = (formal_whole_end > (BURST_W + 1)'(FRAME_UNITS)) ?
      (BURST_W + 1)'(FRAME_UNITS) : formal_whole_end;
  assign formal_head_end = (BURST_W + 1)'(loop_start) + (BURST_W + 1)'(lim_gap_r) +
      (lim_ploam_r ? (BURST_W + 1)'(PLOAM_UNITS) : '0);

  always_ff @(posedge i_clk) begin
    formal_started_r <= 1'b1;
  end

  always_comb begin
    if (!formal_started_r) begin
      assume (!i_rst_n);
    end
    if (formal_layout_busy) begin
      assume (!i_comp_start && !i_layout_start);
    end
  end

  // Hold the end of the last placed burst, the spill before the first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_comp_start) begin
      formal_previous_end_r <= '0;
    end else if (i_layout_start) begin
      formal_previous_end_r <= (BURST_W + 1)'(spill_r);
    end else if (loop_place) begin
      formal_previous_end_r <= formal_end;
    end
  end

  // Single-expression forms of the non-overlap and bounds checks
  always_ff @(posedge i_clk) begin
    if (formal_started_r && i_rst_n && loop_place) begin
      assert (loop_start >= cursor_r);
      assert ((BURST_W + 1)'(loop_start) >= formal_previous_end_r);
      assert ((BURST_W + 1)'(cursor_nxt) == formal_end);
      assert ((formal_whole_end <= (BURST_W + 1)'(FRAME_UNITS)) ||
              (formal_head_end < (BURST_W + 1)'(FRAME_UNITS)));
      assert (!((loop_start < quiet_end_r) && (formal_end > (BURST_W + 1)'(quiet_start_r))));
    end
  end
`endif

endmodule
