// The upset report through mt_cfg_rad at the default parameters: bit r of upset_report in cycle t + 2
// is the OR of region r's mismatch signals in cycle t, outside reset, and 0 after a reset in t or t + 1.
//
// Regions 1 to 3 take upset_control from the other units, free here. The sub-units of mt_cfg_rad
// (register bank, active copies, pattern group, snapshot settings, I2C target, table check, commit
// machine, both counter banks, register windows, pattern and snapshot registers) are cut
// in the sby file at the output of their mismatch OR, so those outputs are free too: the proof covers
// the way from there through the unit's two voted stages to upset_report, and check_voters.py covers,
// structurally, that every cell's mismatch reaches those outputs through OR gates only. The unit's own
// voted registers (both stages, the configuration flag and the control flag) are not cut, and their
// mismatch outputs count in region 3.
//
// With FLIP set, the sby file reads run_formal.py's copy of mt_cfg_rad in place of the product. Its
// five voted registers take fault wires, which the sby file cuts to free values, and one copy bit of
// one of them flips once per run. That flip must show as the mismatch of its register in the next
// cycle and nothing else, so the report property above then also says that it reaches region 3's
// bit two cycles later and no other bit.
`include "mt_defs.vh"

module report_stages_harness #(
    parameter bit FLIP = 1'b0
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          i2c_scl,
    input logic                          i2c_sda_in,
    input logic [     `MT_I2C_LOW_W-1:0] i2c_addr,
    input logic [               `MT_L:0] tok_valid,
    input logic [               `MT_L:0] tok_commit,
    input logic [       `MT_PHASE_W-1:0] phase,
    input logic [        `MT_CNUM_W-1:0] cnum_next,
    input logic                          tok_crossing_reset,
    input logic                          ev_strobe_err,
    input logic                          ev_fcmd_invalid,
    input logic                          ev_off_wrap,
    input logic                          ev_tag_mismatch,
    input logic [`MT_FRAME_COUNTERS-1:0] frame_event,
    input logic [      `MT_IN_LINKS-1:0] link_locked,
    input logic                          phase_locked,
    input logic [       `MT_ORBIT_W-1:0] orbit_count,
    input logic [`MT_CONTROL_UPSETS-1:0] upset_control,
    input logic [    `MT_REGISTER_W-1:0] pattern_win_rdata,
    input logic                          gen_error_event,
    input logic [    `MT_REGISTER_W-1:0] snapshot_win_rdata,
    input logic [`MT_SNAPSHOT_STATUS_W-1:0] snapshot_status,
    input logic [`MT_SNAPSHOT_ENTRY_W-1:0] snapshot_trigger_entry,
    input logic [`MT_SNAPSHOT_VALID_W-1:0] snapshot_valid,
    input logic [`MT_SNAPSHOT_ENTRY_W-1:0] snapshot_next,
    input logic [        `MT_CNUM_W-1:0] snapshot_trigger_crossing
);

  localparam int REGIONS = `MT_REPORT_W;
  // Shadow blocks, active groups, the pattern group and the snapshot settings, as in mt_cfg_rad
  localparam int CONFIG_BLOCKS = `MT_SHADOW_BLOCKS + `MT_CONFIG_GROUPS + 2;
  // Copy bits of the five voted registers, three copies each
  localparam int STAGE_BITS = CONFIG_BLOCKS + 1 + 1 + (REGIONS - 1) + REGIONS;
  localparam int FLIP_BITS = 3 * STAGE_BITS;

  logic [REGIONS-1:0] upset_report;
  logic               upset;

  mt_cfg_rad u_rad (
      .clk               (clk),
      .rst_n             (rst_n),
      .i2c_scl           (i2c_scl),
      .i2c_sda_in        (i2c_sda_in),
      .i2c_addr          (i2c_addr),
      .tok_valid         (tok_valid),
      .tok_commit        (tok_commit),
      .phase             (phase),
      .cnum_next         (cnum_next),
      .tok_crossing_reset(tok_crossing_reset),
      .ev_strobe_err     (ev_strobe_err),
      .ev_fcmd_invalid   (ev_fcmd_invalid),
      .ev_off_wrap       (ev_off_wrap),
      .ev_tag_mismatch   (ev_tag_mismatch),
      .frame_event       (frame_event),
      .link_locked       (link_locked),
      .phase_locked      (phase_locked),
      .orbit_count       (orbit_count),
      .upset_control     (upset_control),
      .pattern_win_rdata (pattern_win_rdata),
      .gen_error_event   (gen_error_event),
      .snapshot_win_rdata(snapshot_win_rdata),
      .snapshot_status   (snapshot_status),
      .snapshot_trigger_entry(snapshot_trigger_entry),
      .snapshot_valid    (snapshot_valid),
      .snapshot_next     (snapshot_next),
      .snapshot_trigger_crossing(snapshot_trigger_crossing),
      .upset             (upset),
      .upset_report      (upset_report)
  );

  // First cycle in reset; after it rst_n is free. mt_cfg_rad runs on the synchronizer's voted
  // release, a synchronous reset, so a free rst_n covers every reset it can see.
  logic started;

  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Mismatch signals of each region in this cycle, as doc/interface.rst "Upset report" assigns the
  // cells. Region 0 is every configuration bit, through the register bank's and the active copies'
  // mismatch ORs (cut). Region 3 takes the output side's upsets, the sub-units' ORs (cut) and the
  // mismatch outputs of the unit's own five voted registers.
  logic [REGIONS-1:0] region;
  logic [       14:0] control_mismatch;

  assign control_mismatch = {
    u_rad.i2c_upset,
    u_rad.regs_upset,
    u_rad.capture_upset,
    u_rad.check_upset,
    u_rad.commit_upset,
    u_rad.counters_upset,
    u_rad.frame_counters_upset,
    u_rad.pattern_copy_upset,
    u_rad.windows_upset,
    u_rad.test_regs_upset,
    u_rad.u_config_block.mismatch,
    u_rad.u_config_upset.mismatch,
    u_rad.u_control_upset.mismatch,
    u_rad.u_region_upset.mismatch,
    u_rad.u_report_upset.mismatch
  };

  assign region[`MT_REPORT_CONFIG] = |{u_rad.snapshot_settings_mismatch, u_rad.pattern_mismatch,
                                        u_rad.active_mismatch, u_rad.shadow_mismatch};
  assign region[`MT_REPORT_TIME] = upset_control[0] | upset_control[1];
  assign region[`MT_REPORT_ALIGN] = upset_control[2];
  assign region[`MT_REPORT_CONTROL] = upset_control[3] | (|control_mismatch);

  // Regions and rst_n of the last two cycles
  logic [REGIONS-1:0] region_1;
  logic [REGIONS-1:0] region_2;
  logic               run_1;
  logic               run_2;

  always @(posedge clk) begin
    region_1 <= region;
    region_2 <= region_1;
    run_1 <= rst_n;
    run_2 <= run_1;
  end

  // The report: region r's mismatches of cycle t on bit r in cycle t + 2, when rst_n was high in
  // t and t + 1, and nothing otherwise. In cycle 1, run_1 is the reset of cycle 0.
  always @(*) begin
    if (started) begin
      assert (upset_report == (run_1 && run_2 ? region_2 : '0));
    end
  end

  if (FLIP) begin : g_flip
    // One flipped bit in one copy of one of the five registers, once per run
    logic [FLIP_BITS-1:0] flip_bits;
    logic [          4:0] register_flip;
    logic [          4:0] register_flip_1;
    logic                 flip_now;
    logic                 flip_done;

    assign flip_bits = {
      u_rad.fault_config_block_a,
      u_rad.fault_config_block_b,
      u_rad.fault_config_block_c,
      u_rad.fault_config_upset_a,
      u_rad.fault_config_upset_b,
      u_rad.fault_config_upset_c,
      u_rad.fault_control_upset_a,
      u_rad.fault_control_upset_b,
      u_rad.fault_control_upset_c,
      u_rad.fault_region_upset_a,
      u_rad.fault_region_upset_b,
      u_rad.fault_region_upset_c,
      u_rad.fault_report_upset_a,
      u_rad.fault_report_upset_b,
      u_rad.fault_report_upset_c
    };
    assign flip_now = |flip_bits;
    assign register_flip = {
      |{u_rad.fault_config_block_a, u_rad.fault_config_block_b, u_rad.fault_config_block_c},
      |{u_rad.fault_config_upset_a, u_rad.fault_config_upset_b, u_rad.fault_config_upset_c},
      |{u_rad.fault_control_upset_a, u_rad.fault_control_upset_b, u_rad.fault_control_upset_c},
      |{u_rad.fault_region_upset_a, u_rad.fault_region_upset_b, u_rad.fault_region_upset_c},
      |{u_rad.fault_report_upset_a, u_rad.fault_report_upset_b, u_rad.fault_report_upset_c}
    };

    initial flip_done = 1'b0;

    always @(posedge clk) begin
      flip_done <= flip_done | flip_now;
      register_flip_1 <= register_flip;
    end

    always @(*) begin
      assume ((flip_bits & (flip_bits - 1'b1)) == '0);
      if (flip_done) begin
        assume (!flip_now);
      end
    end

    // The flip loaded at the edge that ends cycle t is a mismatch of its own register in cycle t + 1
    // and in no other cycle, and the other registers see none. The vote of every register is
    // unchanged, which the report property above shows for upset_report.
    always @(*) begin
      if (started) begin
        assert ({u_rad.u_config_block.mismatch, u_rad.u_config_upset.mismatch,
                 u_rad.u_control_upset.mismatch, u_rad.u_region_upset.mismatch,
                 u_rad.u_report_upset.mismatch} == register_flip_1);
      end
    end
  end

endmodule
