// Burst packer ONU config

module cq_packer_config
  import cq_pkg::*;
#(
    parameter int PPE = 4,
    parameter int ONUS_PER_PORT = 256,
    localparam int PIE_W = (PPE > 1) ? $clog2(PPE) : 1,
    localparam int OIDX_W = $clog2(ONUS_PER_PORT)
) (
    input logic i_clk,
    input logic i_rst_n,

    // ONU config port, i_onu_mode with i_onu_we writing the mode alone
    input  logic                           i_onu_we,
    input  logic                           i_onu_mode,
    input  logic                           i_onu_re,
    input  logic        [PIE_W+OIDX_W-1:0] i_onu_addr,
    // The active index of a write is read only
    /* verilator lint_off UNUSEDSIGNAL */
    input  cq_onu_cfg_t                    i_onu_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output cq_onu_cfg_t                    o_onu_rdata,

    // Computation start, the ONUs of the port taking their shadow profiles with i_commit
    input logic                                 i_comp_start,
    input logic                                 i_commit,
    input logic [       PIE_W-1:0]              i_port,
    input logic [ FRAME_NUM_W-1:0]              i_frame,
    input logic [PROBE_LOG2_W-1:0]              i_doze_log2,
    input logic [PROBE_LOG2_W-1:0]              i_sleep_log2,
    input logic [NUM_PROFILES-1:0][ UNIT_W-1:0] i_gap,
    input logic [NUM_PROFILES-1:0][SHIFT_W-1:0] i_shift,
    input logic [NUM_PROFILES-1:0]              i_fec,

    // Profile figures of the computation
    output logic [NUM_PROFILES-1:0][ UNIT_W-1:0] o_gap,
    output logic [NUM_PROFILES-1:0][SHIFT_W-1:0] o_shift,
    output logic [NUM_PROFILES-1:0]              o_fec,

    // Figures in force of an ONU
    input  logic                      i_charge_en,
    input  logic         [OIDX_W-1:0] i_charge_onu,
    output cq_onu_view_t              o_onu_view,

    // Profile and PLOAM request of the ONU the layout walk reads next
    input  logic [   OIDX_W-1:0] i_walk_onu,
    output logic [PROFILE_W-1:0] o_walk_profile,
    output logic                 o_walk_ploam,

    // Wake of an ONU of the running computation's port
    input  logic              i_wake,
    input  logic [OIDX_W-1:0] i_wake_onu,
    output logic              o_wake_event,
    output logic [ PIE_W-1:0] o_wake_port
);

  localparam int CFG_ADDR_W = PIE_W + OIDX_W;
  localparam logic [PIE_W:0] PORT_END = (PIE_W + 1)'(PPE);
  localparam int PROBE_W = (1 << PROBE_LOG2_W) - 1;

  // ONU config table
  cq_onu_cfg_t onu_cfg_r[PPE][ONUS_PER_PORT];
  cq_onu_cfg_t onu_rdata_r;
  logic [PIE_W-1:0] cfg_access_port;
  logic [OIDX_W-1:0] cfg_access_onu;
  cq_onu_cfg_t cfg_access_read;
  logic [ONUS_PER_PORT-1:0] start_ploam;
  logic [ONUS_PER_PORT-1:0] ploam_r;
  cq_onu_mode_e [ONUS_PER_PORT-1:0] start_mode;
  logic [ONUS_PER_PORT-1:0] start_wake;
  logic [PROFILE_W-1:0] layout_read;
  logic [PROFILE_W-1:0] layout_profile_r;
  logic layout_ploam_r;
  logic [PROFILE_W-1:0] view_profile;
  cq_onu_view_t view_r;

  // Modes taken at the computation start
  logic [PROBE_W-1:0] frame_phase;
  logic [PROBE_W-1:0] doze_mask;
  logic [PROBE_W-1:0] sleep_mask;
  logic [ONUS_PER_PORT-1:0] start_lowpower;
  logic [ONUS_PER_PORT-1:0] start_doze;
  logic [ONUS_PER_PORT-1:0] start_probe;
  logic [ONUS_PER_PORT-1:0] lowpower_r;
  logic [ONUS_PER_PORT-1:0] doze_r;
  logic [ONUS_PER_PORT-1:0] probe_r;

  // Wake port
  logic mode_write;
  logic wake_write;
  logic wake_lost;
  logic wake_flag;
  logic wake_event_r;
  logic [PIE_W-1:0] wake_port_r;

  // Computation parameters
  logic [PIE_W-1:0] port_r;
  logic [NUM_PROFILES-1:0][UNIT_W-1:0] gap_r;
  logic [NUM_PROFILES-1:0][SHIFT_W-1:0] shift_r;
  logic [NUM_PROFILES-1:0] fec_r;

  // Write the shadow index and PLOAM request or the mode, and take the shadow indices at a commit
  // Rows beyond PPE read as zero. A mode write clears the wake flag, and wins over a wake of
  // the same ONU in the same clock cycle.
  assign cfg_access_port = i_onu_addr[CFG_ADDR_W-1:OIDX_W];
  assign cfg_access_onu = i_onu_addr[OIDX_W-1:0];
  assign mode_write = i_onu_we & i_onu_mode;
  assign wake_lost = mode_write && (cfg_access_port == port_r) && (cfg_access_onu == i_wake_onu);
  assign wake_write = i_wake & ~wake_lost;

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PPE; port++) begin
      if (!i_rst_n) begin
        for (int onu = 0; onu < ONUS_PER_PORT; onu++) begin
          onu_cfg_r[port][onu] <= '0;
        end
      end else begin
        if (i_comp_start && i_commit && (i_port == PIE_W'(port))) begin
          for (int onu = 0; onu < ONUS_PER_PORT; onu++) begin
            onu_cfg_r[port][onu].profile <= onu_cfg_r[port][onu].shadow_profile;
          end
        end
        if (wake_write && (port_r == PIE_W'(port))) begin
          onu_cfg_r[port][i_wake_onu].wake <= 1'b1;
        end
        if (mode_write && (cfg_access_port == PIE_W'(port))) begin
          onu_cfg_r[port][cfg_access_onu].mode <= i_onu_wdata.mode;
          onu_cfg_r[port][cfg_access_onu].wake <= 1'b0;
        end
        if (i_onu_we && !i_onu_mode && (cfg_access_port == PIE_W'(port))) begin
          onu_cfg_r[port][cfg_access_onu].shadow_profile <= i_onu_wdata.shadow_profile;
          onu_cfg_r[port][cfg_access_onu].ploam_request  <= i_onu_wdata.ploam_request;
        end
      end
    end
  end

  always_comb begin
    cfg_access_read = '0;
    layout_read = '0;
    view_profile = '0;
    start_ploam = '0;
    start_mode = '{default: ONU_AWAKE};
    start_wake = '0;
    wake_flag = 1'b0;
    for (int port = 0; port < PPE; port++) begin
      if (cfg_access_port == PIE_W'(port)) begin
        cfg_access_read = onu_cfg_r[port][cfg_access_onu];
      end
      if (port_r == PIE_W'(port)) begin
        layout_read  = onu_cfg_r[port][i_walk_onu].profile;
        view_profile = onu_cfg_r[port][i_charge_onu].profile;
        wake_flag    = onu_cfg_r[port][i_wake_onu].wake;
      end
      if (i_port == PIE_W'(port)) begin
        for (int onu = 0; onu < ONUS_PER_PORT; onu++) begin
          start_ploam[onu] = onu_cfg_r[port][onu].ploam_request;
          start_mode[onu]  = onu_cfg_r[port][onu].mode;
          start_wake[onu]  = onu_cfg_r[port][onu].wake;
        end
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

  // Form the probe phase of the frame and the exponent masks
  // (f + o) mod 2^k = 0 is o mod 2^k = (-f) mod 2^k, so each ONU compares its constant index
  // with the phase under a mask, and no ONU needs an adder.
  assign frame_phase = PROBE_W'(-i_frame);
  assign doze_mask   = ~(PROBE_W'('1) << i_doze_log2);
  assign sleep_mask  = ~(PROBE_W'('1) << i_sleep_log2);

  // Find the ONUs in low power and their probe frames
  always_comb begin
    for (int onu = 0; onu < ONUS_PER_PORT; onu++) begin
      start_lowpower[onu] = (start_mode[onu] != ONU_AWAKE) & ~start_wake[onu];
      start_doze[onu] = start_lowpower[onu] & (start_mode[onu] == ONU_DOZE);
      start_probe[onu] = start_lowpower[onu] & (((PROBE_W'(onu) ^ frame_phase) &
          (start_doze[onu] ? doze_mask : sleep_mask)) == '0);
    end
  end

  // Take the modes and the effective PLOAM requests of the port at the computation start
  // The estimate pass charges the requests and the layout sizes bursts with them, so both see
  // one value.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ploam_r <= '0;
      lowpower_r <= '0;
      doze_r <= '0;
      probe_r <= '0;
    end else if (i_comp_start) begin
      ploam_r <= start_ploam | start_probe;
      lowpower_r <= start_lowpower;
      doze_r <= start_doze;
      probe_r <= start_probe;
    end
  end

  // Report a wake flag that goes from clear to set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_event_r <= 1'b0;
      wake_port_r  <= '0;
    end else begin
      wake_event_r <= wake_write & ~wake_flag;
      wake_port_r  <= port_r;
    end
  end

  assign o_wake_event = wake_event_r;
  assign o_wake_port  = wake_port_r;

  // Read the walk's ONU profile and PLOAM request a clock cycle ahead
  always_ff @(posedge i_clk) begin
    layout_profile_r <= layout_read;
    layout_ploam_r   <= ploam_r[i_walk_onu];
  end

  assign o_walk_profile = layout_profile_r;
  assign o_walk_ploam   = layout_ploam_r;

  // Sample the port and the profile figures
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_r  <= '0;
      gap_r   <= '0;
      shift_r <= '0;
      fec_r   <= '0;
    end else if (i_comp_start) begin
      port_r  <= i_port;
      gap_r   <= i_gap;
      shift_r <= i_shift;
      fec_r   <= i_fec;
    end
  end

  assign o_gap   = gap_r;
  assign o_shift = shift_r;
  assign o_fec   = fec_r;

  // Look up the figures in force of an ONU
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      view_r <= '0;
    end else if (i_charge_en) begin
      view_r.profile <= view_profile;
      view_r.gap <= gap_r[view_profile];
      view_r.shift <= shift_r[view_profile];
      view_r.fec <= fec_r[view_profile];
      view_r.ploam_request <= ploam_r[i_charge_onu];
      view_r.lowpower <= lowpower_r[i_charge_onu];
      view_r.doze <= doze_r[i_charge_onu];
      view_r.probe_frame <= probe_r[i_charge_onu];
    end
  end

  assign o_onu_view = view_r;

`ifndef SYNTHESIS
  // The profile and PLOAM request read ahead are those of the ONU addressed
  logic [OIDX_W-1:0] check_walk_onu_r;
  logic [PROFILE_W-1:0] walk_live;

  always_ff @(posedge i_clk) begin
    check_walk_onu_r <= i_walk_onu;
  end

  always_comb begin
    walk_live = '0;
    for (int port = 0; port < PPE; port++) begin
      if (port_r == PIE_W'(port)) begin
        walk_live = onu_cfg_r[port][check_walk_onu_r].profile;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_comp_start |=> (layout_profile_r == walk_live) &&
      (layout_ploam_r == ploam_r[check_walk_onu_r]));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_comp_start |-> {1'b0, i_port} < PORT_END);

  // A mode write carries a mode of the table
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_write |-> (i_onu_wdata.mode == ONU_AWAKE) || (i_onu_wdata.mode == ONU_DOZE) ||
      (i_onu_wdata.mode == ONU_SLEEP));

  // Wakes come only between computation starts
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wake |-> !i_comp_start);

  // A dozing ONU and an ONU in its probe frame are in low power
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((doze_r | probe_r) & ~lowpower_r) == '0);

  // A wake event follows a wake that set a clear flag, and the flag is then set
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wake_write && !wake_flag |=> o_wake_event && (o_wake_port == $past(
      port_r
  )));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wake_write |=> onu_cfg_r[$past(
      port_r
  )][$past(
      i_wake_onu
  )].wake);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wake_event |-> $past(i_wake));
`endif

endmodule
